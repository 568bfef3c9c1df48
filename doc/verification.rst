Verification
============

The block is verified against two reference models written from the specification alone: a transaction-level fixed-point model that gives the expected records bit for bit, and a floating-point model of the detection method that gives the accuracy references. Stimulus comes from a NumPy generator. Unit testbenches check the four arithmetic units whose results are hardest to observe at the top level. All scripts use only NumPy and SciPy and live in ``dv/model`` and ``dv/unit``.

Stimulus generator
------------------

``dv/model/ykp_gen.py CASE.json OUTDIR`` turns a test case into the files that the top-level testbench plays (lanes, memory image, host script, expected records and run limits, in the formats given below). For every UE the generator builds the preamble as 3GPP defines it: the root x_u(n) = exp(−jπ·u·n(n+1)/NZC), cyclically shifted by v·Ncs, transformed by an NZC-point DFT and placed on 1.25 kHz (long) or 7.5 kHz (short) subcarriers around the band offset, then taken to 30.72 Msps by a 24,576-point (or 4,096-point) inverse DFT with the cyclic prefix in front. A fractional delay is applied as a phase ramp over the subcarriers, so it is exact. Each multipath tap adds a delayed copy with its own gain per antenna (a random phase, or Rayleigh fading), and the frequency offset multiplies the burst by a complex exponential. Independent complex Gaussian noise is added per antenna. The SNR of a UE is its power over the noise power in the sequence bandwidth (NZC times the subcarrier spacing). The sum is scaled to the case's ``input_rms`` (complex RMS in LSB) and rounded to int16 with saturation.

``ykp_gen.py CASE.json --random SEED`` writes a random one-cell case instead (long or short, one or two repetitions, one or two roots, any Ncs, zero to three UEs), drawn as the accuracy comparison below draws its occasions.

Each antenna stream carries a marker on the first sample of every subframe (30,720 samples). A stream with skew s starts s samples earlier than the subframe grid, so its markers arrive s beats late while the samples stay aligned to the marker. The descriptor's frequency shift is the NCO increment −f·2^32/30.72 MHz for a band centred at f, because the mixer multiplies by exp(+j2πφ/2^32).

Test-case files
~~~~~~~~~~~~~~~

A case is a JSON object with ``seed``, ``subframes``, ``input_rms``, ``noise`` and a list ``cells``. Each cell gives ``cell``, ``skew`` (four values in beats), ring bases and sizes (``dring_base``, ``dring_log2``, ``rring_base``, ``rring_log2``), ``regs`` (``THRESH_A``, ``THRESH_B``, ``SIDELOBE``, ``PRE_THRESH``, ``BUDGET``, ``WEIGHT``, optionally ``IRQ_ENABLE``), ``descriptors`` and ``ues``. A descriptor gives ``start_subframe``, ``sample_offset``, ``cp_length``, ``band_offset_hz`` (or ``freq_shift``), ``ratio``, ``fft_log2``, ``repetitions``, ``ncs``, ``roots`` and ``tag``, or ``raw_words`` for a descriptor written word by word. A UE gives ``desc``, ``root_pos``, ``v``, ``delay`` (in 30.72 Msps samples), ``freq_offset_hz``, ``taps`` (pairs of delay in samples and power in dB), ``fading`` (``static`` or ``rayleigh``) and ``snr_db`` (four values). ``regs`` may also give ``GUARD``.

A cell may add ``tones`` (antennas, frequency and amplitude in LSB of a continuous tone added to the scaled signal). A case may add ``stalls`` (cell, antennas and a range of sample indices whose beats are sent on the wrong lane, so that the block drops them), ``aborts`` (cell, bench cycle of the abort write counted from the start of the lanes, and the number of descriptors handed to the cell by then), ``apb_after_stream`` (host commands after the lanes start), ``order`` (``free`` where the records of different occasions of a cell may interleave), ``run_lines`` (extra lines for ``run.txt``), a ``perf`` section (settings of the throughput, scheduling and abort checks) and a ``detect`` section (the preambles that each occasion must report, for ``dv/det_check.py``). A cell with ``ring_drained`` has its report ring read by software during the run, so the model drops no record.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - file
     - content
   * - ``laneL.hex``
     - one beat per line, ``UTTTTTTTT`` (tuser, tdata), the two antennas of the lane alternating beat by beat
   * - ``mem.hex``
     - ``AAAAAAAAAA DDDDDDDDDDDDDDDD``, byte address and data of each 64-bit descriptor word
   * - ``apb.txt``
     - ``R ADDR DATA MASK`` and ``W ADDR DATA`` commands, then ``WAIT 4000`` and ``STREAM``
   * - ``expected.txt``
     - ``CELL W0 W1 W2 W3`` per record, each after a ``MASK`` line that leaves reserved bits uncompared
   * - ``run.txt``
     - ``CYCLES`` (stream length plus 200,000 cycles) and ``LATENCY_BOUND 80000``

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - case
     - content
   * - ``long_one_root``
     - one cell, root 129, format 0, Ncs 13, one UE on shift 5 with a delay of 4 samples at 5 dB, skews of 0 to 12 beats
   * - ``short_one_root``
     - the same with NZC 139, ratio 16, FFT 256, root 29
   * - ``long_two_ues``
     - two UEs on one root (shifts 2 and 9), one with a second tap, two roots, Ncs 26
   * - ``long_straddle``
     - a delay of 15.7 samples that puts the peak on the boundary of two windows; with the window guard the UE is reported on the earlier shift with a timing advance of 0
   * - ``long_ncs0_two_reps``
     - Ncs 0 (one window per root), two repetitions, two roots, a UE at −3 dB on the second root
   * - ``two_cells``
     - both cells, a long occasion with two roots on cell 0 and a short one on cell 1, with skews on both
   * - ``long_desc_errors``
     - four descriptors: a valid one at subframe 1, an invalid ratio, a late one (start subframe 1 again) and a valid one at subframe 3, each valid occasion with one UE

