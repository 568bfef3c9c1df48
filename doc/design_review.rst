Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. Each finding below is a case that they worked through the plan and showed to fail, with the fix that the design now carries. Rows DR-12 to DR-16 come from a later change to the detection method, which was reviewed the same way before it landed. Rows DR-17 to DR-22 come from a second reading of the plan against the requirements, in which nothing was run; each was then tried on the design, and the fix column says whether the design already handled it. Rows DR-23 to DR-33 come from the review of the changed plan (forward FFT scaling, window guard register, sidelobe rule by distance, capture and abort bookkeeping, front-end arithmetic), with two found while the change was built. Rows DR-34 and DR-35 record two later changes to the architecture, the abort of the forward FFT's queued work and several report writes in flight, each with the case that showed the need for it. Rows DR-36 to DR-40 come from the review of that changed plan by one reviewer who had no part in it; each was then checked against the design, and the fix column says whether the design already handled it. Rows DR-41 to DR-48 come from the review, by one reviewer given only the requirements and the changed plan, of three later changes: a waiting state in the arbitration with credit kept, no detection without a noise estimate or on a zero peak, and an overflow flag that stays pending until a record carrying it is counted. The last column names the test or run that covers the row, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A root spectrum built as a plain ZC sequence of root u⁻¹ gives a flat PDP for u = 129, and its conjugate moves the peak by (u⁻¹ − 1)/2 samples (preamble 1 reported for preamble 0, a timing error of 5.8 µs). Only u = 1 works.
     - high
     - The root generator produces exp(jπ(a·k² + b·k)/NZC) with a = u·(u⁻¹)² and b = u·u⁻¹ mod 2·NZC, which equals the DFT up to its value at k = 0.
     - unit test ``unit_rootgen`` (every root of both lengths on request); top-level test ``long_one_root`` (u = 129)
   * - DR-02
     - Zero-padding split by sequence index swaps the band halves, because the bins are centred on DC. A delay of 3.5 samples gives a double peak, with up to 5.0 dB of peak loss and 1.08 samples of timing error over delays of 0 to 10 samples.
     - high
     - Each product goes to the IFFT input of its own FFT bin (subcarrier k at (k − (NZC − 1)/2) mod M), with zeros elsewhere.
     - top-level test ``det_frac_delay`` against the floating-point model
   * - DR-03
     - Descriptors activate at whichever marker follows their fetch. With a sparse PRACH configuration and descriptors queued ahead, an occasion starts in a subframe without PRACH, and one late descriptor shifts every later occasion.
     - high
     - Per-cell 16-bit subframe count of antenna-0 markers, a start-subframe field in the descriptor, activation at the matching marker, late descriptors consumed with an error record, and the count in every summary.
     - top-level tests ``err_sparse`` (even subframes, descriptors queued ahead, late descriptors) and ``err_desc``
   * - DR-04
     - Sidelobes of the interpolated correlation (−13.6 dB at −0.82 samples and −15.1 dB at −1.64) fall at the end of the next window. One strong UE on shift 5 also reports shift 6.
     - high
     - A window peak within Ncs·M/NZC points of a stronger window peak and more than the ``SIDELOBE`` ratio below it is rejected. The models apply the same rule.
     - top-level test ``det_sidelobe`` (one strong UE at several shifts) and ``long_two_ues``
   * - DR-05
     - With two-repetition formats every 2 ms and 16 roots, the next capture reclaims both halves of an occasion before its work is done, so 4 to 13 roots per occasion expire.
     - high
     - Four halves per cell, taken in rotation, so one occasion is processed while the next is captured.
     - top-level test ``perf_format2`` (format 2 every 2 ms, both cells at 16 roots, no expiry)
   * - DR-06
     - A lane that stops mid-capture leaves its half in CAPTURE, so later occasions vanish without a record, and stale samples are spliced into a report when the lane returns. A lost or extra marker splices the same way.
     - high
     - A capture deadline one subframe after the expected end frees the half with an incomplete summary. Markers outside the 64-beat skew of antenna 0 are counted and ignored.
     - top-level tests ``err_stall`` (a lane silent for 3 ms mid-capture) and ``err_lanes`` (markers outside the skew)
   * - DR-07
     - A reset during a report burst and a descriptor read lets the memory finish the old burst with the next record's beats and return a stale burst as the first descriptor.
     - high
     - ``rst_n`` is also ARESETn, PRESETn and the stream reset, so the memory, interconnect and radio reset with the block. The testbench models reset with it.
     - top-level tests ``err_reset`` (reset during a descriptor burst and a report burst) and ``reset_long_one_root``
   * - DR-08
     - An abort with a descriptor read outstanding that returns 3,000 cycles later: if abort-done fires at a fixed bound and software re-enables the cell with a new ring, the stale burst runs as the new descriptor.
     - medium
     - Per-cell counts of outstanding AXI reads and writes; the abort completes only when both are zero, and its bound counts from the cell's last AXI response.
     - top-level test ``perf_abort`` (memory latency up to 3,000 cycles, re-enable with a new ring)
   * - DR-09
     - With cell B at 64 roots, serving B's half first in the forward FFT and granting whole deficit rounds makes cell A's last report late by up to 3,900 cycles at weight 15.
     - high
     - The forward FFT serves first a cell with no occasion in correlation, and the arbiter interleaves grants item by item, so cells with equal weights alternate whatever the weight.
     - top-level tests ``perf_isolation_w1``, ``perf_isolation_w3`` and ``perf_isolation_w15``
   * - DR-10
     - A two-pass detector returns a PDP buffer 1,960 cycles after a root's last item, but a cell running alone needs it after 1,536, which costs 9% of the correlator.
     - medium
     - A single-pass detector with a window table, with the thresholds applied to the table after the pass (about 800 cycles per root).
     - top-level test ``perf_gaps`` (no correlator gap between items); the detector's cycles per root are stated in the detector section of the datapath specification
   * - DR-11
     - With cell B at 64 roots and one occasion per millisecond, a fourth descriptor overwrites a root list still in use with three descriptor slots.
     - medium
     - Four descriptor slots per cell, at most two occasions per cell in processing, and a third ready occasion expires the oldest.
     - top-level tests ``perf_isolation_w1`` (every record of both cells against the model) and ``perf_third_ready``
   * - DR-12
     - Found by the top-level tests after the review: each window starts exactly at its shift position, so a UE at zero delay, which is common in small cells, has its interpolated peak or a spill of −4.7 to −13 dB in the last point of the previous window. Long, Ncs 26, shift 4, zero delay: only preamble 5 is reported, with a timing advance of 31.7 points. Short, Ncs 10, shift 0: preambles 0 and 1.
     - high
     - Every window starts G = 2 points before its shift position, and the timing advance is taken back by G points with a clamp at 0. The change was reviewed as the rows below show.
     - top-level tests ``det_window_edge``, ``det_straddle``, ``det_short``
   * - DR-13
     - Review of DR-12: short, Ncs 10, shift 8, zero delay: point 106 of window 9 lies 2.66 points before the peak, at the first sidelobe (−13.3 dB), so with G = 2 only the sidelobe rule rejects it, and only with a ratio below 13.2 dB.
     - medium
     - None in the design: G = 3 for the short sequence would leave Ncs 2 only 0.68 points of range. The limit is stated in the detector section of the datapath specification (``SIDELOBE`` below 13 dB for short sequences; the reset value is 10 dB).
     - none yet
   * - DR-14
     - Review of DR-12: Ncs·M/NZC below G + 1 points (long Ncs 1 and 2, short Ncs 1). Long, Ncs 1, shift 5, zero delay: preamble 4 is reported; shift 0: the UE is missed.
     - low
     - None at first: these values are outside the configuration tables but inside the descriptor's valid range. The guard is now cut to the window length (DR-26). With Ncs 1 and the guard cut to 0, a UE at zero delay is still reported on the next shift, as the detector section states.
     - top-level test ``det_guard_cut``
   * - DR-15
     - Review of DR-12: the first statement of the consequence said that a delay beyond the window less the guard goes to the next shift. For shift 0 it falls in the untracked points and is not reported; with Ncs 0 the timing advance clamps to 0.
     - low
     - The detector section states each case.
     - ``det_straddle`` (a UE on shift 0 near its window end)
   * - DR-16
     - Review of DR-12: the guard costs 1.56 µs of delay range for the long sequence and 1.04 µs for the short one; short Ncs 2 loses 54 % of its range (288 m to 131 m of radius).
     - medium
     - Accepted as the price of detecting UEs at zero delay; the cost is stated in the detector section.
     - none (a limit, not a test)
   * - DR-17
     - Second reading: occasions at subframes 10 and 11, one stream stops in subframe 10, so capture 10 closes late in subframe 11. Marker 11 falls in the open capture and is ignored, descriptor 11 waits for its count to come round again (65.5 s) and blocks every later descriptor.
     - high
     - Already handled: the next descriptor is armed when the previous capture starts, and an occasion whose start marker falls in an open capture is refused with an incomplete summary at its own deadline, so the cell goes on with the next descriptor. The interface specification now states it.
     - top-level test ``err_stall_next``
   * - DR-18
     - Second reading: weights 15, cell B at 64 roots alone. Cell A becomes eligible with no credit and waits for B's other 14 items, 82,116 cycles for A's last report.
     - high
     - Already handled: a cell that becomes eligible starts a new round for every eligible cell.
     - top-level tests ``perf_join_w15`` and ``perf_isolation_w15``
   * - DR-19
     - Second reading: the flat sidelobe ratio. Long, Ncs 119: a UE 15 dB weaker 140 points from a strong one (response there about −50 dB) is rejected at a 12 dB ratio. Short, guard 0: the next window's first point is only 4.7 dB down, so a 12 dB ratio keeps a phantom and 4 dB loses real neighbours. A noise-free sweep of single UEs gave the wrong number of reports in 26 of 27 cases at short Ncs 2 and 4.
     - high
     - A weaker window peak is rejected when it is below the stronger one times an envelope of the correlation response at their distance, raised by the ``SIDELOBE`` margin (a generated constant table per sequence length).
     - top-level tests ``det_sidelobe_distance``, ``det_sidelobe_strong``, ``det_sidelobe``
   * - DR-20
     - Second reading: abort with records waiting in the cell's report queue while the other cell holds the write channel. Abort-done must mean that no access for old work follows. The queued records were already covered by the completion condition, but a transform still owed by an aborted two-repetition capture could run after abort-done.
     - medium
     - Abort also waits until no transform of the cell is owed. The bound counts from the latest of the abort write, the cell's last AXI response and the end of its last forward transform (changed by DR-34).
     - top-level tests ``abort_queued``, ``owed_abort``, ``perf_abort``
   * - DR-21
     - Second reading: cell B at 64 roots with an occasion every millisecond needs a fifth live descriptor, which would overwrite a root list still in use.
     - medium
     - Does not hold for the design: a descriptor is fetched only into a free slot, and a slot is held until its occasion's summary. The specification states it.
     - top-level test ``perf_backlog`` (a new root list in every descriptor)
   * - DR-22
     - Second reading: ring wrapped, writes to slots 5 and 6 outstanding, slot 5 answered with an error. With several writes outstanding the write index passed slot 5 and software read the previous lap's record there.
     - high
     - One report write outstanding per cell. After an error response the write index stays, the record is counted as lost and the next record goes to the same slot. DR-35 replaces this with a rule for several writes in flight.
     - top-level tests ``rpt_error``, ``err_axi``
   * - DR-23
     - Changed plan: the halving stages of the forward FFT spread evenly. A clean long preamble (root 256 or 583, delay 100, 20 dB) grows almost coherently in the first stages and clips at 1.52 times full scale, so its peak power is 0.8 to 1.1 dB low. 31 of 5,028 root and delay cases clip.
     - high
     - The first h stages halve. No clean preamble of any long root at delays 0, 100 and 500 saturates, the largest intermediate is 2^13.9.
     - unit test ``unit_fft_core`` (roots 256 and 583 at 20 and 30 dB at both ends of the halving range)
   * - DR-24
     - Found while building DR-23: an output level of about 2^12 rms per component makes a clean preamble on four antennas and two repetitions sum to about 1.4·10^10 in one PDP point, above its 32-bit range.
     - high
     - The halving count keeps the mean square of an output component between 2^20 and 2^22, so every combined point stays below 2^31.7.
     - unit test ``unit_fft_core`` (energy and range); model error budget of ``make accuracy``
   * - DR-25
     - Changed plan: the sidelobe envelope taken around the true peak, while sampled peaks lie up to half a point off it. A true peak half a point past a window boundary gives two equal points in adjacent windows, both reported.
     - medium
     - The envelope is taken over the sampled response (L(1) = 0 dB), and of two equal window peaks only the lower window can be reported.
     - top-level test ``det_straddle_half``
   * - DR-26
     - Changed plan: a guard larger than the window. Short Ncs 1 (1.84 points) with the reset guard of 2 reports a zero-delay UE on the previous preamble.
     - low
     - The detector cuts the guard to max(0, floor(Ncs·M/NZC) − 1) points.
     - top-level test ``det_guard_cut`` (long Ncs 1 and 2, short Ncs 2)
   * - DR-27
     - Changed plan: an abort in the cycle in which the last stream hands repetition 1 to the forward FFT. If the close event and the hand-off disagree, the half is freed under the transform or leaks.
     - medium
     - Already handled: the hand-off is suppressed in the close cycle, and the event and the frees come from one register.
     - top-level test ``abort_sweep``
   * - DR-28
     - Changed plan: an abort while an armed and a shadow descriptor are held. If neither produced a summary, their slots would never free and abort would never complete.
     - medium
     - Already handled: the armed occasion ends with an aborted summary and the shadow descriptor is discarded without a record, with ``DRING_CONS`` counting both.
     - top-level test ``owed_abort``
   * - DR-29
     - Changed plan: a stream stalls in capture k, so k+1 is refused. If k+1 kept the armed role until its deadline, k+2 could not be armed in time and one stall would cost three occasions.
     - low
     - Already handled: the armed role ends at the missed start marker, as in DR-17.
     - top-level test ``err_stall_next``
   * - DR-30
     - Changed plan: long, one root, Ncs 13, a UE 50 dB above threshold A. Its far sidelobes reach about eight windows on each side, which the neighbour comparison misses (14 preambles reported).
     - low
     - Every window is also compared with the root's strongest other window, found during the noise phase at no extra cycle cost.
     - top-level tests ``det_far_sidelobe``, ``det_sidelobe_strong``
   * - DR-31
     - Changed plan: the folded final stage. A pre-add of two −32,768 samples needs 17 bits, 57 operand reads per output would not fit a one-read memory, and the four contexts of a cell arrive up to 64 beats apart.
     - low
     - 19-bit pair sums with 19×18 products over three stages, group words read forward and mirrored from a dual-port history, and a queue of four jobs per lane.
     - unit test ``unit_decim``; top-level test ``perf_throughput``
   * - DR-32
     - Changed plan: ``GUARD`` 0 brings back the case of DR-12 (long Ncs 26, shift 4, zero delay reported as preamble 5) and lets the −4.7 dB spill of a short sequence hide a weaker UE in the next window.
     - low
     - None: the limits of each guard value are stated in the detector section, and the reset value stays 2.
     - none (a limit, not a test)
   * - DR-33
     - Changed plan: halfband stages 2 and 3 sharing one multiplier set per lane. Built and measured, the shared general multiplier and the queues that back-to-back outputs of two contexts need cost 13,500 cells and 4,300 registers more than the ten constant multipliers they replace.
     - low
     - Not shared: each halfband stage keeps its constant multipliers, with the products split into partial products over two stages. The front-end section states the reason.
     - synthesis of the front end (``make synth TOP=ykp_fe``)
   * - DR-34
     - An abort of a cell whose transform jobs wait in the forward FFT behind the other cell's. The FFT has no abort, so every queued job of the cell is still transformed and then discarded. With seven 1,024-point jobs ahead of the cell's last one (4,178 cycles each), abort done comes about 35,000 cycles after the abort write, and the stated bound hides this by counting from the end of the cell's last transform.
     - medium
     - The FFT keeps its queue per cell and drops the queued jobs of an aborting cell at once, each reported as done so that the scheduler frees its half. Only a transform already running completes and is discarded. The bound is 6,144 cycles from the later of the abort write and the cell's last AXI response.
     - top-level tests ``perf_abort_queued`` (job queued behind the other cell's) and ``perf_abort_running`` (abort as the cell's job starts behind the other cell's); formal ``ykp_host_abort``
   * - DR-35
     - One record write outstanding per cell makes the report writer a one-request-at-a-time machine. At a memory latency of L cycles a cell writes one record about every L + 10 cycles. A root with 64 detections takes about 65,000 cycles to write at a latency of 1,000 cycles, and at a few hundred cycles a root with 64 detections, its summary and the records that follow overflow the 66-record report queue and are dropped.
     - medium
     - Up to four record writes outstanding per cell, to consecutive slots from ``RRING_WR``, with responses in order by ID. An error response loses its record and leaves ``RRING_WR``. The writes behind it are answered but not counted and their records are written again from the failed slot, so the index never passes a slot not written OKAY and no slot below it is stale. The queue holds 68 records, counted until their write is answered.
     - top-level tests ``rpt_latency_64`` (64 detections at a latency of 1,000 cycles), ``rpt_error_window`` (error on the second of four writes outstanding) and ``rpt_error``; formal ``ykp_rpt_seq``
   * - DR-36
     - A capture of the aborting cell ends and hands its half to the forward FFT a cycle after the queued jobs were dropped. If the drop acts once, at the abort write, that job survives, runs after the other cell's transform and ends about 9,400 cycles after the abort write, beyond the 6,144-cycle bound, and the other cell waits behind a transform whose output is thrown away.
     - medium
     - Already handled: the abort reaches the forward FFT as a level held from the abort write until the abort completes, and no queued job of an aborting cell is started, whenever it arrived. Such a job is dropped within two cycles and reported as done, so its half is freed.
     - top-level tests ``perf_abort_running`` and ``perf_abort_queued``; formal ``ykp_host_abort`` (queue tasks: no job of an aborting cell starts, its queued jobs leave within 32 cycles)
   * - DR-37
     - After an error response, the writes behind it are answered but not counted. If those answers released their queue entries and ring slots, a ring of eight at write index 4 with four writes in flight would admit four new records, and the rewrites would then overwrite slots that software has not read. An abort could also complete while rewrites were still owed.
     - high
     - Already handled: a record leaves the report queue and gives back its ring slot only on its own counted response (an OKAY that advances ``RRING_WR``, or the error that loses it). Uncounted answers release nothing, and the abort waits until no rewrite is owed. The ring-full rule in the interface specification now says so.
     - top-level test ``rpt_error_window``; formal ``ykp_rpt_seq`` (ring of eight, four writes in flight, bounded to depth 23, which does not reach the first answer of a rewritten record)
   * - DR-38
     - An abort with a full ring: the aborted summary is dropped because the ring is full, and an abort that waited for its summary to be written would never complete while software waits for the abort before reading the ring.
     - medium
     - Already handled: the abort waits until every record of the cell has left the report queue, which a dropped or lost record does. The interface specification said "written" and now names the three ways out.
     - no test aborts a cell with a full ring yet (listed in the known issues)
   * - DR-39
     - A record that carries the overflow flag is lost to an error response. The records behind it were stamped without the flag, so software sees a gap with no flag, which the specification calls a write-error loss although a record was also dropped.
     - low
     - Fixed: the flag is no longer stamped when a record enters the report queue. A drop makes the cell's flag pending, every write issued while it is pending carries it, and it stays pending until such a write is answered OKAY and counted (DR-43 refines when).
     - top-level tests ``rpt_overflow_error`` (the case above) and ``rpt_overflow_rewrite`` (an error on a flagged write and on its rewrite); formal ``ykp_rpt_seq``
   * - DR-40
     - AXI4 lets write data come before its address. If a cell's write data could precede its ``awvalid``, the set of writes behind an error response, which is defined by ``awvalid``, would not be visible at the ports, and a shared W channel could pair one cell's data with the other cell's address.
     - low
     - No change: the block never raises ``wvalid`` of a burst before its ``awvalid``, as the interface specification states, so the set is defined at the ports.
     - the testbench's AXI checker in every top-level test
   * - DR-41
     - Changed plan: only eligible cells are replenished. With equal weights of 15 and cell B at 64 roots, B waits for a PDP buffer at an occasion change while A runs alone and is replenished to 15 quanta. B comes back with 2 quanta against A's 14, and under the larger-credit rule A is granted 12 items in a row. B is 13 items short of its share when A has issued its 64th item, and a cell of short roots with weight 1 gets 40 % of the correlator where it is entitled to 50 %.
     - high
     - When no eligible cell can pay, every eligible cell and every waiting cell whose credit is below the cost of its item adds its quantum, so a waiting cell never comes back behind a fresh quantum of the other cell. Credit still never exceeds the quantum plus 3.
     - top-level tests ``perf_isolation_w1``, ``_w3``, ``_w15``, ``perf_weight_short_9_6``, ``_14_2``, ``_8_1``, ``perf_weight_long_15_9``; formal ``ykp_sched_deficit`` (deficit bound, credit kept while waiting)
   * - DR-42
     - Changed plan: a cell whose next occasion is queued while both of its PDP buffers still hold the previous occasion's roots goes from no work to waiting with zero credit, and then to eligible without a join. It waits while the other cell spends up to 15 quanta, 5,768 cycles in the reviewer's model.
     - medium
     - A cell enters the round only in a decision cycle in which it is eligible. A cell whose first item waits for a PDP buffer after a time without work therefore joins when the buffer comes back, and a joining cell is granted first.
     - formal ``ykp_sched_deficit`` (a joining cell waits for at most one grant of the other cell); top-level test ``perf_join_w15``
   * - DR-43
     - Changed plan: a 4-slot ring is full and record 4 is dropped. Record 5 is written with the flag, and while its write is outstanding record 6 is dropped. The OKAY of record 5 clears the flag, and record 7 is written without it, so no record reports the second drop.
     - medium
     - The flag stays pending until a record that carries it, and whose write was issued in or after the cycle of the last drop, is answered OKAY and counted.
     - top-level test ``rpt_overflow_inflight``; formal ``ykp_rpt_seq``
   * - DR-44
     - Changed plan: the plan gives no release of a PDP buffer whose root will never be detected. A waiting cell's occasion expires with root r − 1 in detection and root r still in the IFFT. If the buffer of root r were freed only after detection, two such expiries would leave the cell waiting for ever.
     - medium
     - Already handled: the buffer of an open root of a killed occasion is returned in the cycle of the kill, and a root whose last item was granted is completed and detected (scheduler specification, PDP buffers).
     - top-level tests ``perf_budget``, ``perf_abort_running``, ``abort_sweep``
   * - DR-45
     - Changed plan: a 256-point profile with 250 zero points and six points of 1 in six windows, with a pre-threshold factor of 2, gives a noise sum of zero over 250 points. Threshold A is then zero, and each of the six points is detected with ``THRESH_B`` of 1 or less.
     - low
     - Not changed: such a profile was not produced from radio input. The forward FFT normalizes each block, and noise-only windows of the fixed-point model had peaks of at least about 28,000 at input levels from 1 to 20,000 rms, with no zero point. A noise floor of one unit in the group test would close it. Listed in the known issues.
     - none
   * - DR-46
     - The isolation bound of about 75,000 cycles assumes that cell A's capture ends no later than cell B's. If B's capture ends one cycle earlier while neither cell has an occasion in correlation, A waits for B's four transforms, about 4,400 cycles, and its bound becomes about 79,350 cycles.
     - low
     - No change: the bound is still within 80,000 cycles. Once cell B has a backlog, an occasion of B is in correlation whenever A's capture ends, and the forward FFT serves A first.
     - top-level tests ``perf_isolation_w1``, ``_w3``, ``_w15`` (cell A worst 73,528 cycles)
   * - DR-47
     - Changed plan: one drop followed by four writes in a row flags all four records, although the event table says "flag in the next record". The plan does not say what an abort does to a pending flag, or that a record written again keeps its sequence number.
     - low
     - The interface specification states that every record written while the flag is pending carries it, so a record already in the report queue at the drop can carry it, that a lost record keeps its sequence number, and that an abort changes neither the pending flag nor the sequence number. The event table says "overflow flag pending".
     - top-level tests ``rpt_overflow_error``, ``rpt_overflow_rewrite``, ``ring_full``, ``queue_full``
   * - DR-48
     - Changed plan: "has credit" and "at its quantum" leave open whether a cell with less credit than its item's cost can be granted and how much a join gives. "Alternate item by item" holds only for items of one size, and a cell of short roots loses up to one item of the other cell each time its PDP buffer comes back, so it does not get all it can use.
     - low
     - The scheduler specification uses "can pay" (credit at least the item's cost) and a quantum of four times ``WEIGHT`` in quarter quanta, states alternation for equal weights and items of one size, and states the loss at each buffer return.
     - scheduler specification, Arbitration

Uplink equalizer
----------------

The plan of the uplink channel estimator and MIMO equalizer was reviewed before its design work by one reviewer who had no part in it, who worked cases through it with small numerical models and recomputed its budgets. Each row gives the failing case, the fix that the design carries and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - UL-01
     - The slope put back relative to each group's own centre. One layer, 16 resource blocks, G = 2, a flat channel with a 0.5 µs offset and no noise: group g stays turned by θ·g (513 degrees at group 95), and the output EVM is +2.8 dB instead of about −71 dB. At G = 1 nothing is put back at all, and a test at zero offset cannot see it.
     - high
     - Each layer's output is turned by θ(k − c0)/G, with k counted from the allocation's first subcarrier across chunks and c0 the centre of group 0. The sign of that turn takes the slope off the equalized data, because passes 2 and 3 took it out of the channel only.
     - top-level test ``ul_delay_every_g`` (noiseless delays at every G, every output word against the fixed-point model); EVM at 0.5 µs in ``make accuracy-ul``
   * - UL-02
     - Despreading by a plain sum over G subcarriers leaks between layers once the channel is tilted. Two MU-MIMO UEs 20 dB apart (shifts 0 and 3, G = 4, the strong UE at 0.5 µs) leave the weak UE's channel error at −10.5 dB, and four layers at a common 0.5 µs have a −24 dB floor.
     - medium-high
     - Triangular despreading window of 2G − 1 subcarriers, with the plain sum only where the window would leave the allocation. The separation targets are measured against the true channel.
     - top-level tests ``ul_separation_4layers`` and ``ul_separation_mu`` (bit-exact against the fixed-point model); the separation figures against the true channel in ``make accuracy-ul``
   * - UL-03
     - Shortening flagged per descriptor, though it is decided per UE. With the cell's sounding band on resource blocks 26 to 73, a UE on 30 to 41 must lose its last symbol and a UE on 80 to 91 must not.
     - medium
     - A shortening bit in each allocation record, and each allocation's output laid out to match.
     - top-level test ``ul_shortened`` (a shortened and an unshortened allocation in one subframe)
   * - UL-04
     - Bursts cross 4 KB boundaries, which AXI4 forbids. A 4 KB-aligned output buffer at 100 resource blocks puts chunk 21's 12-beat burst on bytes 4,032 to 4,223, and no alignment avoids it, because 192 does not divide 4,096.
     - medium
     - The reader and the writer split every burst at 4 KB, and credits and responses are counted per piece. The memory model's protocol checker refuses a burst across 4 KB.
     - top-level tests ``ul_cross4k`` and ``ulslow_cross4k`` (buffers placed so that bursts straddle 4 KB); the protocol checker in every uplink test; unit tests ``unit_ul_rd`` and ``unit_ul_wr``
   * - UL-05
     - With the DMRS one chunk ahead of the data in pass 3, the data of every chunk waits behind about seven groups of weight work and stalls the reads, so a full-band item takes 12,900 to 15,300 cycles instead of 10,800.
     - medium
     - DMRS two chunks ahead of the data, a weight buffer of three chunks, a weight-unit latency bounded at 200 cycles and a per-item fixed cost that is measured.
     - throughput tests ``ul_tp_full_band`` (case (a)) and ``ul_tp_mixed`` (case (b)), each over 40 subframes with the per-item cost printed; per-item cost tests ``ulcost_tb_full_band`` (passes) and ``ulcost_tb_small_items`` (over its budget, listed in the known issues)

