Scheduler
=========

The scheduler (``ykp_ul_sched``) turns the descriptors of both cells into items, one per allocation and slot, and decides which cell's item goes to the pipeline next. Records that do not pass through the pipeline (skipped and expired items, summaries and descriptor errors) go straight to the writer as notes. The scheduler contains one sequencer per cell (``ykp_ul_sched_cell``) and the arbiter (``ykp_ul_sched_arb``). ``ykp_ul_sched`` itself holds the allocation lookup port, the item register that drives ``item``, the note select and the release register. What is seen at the block's ports is specified in the interface specification.

Descriptors and their states
----------------------------

Each cell keeps the descriptors it holds in a queue of two, in fetch order. The head is the descriptor whose entries are being produced and the second is the one fetched ahead. ``desc.ready`` is high while the queue of the offered cell has room, which is always the case because the host holds at most two descriptors per cell. The head goes through these states:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - state
     - meaning
   * - idle
     - no descriptor held
   * - start
     - a new head, for one cycle. The allocation and slot counters and the record counts are cleared and the budget is started if it is not running yet
   * - lookup
     - the allocation of the next entry is requested from the host
   * - wait
     - the lookup is on its way, two cycles
   * - candidate
     - the entry is held, either as an item for the arbiter or as a skip note
   * - summary
     - every entry is done and the summary note is offered
   * - error
     - an invalid descriptor, whose error note is offered

The entries of a descriptor are its allocations in table order, slot 0 before slot 1, two per allocation. For each entry the sequencer looks up the allocation again, so it keeps no allocation record of its own. An entry of a valid allocation becomes an item. An entry of an invalid allocation becomes a skip note with status bit 0, and this takes precedence over expiry. After the last entry the head moves to summary, and the head leaves the queue in the cycle its summary or error note is taken.

Items
-----

An item carries the descriptor's tag, grid address, stride and CP, and the allocation's size, layers, spacing, smoothing length, shortening flag and output addresses. The first resource block, cyclic shifts, root, N_ZC and phase list are those of the item's slot. ``occ_neg`` is the allocation's OCC field in slot 1 and zero in slot 0. Every field stays unchanged from the grant until ``fire``.

An item is issued when the arbiter grants it into the item register, and this is when ``NOISE_FLOOR`` is sampled. The sequencer then goes on to the cell's next entry while the item waits there for ``fire``, so the next candidate is usually ready when the item register empties. An issued item is not subject to expiry any more. It is withdrawn from the item register, and ``item.valid`` falls, only when its cell is aborted.

Allocation lookups
------------------

The two sequencers share the lookup port. A lookup is registered before it reaches the host, and one is made per cycle. When both cells want one, the cell not served last goes first. The answer returns on ``alloc.rsp_*`` two cycles after the request and is routed to the cell that asked. A lookup takes four cycles from the sequencer's request to its candidate.

Arbitration
-----------

The arbiter is an interleaved deficit-weighted round robin. An item costs its number of resource blocks, 1 to 100, and a cell's quantum is 100 times its ``WEIGHT`` (a weight of 0 counts as 1). A cell is eligible when its sequencer holds an item candidate, ``ctl.abort`` of the cell was low in the previous cycle and its budget has not run out. A cell that was eligible at the last decision is a member of the round.

A cell is held while its head is in summary or error and its next descriptor is held or is handed over, for at most 32 cycles. A held member keeps its place and its credit, so that the cell does not start a new round each time it moves from one descriptor to the next. The limit keeps a summary note that the writer does not take from holding back the other cell for longer.

The arbiter works on registered copies of the eligible cells, the aborts and the weights, so ``WEIGHT`` is seen one cycle after the register changes. A decision is taken in a cycle where the item register is empty, neither sequencer is in start, lookup or wait, no ``ctl.abort`` bit rises and the eligible cells are the same as in the previous cycle. The second condition keeps a cell that is only fetching its next candidate from counting as not eligible, which would cost it its place in the round. It delays a decision by at most five cycles. The third and fourth keep the abort input and the sequencers off the path to the credits, and the fourth delays a decision by one cycle after the eligible cells change. In a decision cycle:

1. A held member keeps its credit and stays a member. Every other cell that is not eligible has its credit set to zero and leaves the round.
2. When a cell is eligible but not a member, it joins, and a new round starts: every eligible cell has its credit set to its quantum.
3. If one or more eligible cells have credit of at least the cost of their candidate, one of them is granted and pays the cost. When both can pay, the cell not granted last wins.
4. Otherwise, if a held member is away, nothing changes in that cycle, and the decision waits for it to return or to stop being held.
5. Otherwise every eligible cell adds its quantum and nothing is granted in that cycle.

