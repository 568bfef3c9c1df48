Datapath
========

This document gives every number format, rounding and saturation point of the datapath, so that a fixed-point model written from it matches the RTL bit for bit. The interface specification gives what is seen at the ports. Rounding is to nearest with ties away from zero unless a section says otherwise, and saturation clamps to the largest and smallest values of the stated width. An arithmetic right shift of a negative value rounds towards minus infinity (``>>>``).

Sequence sizes
--------------

.. list-table::
   :header-rows: 1

   * - case
     - NZC
     - M (FFT and IFFT size)
     - decimation
     - samples per repetition at the input
     - samples per repetition after decimation
   * - long
     - 839
     - 1,024
     - 24
     - 24,576
     - 1,024
   * - short
     - 139
     - 256
     - 16
     - 4,096
     - 256

After decimation one sample is the sequence duration divided by M: 800 µs / 1,024 = 0.78125 µs for the long case and 133.3 µs / 256 = 0.5208 µs for the short case. Delays, PDP indices and timing advances are counted in these samples.

Capture memory layout
---------------------

Each cell has four halves. A half holds one repetition of one occasion for its four antennas in two banks of 1,024 words of 64 bits. Antenna a is stored in bank a mod 2, words 512·(a div 2) to 512·(a div 2) + M/2 − 1. A 64-bit word holds two complex values, the first in bits [31:0] and the second in [63:32]; within a value, I is in the low 16 bits and Q in the high 16 bits, both two's complement.

Time samples: word i of an antenna holds samples x[2i] and x[2i+1] of the repetition.

Spectra: the forward FFT overwrites the antenna's words in place. Word t (0 ≤ t < M/2) holds the stored bins S[t] and S[t + M/2], where S[f] belongs to FFT bin f. Subcarrier k of the sequence (0 ≤ k < NZC) is FFT bin f = (k − (NZC − 1)/2) mod M. Bins that hold no subcarrier are stored as zero. This is also the order in which the IFFT takes its inputs, so the correlator reads one word per clock in address order.

Block peak and energy
---------------------

For every antenna of a repetition, the front end reports the block peak, the largest value of max(mag(I), mag(Q)) over the M stored samples, where mag(x) = x for x ≥ 0 and −x − 1 for x < 0. The peak is 15 bits wide.

With the peak it reports the energy length, the bit length of the exact block energy E = Σ (I² + Q²) over the same M stored samples. The length is the smallest n ≥ 0 with E < 2^n, so it is 0 for E = 0 and at most 42, and it goes to the forward FFT in ``energy_len`` of the transform job.

Root spectrum
-------------

For root u of length NZC, u⁻¹ is the inverse of u modulo NZC, a = u·(u⁻¹)² mod 2·NZC and b = u·u⁻¹ mod 2·NZC. The generated bin of subcarrier k is G[k] = (round(32767·cos(πφ/NZC)), round(32767·sin(πφ/NZC))) as (I, Q), with φ = (a·k² + b·k) mod 2·NZC. G equals the DFT of the time-domain root divided by its value at k = 0. The generator emits, at IFFT input pair t, the bins for FFT bins t and t + M/2, and zero where the bin holds no subcarrier.

PDP layout
----------

A PDP buffer holds M unsigned 32-bit points. Word w (0 ≤ w < M/2) holds point w in its low half and point w + M/2 in its high half. Point n is the power at delay n samples: a signal delayed by d samples relative to the root's cyclic shift 0 peaks at n = d mod M.

Unit boundaries
---------------

The block is laid out unit by unit from one constraint file (``syn/ykp.sdc``), so every member of a link between units is budgeted at both ends, and the two budgets of a member must fit in one period together. The clock period is 12.5 ns and its uncertainty 0.3 ns, which leaves 12.2 ns to a path. A member that leaves a register of the sending unit with no logic behind it, or enters registers of the receiving unit with no logic in front of them, has a maximum delay of 5.0 ns at both ends. The unregistered side then has 7.2 ns, and the registered side, which holds only a register and a port buffer, shares the other 5.0 ns with the route between the units. A member that passes logic in both units has a maximum delay of 6.5 ns at both ends, so each unit has 5.7 ns for its logic and 0.8 ns is left for the route between the units (about 2 mm of buffered wire at the slow corner) and any skew between their clock trees. For hold, the sender keeps every link output stable until 0.5 ns after the clock edge at its clock port, and the receiver takes a link input as changing no earlier (minimum delays of −0.5 ns at the output and 0.5 ns at the input), so the two layouts of a link cover its hold as long as the clock reaches the two units within the wire delay of the link, which the assembled block's clock tree must meet. ``rst_n`` is budgeted to reach a unit at 3.5 ns, 2.0 ns from the SoC's reset synchronizer and 1.5 ns through the block's reset tree, and no earlier than 0.5 ns, like a link input. The tree counts because ``rst_n`` also gates handshakes to other units, so its arrival starts paths across the links.