Fixed-point model
-----------------

``dv/model/ykp_model.py CASE.json LANEDIR`` reads the lane files and computes the records that the block must write, with no cycle timing. The arithmetic is in ``ykp_fixed.py`` and follows the datapath specification step by step:

- front end: per antenna, samples p0 to p0 + E after the matched marker, the NCO with its 512-entry quarter-wave table, the three halfband stages and the final stage with their coefficients, shifts and saturation, the kept outputs from K0 and the block peak per repetition;
- forward FFT: normalization from the block peak, the halving count from the block energy, radix-2² decimation in frequency with the first h stages halving with ties to even, exact ±j, saturation of every butterfly output and twiddle product with the block's saturation mark, twiddles rounded to 16 bits and products rounded with ties to even, the block exponent h − s and the stored occupied bins;
- scheduler: e_max over the antennas and repetitions, align_shift for each item, items in root, antenna, repetition order;
- correlator: alignment, conjugate multiply, the two-path IFFT with its first split stage, the scaled and unscaled stages and the twiddle table, point power and saturating combine, and the total;
- detector: pre-threshold, noise count and sum, no detection for a root with no point below the pre-threshold or for a window whose peak is zero, group threshold by cross-multiplication, windows from K, Q(X) and B(X), peak search, thresholds A and B, the guard from ``GUARD`` cut to the window length, the sidelobe rule with the envelope E(d) computed from its formula, the interpolation and the timing advance;
- records: detections in root and preamble order, then the summary, sequence numbers per cell and descriptor error records.

Descriptor handling is modelled at the level the test cases need. An invalid descriptor gives an error record with code 1 when it is fetched. A valid descriptor is taken for capture when the previous occasion of the cell starts, and it is late (error code 2) when its start subframe does not lie ahead of that occasion's. The capture of each antenna runs from its marker matched to the antenna-0 marker of the start subframe to its sample p0 + E, counted in the beats that the block accepts, and it is closed as incomplete when a stream has not started or has not delivered that sample one subframe after the expected end. An occasion whose start marker arrives while the previous capture of the cell is open is not captured and gives an incomplete summary at its own deadline, or at its start marker when two other refused occasions of the cell are still being timed. An abort ends every occasion that was armed and not yet reported with an aborted summary and drops a descriptor not yet armed. The records of an occasion are placed after the error records produced before its capture ends plus an estimate of its processing time (the first transform, its IFFTs and its detection, with the other cell idle). Records beyond the ring size are dropped unless software drains the ring. Expiry, overrun, AXI error responses, reset and report-queue overflow are not modelled.

Floating-point model
--------------------

