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
   * - ``ul_regs``
     - register map, reset values, W1C, strobes, ``pslverr`` and an access in the first cycle after reset
   * - ``ulcost_tb_full_band``, ``ulcost_tb_small_items``
     - the per-item fixed cost over the read beats without backpressure, against the budgets of 600 and 300 cycles

Not built yet: the throughput cases (a) and (b) over 40 subframes, the isolation case, an abort at every pipeline stage with slow memory and re-enable with new rings, and a reset in mid-traffic with bursts in flight on both channels.

Proofs, coverage and mutants
----------------------------

``make formal`` proves the scheduler's deficit and join-wait bounds without bound (``ykp_ul_sched_deficit``, at four resource blocks per quantum) and that no grid read is issued without room for all its beats in the return buffer, to depth 17 (``ykp_ul_rd_credit``, a 32-beat buffer and items of 1 and 2 resource blocks). ``ykp_ul_rd_abort`` checks to depth 32 that no grid read of a cell is chosen while its abort is high (a 12-beat buffer, items of one resource block, no host fetches, every stream ready). The writer's sequence harness ``ykp_ul_wr_seq`` checks to depth 20 that the write index moves only onto a slot written OKAY with a newer record, that no sequence number is seen before its production, that the records seen are numbered 0, 1, 2 and so on while none is dropped or lost, and that nothing is lost or duplicated when the cell is idle. Its cover task reaches an error response, a drop and a rewrite within 24 steps. A record seen after a loss lies about 29 steps deep, beyond what the cover solver finished, so a witness task asserts that it never happens and must find a trace that breaks the assertion within 40 steps, with cell 0 alone, skip notes, a memory that takes every write at once and software that reads every record at once.

The drain after an abort (``rd_busy`` low within the return buffer's beats plus six cycles of ready streams once no read or fetch of the cell is open) is asserted in the reader's checker in simulation only. The solver did not finish the first step at which the harness can reach that bound, in bounded or unbounded mode. The writer's drain after an abort is not proved. The bound checkers of the scheduler, reader and writer carry concurrent assertions of the deficit bound, the credits, the abort rules of the reader, the sequence steps and the ring write index, which run in every simulation.

``make coverage`` measures line and branch coverage of the uplink RTL under Verilator over the uplink tests and the cover points of ``dv/ul/tb/ykp_ul_tb_cover.sv`` (every L and G, hopping, shortening, extended CP, phase lists, each error row, an abort with each unit busy, a full ring). ``make mutants`` runs the rows of ``dv/ul/mutants/mutants.tsv`` that its README lists. ``make accuracy-ul`` runs 1,000 generated allocations against the floating-point model outside CI (``dv/ul/README.rst``).
