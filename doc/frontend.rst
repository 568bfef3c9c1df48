Front end
---------

The front end (``ykp_fe``) turns the four sample lanes into captured, decimated repetitions in the capture memory. Each lane (``ykp_fe_lane``) has one datapath, shared beat by beat by its two antenna streams: an input register with the lane map check and an NCO mixer (``ykp_nco``), followed, after the decimator, by the output packer that forms 64-bit words and tracks the block peak and energy. Each cell has one four-stage decimator (``ykp_decim``) for its two lanes, with three halfband stages per lane and one final-stage engine for the cell's four antenna streams. Each cell has a controller (``ykp_fe_cell``) that counts subframe markers, holds the armed occasion and the capture in progress, merges the writes of its two lanes and drives the half requests, transform jobs and capture events. Its stream tracker (``ykp_fe_streams``) checks the skew of the streams and decides, beat by beat, which samples enter the filters.

Every lane accepts one beat per clock in every cycle, so the datapath never stalls. Filter state, phase accumulators and stream counters are kept per antenna stream (context), selected by ``tuser[0]``.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - clock, synchronous reset
   * - ``lane_tvalid[3:0]``, ``lane_tdata[3:0]``, ``lane_tuser[3:0]``
     - in
     - the four sample lanes, as at the top level
   * - ``lane_tready[3:0]``
     - out
     - equal to ``rst_n`` on every lane
   * - ``arm`` (``ykp_arm_if.fe``)
     - 
     - arm handshake, abort, marker pulses and subframe counts
   * - ``stat`` (``ykp_fe_stat_if.fe``)
     - out
     - lane error, stream error and overrun pulses
   * - ``half`` (``ykp_half_if.fe``)
     - 
     - half states in, take, done and free requests out
   * - ``cap_wr`` (``ykp_cap_wr_if.fe``)
     - out
     - capture memory writes, one port per cell and bank
   * - ``fft_job`` (``ykp_fft_job_if.fe``)
     - out
     - transform jobs, one valid/ready port per cell
   * - ``cap_evt`` (``ykp_cap_evt_if.fe``)
     - out
     - capture events, valid/ready

Lanes and streams
~~~~~~~~~~~~~~~~~

``lane_tready`` equals ``rst_n``: it is low in reset and high from the first cycle after reset. A beat on lane L whose ``tuser[2]`` differs from L/2 or whose ``tuser[1]`` differs from L mod 2 is dropped, and ``stat.lane_error[L]`` pulses in the next cycle. A dropped beat does not count as a sample of any stream, and its marker is ignored. Every other beat is a sample of antenna ``a = 2·(L mod 2) + tuser[0]`` of cell L/2.

In this section a stream's sample index counts that antenna's accepted beats from its start marker, which has index 0.

Subframe markers and skew
~~~~~~~~~~~~~~~~~~~~~~~~~

Each cell counts the markers of its antenna-0 stream in ``arm.subframe[c]``, which resets to 0xFFFF and wraps. ``arm.marker[c]`` is high in the cycle whose clock edge advances the count, which is the cycle after the marker beat is on the lane.

A marker of antenna a (1, 2 or 3) is matched to an antenna-0 marker when its skew is at most 64. The skew is the number of antenna-a beats after the earlier of the two marker beats, up to and including the later one. Beats are counted by cycle. An antenna-a beat in the cycle of the earlier marker does not count, and one in the cycle of the later marker does. Two markers in the same cycle have skew 0. Each antenna-0 marker matches at most one marker per antenna. A marker of antenna a that cannot be matched, because it comes more than 64 beats after the antenna-0 marker, because it is a second marker in the window, or because no antenna-0 marker follows within 64 of its beats, is a stream error. It pulses ``stat.stream_error[c]`` and is otherwise ignored. When several streams of a cell fail in one cycle, the pulse is counted once.

Occasion start
~~~~~~~~~~~~~~

``arm.arm_ready[c]`` is ``rst_n`` and no occasion armed in the cell. It does not depend on ``arm_valid``. With the offered occasion the host gives two lateness bits, ``late_marker[c]`` for a marker in this cycle and ``late_plain[c]`` for none, and the front end takes the one that ``arm.marker[c]`` selects. The arm transfer happens in the cycle in which ``arm_valid`` and ``arm_ready`` are high and the selected bit is low, and the armed occasion is seen by marker processing from the next cycle. No path of the front end runs from its outputs through the host and back, because the host forms ``arm_valid`` and both bits from its registers.

