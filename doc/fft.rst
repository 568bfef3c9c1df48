Sample memory and forward FFT
-----------------------------

The sample memory (``ykp_smem``) holds the capture halves of both cells and the ownership state of each half. The forward FFT (``ykp_fft``) turns the four time-domain antenna blocks of a captured half into stored spectra, in place, and hands the half to the correlator. Both units run at one point per clock.

Sample memory
~~~~~~~~~~~~~

Each cell has four halves and each half has two banks, so the memory is 16 single-port macros of 1,024 × 64 bits (``ykp_ram_1p``), one per cell, half and bank. The words are laid out as the capture memory layout above describes.

Every half is in one of four states. A state change is requested by the unit that owns the half in its current state, through ``ykp_half_if``, and takes effect at the end of the cycle of the request. Reset puts every half in FREE.

.. list-table::
   :header-rows: 1

   * - request
     - requester
     - from
     - to
   * - ``fe_take``
     - front end
     - FREE or CORRELATE
     - CAPTURE
   * - ``fe_done``
     - front end
     - CAPTURE
     - TRANSFORM
   * - ``fe_free``
     - front end
     - CAPTURE
     - FREE
   * - ``fft_done``
     - forward FFT
     - TRANSFORM
     - CORRELATE
   * - ``sched_free``
     - scheduler
     - CORRELATE
     - FREE

A request that names a half in any other state is illegal. It leaves the state unchanged and fails an assertion of the sample memory checker. The front end makes at most one of its three requests in a cycle. Requests for different halves in one cycle are independent. The only legal pair of requests on one half in one cycle is ``fe_take`` and ``sched_free`` of a correlated half, and the half then goes to CAPTURE.

Port access
~~~~~~~~~~~

A macro is driven by exactly one source, chosen by the state of its half:

