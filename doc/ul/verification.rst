Uplink equalizer verification
=============================

The uplink block is checked against one transaction-level fixed-point model and one floating-point model of the same method, both written from the documents of this folder by engineers who did not read the RTL (``dv/ul/model``). A NumPy generator builds each case's grids, descriptors, allocation tables, memory image and register script from a JSON case, the top-level testbench (``dv/ul/tb``) plays it with a 128-bit AXI4 memory model and an APB host model, and a checker compares every output word and record with the fixed-point model. The file formats and the checker's rules are described in ``dv/ul/README.rst``. Every test starts the design from a random two-state value drawn from its seed, and every run carries the bound checkers and the memory model's protocol checker (bursts within 4 KB, handshakes held, lengths and last beats, write data never ahead of its address).

Unit tests
----------

The hardest units have benches of their own (``dv/unit``), each against an independent NumPy implementation of the unit's document:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - bench
     - checks
   * - ``ul_ref``
     - every base-sequence value bit for bit against the specified index arithmetic and within 14 LSB of the formula of TS 36.211 section 5.5.1, phase lists of 1 and 2 resource blocks, backpressure and an abort
   * - ``ul_chest``
     - every slope, figures and channel beat of the estimator bit for bit, noiseless delays at every G, four layers with OCC, two UEs 20 dB apart, S of 3 and 15, gaps and backpressure
   * - ``ul_mmse``
     - every weight beat and mean gain bit for bit, random, correlated, weak, rank-one and zero-layer channels, W·A = H^H and g within the error budget of the floating-point solution, the group rate and latency, a reset and an abort in mid-traffic
   * - ``ul_eq``
     - every output beat, address and burst flag bit for bit, 1 to 100 resource blocks, every G, both slots and CP types, shortened items, a reset and an abort in mid-traffic
   * - ``ul_rd``
     - every grid burst, beat, pass and read status against a Python model of the read order, 4 KB splits, interleaved read IDs, read errors, aborts and a reset
   * - ``ul_wr``
     - every record against the interface rules, sequence numbers, drops and losses, 4 KB splits, output and record write errors and aborts

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - tests
     - what they show
   * - ``ul_layers1`` to ``ul_layers4``, ``ul_spacing6``, ``ul_smooth``
     - 1 to 4 layers, every G, S of 3 and 15, against the fixed-point model
   * - ``ul_delay_every_g``, ``ul_separation_4layers``, ``ul_separation_mu``
     - noiseless pure delays at every G (the slope's reference point), four layers at a common 0.5 µs, two UEs 20 dB apart
   * - ``ul_hopping``, ``ul_shortened``, ``ul_extended_cp``, ``ul_phase_lists``, ``ul_edges``, ``ul_occ``
     - frequency hopping, a shortened and an unshortened allocation in one subframe, extended CP, 1 and 2 resource blocks, resource blocks 0 and 99, OCC
   * - ``ul_cross4k``, ``ulslow_cross4k``
     - grids and output buffers placed so that reads and writes cross 4 KB, also at a memory latency of up to 1,000 cycles
   * - ``ul_two_cells``, ``ul_invalid``, ``ul_mu_mimo``, ``ul_level_high``, ``ul_silent``, ``ul_axi_errors``
     - both cells, invalid descriptors and allocations, MU-MIMO, inputs near full scale, an allocation with no UE transmitting, error responses placed by the case
   * - ``ul_tb_full_band``, ``ul_tb_mixed``, ``ulreset_tb_mixed``, ``ulvl_layers2``
     - a full-band four-layer item, two cells of mixed allocations, the same with a reset in mid-traffic and the whole case again from the first cycle after it, and one case under Verilator
   * - ``ul_err_grid``, ``ul_err_output``, ``ul_err_record``, ``ul_err_fetch``, ``ul_err_table``
     - each row of the error table of the interface specification, checked against the specification and, from the recorded outcomes, against the model
   * - ``ul_abort``, ``ul_ring_full``, ``ul_budget``, ``ul_desc_held``
     - an abort in mid-traffic with the other cell running, a full report ring, budget expiry, and the descriptors held in ``STATUS``
   * - ``ul_err_grid_data``
     - a decode error on one data burst of pass 3
   * - ``ul_abort_pass1``, ``ul_abort_pass2``, ``ul_abort_weights``, ``ul_abort_output``, ``ul_abort_fetch``
     - an abort of cell 0 at a memory latency of up to 1,000 cycles while a 48-resource-block item reads its DMRS in pass 1 or pass 2, reads its data in pass 3 while the weights are computed, or writes its first output burst, or while its second descriptor is being read, which must then stay unconsumed. Every abort finds reads or writes of the cell outstanding. The completion bound, the abort-done interrupt and no access of the cell after it are checked, and the cell then runs a second case on new descriptor and report rings, which must equal the model
   * - ``ul_invalid_fields``, ``ul_queue_full``
     - every invalid descriptor field and every allocation rule of the interface specification, and records dropped for a full report queue
   * - ``ul_reset_flight``
     - a reset at a cycle with read and write bursts outstanding, an APB write during the reset that must not be taken, and the whole case again from the first cycle after it
   * - ``ul_regs``
     - register map, reset values, W1C, strobes, ``pslverr`` and an access in the first cycle after reset
   * - ``ul_irq``
     - each cell's interrupt sources, enables and W1C (also without strobe 0), the sticky ``STATUS`` bits and their clearing by an enable, a lost record that leaves ``RRING_WR``, a full ring that drops a summary, so that no summary interrupt follows, and the overflow flag of the next record, with descriptors and allocations that need no grid
   * - ``ulcost_tb_full_band``, ``ulcost_tb_small_items``
     - the per-item fixed cost over the read beats without backpressure, against the budgets of 600 and 300 cycles
   * - ``ul_tp_full_band``, ``ul_tp_mixed``
     - throughput cases (a) and (b): both cells post a descriptor every 80,000 cycles for 40 subframes, one 100-resource-block four-layer allocation per cell, or 16 allocations per cell of 1 to 24 resource blocks with 1 to 4 layers, hopping and shortening, at memory latency up to 100 cycles. Every subframe's outputs and records are answered within 80,000 cycles of its ``DRING_PROD`` write, nothing expires or is dropped, and every output burst and record equals the model. The per-item fixed cost is printed
   * - ``ul_tp_isolation``
     - equal weights, cell 0 as in case (a) and cell 1 posting three 100-resource-block four-layer allocations every 80,000 cycles: cell 0 within the bound against the model, and cell 1's grants at least its share less one item over every window of grants while both cells have work
   * - ``ul_tp_isolation_mixed``
     - as ``ul_tp_isolation``, with cell 0 carrying the load of case (b): cell 0 within the bound, and cell 1's resource blocks in every span of cell 0 at least what the scheduler's rule, replayed on the same items, grants it less one item
   * - ``ul_tp_isolation_w3``
     - weights 1 and 3, cell 0 with 13 allocations of 1 to 10 resource blocks and cell 1 with three full-band allocations per subframe, nothing expiring: cell 1's resource blocks in every span of cell 0 against the replayed rule as above. Both cells fall behind, and cell 0's latency is printed and not checked, because the bound is required at equal weights only
   * - ``ulstall_tb_mixed``
     - ``ul_tb_mixed`` with ready 30 % and valid 40 % on every channel, checked against the model, where the protocol checker must see the data of at least one write burst end before its address is taken

The throughput and isolation tests measured the following in ``make test`` (seed 1, the simulator, memory latency up to 100 cycles without backpressure). The fixed cost is the time from one item's record to the next item's, less the next item's read beats, for items that did not wait for their descriptor. It is measured, not checked, in these tests.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - target
     - measured
     - test
   * - case (a): every subframe within 80,000 cycles, no drop or expiry
     - worst 33,913 cycles on cell 0 and 44,903 on cell 1, over 40 subframes each
     - ``ul_tp_full_band``
   * - case (b): every subframe within 80,000 cycles, no drop or expiry
     - worst 56,880 cycles on cell 0 and 59,883 on cell 1, over 40 subframes each
     - ``ul_tp_mixed``
   * - fixed cost of a full-band four-layer item, budget about 600 cycles
     - mean 325 and worst 480 cycles over 120 items
     - ``ul_tp_full_band``
   * - fixed cost of an item of at most 24 resource blocks, budget about 300 cycles
     - mean 265 and worst 637 cycles over 2,520 items, 937 of them over 300
     - ``ul_tp_mixed``
   * - isolation: cell 0 within 80,000 cycles
     - worst 64,622 cycles over 40 subframes
     - ``ul_tp_isolation``
   * - isolation: cell 1 at least its share less one item
     - worst shortfall 100 resource blocks (one item) over 40 spans with both cells at work; 21,300 resource blocks granted and 27 items expired
     - ``ul_tp_isolation``
   * - isolation, cell 0 at the load of case (b): cell 0 within 80,000 cycles
     - not met: 19 of 40 subframes over the bound, worst 82,184 cycles, 49 items of cell 0 expired (listed as a known issue)
     - ``ul_tp_isolation_mixed``
   * - isolation, cell 0 at the load of case (b): cell 1 at least the rule's share less one item
     - met in the 12 spans that count, 200 resource blocks in each as the rule gives, 8 of them in exactly the rule's order
     - ``ul_tp_isolation_mixed``
   * - weights 1 and 3: cell 1 at least the rule's share less one item
     - met in the 22 spans that count, 500 resource blocks in each as the rule gives, all 22 in exactly the rule's order
     - ``ul_tp_isolation_w3``

In ``ul_tp_isolation_mixed`` the first grid read of cell 0 comes up to 31,619 cycles after its posting, behind the item of cell 1 in progress and two more, and cell 0's items of at most 24 resource blocks cost 281 cycles each over their reads on average. ``ulstall_tb_mixed`` saw 2 write bursts whose data ended before their address was taken.

The share check of ``ul_tp_isolation`` cannot fail with its load. Cell 0 has two items of 100 resource blocks in a span, so even a span of cell 0's grants alone leaves cell 1 short by one item, which is the allowance. The same holds for cell 0 at the load of case (b), about 200 resource blocks. The newer isolation tests therefore replay the scheduler's rule, as ``dv/ul/README.rst`` describes, and strict priority for cell 0 would leave cell 1 two items short of it.

Every test also asserts that no port completes a transfer while ``rst_n`` is low, with ``s_apb_pready`` low in every cycle of reset and the AXI valid and ready outputs low from its second cycle.

Proofs, coverage and mutants
----------------------------

``make formal`` proves the scheduler's deficit and join-wait bounds without bound (``ykp_ul_sched_deficit``, at four resource blocks per quantum) and that no grid read is issued without room for all its beats in the return buffer, to depth 17 (``ykp_ul_rd_credit``, a 32-beat buffer and items of 1 and 2 resource blocks). ``ykp_ul_rd_abort`` checks to depth 32 that no grid read of a cell is chosen while its abort is high (a 12-beat buffer, items of one resource block, no host fetches, every stream ready). The writer's sequence harness ``ykp_ul_wr_seq`` checks to depth 20 that the write index moves only onto a slot written OKAY with a newer record, that no sequence number is seen before its production, that the records seen are numbered 0, 1, 2 and so on while none is dropped or lost, and that nothing is lost or duplicated when the cell is idle. Its cover task reaches an error response, a drop and a rewrite within 24 steps. A record seen after a loss lies about 29 steps deep, beyond what the cover solver finished, so a witness task asserts that it never happens and must find a trace that breaks the assertion within 40 steps, with cell 0 alone, skip notes, a memory that takes every write at once and software that reads every record at once.

The drain after an abort (``rd_busy`` low within the return buffer's beats plus six cycles of ready streams once no read or fetch of the cell is open) is asserted in the reader's checker in simulation only. The solver did not finish the first step at which the harness can reach that bound, in bounded or unbounded mode. The writer's drain after an abort is not proved. The bound checkers of the scheduler, reader and writer carry concurrent assertions of the deficit bound, the credits, the abort rules of the reader, the sequence steps and the ring write index, which run in every simulation.

``make coverage`` measures line and branch coverage of the uplink RTL under Verilator over the uplink tests and the cover points of ``dv/ul/tb/ykp_ul_tb_cover.sv`` (every L and G, hopping, shortening, extended CP, phase lists, each error row, an abort with each unit busy, a full ring). ``make mutants`` runs every row of ``dv/ul/mutants/mutants.tsv`` and the proofs of its two waived rows (``dv/ul/mutants/README.rst``). ``make accuracy-ul`` runs 1,000 generated allocations against the floating-point model outside CI (``dv/ul/README.rst``).
