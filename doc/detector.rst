Detector
--------

The detector (``ykp_det``) turns the power-delay profile of each completed root into detection records, and the ItemEnd token of each occasion into its summary record. It handles one root at a time in the order in which the correlator passes them on. Each root PDP is read exactly once, two points per clock. During that pass the detector accumulates the noise estimate, finds the largest point and fills a window table with the peak of every window, its position and both neighbours. The thresholds and the timing-advance interpolation are then applied to the table, one window per clock.

Ports
~~~~~

The unit has ``clk``, ``rst_n`` and the modports below. The release modport is connected through the port ``releases``, because ``release`` is a reserved word.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - port
     - modport
     - use
   * - ``done``
     - ``ykp_pdp_done_if.det``
     - roots and ItemEnd tokens; ``ready`` is high only while the detector is idle
   * - ``pdp_rd``
     - ``ykp_pdp_rd_if.det``
     - PDP reads of word w = {point w + M/2, point w}, data ``PdpRdLat`` cycles after ``en``
   * - ``slot``
     - ``ykp_slot_if.reader``
     - ``NCS``, ``THRESH_A``, ``THRESH_B``, ``SIDELOBE``, ``PRE_THRESH``, ``GUARD``, tag and start subframe of the occasion, taken when the root or token is accepted
   * - ``releases``
     - ``ykp_release_if.det``
     - ``buf_free`` once the root's PDP has been read, ``slot_free`` after the summary
   * - ``rec``
     - ``ykp_rec_if.det``
     - records, pushed one per cycle at most and never refused

Sequence per root
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - phase
     - cycles
     - work
   * - set-up
     - 20
     - shifts per root, window count, window boundaries, guard, pre-threshold level, B level
   * - seek
     - 1 to 35
     - moves the boundary generator of the upper lane to the window that holds point M/2, one boundary per cycle
   * - pass
     - M/2 + 7
     - reads the PDP (words M/2−G to M/2−1, then 0 to M/2−G−1), then ``buf_free``
   * - noise
     - 34
     - noise quotient, group threshold and the strongest windows
   * - evaluation
     - W + 22
     - only if the root passes the group threshold and has W > 0 windows
   * - finish
     - 2
     - per-slot counts updated, then idle with ``ready`` high

The set-up starts in the cycle after the root is accepted. ``buf_free`` pulses with the cell and buffer of the root in the cycle after the pass phase. A token is accepted only while the detector is idle, so its summary record follows every record of the roots accepted before it. The cycle counts are totalled under "Cycle budget".

Noise estimate and group threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All comparisons in this section are exact integer comparisons. Let p be a PDP point, T the root's ``total`` from ``pdp_done_t`` (the sum of its M points), P the ``PRE_THRESH`` field and A the ``THRESH_A`` field (both unsigned 8.8).

A point is below the pre-threshold when p·M·256 < P·T. The noise sum N is the sum of the points below, and C is their count (0 to M). The reported noise is floor(N / C), or 0 when C = 0, computed by a restoring division with one quotient bit per cycle.

A point p reaches the group threshold when C > 0 and 256·p·C ≥ A·N, that is p ≥ (A/256)·(N/C) with the exact quotient. When C = 0 (no point below the pre-threshold, as in an all-zero profile) the root has no noise estimate and no point reaches the threshold. A root whose largest point does not reach it has no detection and skips the evaluation, and it still counts as a completed root in the summary.

Windows
~~~~~~~

Every window starts G points before its shift position, for both sequence lengths. G is the occasion's ``GUARD`` field (0 to 3, reset value 2), cut to max(0, floor(Q(Ncs)/16) − 1) when it is larger and Ncs ≥ 1, so that at least one point of delay range is left in every window (short Ncs 2 takes at most G = 2, short Ncs 1 and long Ncs 1 take G = 0, long Ncs 2 takes at most G = 1). This keeps a UE with a delay near zero, whose interpolated peak can fall in the point before its shift position, in its own window. The guard is applied as a rotation of the profile: the window partition, the window table, the peak search and the sidelobe rule below act on the rotated profile p'(m) = p((m − G) mod M), m = 0 to M−1, so rotated point m is PDP point (m − G) mod M. The pass reads rotated word w (rotated points w and w + M/2) from PDP word (w − G) mod M/2, with the two points of the word swapped when w < G. Noise, total, the largest point and the group threshold do not depend on the order of the points.

For an occasion with cyclic shift Ncs, the shifts per root are S = floor(NZC/Ncs), computed by a restoring division of NZC by Ncs with one quotient bit per cycle, and S = 1 when Ncs = 0. The root at position r of the root list owns preambles r·S + v. Only windows v with r·S + v < 64 are tracked: W = 0 when r·S ≥ 64, otherwise W = min(S, 64 − r·S).