``dv/model/ykp_float.py CASE.json [--lanes DIR]`` applies the method with exact arithmetic: CP removal at the descriptor's timing, mixing by the descriptor's frequency shift, decimation by ideal filtering (the in-band bins of the N-point DFT divided by the ratio), multiplication by the conjugate of the exact root spectrum, zero-padding by frequency into the M-point inverse transform, the PDP over antennas and repetitions, the noise as the mean below the pre-threshold (with no detection when no point is below it or a window's peak is zero), thresholds A and B, windows at their exact positions, the sidelobe rule and three-point interpolation. Its powers are in the units of the fixed-point PDP times 2^(2·e_max + 2K).

``dv/model/ykp_accuracy.py`` compares the two models over generated occasions (long and short, one or two roots, Ncs from 0 to 419, one to three UEs from −8 to 10 dB with random delay, frequency offset and a second tap, random input level) and over noise-only occasions. It prints every occasion whose detected sets differ and reports the match rate, the power and timing-advance differences of the common detections and the false-alarm rate per window against the accuracy targets. With ``--budget`` it also prints the error budget: for each stage (front end, forward FFT, root and IFFT, alignment and combining, detector) the fixed-point chain runs up to that stage and the floating-point method after it, and the peak power of the detections common with the floating-point model is compared in mean, rms, 99th percentile and largest difference. ``make accuracy`` prints the same budget for its signal occasions. With ``--delay-sweep STEPS`` it instead moves one UE at 20 dB over fractional delays of 0 to 10 samples and reports both models' timing advance and peak power.

Unit testbenches
----------------

The unit testbenches, their checks and their command are described in ``dv/unit/README.rst``. The root generator, forward FFT core and IFFT benches compare every output bit for bit with the fixed-point model and with NumPy within the stated tolerances. The decimator bench compares every output bit for bit and checks its delay against the rule of the front-end specification.

Top-level testbench
-------------------

The testbench ``tb`` (``dv/tb``) holds the block with its ports connected by name, a radio source that plays the lane files at 96 beats per 125 clocks with the streams' skew, an AXI4 memory with seeded random latency and backpressure on all five channels, error responses injected by address and write answers that a test can hold back, an APB4 host that runs the case's script and reads the report rings as software would, a scoreboard and a cycle watchdog. The memory, radio and host reset with ``rst_n``. Concurrent assertions check the AXI handshakes, burst attributes, alignment and quiet outputs in reset. The scoreboard compares every written record of each cell, in order and bit for bit under the model's masks, and checks that sequence numbers are contiguous once drops are counted. The block starts every test from a random two-state value in every register, drawn from the seed.

The interface specification leaves the order of records of different occasions of a cell free. With ``ORDER FREE`` in ``run.txt`` the scoreboard matches each record with the first unseen expected record of its occasion (subframe and tag) and checks its sequence number for contiguity only, so it still finds a record of an occasion after that occasion's summary. Each record is expected at the ring slot of ``RRING_WR``, which only an OKAY response advances, and every slot that software reads between ``RRING_RD`` and ``RRING_WR`` must hold the record written there in the current lap. An injected write error answers one burst, named by address (``WERR``) or by the count of the cell's bursts (``WERRN``, which counts every burst, including those made again). After an error response that counts, the responses of the cell's writes whose address was raised up to that cycle are skipped and their records are expected again from the failed slot, as the interface specification states. The overflow flag is compared with its rule, not with the model, because which record carries it depends on when each write goes out. The flag of a drop is pending from the drop until a record that carries it, and whose write was issued in or after the cycle of the last drop, is answered OKAY and counted, and every write made while it is pending carries it. The scoreboard therefore accepts a gap in the sequence numbers when the record at the gap, or one of the 74 records before it (the report queue and the writes outstanding, with a margin), carries the flag, and accepts the flag on up to three counted records after a counted one that carries it. The first counted record after a lost record that carries the flag must carry it, and a flag that is followed by 74 records without a gap fails. ``WRITES_OUTSTANDING N`` checks that a cell never has more than N record writes without their response, and ``ERROR_BEHIND N`` that every error response that counts has at least N writes of its cell raised behind it. The memory's response latency is drawn from 0 to ``+axi_latency`` cycles, or from ``+axi_latency_min`` on. ``dv/run_case.py`` generates the case, runs the model and the simulator, and fails on a non-zero exit, a missing closing line, a failed check or any error message.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - stimulus and check
   * - ``regs``
     - reset values, access types, byte strobes, write-one-to-clear, counter clear and saturation, ``pslverr`` on unmapped and misaligned addresses, an access in the first cycle after reset
   * - ``desc_err``, ``err_desc``, ``long_desc_errors``
     - invalid and late descriptors on one cell while the other runs, each consumed with an error record
   * - ``axi_err``, ``err_axi``
     - SLVERR and DECERR on a descriptor read (cell disabled, ``DRING_CONS`` unchanged) and on a report write (record lost and counted, ``RRING_WR`` advances), then re-enable
   * - ``abort``
     - abort of a cell holding an armed occasion and a shadow descriptor while the other cell runs
   * - ``irq``
     - ``irq`` against ``IRQ_STATUS`` and ``IRQ_ENABLE`` for every event bit, write-one-to-clear bit by bit, and a clearing write in the cycle of the event
   * - ``long_one_root``, ``short_one_root``
     - one cell, one root (u = 129, and NZC 139 with the 256-point FFT), four antennas, one UE with a delay
   * - ``long_two_ues``, ``long_straddle``, ``long_ncs0_two_reps``, ``two_cells``, ``long_antenna_levels``, ``long_three_occasions``
     - two UEs on one root, a delay across a window boundary, Ncs 0 with two repetitions, both cells at once, antennas at very different levels, three occasions in a row with 16 roots in the first
   * - ``reset_long_one_root``
     - reset between the records of an occasion, then the whole case again from the first cycle after reset
   * - ``ring_full``, ``queue_full``
     - small rings drained slowly, and a memory that takes no write address while the lanes run: dropped records counted, the next record flagged, sequence numbers contiguous, no occasion expires
   * - ``err_lanes``, ``err_stall``, ``err_sparse``, ``err_reset``, ``err_overlap``
     - beats on the wrong lane and markers outside the skew; a lane silent for 3 ms in a capture (incomplete summary); occasions on even subframes with descriptors queued ahead and late ones; reset alone and in a descriptor and a report burst with an access and a beat in the first cycle after it; an occasion that starts during the previous capture of its cell
   * - ``perf_throughput``
     - both cells at 16 roots, an occasion every millisecond, 40 occasions each: every record within 80,000 cycles of its occasion's last sample, no overrun, every record against the model
   * - ``perf_isolation_w1``, ``_w3``, ``_w15``
     - equal weights, cell 1 at 64 roots: cell 0 within the bound, every record against the model, cell 1's grants at least its share minus one quantum over every window of grants while both have work
   * - ``perf_gaps``
     - one cell at 16 roots: cycles in which the correlator could take an item, an item had been ready for 16 cycles and none was transferred
   * - ``perf_format2``, ``perf_budget``, ``perf_third_ready``, ``perf_abort``
     - format 2 every 2 ms at 16 roots on both cells with no expiry; budget expiry; the third-ready-occasion rule; abort of a cell mid-IFFT with slow memory and outstanding reads and writes, abort-done bound, re-enable with a new ring, the other cell against the model
   * - ``err_stall_next``
     - occasions at subframes 10 and 11 with 11 queued behind 10, antenna 3 silent from 10,000 samples into subframe 10 to subframe 12: capture 10 closes late in subframe 11, 11 is refused, both end incomplete without a descriptor error, and the occasions at 12, 13 and 14 are captured and reported against the model, with ``DRING_CONS`` 5
   * - ``owed_stall``, ``owed_abort``
     - two-repetition captures ended by a stalled stream or an abort in the first repetition, during its transform and in the second repetition, each followed by occasions that take the same halves: every record against the model, each abort done within its bound; at each abort one descriptor is armed (aborted summary) and one waits in the shadow (no record), and ``DRING_CONS`` counts both
   * - ``order_refused``
     - an occasion refused during a 24-root two-repetition capture, whose incomplete summary falls between that capture's detections: records matched per occasion, none after its summary
   * - ``refused_three``
     - occasions at subframes 2, 3 and 4 refused during the capture of an occasion at subframe 1 with sample offset 40,000 and two repetitions, so that the third is refused while the other two are timed: one incomplete summary for each, none repeated, the third's written first, and every record against the model in its order, with ``DRING_CONS`` 5
   * - ``perf_join_w15``
     - weights 15, cell 1 at 64 roots running alone before cell 0 starts: whenever cell 0 becomes eligible, at most two items of cell 1 (the one in the output register and one grant) pass before its first, and its records stay within 80,000 cycles
   * - ``perf_weight_short_9_6``
     - ``WEIGHT`` 9 on cell 1 and 6 on cell 0, both at 64 short roots from the same subframe with noise and two UEs each: every record against the model, and cell 1's records within 64,000 cycles of its occasion's last sample (both transforms, its 256 items with at most 169 of cell 0, the last detection and write, and 7 % for buffer waits)
   * - ``perf_weight_short_14_2``
     - as ``perf_weight_short_9_6`` at weights 14 and 2: cell 1 within 54,000 cycles (its time alone of about 42,600 cycles, cell 0's transform, at most 33 items of cell 0 and 13 % margin)
   * - ``perf_weight_short_8_1``
     - as ``perf_weight_short_9_6`` at weights 8 and 1: cell 1 within 54,000 cycles, derived as for ``perf_weight_short_14_2``
   * - ``perf_weight_long_15_9``
     - ``WEIGHT`` 15 on cell 1 and 9 on cell 0, both at 24 long roots, cell 0 transformed first: every record against the model, and cell 1 within 92,500 cycles (both transforms, its 96 items with at most 56 of cell 0, the last detection and write)
   * - ``perf_backlog``
     - cell 1 at 64 roots every millisecond with a different root list in every descriptor, its oldest occasion expired by each third ready one, cell 0 at 16 roots: the roots, preamble indices and records of every completed root of cell 1 against the model
   * - ``rpt_error``
     - an error response on the sixth burst of cell 0 on a ring of four that software drains: ``RRING_WR`` stays, the records behind the lost one take its slot and the slots after it, no record of an earlier lap is visible, ``CNT_RPT_ERROR`` 1 and ``STATUS`` bit 3, at most four record writes outstanding per cell
   * - ``rpt_error_window``
     - two occasions of eight detections each at a fixed memory latency of 1,000 cycles, an error response on the second of four writes outstanding, on a ring of 16 that software drains: the record lost, the two writes behind it skipped and made again from its slot, every slot below ``RRING_WR`` holding its record of the current lap, sequence numbers contiguous once the lost record is counted, ``RRING_WR`` 17, ``CNT_RPT_ERROR`` 1, ``STATUS`` 9 and ``IRQ_STATUS`` 9
   * - ``rpt_overflow_error``, ``rpt_overflow_rewrite``
     - a ring of two that software does not read takes records 0 and 1 and drops 2 to 4; software reads both, record 5 is written with the overflow flag and answered SLVERR, and records 6 to 8 follow one at a time, each read by software: record 6 carries the flag and 7 and 8 do not, ``CNT_DROPPED`` 3, ``CNT_RPT_ERROR`` 1, ``RRING_WR`` 5, ``STATUS`` 9, ``IRQ_STATUS`` 0x1B, every record word against the interface specification and every write's flag against the rule (pending until the first counted OKAY of a flagged record issued in or after the cycle of the last drop). In the second test a ring of four drops records 4 and 5, records 6 to 8 are written with their answers held, record 6 is answered SLVERR with two writes behind it and the rewrite of 7 DECERR with the rewrite of 8 behind it: the counted rewrite of 8 carries the flag and record 9 does not, with ``CNT_DROPPED`` 2, ``CNT_RPT_ERROR`` 2 and ``RRING_WR`` 6
   * - ``rpt_overflow_inflight``
     - a ring of two that software does not read takes records 0 and 1 and drops 2; software frees one slot, record 3 is written with the overflow flag and its answer held back while record 4 finds the ring full and is dropped, and record 3 is then answered OKAY: record 5 carries the flag and record 6 does not, ``CNT_DROPPED`` 2, ``CNT_RPT_ERROR`` 0, ``RRING_WR`` 5, ``STATUS`` 1, ``IRQ_STATUS`` 0x12 while record 3 is held and 0x13 after, every record word against the interface specification and every write's flag against the rule, with each drop placed between the cycles that bound it
   * - ``rpt_latency_64``
     - one root with a UE on each of its 64 shifts at a fixed memory latency of 1,000 cycles: all 64 detections and the summary written, none dropped, each within 80,000 cycles of the occasion's last sample, at most four writes outstanding
   * - ``abort_queued``
     - abort of cell 0 with records in its report queue and no write of its own outstanding while a burst of cell 1 holds the write channel: every record of the old work written before abort done and none after, then the cell enabled again with a new report ring
   * - ``perf_abort_queued``, ``perf_abort_running``
     - cell 1 with a 48-root occasion in correlation and a 64-root occasion captured together with a 4-root occasion of cell 0, so that the forward FFT serves cell 0 first: cell 1 aborted while its transform job waits behind cell 0's (``ABORTQ``), or as that job starts behind cell 0's (``ABORTR``). Abort done within 6,144 cycles of the later of the abort write and the last AXI response, the figures printed, cell 0's records against the model and within 80,000 cycles
   * - ``abort_late``
     - abort of cell 0 while the detector works on the last root of an occasion whose items were all issued: its detections are written and its summary says aborted, then the cell runs two more occasions
   * - ``abort_sweep``
     - thirteen two-repetition occasions of cell 0, each aborted 21 to 0 cycles before the capture end that the first, complete occasion shows, so that the aborts fall on both sides of the hand-off of the second repetition: every abort completes, every aborted occasion has an aborted summary, and the four occasions after the last abort complete with no overrun or expiry
   * - ``fft_sat``
     - an in-band tone of 3,000 LSB on antennas 0 and 2 of cell 0, one- and two-repetition occasions: ``CNT_FFT_SAT`` of each cell equal to the antenna blocks that the fixed-point model's forward transform saturates (6 and 0), every record against the model
   * - ``det_guard0``, ``det_guard2``
     - ``GUARD`` 0 and 2, long and short, UEs at zero delay and at the largest delay of a window, run by ``dv/det_check.py``: records against the fixed-point model, preambles against the case and the floating-point model
   * - ``det_sidelobe_distance``, ``det_sidelobe_strong``
     - the sidelobe rule by distance: long Ncs 119 with a UE on shift 0 15 dB below a UE on shift 1, short UEs at zero delay with and without a weaker UE on the next shift, two UEs on adjacent shifts, and strong UEs at shifts 0, 4 and 8 at zero, half and largest delay without phantoms
   * - ``det_straddle_half``
     - a strong UE whose true peak lies half a point before a window boundary, so that two equal points fall in adjacent windows, long and short at three shifts: exactly one preamble
   * - ``det_guard_cut``, ``det_far_sidelobe``
     - ``GUARD`` 3 with short and long Ncs 2 and ``GUARD`` 2 with short Ncs 1 and long Ncs 1 and 2, UEs at zero delay and at one point, each on its own shift except long Ncs 1 at shift 25, where the guard is cut to 0 and the shift position lies 0.46 points before the window, so that both models and the block report shift 26 (the limit the detector specification states for windows below G + 1 points); a UE far above threshold A on long Ncs 13 and short Ncs 2 without phantoms on the shifts around it; two UEs five shifts and 20 dB apart; delays of a whole number of points and a half, each with exactly one preamble
   * - ``det_silent_short``
     - every sample of cell 0's four antennas zero from before the start marker to the end of the capture, one short root at Ncs 15 and the reset thresholds: no detection record and a complete summary with no detections, against both models
   * - ``det_silent_long``
     - as ``det_silent_short`` with two long roots at Ncs 119
   * - ``det_silent_zero_thresholds``
     - as ``det_silent_short`` with ``THRESH_A`` and ``THRESH_B`` at 0
   * - ``vl_long_one_root``
     - ``long_one_root`` built and run under Verilator

Mutants
-------

``dv/mutants/mutants.tsv`` holds the deliberate test bugs, one line each, with the test that catches each (``dv/mutants/README.rst``). ``make mutants`` runs them on copies of the project, and runs the proof of the one waived row (M17) when it survives its test.

Coverage
--------

``make coverage`` runs ``dv/coverage.py`` once for each block and fails if either run fails. The uplink run (``--block ul``) is described in ``dv/ul/README.rst``. For the preamble detector the script reruns every test of the Makefile's lists under Verilator built with line and user coverage: the unit testbenches with the run's seed and the top-level tests with their own seeds and plusargs. The databases are merged with ``verilator_coverage`` into ``build/cov/merged.dat``, and an annotated copy of each source is written to ``build/cov/annotate``. The figures are taken over the files of ``rtl/ykp.f`` and merged over instances and parameter sets, so checkers and testbench code are not counted.

A source line is covered when a block that contains it has run. Every other point that Verilator places (each arm of an ``if``, including the implicit ``else``, each ``case`` item and each arm of ``?:``) is a branch, covered when taken. Lines and branches must each reach 90 % over the RTL. Exclusions are listed in ``dv/coverage_waivers.txt``, each with its reason. An exclusion names a line of an RTL file by text that occurs on that line only, and it removes the points that start on that line together with the lines of their bodies. The target prints the figures of every file and the totals against their targets, and it fails when a figure is below target, a cover point below is missed, a test fails (unless it is a listed known issue), a test leaves no database, or an exclusion does not match exactly one line.

Cover points
~~~~~~~~~~~~

The cover properties are in ``dv/tb/ykp_tb_cover.sv``, which is bound to ``ykp_top`` and watches only its ports. It decodes the descriptors read over AXI, the records written, the antenna-0 markers and the register accesses. Each point must be hit at least once over the coverage run.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cover point
     - event
   * - ``c_long_complete``, ``c_short_complete``
     - a summary of status complete for an occasion of NZC 839 and of NZC 139
   * - ``c_two_reps_complete``, ``c_ncs_zero_complete``
     - a summary of status complete for an occasion with two repetitions and with Ncs 0
   * - ``c_cell1_complete``
     - a summary of status complete on cell 1
   * - ``c_detection``
     - a detection record written
   * - ``c_status_complete`` to ``c_status_overrun``
     - a summary of each status (complete, expired, aborted, incomplete capture, overrun)
   * - ``c_code_invalid``, ``c_code_late``
     - a descriptor error record of code 1 and of code 2
   * - ``c_ring_full``
     - a write response that leaves the report ring full (``RRING_WR`` − ``RRING_RD`` equal to its size)
   * - ``c_overflow_flag``
     - a record written with its overflow flag set
   * - ``c_abort_in_capture``
     - an abort written while an occasion of the cell is between its start marker and its last sample
   * - ``c_early_expiry``
     - a summary of status expired that arrives more than 1,000 cycles before the occasion's budget has run out, which is a half reclaim or the processing limit
   * - ``c_irq_record`` to ``c_irq_stream_error``
     - each of the eight ``IRQ_STATUS`` bits read back as set

The capture window and the budget expiry are estimated from the antenna-0 marker at one sample every 250/96 cycles, so ``c_abort_in_capture`` and ``c_early_expiry`` assume that the radio plays in real time.

Formal proofs
-------------

``make formal`` runs ``dv/formal.py`` on the five SymbiYosys harnesses of ``formal/`` listed below and on those of the uplink block (``UL_FORMAL_HARNESSES`` in the Makefile, so far ``ykp_ul_sched_deficit``, whose properties the uplink scheduler document gives). The properties of ``ykp_sched_deficit`` and ``ykp_rpt_seq`` are given in the scheduler document, and those of the other three below. Each harness runs from ``formal/`` with its work folders at ``build/formal/NAME_TASK``. The script prints each task's result with its depth, or ``proved`` for an unbounded proof, and its run time. It fails unless every task passed, so an undecided proof fails the target.

The units around each harness are free inputs, constrained only by what the specification promises of them. A signal that a harness cuts (replaces by a free input) can only add behaviour, so a proof with the cut also holds without it.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - harness
     - environment
     - property
   * - ``ykp_smem_halves.sby``
     - the sample memory alone, with every half request, capture write and port access free, at most one front-end request per cycle, and the macros' read data cut
     - every half follows the request table of the sample memory section exactly (legal requests move it, all others leave it unchanged, and a take and a release of one correlated half leave it in CAPTURE), each macro is enabled and written exactly by the access of its half's owner with that owner's address and data, and each port returns the data of a performed read two cycles later and zero otherwise
   * - ``ykp_host_abort.sby``
     - the host with both cells, a free register bus following the APB protocol, a memory that answers only reads it was asked for with bursts of 18 beats, slot releases only of armed slots and only in the cycle after a detector record of the cell, detector records and newly owed transforms only while the cell holds an armed slot, and ``wr_pending`` high exactly while a record taken by the report writer is unanswered. The ring compare of the fetch decision, the lateness test and the descriptor checks are cut, so any descriptor may be pending, late or invalid
     - once the last of the abort write, the cell's last read beat or record answer, its last slot release, its last error record taken and its last owed transform lies 16 cycles back, the abort has completed unless the cell still waits for one of these. At abort done no read, record, armed slot, error record or owed transform of the cell remains and every slot is free. No descriptor read of the cell starts from the cycle after the abort write until ``CTRL.ENABLE`` is written again, no record of the cell arrives between abort done and that write, and a cell has at most one read outstanding
   * - ``ykp_host_abort.sby``, tasks ``queue`` and ``queue_cover``
     - the forward FFT's job queues (``ykp_fft_queue``) with free jobs, aborts and correlation flags, and the transform around them free: a started transform ends at any later time, but not in two cycles running, and the scheduler takes a waiting result in every cycle. A cell has at most four jobs queued or running and at most four jobs arrive during its abort, because a job exists only for a half in TRANSFORM and no capture starts while the cell aborts. An abort stays raised while the cell has a job queued or running, as the host holds it. The age order between the cells is cut, so either cell may go first
     - no job of an aborting cell starts, and once the later of the abort's start, the cell's last job taken and the end of its last transform lies 32 cycles back, the cell has no job queued. The first task lets owed transforms end at any time, so the two tasks together bound the abort by the transform that is running and not by the jobs queued behind it. Reachable: a drop of each cell, a drop while a transform of the cell runs, and a cell drained after drops

   * - ``ykp_fft_feed_shift.sby``
     - the forward FFT with free jobs, half states, read data and result handshake, and the core's outputs cut
     - in every cycle in which the core takes the first sample of a block, the block's shift register equals the value it would hold if it were loaded in every cycle without a context push. This is the equivalence argument for mutant M17 (``dv/mutants/waivers.txt``)

``rtl/chk/ykp_smem_chk.sv`` repeats the sample memory properties as concurrent assertions (``a_half_next``, ``a_macro_owner``, ``a_macro_write``, ``a_fft_read_zero``, ``a_corr_read_zero``). ``rtl/chk/ykp_top_chk.sv`` checks the abort at the block's ports in every top-level test. The abort must complete within 6,144 cycles of the later of the abort write and the cell's last AXI response, and it must not wait past that bound unless a read or write of the cell is outstanding. At abort done nothing of the cell is outstanding, and no descriptor read or report write of the cell follows until the cell is enabled again. The same checker follows every capture half into the forward FFT. A half in TRANSFORM has its job waiting in the front end, queued or running. A half with a job in the transform is in CAPTURE or TRANSFORM and has one job at a time. A cell's jobs complete in the order the transform accepted them, except while the cell aborts, when its queued jobs are dropped ahead of the one running, and results reach the scheduler in the order of completion. ``rtl/chk/ykp_fft_chk.sv`` repeats the properties of the ``queue`` task as concurrent assertions (``a_no_abort_start``, ``a_drop_bound``).

Gate-level simulation
---------------------

``make gate-level`` runs the netlist of ``make synth`` in two ways, and ``make pnr`` fails unless both pass. The top-level test ``short_one_root`` (one short root with one detection, its summary and the record interrupt) is compiled with the netlist in two states, every register starting from a value drawn from the seed as in the RTL tests, and its records must equal the fixed-point model. The standard cells are modelled from their Liberty functions for this run, because the kit's cell models use primitives that the compiled mode does not take, and the build keeps every cell as its own model (``tools/README.rst``). The reset test starts every register of the netlist unknown, holds reset for 16 cycles with idle inputs and requires every handshake and interrupt output to be known from the eighth reset cycle on and for 256 cycles after reset. It runs event-driven in four states with the kit's cell and SRAM models.

The netlist of the revision before the fix below was also run from unknown state in four states through ``short_one_root``, with a monitor of every register, to find the unknown status bits of earlier runs. Unknown values spread through the block within 25 cycles of the start of the first capture. The front end closes a capture that misses its deadline, and the deadline register is written two cycles after the start. For those two cycles the close compared the elapsed count with the previous capture's deadline, or after reset with a value never written, and the RTL hid this because an unknown ``if`` condition takes the else branch. A power-up deadline of zero would have closed the first capture after reset as incomplete. The close now waits for the first sample tick, as the deadline of a skipped occasion already did. The netlist with the fix has not yet been run that way. A few data registers are unknown from reset until first written (the correlator's PDP read target, the front end's written repetition, the host's late-descriptor compare) and reach no control before that. No unknown value was traced to the cell or SRAM models: the kit's SRAM models neither write nor read under an unknown enable. The directed tests ``desc_err`` and ``irq`` passed on the same netlist from unknown state in four states, with every record and ``IRQ_STATUS`` read as expected. These four-state runs are not part of ``make gate-level``, because ``short_one_root`` takes about an hour that way.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - run
     - result
   * - ``rootgen``, seeds 1 to 7, both simulators
     - every stream bit exact, every bin within one LSB of the NumPy DFT
   * - ``rootgen`` with ``--all``, seed 11 (team simulator) and 12 (Verilator)
     - all 838 long and 138 short roots bit exact and within one LSB of the NumPy DFT
   * - ``fft_core``, seeds 1 to 7 (team simulator) and seed 1 (Verilator)
     - every bin, exponent and saturation mark bit exact. Signal-to-rounding ratio at least 54.8 dB for noise (58.4 dB at 256 points), 56.6 dB for clean preambles (59.8 dB), 59.4 dB for a strong chirp with one 30 dB weaker (62.6 dB), whose weak chirp keeps 29.4 to 35.2 dB, and 71.0 dB for a full-scale impulse. Stored energy times 4^e within 0.03 % of M·E for every frame that does not saturate. Every 1,024-point tone saturates and keeps 26 to 52 % of its energy; no noise, preamble or impulse frame saturates
   * - ``ifft2``, seeds 1 to 7, both simulators
     - every output bit exact
   * - ``decim``, seeds 1 to 7, both simulators
     - every output of both lanes bit exact and within its delay bound; the delay is 32 to 67 cycles at ratio 24 and 27 to 65 at ratio 16
   * - ``ykp_accuracy.py --occasions 2000 --noise-only 700``, models without the window guard
     - detected sets equal on 1,981 of 2,000 occasions (99.05 %); over the 4,793 common detections the power differs by +0.04 dB on average and by more than 0.2 dB on 6 weak detections (largest 0.35 dB), the timing advance by at most 0.07 samples; no false alarm in 19,148 noise-only windows
   * - ``ykp_accuracy.py --occasions 0 --noise-only 800 --seed 2``, models without the window guard
     - no false alarm of the fixed-point model in 23,825 noise-only windows
   * - ``ykp_accuracy.py --delay-sweep 40``, models without the window guard
     - a single peak at every delay, timing advance within 0.19 samples of the true delay and within 0.02 samples between the models, power within 0.05 dB between the models, 2.6 dB between the best and worst delay in both
   * - top-level testbench, seed 1, every case above and 24 random cases (``--random`` 1 to 8, 10 to 20, 29, 35, 38, 44 and 53)
     - every record equal to the fixed-point model under its mask, none missing or extra
   * - ``make accuracy``, seed 1, 2,729 occasions in 40 batches on the block, with the window guard
     - records equal to the fixed-point model in all 40 batches; 0 false alarms in 20,037 noise-only windows; detected set equal to the floating-point model on 1,988 of 2,000 occasions (99.40 %); power off by more than 0.2 dB on 8 of 4,708 detections, at most 0.33 dB (target missed); timing advance within 0.07 samples; 377 s on 8 cores
   * - ``make accuracy``, seed 1, 2,729 occasions in 40 batches on the block, with no detection for a root without a noise estimate or for a zero peak
     - records equal to the fixed-point model in all 40 batches; 0 false alarms in 20,037 noise-only windows; detected set equal to the floating-point model on 1,997 of 2,000 occasions (99.85 %); power within 0.129 dB over 4,861 detections; timing advance within one sample except the one detection listed in the known issues (64.85 samples); 1,717 s with 3 jobs on 8 shared cores
   * - ``make coverage``, seed 1, the tests of the Makefile's lists under Verilator, run by the CI script on a clean clone
     - lines 4,949 of 4,994 (99.10 %), branches 3,360 of 3,412 (98.48 %), no exclusions; 25 of 25 cover points hit; 253 s on 8 cores
   * - ``perf_abort``, ``perf_abort_queued`` and ``perf_abort_running``, seed 1
     - abort done 5 cycles after the later of the abort write and the last AXI response (4,887 after the write) with a read, a write and an item in flight; 5 cycles (2,220 after the write) with the cell's transform job queued behind the other cell's; 3,088 cycles (5,262 after the write) with the cell's job just started behind the other cell's; bound 6,144
   * - ``rpt_latency_64``, seed 1
     - all 64 detections and the summary written at a fixed memory latency of 1,000 cycles, none dropped, 10,182 to 26,354 cycles after the occasion's last sample
   * - ``rpt_error_window``, seed 1
     - the error response on the second record of cell 0 with two writes raised behind it, both skipped and written again; ``RRING_WR`` 17, ``CNT_RPT_ERROR`` 1, ``STATUS`` 9, ``IRQ_STATUS`` 9, all 18 records against the model
   * - ``make gate-level``, seed 1, on the netlist of ``make synth``
     - ``short_one_root`` compiled in two states: records equal to the fixed-point model in 1,572 s with the build, on 8 cores shared with other work (the netlist of an earlier revision of the detector took 331 s under light load); reset from unknown state: every handshake and interrupt output known
   * - ``make gate-level`` within ``make pnr``, seed 1, on the block netlist of the weighted-share, silent-block, overflow-flag and link-register changes
     - ``short_one_root`` compiled in two states: not finished after 90 minutes on 8 cores shared with other work, no result (a shortened run of the same build reached cycle 13,200 in 354 s); reset from unknown state, run alone by the same command: every handshake and interrupt output known
   * - ``make gate-level`` within ``make pnr``, seed 1, on the same block netlist, with the build keeping every cell as its own model
     - ``short_one_root`` compiled in two states: records equal to the fixed-point model, 1,522 checks, 2 of 2 records, none different, finished about 248,000 cycles in; 97 s with the build, about 2,600 cycles a second with the build counted. The log of the earlier build said that it had fallen back to a slower program form on this netlist, and a shortened run of that build advanced at about 35 cycles a second, at which rate the test needs about two hours. Reset from unknown state: every handshake and interrupt output known. ``make pnr`` took 1,233 s from end to end on 8 cores with no other work on the machine; the block synthesis and the gate-level test ran beside the first unit layouts
   * - ``make formal``, harnesses run in batches of at most two on 8 cores shared with ``make coverage``, by the CI script on a clean clone
     - ``ykp_sched_deficit`` proved with the waiting state (PDR, 163 s); ``ykp_rpt_seq`` task ``bmc`` passed to depth 23 with the overflow flag of every write (491 s), task ``cover`` reached all 14 cover statements within depth 32 (670 s); ``ykp_smem_halves`` proved (PDR, 14 s), 4 of 4 cover statements within depth 12; ``ykp_host_abort`` task ``prove`` proved (PDR, 158 s), 6 of 6 cover statements within depth 40 (232 s), task ``queue`` proved (PDR, 245 s), 6 of 6 cover statements within depth 30 (246 s); ``ykp_fft_feed_shift`` proved (PDR, 9 s), 1 of 1 cover statement within depth 40; 672 s in all with the uplink harnesses
   * - ``dv/formal.py formal/ykp_ul_sched_deficit.sby``, the uplink harness of ``make formal`` run alone on 8 shared cores
     - ``ykp_ul_sched_deficit`` proved (PDR, unbounded, 39 s)