.. list-table::
   :header-rows: 1

   * - state
     - source
     - condition
   * - CAPTURE
     - front-end write port of the cell and bank (``cap_wr``)
     - ``cap_wr.half`` of the cell names the half and ``cap_wr.we`` of the bank is set
   * - TRANSFORM
     - FFT port of the bank (``fft_port0`` for bank 0, ``fft_port1`` for bank 1)
     - ``en`` set and ``cell_id`` and ``half`` name the half (the port's ``bank`` field is ignored)
   * - CORRELATE
     - correlator port (``corr_port``)
     - ``en`` set and ``cell_id``, ``half`` and ``bank`` name the macro

Other accesses are not performed: a front-end write to a half that is not in CAPTURE is dropped, and a read of a half that is not in the state of its port returns zero. The correlator port only reads. Its ``we`` and ``wdata`` are ignored, and a checker assertion requires ``we`` low. The FFT ports may only address halves in TRANSFORM, which a checker assertion also requires.

Read data appears on ``rdata`` exactly ``SmemRdLat`` (2) cycles after the cycle in which ``en`` was high, for that one cycle. In cycles that return no read, and for reads that were not performed, ``rdata`` is zero. The macro's input is driven in the cycle of the request. The first cycle of latency is the macro and the second is the output register of the wrapper, which the source multiplexer follows.

Forward FFT
~~~~~~~~~~~

Jobs arrive from the front end on ``ykp_fft_job_if``, one valid and ready pair per cell, with the cell's abort (``cell_abort``). Each cell has a queue of four jobs, and ``ready`` of a cell is high whenever its queue has room, whatever ``valid`` is. A job is accepted in a cycle where ``valid`` and ``ready`` are both high. A job names a half in TRANSFORM and carries, for each antenna, the block peak and the energy length (``energy_len``), which is the bit length of the block energy that the front end measures beside the block peak. It may be offered in the same cycle as the ``fe_done`` request that puts its half in TRANSFORM, because the first read of a job comes at least three cycles after its acceptance.

When the transform is free to start a job, it takes the head of one queue:

* If only one cell has a job and no abort, that cell.
* Otherwise, if exactly one of the two cells has ``corr_busy`` low, that cell.
* Otherwise the cell whose head job was accepted first. Jobs of both cells accepted in one cycle count cell 0 as first.

A job is started only while fewer than two jobs are started and not yet reported on ``ykp_fft_done_if``, so a scheduler that holds ``done.ready`` low stalls the transform after two jobs.

While ``job.cell_abort`` of a cell is high, its queue is never chosen to start a job. Instead its head job is dropped, one per cycle: it leaves the queue and reports at once as if its spectra were stored, with ``half.fft_done`` for its half and a result record with every exponent zero. The scheduler frees the half as it frees the half of any transform that ends after its occasion, so the dropped jobs of an abort leave the queue and free their halves within a few cycles. A drop waits for a cycle in which no transform ends, and for room in the result queue, which holds four records (two of started jobs and the rest of dropped ones). A transform of the cell that has started is not stopped: it completes and reports as usual, and the scheduler discards it.

The four antennas of a job are transformed in order 0, 1, 2, 3. For antenna a the unit reads bank a mod 2, words 512·(a div 2) to 512·(a div 2) + M/2 − 1, one word every second cycle, and feeds the two samples of each word (low half first) to the core in consecutive cycles. The spectrum is written back to the same words of the same bank. An antenna is started only when the previous antenna on its bank has written its last word. This lets each bank see only reads or only writes at any time, and it overlaps the read of antenna a + 1 with the write of antenna a. In steady state antennas start 1,024 and 1,070 cycles apart in turn at M = 1,024 (4,188 cycles per job) and 262 and 287 cycles apart at M = 256. A job starts as soon as the previous job has read its last word, so jobs overlap. When the banks are free, the spectra of a 1,024-point job are complete about 5,200 cycles after the job starts. A 256-point job that follows a 1,024-point job waits until the last 1,024-point block has left the first stage pair of the core, about 780 cycles more.

After the last word of antenna 3 is written, the unit pulses ``half.fft_done`` for the half for one cycle. In the same cycle the result record enters the result queue towards the scheduler. ``done.valid`` is high while the queue holds a record, and ``done.done`` carries the cell, slot, half, repetition and the four block exponents (``exponent[a]`` for antenna a). The record stays stable until ``done.ready`` takes it. The FFT does not look at the state of the half again. A job that has started always completes.

The unit raises ``stat.sat`` of the job's cell (``ykp_fft_stat_if``) for one cycle for every antenna block in which a value saturated (see below), in the cycle in which the block's last word is written. For antenna 3 this is the cycle of ``half.fft_done``. ``stat.sat`` is low in every other cycle and during reset. The host counts these pulses in ``CNT_FFT_SAT``.

Arithmetic
~~~~~~~~~~

Each antenna block is transformed with its own normalization shift s and its own number h of halving stages. The shift puts the block peak just below 2^14, and h is chosen from the block energy so that the mean square of an output component lands between 2^20 and 2^22, whatever the level and shape of the block. Rounding in this section is to nearest with ties to even, written rne(v/2^k), and saturation clamps a component to −32,768 .. 32,767.

Normalization. For an antenna with block peak p (bits [14:0] of ``peak``, with bit 15 zero), let n be the bit length of p (0 for p = 0, otherwise floor(log₂ p) + 1) and s = 14 − n, so −1 ≤ s ≤ 14. Each component x of each time sample is replaced by x·2^s for s ≥ 0, and by rne(x/2) for s = −1. Every normalized component then lies in −16,384 .. 16,384.

Halving stages. Let λ be the antenna's ``energy_len`` (0 to 42) and M = 2^L with L = 10 or 8. With t = λ + 2s − 22, the number of halving stages is h = 0 for t < 0 and h = min(L, floor(t/2)) otherwise. The stages of a transform are numbered i = 1 to L in pipeline order, so stage 1 of a 256-point transform is the first stage of the second stage pair. Stages 1 to h halve, and the others do not. Halving first keeps the early stages from growing, where a Zadoff-Chu block adds almost coherently.

Butterflies. The core has five stage pairs, spanning N = 1,024, 256, 64, 16 and 4 points, and a 256-point transform uses the last four. A pair works on every block of N consecutive points of the stream. Its first stage takes a = y[p] and b = y[p + N/2] for the first N/2 points p of the block and writes y[p] = a + b and y[p + N/2] = a − b. Its second stage then multiplies the points of the last quarter of the block (positions 3N/4 to N − 1) by −j, that is (I, Q) becomes (Q, −I), and takes a = y[p] and b = y[p + N/4] for the first N/4 points of each half of the block, writing y[p] = a + b and y[p + N/4] = a − b. The sums, differences and the −j are formed exactly. In a halving stage each component c of a sum or difference becomes rne(c/2), which is floor(c/2) plus 1 when c mod 4 = 3. Every component is then saturated, in halving and other stages alike.

Twiddles. After stage pairs 1 to 4 (of a 1,024-point transform) or 2 to 4 (of a 256-point transform), the point at position m of a pair that spans N points is multiplied by W = exp(−j2πq/1,024), with q = n·(k₁ + 2k₂)·1,024/N, where k₁ = bit log₂N − 1 of m mod N, k₂ = bit log₂N − 2 and n = m mod N/4. For q = 0 the point passes unchanged. For other q the components of W are round(32768·cos(2πq/1,024)) and round(−32768·sin(2πq/1,024)), rounded half away from zero, and they are held as 16-bit two's complement numbers. q never reaches 768, so a component of +32768 never occurs. The complex product is formed exactly, and each component v becomes rne(v/2^15), which is floor(v/2^15) plus 1 when v mod 2^15 is above 2^14, or equal to 2^14 with floor(v/2^15) odd. It is then saturated. The twiddle magnitudes come from a generated table of the first octant (``rtl/ykp_fft_rom.sv``, written by ``scripts/gen_fft_tables.py``).

Saturation. A block is marked saturated when any component of a butterfly output, or of a twiddle product (q ≠ 0), lies outside −32,768 .. 32,767 before it is clamped. Normalization never saturates. Values that the unit later stores as zero count as well. By Parseval the sum of |S[f]|² over the M bins is close to M·E·4^(s−h), where E is the block energy, so a bin can saturate only when it holds more than an eighth of the block's energy at M = 1,024, or more than half of it at M = 256. A strong tone in the band is the usual cause. Noise-like and Zadoff-Chu blocks keep every intermediate component below about 2^14.

Exponent. A transform gives S[f] ≈ X[f]·2^−e with e = h − s, where X is the unscaled DFT of the stored 16-bit time samples. The exponent ranges from −11 to 10. Apart from rounding, the mean square of an output component lies below 2^22, and at or above 2^20 unless h is clamped at 0. Rounding raises it by at most a few parts in 10,000 (a full-scale impulse with s = −1 at M = 256 gives 1.00015·2^22), so the energy of a stored spectrum stays below 1.001·M·2^23. This bound keeps the sum of eight correlator items below the 32-bit range of a PDP point. The error of S[f]·2^e against X[f] comes from the rounding at each stage. For noise-like and Zadoff-Chu blocks of either size it is about 55 to 59 dB below the signal.

Stored bins. The core delivers bins in bit-reversed order, so bin t (t < M/2) arrives in the cycle before bin t + M/2. The unit writes word t = {S[t + M/2], S[t]} of the antenna, with S[t] stored as zero unless t ≤ (NZC − 1)/2, and S[t + M/2] stored as zero unless t ≥ M/2 − (NZC − 1)/2. The limits are t ≤ 419 and t ≥ 93 at M = 1,024, and t ≤ 69 and t ≥ 59 at M = 256.

Transform core
~~~~~~~~~~~~~~

``ykp_fft_core`` is the radix-2² single-path delay-feedback pipeline by itself, usable without the rest of the unit. It takes one complex sample per clock in natural order and delivers one bin per clock in bit-reversed order. The feedback delays of the stages are 512, 256, ..., 2, 1. The delays of 512 and 256 entries are ``ykp_ram_2p`` macros, and the others are flops. A delay line is accessed only within two of its delays after a valid input, so an idle core leaves its macros disabled. A 256-point frame enters at the second stage pair.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous reset
   * - ``in_valid``
     - in
     - 1
     - sample valid
   * - ``in_first``
     - in
     - 1
     - first sample of a frame, with ``in_valid``
   * - ``in_short``
     - in
     - 1
     - frame of 256 points, read with ``in_first``
   * - ``in_shift``
     - in
     - 5
     - normalization shift s, signed, −1 to 14, read with ``in_first``
   * - ``in_halvings``
     - in
     - 4
     - number of halving stages h, 0 to L, read with ``in_first``
   * - ``in_data``
     - in
     - 32
     - sample, I in [15:0] and Q in [31:16]
   * - ``long_idle``
     - out
     - 1
     - no 1,024-point sample is left before the second stage pair
   * - ``out_valid``
     - out
     - 1
     - bin valid
   * - ``out_first``
     - out
     - 1
     - first bin of a frame (bin 0)
   * - ``out_bin``
     - out
     - 10
     - bin index f, the bit reversal of the output position over L bits
   * - ``out_data``
     - out
     - 32
     - S[f], I in [15:0] and Q in [31:16]
   * - ``out_exponent``
     - out
     - 6
     - e of the frame, signed, held from ``out_first`` to the next frame
   * - ``out_saturated``
     - out
     - 1
     - with the last bin of a frame (bin M − 1): the frame is marked saturated

A frame is M samples with ``in_valid`` high in M consecutive cycles, the first with ``in_first``. Frames may follow each other with any gap, including none. A 256-point frame may start only in a cycle where ``long_idle`` is high. The core cannot be stalled, and its outputs cannot be refused.

``out_first`` is high 1,065 cycles (M = 1,024) or 288 cycles (M = 256) after the cycle of ``in_first``, and the M bins of a frame follow in consecutive cycles. The last bin delivered is always bin M − 1.