Credit never falls below zero and never exceeds the last quantum set or added plus 99, at most 1,599. A cell that joins waits for at most one item of the other cell, because a join gives both cells their quantum, every quantum covers any item, and rule 3 alternates while both can pay. With equal weights the cells alternate item by item. With unequal weights they alternate while both have credit, and the cell with the larger weight then takes the rest of its quantum. While one cell is held, the other goes on spending its own credit, so an equal-weight cell can be granted twice in a row across the other cell's descriptor boundary.

The unit testbench of the host and the scheduler (``dv/unit/ul_ctl``, the Makefile's unit rule ``unit_ul_ctl``) posts eight descriptors of 16 allocations of 10 resource blocks for each cell at weights 1 and 3 and counts the resource blocks issued until one cell reaches 1,500. It requires the heavier cell to have at least twice the lighter cell's count and the lighter cell at least 300. Seeds 1 to 5 gave 500 and 1,500, exactly the shares of the weights.

A cell whose next descriptor is neither held nor handed over, or whose entry is a skip note, is not eligible and leaves the round, as in any deficit round robin. A cell held longer than 32 cycles leaves it as well and joins again when it returns.

The credit bounds, the zero credit of a cell that was neither eligible nor held, the credit kept by a held member, the wait of a joining cell, the rule that rule 4 applies only while a held member is away and the rule that only an eligible cell is granted are proved by SymbiYosys on the arbiter alone (``formal/ykp_ul_sched_deficit.sby``), with a resource block unit of 4 in place of 100, costs of 1 to 4, all weights 0 to 15 and any pattern of held cells. The engine is abc pdr and the proof is unbounded. The wait is counted in decisions that are not skipped by rule 4. The same properties, apart from the unit and rule 4, are concurrent assertions in ``ykp_ul_sched_chk``.

Budget and expiry
-----------------

Each cell has one budget counter, owned by the descriptor that is issuing items. It is loaded from ``BUDGET`` when that descriptor becomes active and then counts down once per cycle to zero. A descriptor becomes active in its start cycle if it becomes the head of an empty queue, or in the cycle after the previous head reaches summary or error if it was fetched ahead. An invalid descriptor never loads the counter.

When the counter is zero, every later entry of the descriptor is a skip note with status bit 3, except the entries of invalid allocations, which keep status bit 0. The item in the item register is issued and completes normally. A candidate that was eligible in one cycle and finds the budget run out in the next becomes an expired note. The summary has status bit 3 when at least one entry expired.

Notes and their order
---------------------

A note of a cell is offered only when the item register holds no item of that cell. The writer orders each cell's records by arrival, so a note never overtakes an item of its cell that has been issued but has not yet moved on ``fire``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - kind
     - fields
   * - ``NoteSkip``
     - tag, allocation, slot, ring index, status bit 0 (invalid allocation) or bit 3 (expired)
   * - ``NoteSummary``
     - tag, ring index, status bits 3 and 4, and the counts of items that moved on ``fire``, expired, were invalid and were aborted
   * - ``NoteDescError``
     - tag, ring index, status 1

The aborted count is twice the allocation count minus the other three, so it covers every entry that was neither issued nor noted, including an item withdrawn from the item register. An item that moved on ``fire`` counts as processed even if the pipeline later stops it for an abort.

Both cells share ``note``. The select offers the note of one cell, and after a note is taken the other cell goes first. When the offered note is not taken and the other cell has a note, the other cell's note is offered in the next cycle, so a cell whose note is refused waits on its own and never holds up the other cell. ``note.valid`` therefore stays high, but ``note.note`` can change to the other cell's note before a handshake. A note of one cell is never changed while it is offered, apart from status bit 4 of a summary, which is set from the first cycle of an abort.

A descriptor slot is returned to the host on ``desc.release_*`` one cycle after its summary or error note is taken.

Abort
-----

While ``ctl.abort[c]`` is high:

- an item of the cell in the item register is withdrawn, and no item of the cell is granted or moves on ``fire``;
- the sequencer drops its candidate or lookup, and a skip note that is offered is dropped without being taken;
- the head goes to summary, and its summary has status bit 4 and counts the entries not done as aborted;
- a descriptor fetched ahead, or handed over during the abort, goes through start straight to summary, with every entry counted as aborted;
- an invalid descriptor still produces its error note, and a summary already offered is still produced, with status bit 4.

``ctl.sched_busy[c]`` is high while the cell holds a descriptor, its sequencer is not idle or the item register holds an item of the cell. It falls in the cycle after the last summary of the cell is taken. An aborting cell's notes wait only for the writer, so the scheduler's part of the abort ends within a few cycles of the writer taking the summaries.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - path
     - cycles
   * - ``desc`` handshake to the first lookup at ``alloc.req_valid``
     - 3
   * - lookup request of a sequencer to its candidate
     - 4
   * - grant to ``item.valid``
     - 1
   * - note taken to ``desc.release_valid``
     - 1
   * - abort at ``ctl.abort`` to ``item.valid`` falling for the cell
     - 0