The armed occasion with start subframe S starts at the antenna-0 marker whose count becomes S. At that marker the capture takes its halves (see Halves) and antenna 0 starts. Antenna a starts at its own marker matched to that antenna-0 marker. A marker that comes before the antenna-0 marker starts the stream tentatively, provided that the occasion was armed at that time. The stream is kept if the antenna-0 marker matches it and the capture starts, and is dropped otherwise. A stream that is still busy with a previous capture when its marker arrives, or whose marker is a stream error, does not start, and the capture then ends at its deadline. A stream is busy until the last word of the previous capture for its antenna has been written, which is at most 79 cycles after its last input sample.

An occasion of the short sequence is always captured with one repetition. Let s0 = sample offset + CP length. The stream filters its samples from index p0 = max(s0 − L, 0) to index p0 + E, and discards the rest. The constants are:

.. list-table::
   :header-rows: 1

   * - case
     - lead L
     - first kept output K0
     - span E (one repetition)
     - span E (two repetitions)
   * - long, ratio 24
     - 275
     - 22
     - 25,080
     - 49,656
   * - short, ratio 16
     - 107
     - 13
     - 4,288
     - not valid

At sample p0 the stream's filter state is cleared to zero and its NCO phase restarts at zero. The decimator outputs y[0], y[1], ... of the stream, and the capture keeps y[K0] to y[K0 + R·M − 1], where R is the number of repetitions and M the FFT size. Kept sample k (y[K0 + k]) is computed from input samples s0 − D + 24k to s0 + D + 24k (long) or s0 − D + 16k to s0 + D + 16k (short), where D is the group delay of the decimator, 253 samples (long) or 101 samples (short). Its centre is sample s0 + 24k (or s0 + 16k), so the first kept sample is centred on the first sample of the sequence and every input sample that it depends on has been filtered, with no start-up transient. The filtered samples p0 to p0 + 21 (long) or p0 + 5 (short) feed only discarded outputs. If s0 is below L, filtering starts at the marker sample and the captured block is centred on sample L instead of s0.

Repetition r holds kept samples r·M to r·M + M − 1, and the second repetition follows the first without a gap.

NCO mixer
~~~~~~~~~

Each context has a 32-bit phase accumulator φ. The first filtered sample uses φ = 0, and every later filtered sample uses the previous φ plus the frequency shift, modulo 2^32. The mixer output is y = x · exp(+j2πφ/2^32), computed with an 11-bit phase index n = φ[31:21] and a quarter-wave table of 512 entries:

    Q[j] = round(32767 · sin(2π(j + 0.5)/2048)), j = 0 to 511.

With j = n[8:0] and j' = 511 − j, the quadrant n[10:9] selects (cos, sin):