The table below gives, for every link of ``ykp_top`` and each direction, the members registered on each side, as read from the RTL elaborated by Yosys. A member that both sides register is listed under the sender. The members under "not registered" pass logic in both units (a handshake decode, a request arbiter, a read mux, or a gate with ``rst_n``), 36 signals in 23 directions of 14 links. The front end passes ``arm.cell_abort`` straight to the forward FFT as ``fft_job.cell_abort``, so that member leaves the host's register with no logic behind it and is listed as registered in the sender.

.. list-table::
   :header-rows: 1
   :widths: 12 10 10 28 20 20

   * - link
     - from
     - to
     - registered in the sender
     - registered in the receiver
     - not registered
   * - ``arm``
     - ``ykp_host``
     - ``ykp_fe``
     - ``arm_cfg``, ``arm_slot``, ``cell_abort``, ``late_marker``, ``late_plain``
     -
     - ``arm_valid``
   * - ``arm``
     - ``ykp_fe``
     - ``ykp_host``
     - ``subframe``
     -
     - ``arm_ready``, ``marker``
   * - ``cap_evt``
     - ``ykp_fe``
     - ``ykp_sched``
     - ``evt``, ``valid``
     -
     -
   * - ``cap_evt``
     - ``ykp_sched``
     - ``ykp_fe``
     -
     -
     - ``ready``
   * - ``cap_wr``
     - ``ykp_fe``
     - ``ykp_smem``
     - ``addr``, ``data``, ``half``, ``we``
     -
     -
   * - ``corr_port``
     - ``ykp_smem``
     - ``ykp_corr``
     -
     - ``rdata``
     -
   * - ``corr_port``
     - ``ykp_corr``
     - ``ykp_smem``
     - ``addr``, ``bank``, ``cell_id``, ``en``, ``half``, ``wdata``, ``we``
     -
     -
   * - ``fe_stat``
     - ``ykp_fe``
     - ``ykp_host``
     - ``lane_error``, ``overrun``, ``stream_error``
     -
     -
   * - ``fft_done``
     - ``ykp_fft``
     - ``ykp_sched``
     -
     - ``done``
     - ``valid``
   * - ``fft_done``
     - ``ykp_sched``
     - ``ykp_fft``
     - ``corr_busy``
     -
     - ``ready``
   * - ``fft_job``
     - ``ykp_fe``
     - ``ykp_fft``
     - ``cell_abort``
     -
     - ``job``, ``valid``
   * - ``fft_job``
     - ``ykp_fft``
     - ``ykp_fe``
     -
     -
     - ``ready``
   * - ``fft_port0``
     - ``ykp_smem``
     - ``ykp_fft``
     -
     -
     - ``rdata``
   * - ``fft_port0``
     - ``ykp_fft``
     - ``ykp_smem``
     - ``addr``, ``bank``, ``cell_id``, ``en``, ``half``, ``wdata``, ``we``
     -
     -
   * - ``fft_port1``
     - ``ykp_smem``
     - ``ykp_fft``
     -
     -
     - ``rdata``
   * - ``fft_port1``
     - ``ykp_fft``
     - ``ykp_smem``
     - ``addr``, ``bank``, ``cell_id``, ``en``, ``half``, ``wdata``, ``we``
     -
     -
   * - ``fft_stat``
     - ``ykp_fft``
     - ``ykp_host``
     - ``sat``
     -
     -
   * - ``half``
     - ``ykp_fe``
     - ``ykp_smem``
     -
     -
     - ``fe_done``, ``fe_done_cell``, ``fe_done_half``, ``fe_free``, ``fe_free_cell``, ``fe_free_half``, ``fe_take``, ``fe_take_cell``, ``fe_take_half``
   * - ``half``
     - ``ykp_smem``
     - ``ykp_fe``
     - ``state``
     -
     -
   * - ``half``
     - ``ykp_smem``
     - ``ykp_fft``
     - ``state``
     -
     -
   * - ``half``
     - ``ykp_fe``
     - ``ykp_sched``
     -
     -
     - ``fe_take``, ``fe_take_cell``, ``fe_take_half``
   * - ``half``
     - ``ykp_smem``
     - ``ykp_sched``
     - ``state``
     -
     -
   * - ``half``
     - ``ykp_fft``
     - ``ykp_smem``
     - ``fft_done``, ``fft_done_cell``, ``fft_done_half``
     -
     -
   * - ``half``
     - ``ykp_sched``
     - ``ykp_smem``
     - ``sched_free``, ``sched_free_cell``, ``sched_free_half``
     -
     -
   * - ``pdp_done``
     - ``ykp_corr``
     - ``ykp_det``
     -
     -
     - ``done``, ``valid``
   * - ``pdp_done``
     - ``ykp_det``
     - ``ykp_corr``
     -
     -
     - ``ready``
   * - ``pdp_rd``
     - ``ykp_corr``
     - ``ykp_det``
     -
     -
     - ``rdata``
   * - ``pdp_rd``
     - ``ykp_det``
     - ``ykp_corr``
     - ``addr``, ``buffer``, ``cell_id``
     -
     - ``en``
   * - ``rec``
     - ``ykp_host``
     - ``ykp_rpt``
     -
     - ``host_cell``, ``host_rec``
     - ``host_valid``
   * - ``rec``
     - ``ykp_det``
     - ``ykp_rpt``
     - ``det_cell``, ``det_rec``, ``det_valid``
     -
     -
   * - ``rec``
     - ``ykp_rpt``
     - ``ykp_host``
     -
     -
     - ``host_ready``
   * - ``recycle``
     - ``ykp_det``
     - ``ykp_host``
     - ``slot_cell``, ``slot_free``, ``slot_index``
     -
     -
   * - ``recycle``
     - ``ykp_det``
     - ``ykp_sched``
     - ``buf_cell``, ``buf_free``, ``buf_index``, ``slot_cell``, ``slot_free``, ``slot_index``
     -
     -
   * - ``root``
     - ``ykp_rootgen``
     - ``ykp_corr``
     - ``bin``, ``bin_valid``
     -
     - ``prep_ready``
   * - ``root``
     - ``ykp_corr``
     - ``ykp_rootgen``
     - ``prep_root``, ``prep_short``, ``prep_valid``, ``start``
     -
     -
   * - ``rpt_ctl``
     - ``ykp_host``
     - ``ykp_rpt``
     - ``cell_abort``, ``rd_index``, ``ring_base``
     -
     - ``ring_log2``
   * - ``rpt_ctl``
     - ``ykp_rpt``
     - ``ykp_host``
     - ``axi_error``, ``dropped``, ``wr_index``, ``written``
     -
     - ``wr_pending``
   * - ``sched_ctl``
     - ``ykp_host``
     - ``ykp_sched``
     - ``cell_abort``
     - ``weight``
     -
   * - ``sched_ctl``
     - ``ykp_sched``
     - ``ykp_host``
     - ``expired``
     -
     - ``owed``
   * - ``slot``
     - ``ykp_host``
     - ``ykp_sched``
     - ``cfg``
     - ``root_data``
     -
   * - ``slot``
     - ``ykp_host``
     - ``ykp_det``
     - ``cfg``
     -
     -
   * - ``slot``
     - ``ykp_sched``
     - ``ykp_host``
     - ``root_cell``, ``root_pos``, ``root_slot``
     -
     -
   * - ``work_item``
     - ``ykp_sched``
     - ``ykp_corr``
     - ``item``, ``kill``, ``kill_cell``, ``kill_slot``
     -
     - ``valid``
   * - ``work_item``
     - ``ykp_corr``
     - ``ykp_sched``
     -
     -
     - ``ready``


A path that runs from one link to another through a unit with no register on the way crosses two links, and it has only what the unit's input and output budgets leave between them: 2.2 ns from a registered member to a registered member, 0.7 ns from a registered member to a member with logic on both sides, and nothing from one member with logic on both sides to another. Such paths are listed in the known issues where they do not fit.

Units
-----

The sections below are given per unit in pipeline order.

.. include:: frontend.rst

.. include:: fft.rst

.. include:: rootgen.rst

.. include:: correlator.rst

.. include:: detector.rst