Window positions are scaled from the sequence to the PDP by the constant K = round(2^16·M/NZC), which is 79,987 for the long and 120,699 for the short length. For 0 ≤ X ≤ NZC the scaled position in sixteenths of a point is Q(X) = floor((X·K + 2048) / 4096), and the first point at or after it is B(X) = floor((Q(X) + 15) / 16), so Q(NZC) = 16·M and B(NZC) = M. With X(v) = NZC − v·Ncs:

.. list-table::
   :header-rows: 1

   * - window
     - points
     - start in sixteenths
   * - v = 0
     - B(0) = 0 to B(Ncs) − 1 (all M points when Ncs = 0)
     - 0
   * - 1 ≤ v < W
     - B(X(v)) to B(X(v−1)) − 1
     - Q(X(v))

From here on, point indices (the window points, the peak position n and the neighbour peak position n') are rotated points. The windows tile the rotated profile in the order 0, then points that belong to no tracked window, then W−1 down to 1. No window wraps around the end of the rotated profile, and every window holds at least one point. Points outside the tracked windows still count for the noise and the largest point.

The peak of a window is its largest point; among equal points the one with the smallest index is the peak. Its neighbours are the points before and after it in the cyclic rotated profile, whichever window they fall in: point M−1 is the left neighbour of point 0, and point 0 the right neighbour of point M−1. The cyclic distance d of the sidelobe rule is the same in either numbering.

The guard sets the limits of the method. A point of the long sequence is 0.78 µs and a point of the short sequence 0.52 µs, and the window of shift v is Ncs·M/NZC points long.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - G
     - limit
   * - 0
     - The window starts at the first point at or after the shift position, which can lie up to one point after it. A UE on shift v whose interpolated peak falls more than half a point before the window start is reported on shift v + 1 with a timing advance near the length of that window (long Ncs 26, shift 4, zero delay: preamble 5 with 31.7 points). The point before a UE at zero delay falls in window v + 1, 4.7 dB (short) or 13.6 dB (long) below the UE, and can hide a weaker UE of that window. Use only where the delay range matters more than UEs near zero delay.
   * - 1
     - A UE at zero delay has its peak in its own window. The points before it lie in window v + 1 (at one point 4.7 dB below the peak for the short sequence and 13.6 dB for the long one) and are rejected by the sidelobe rule. The delay range shrinks by 0.78 µs (long) or 0.52 µs (short).
   * - 2
     - As for G = 1, and the first sidelobe of a UE at zero delay (−12.3 dB or less) falls in window v + 1, where the sidelobe rule rejects it. The delay range shrinks by 1.56 µs (long) or 1.04 µs (short), which is more than half of the range at short Ncs 2 (3.68 points less 2).
   * - 3
     - As for G = 2, with a loss of 2.34 µs (long) or 1.56 µs (short) of delay range.

For every G:

- A UE on shift v ≥ 1 whose delay exceeds Ncs·M/NZC − G points is reported on shift v − 1 with a timing advance near 0. A UE on shift 0 beyond that delay falls in the points that no tracked window holds and is not reported. With Ncs 0 a delay beyond M − G points is reported with a timing advance of 0.
- Where the guard is cut (windows shorter than G + 1 whole points, which the configuration tables do not use), the limits of the smaller guard apply. Short Ncs 1 and long Ncs 1 run with G = 0.

Window decision
~~~~~~~~~~~~~~~

Let q be the peak of window v, at point n, with the occasion's exponent e (``root_exp``, signed) and noise values N and C of the root. The window detects when all of the following hold:

1. q reaches the group threshold: C > 0 and 256·q·C ≥ A·N.
2. q is not zero and reaches the absolute threshold B (the 32-bit ``THRESH_B``): q·2^e ≥ B. For e ≥ 0 this is evaluated as q ≥ max(1, ceil(B / 2^e)); for e < 0 as q ≥ max(1, B·2^(−e)), which no point reaches once B·2^(−e) ≥ 2^32. A window whose peak is zero therefore never detects, whatever ``THRESH_A``, ``THRESH_B`` and ``SIDELOBE`` are.
3. q is not a sidelobe. Window v is tested against three windows: its neighbours v−1 and v+1, where window 0 has the neighbours W−1 and 1 and window W−1 the neighbours W−2 and 0 (with W = 1 the only neighbour is window 0 itself, with W = 2 both neighbours are the other window), and the strongest window of the root other than v. A window w with peak q' at point n' rejects q when w is stronger than v and 2^8·T·q < E(d)·q', with d = min(abs(n − n'), M − abs(n − n')) the cyclic distance, E the sidelobe envelope below and T the tolerance of the root. Window w is stronger than v when q' > q, or q' = q and w < v, so of two equal peaks one point apart only the lower window can be reported. T is min(2^16 − 1, floor(2^20 / S)) for the ``SIDELOBE`` field S (unsigned 8.8), computed after the accept by a restoring division with one quotient bit per cycle, so T/2^12 approximates 1/S. With S = 0 no window is rejected, and neither with W = 1 (and so with Ncs = 0).

The strongest window is found during the noise phase from the two strongest window peaks that each lane of the pass has written (a window across point M/2 has a part in each lane and counts once, with its larger part). The test therefore costs no cycles and is bounded per root, whatever the number of windows within reach of a strong UE.

Windows are evaluated in increasing v, so the records of a root are in increasing preamble index.

Sidelobe envelope
~~~~~~~~~~~~~~~~~

The zero-padded IFFT interpolates the correlation, so a UE whose true peak lies at x points from a PDP point gives that point the relative power R(x) = (sin(π·NZC·x/M) / (NZC·sin(π·x/M)))², with R(0) = 1. Its largest point is at most half a point from the true peak. The envelope is the largest ratio of the response at distance d from that point to the response at the point itself:

L(d) = max over f of R(d − f) / R(f), for f = −1/2 + i/64, i = 0 to 64,

and E(d) = min(2^20 − 1, floor(2^20·L(d) + 1/2)) is its unsigned 0.20 value, for 0 ≤ d ≤ M/2. The entries are one constant table per sequence length in ``ykp_det_sidelobe_rom``, generated by ``scripts/gen_sidelobe_table.py``, and those integers are the reference for a model. Some values:

.. list-table::
   :header-rows: 1

   * - d (points)
     - 0, 1
     - 2
     - 3
     - 4
     - 140
     - M/2
   * - long, L(d) in dB
     - 0
     - −12.3
     - −17.8
     - −19.9
     - −49.9
     - −58.5
   * - short, L(d) in dB
     - 0
     - −12.3
     - −12.4
     - −16.8
     -
     - −42.9

S is the margin above the envelope: a weaker window peak is rejected when it is below S·L(d) times the stronger one. S = 1.0 (``0x0100``) rejects only what lies at or under the envelope, and the reset value 10.0 (``0x0A00``) leaves 10 dB for noise and multipath on a sidelobe. A real UE in a neighbour window is therefore lost only when it is weaker than the stronger UE by more than the envelope at their distance less the margin, for example at long d = 140 only below −39.9 dB, and at d = 4 below −9.9 dB (long) or −6.8 dB (short). Because the envelope falls with distance, only windows close to a strong peak lose anything.

The sidelobes of the strongest UE are tested in every window. Those of a weaker UE are tested only in its neighbour windows, so with short windows (short Ncs 2 to 4) a second strong UE can still leave a phantom two or three shifts away (−17 to −21 dB). Sidelobes of two UEs that add in phase can exceed the envelope of either by up to 6 dB, which the reset margin covers.

Timing advance
~~~~~~~~~~~~~~

With left neighbour l, peak q and right neighbour r, the interpolation uses the curvature D = 2q − l − r and the difference Δ = r − l. The correction c, in sixteenths of a point, is:

- c = 0 when Δ = 0;
- c = +8 when Δ > 0 and D ≤ 0, c = −8 when Δ < 0 and D ≤ 0;
- otherwise c = sign(Δ)·min(8, floor((16·abs(Δ) + D) / (2·D))), which is 8·Δ/D rounded half away from zero and limited to half a point.

The quotient comes from a pipelined restoring divider (a saturation test and three quotient bits). With n the rotated position of the peak, the timing advance in sixteenths is 16·n − Q(X(v)) + c − 16·G for v ≥ 1 and 16·n + c − 16·G for window 0, clamped below at 0. The guard term returns the advance to the shift position, so a UE with zero delay reports about 0 rather than G points. An interpolated peak less than G points after the start of its window gives a negative value, which the clamp reports as 0. The timing advance is reported as unsigned 12.4 and never exceeds 16,383.

Records
~~~~~~~

Record fields follow the record tables of the interface specification. ``record_t.payload[i]`` holds record word i+1. The detector sets the type, tag and start subframe of the occasion, and the report writer adds overflow, cell and sequence.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - detection field
     - value
   * - preamble
     - r·S + v
   * - root position, root
     - from ``pdp_done_t``
   * - timing advance
     - as above
   * - peak power
     - q
   * - exponent
     - ``root_exp``
   * - noise
     - floor(N / C) of the root

For an ItemEnd token the summary record carries the token's status, the roots completed (roots of that cell and slot passed on since the slot's previous summary), the detection records produced for them, the largest noise among those roots and the exponent of the last of them (0 and 0 when no root completed). The per-slot counts are then cleared and ``slot_free`` pulses with the cell and slot in the cycle after the summary record.

Cycle budget
~~~~~~~~~~~~

From one accept to the next, a root costs 20 + seek + (M/2 + 7) + 34 + 2 cycles, plus W + 22 cycles when it passes the group threshold. At M = 1,024 this is at most 696 cycles, within the 800 cycles allowed.