.. list-table::
   :header-rows: 1

   * - n[10:9]
     - cos
     - sin
   * - 0
     - Q[j']
     - Q[j]
   * - 1
     - −Q[j]
     - Q[j']
   * - 2
     - −Q[j']
     - −Q[j]
   * - 3
     - Q[j]
     - −Q[j']

This equals cos and sin of 2π(n + 0.5)/2048, the centre of the phase interval, so the truncation of φ to 11 bits carries no mean phase error. The outputs are

    yI = sat16((xI·cos − xQ·sin + 2^14) >> 15)
    yQ = sat16((xI·sin + xQ·cos + 2^14) >> 15)

where ``>>`` is the arithmetic shift (rounding half up) and sat16 clamps to −32768 and 32767. The sums are exact in 34 bits. The mixer has seven register stages. Each of its four multipliers has registered operands and forms its product over two register stages, from four partial products of the operand halves.

Decimator
~~~~~~~~~

The decimator has three halfband stages, each decimating by 2, and a final stage that decimates by 3 (long) or 2 (short). Every stage is a symmetric FIR with odd length N and integer coefficients c[t] of 18 bits with 17 fraction bits. For input u and output v, the stage computes

    v[m] = sat((Σ_t c[t]·u[R·m − t] + 2^(S−1)) >> S)

with R the stage's ratio, ``>>`` the arithmetic shift and S the shift below. Samples before the first filtered sample are zero. The first input of a run gives the stage's output 0, and every R-th input after it gives the next output, so the stage's output m is computed when input R·m arrives.

.. list-table::
   :header-rows: 1

   * - stage
     - N
     - R
     - input
     - output
     - S
   * - halfband 1
     - 7
     - 2
     - 16 bits, integer
     - 18 bits, 2 fraction bits
     - 15
   * - halfband 2
     - 7
     - 2
     - 18 bits, 2 fraction bits
     - 18 bits, 2 fraction bits
     - 17
   * - halfband 3
     - 11
     - 2
     - 18 bits, 2 fraction bits
     - 18 bits, 2 fraction bits
     - 17
   * - final, long
     - 57
     - 3
     - 18 bits, 2 fraction bits
     - 16 bits, integer
     - 19
   * - final, short
     - 19
     - 2
     - 18 bits, 2 fraction bits
     - 16 bits, integer
     - 19

Each output saturates to its width. The sum is exact in every stage (no intermediate rounding), so the result depends only on the formula above. The halfband coefficients are zero at every even, non-zero distance from the centre, and the centre coefficient is 65,536 (one half). The coefficients, symmetric about the centre t = (N − 1)/2, are:

.. list-table::
   :header-rows: 1

   * - stage
     - c[0] up to the centre
   * - halfband 1
     - −4132, 0, 36899, 65536
   * - halfband 2
     - −4240, 0, 37005, 65536
   * - halfband 3
     - 969, 0, −6948, 0, 38749, 65536
   * - final, long
     - 21, 130, 146, 85, −173, −292, −210, 276, 555, 441, −396, −960, −821, 526, 1564, 1426, −656, −2479, −2409, 775, 3975, 4170, −870, −6990, −8308, 931, 18156, 35714, 42739
   * - final, short
     - 92, −167, −835, 566, 3314, −1173, −10122, 1745, 40303, 63555

The table is generated by ``scripts/gen_fe_tables.py`` into ``rtl/ykp_fe_coef_pkg.sv``. The final stages are equiripple designs for the occupied band (524.4 kHz long, 521.3 kHz short, either side of DC) against the band that folds into it at the output rate. For the quantized cascade the script reports a passband ripple of 0.045 dB (long) and 0.010 dB (short) and an alias rejection of 69.5 dB (long) and 84.6 dB (short). The halfbands alone reject more than 85 dB.

Each lane has its own three halfband stages. A stage computes an output in the cycle its input arrives and delivers it four cycles later. The pair sums of both contexts are formed and then selected, so the context and the run start act after the adders. Each pair sum is multiplied by its constant coefficient over two register stages: the low and high halves of the sum are multiplied first, and the next stage adds these partial products with the centre tap. At the nominal lane rate the stages deliver 0.384, 0.192 and 0.096 outputs per clock, with 2, 2 and 3 pair products per component and output. Stages 2 and 3 keep their own constant-coefficient multipliers, because one shared general multiplier per component, with the queues it needs for back-to-back outputs of the two contexts, takes more cells and registers than the multipliers it replaces.

The final stage of a cell is one multiply-accumulate engine for its two lanes. Its filters are symmetric, so the engine adds the two samples of taps t and N − 1 − t before a single multiply, and multiplies the centre tap alone. The integer sum is the same as in the formula above, with 29 products per long output and 10 per short output.

The final stage gathers its input into groups of three samples: group g holds samples R·g, R·g − 1 and R·g − 2 in slots 0, 1 and 2. With R = 2, slot 2 repeats the newest sample of the group before. The older samples of a group wait in a staging register per context, and the group is written as one 108-bit word when its newest sample arrives. Each lane keeps the words of its two contexts, 32 groups each, in a dual-port RAM (``ykp_ram_dp``, 64 words). The write of the group that completes an output also queues that output as a job in its lane's queue (four entries).

The engine takes jobs from the two lanes' queues in turn and runs one iteration per cycle. Iteration i of output m reads group m − i on one port and group m − 18 + i (long) or m − 8 + i (short) on the other, and adds slot s of the first to slot 2 − s of the second. These are taps 3i + s and 56 − 3i − s (long) or 2i + s and 18 − 2i − s (short). A long output takes 10 iterations of three pair products, the last of which holds one pair and the centre tap. A short output takes 5 iterations of two products. Taps before the first sample of the run are masked to zero. The second port of a lane's RAM also takes the group writes of that lane. A write goes first, and the engine waits that cycle when it is working on the same lane. Three multipliers per component form the products over three register stages, because a pair sum makes each product 19 by 18 bits, and the accumulator is split into two halves of 21 and 22 bits whose carry enters the upper half one group later and is added when the output is formed.

The engine's budget at the nominal rate of 30.72 Msps per antenna:

.. list-table::
   :header-rows: 1

   * - case
     - products per output
     - engine cycles per output
     - outputs of the cell per second
     - cycles available per output
   * - long, ratio 24
     - 29
     - 10, and at most 2 more for group writes
     - 5.12 million
     - 15.6
   * - short, ratio 16
     - 10
     - 5, and at most 2 more for group writes
     - 7.68 million
     - 10.4

The engine never serves the other cell, so the cells do not delay each other.

``ykp_decim`` can be used alone. Its ports, where l is the lane of the cell:

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous reset
   * - ``in_valid[l]``
     - in
     - 2
     - input sample valid, at most one per cycle and lane
   * - ``in_ctx[l]``
     - in
     - 2
     - context of the input sample
   * - ``in_first[l]``
     - in
     - 2
     - first sample of a run of this context: clears its filter state
   * - ``in_short[l]``
     - in
     - 2
     - ratio 16 when high, 24 when low; sampled with ``in_first``
   * - ``in_data[l]``
     - in
     - 2 x 32
     - ``cplx_t``, I in [15:0], Q in [31:16]
   * - ``out_valid[l]``
     - out
     - 2
     - output sample valid for lane l, at most one lane per cycle
   * - ``out_ctx``
     - out
     - 1
     - context of the output
   * - ``out_first``
     - out
     - 1
     - output 0 of a run
   * - ``out_data``
     - out
     - 32
     - ``cplx_t``, 16-bit I and Q

Outputs of one context come in order. Output m is completed by input 24m (long) or 16m (short) of the run. When no other output of the cell is queued or in the engine, it is valid 32 cycles (long) or 27 cycles (short) after the cycle of that input, plus at most two cycles of group writes. Every output ahead of it in either queue or in the engine adds at most 12 (long) or 7 (short) cycles. The lanes take turns, so outputs of the other lane that complete later can still go first, at most one for this output and one for every output of its own lane ahead of it, each adding at most 12 cycles. Inputs may arrive in any pattern of contexts. A run of a context may be restarted with ``in_first`` at any time, and outputs of the old run that are still in the pipeline come out before ``out_first`` of the new one.

Block peak, energy and capture writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane tracks the block peak and the block energy of every repetition of its two antennas, as defined in "Block peak and energy". One multiplier per lane squares I in the cycle of a kept sample and Q in the next, over two register stages, and a 42-bit accumulator per antenna adds both squares. The accumulator is split into halves of 21 bits, and the upper half takes its bits and the carry one cycle after the lower half. Kept samples of a lane are always at least two cycles apart, so the multiplier is never busy when a sample arrives. The sample goes on to the packer five cycles after it is kept, when its energy has been added, so the entry of the last word of a repetition carries the final peak and energy length. Kept samples 2i and 2i + 1 of a repetition form word i, the even sample in bits [31:0]. The word is written to bank a mod 2, address 512·(a div 2) + i, of the repetition's half.

Each lane queues its words (four entries). The cell controller takes one word per cycle from its two lanes, alternating when both have one, and drives ``cap_wr`` for that bank with the word's half. At most one bank of a cell is written per cycle.

Halves, jobs and events
~~~~~~~~~~~~~~~~~~~~~~~

Each cell takes halves in rotation, starting at half 0 after reset. An occasion whose start marker arrives while the previous capture of the cell is still open (its last words not yet written and its deadline not yet reached) is not captured. It takes no halves, the rotation stays where it is and the capture in progress continues. Its CapIncomplete is sent later, at its own deadline (see Capture deadline). Otherwise the controller looks, at the start marker, at the next half in rotation, and at the one after it when the occasion has two repetitions. If either is in TRANSFORM or CAPTURE, the occasion is not captured: the controller sends CapOverrun, pulses ``stat.overrun[c]`` and leaves the rotation where it is. Otherwise the occasion takes those halves, and the rotation advances by the number of repetitions. Each half is taken by ``half.fe_take``. A half that is in CORRELATE in the cycle of its take is reclaimed, and a CapReclaim event names it.

When the last word of repetition r has been written for all four antennas, the controller requests ``half.fe_done`` for the repetition's half and queues a transform job (cell, slot, half, rep, short, the four block peaks and the four energy lengths). The job queue holds four jobs per cell, and ``fft_job.valid[c]`` stays high until ``fft_job.ready[c]``. After the last repetition the controller sends CapDone.

The capture memory accepts one front-end request per cycle, so take, done and free requests of both cells share a single grant. Done requests go first, because the transform job of the repetition is queued in the same cycle and the half must reach TRANSFORM before the transform reads it. Free requests come next and take requests last. Among requests of the same kind the cells take turns. A take waits only while other requests are pending, which is far less than the time to the first write of the capture.

Events wait as pending flags in the cell and go out one per cycle through a register on ``cap_evt``, held until ``ready``. Within a cell the order is reclaim, done, incomplete capture, occasion not captured (also CapIncomplete), overrun, aborted capture, aborted armed occasion. The cells take turns. Every occasion that was armed ends with exactly one of CapDone, CapIncomplete, CapOverrun and CapAborted. The event of a capture that took halves (CapDone, and CapIncomplete or CapAborted when the capture is closed) carries in ``handed`` the repetitions whose transform job was queued before the capture ended. Every other event carries 0 there.

Capture deadline
~~~~~~~~~~~~~~~~

The deadline is counted in cycles. From the cycle of the start marker, a per-cell counter advances by one nominal sample every 125/48 cycles (a 48 modulo 125 accumulator, cleared at the start marker), which is 30.72 Msps at 80 MHz. When it reaches p0 + E + 30,720 and the capture has not completed, the capture is closed: its halves still in CAPTURE are freed with ``half.fe_free``, its streams stop, the queued words of the cell are dropped and CapIncomplete is sent. A repetition that was already handed to the transform keeps its half.

An occasion that was not captured because the previous capture was still open is timed in the same way by the skip unit (``ykp_fe_skip``), from its own start marker and with its own p0 and E, and its CapIncomplete is sent when the count is reached. Its summary therefore follows the records of the capture in progress whenever that occasion finishes processing within one subframe of its last sample. The unit times two such occasions per cell, which covers every case in which p0 of the occasions is below 11,000 samples. A further occasion refused while both are being timed is reported at once.

Abort
~~~~~

While ``arm.abort[c]`` is high the host offers no occasion, so none is armed. In the first cycle of the abort the armed occasion is dropped with CapAborted, and the capture in progress, if any, is closed with CapAborted: its halves still in CAPTURE are freed, and its streams and queued words are dropped. Occasions that were refused and are still being timed send their CapIncomplete at once. Jobs already queued stay queued. No capture starts while the abort is held.

Checkers
~~~~~~~~

``ykp_fe_chk`` covers the unit's handshakes and half requests, and ``ykp_fe_cell_chk`` the event bookkeeping of a cell. ``ykp_fe_cell_chk`` also recomputes the energy of every antenna block from the capture-memory writes and requires the energy length of each queued transform job to match it. ``ykp_fe_lane_chk`` requires kept samples of a lane to be at least two cycles apart, which the shared squaring multiplier relies on. ``ykp_decim_final_chk`` requires the final-stage engine to take at most one job per cycle, only from a queue that holds one and only when it is free, and to deliver at most one output per cycle. It also requires every group that an iteration reads to be still in the history, that is fewer than 14 newer groups of the context written. ``ykp_fe_fifo_chk`` forbids overflow and underflow of every front-end queue, including the final stage's job queues.
