Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only the requirements and the plan. Each finding below is a case that they worked through the plan and showed to fail, with the fix that the design now carries. Rows DR-12 to DR-16 come from a later change to the detection method, which was reviewed the same way before it landed. The last column names the test or run that covers the row, or says that none does yet.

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
     - None: these values are outside the configuration tables but inside the descriptor's valid range. The limit is stated in the detector section.
     - none yet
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

