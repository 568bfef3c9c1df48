Scheduler and report writer
===========================

The scheduler (``ykp_sched``) turns captured occasions into work items for the shared correlator and decides which cell's item runs next. The report writer (``ykp_rpt``) takes the records of both cells, numbers them and writes them to the report rings over the AXI write channels. What is seen at the block's ports is specified in the interface specification. This document gives the behaviour inside those rules that verification depends on.

Scheduler
---------

The scheduler is built from an occasion table (``ykp_sched_occ``), one item generator per cell (``ykp_sched_gen``), the arbiter (``ykp_sched_arb``) and, in ``ykp_sched`` itself, the root list port, the end sequencer, the PDP buffer allocation and the output register that drives ``item``.

Occasion tracking
~~~~~~~~~~~~~~~~~

The table has one record per cell and descriptor slot, eight in all, because a slot identifies its occasion from capture until the detector returns it. A record holds the state, the end status, the half and exponents of each repetition, the largest exponent, the budget counter and two flags per repetition for transforms still owed by the FFT.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - state
     - meaning
   * - idle
     - no occasion in the slot
   * - open
     - at least one repetition transformed, capture still running
   * - wait
     - ``CapDone`` received, budget running, a repetition still with the FFT
   * - queued
     - every repetition in CORRELATE, in the cell's processing queue
   * - ending
     - end decided, kill and ``ItemEnd`` token not yet sent
   * - closed
     - token sent, waiting for ``slot_free`` from the detector

Capture events and transform results each enter a register of one entry. From the second cycle after reset ``fft_done.ready`` is high, and so is ``cap_evt.ready`` except in a cycle in which the capture register holds an event and a transform result is taken. One event is taken from the registers per cycle: a transform result in the cycle after its transfer, and a capture event in the first cycle after its transfer in which no transform result is taken. A transform result therefore goes ahead of every capture event not yet taken, including one transferred in the same or an earlier cycle. An event updates the record at the end of the cycle in which it is taken. The first ``fft_done`` for an idle slot opens it. ``CapDone`` moves an idle or open record to wait and loads the budget counter from the slot's ``budget``. A record in wait whose repetitions are all transformed (one, or two when ``two_reps`` is set) is queued in the next cycle.

Processing queue
~~~~~~~~~~~~~~~~

Each cell keeps a queue of two occasions in the order in which they became ready. Within a cell the FFT serves halves in order of arrival, so this is also capture order. Only the head generates items. The generator reports the grant of an occasion's last item one cycle later, and the occasion leaves the queue in that cycle, or in the cycle it ends early. Its generator takes no new head in that cycle. A ready occasion joins the queue when the queue held at most one occasion at the start of the cycle. When an occasion is ready while two are queued and neither of them ends in that cycle, the head expires, and the new occasion joins in the next cycle. ``fft_done.corr_busy[c]`` is high while cell c has a queued occasion.

Item order
~~~~~~~~~~

A generator enumerates the head occasion root by root in root-list order. Within a root it runs antenna 0 to 3 and, for each antenna, repetition 0 then 1. The first item of a root has ``first`` set and the last has ``last`` set. Every item carries ``root_exp`` equal to the largest exponent e_max over the occasion's antennas and repetitions and ``align_shift`` = e_max minus the exponent of its own antenna and repetition, so ``align_shift`` lies in 0 to 63. The physical root is read from the slot's root list through ``slot.root_*`` once per root. A generator holds one candidate item, and the output register holds the next item for the correlator, so one item is always offered ahead of the one being transformed.

Arbitration
~~~~~~~~~~~

The arbiter is an interleaved deficit-weighted round robin. Credit is counted in quarter quanta. A 1,024-point item costs 4 (``CostLong``) and a 256-point item costs 1 (``CostShort``). A cell's quantum is 4 times its ``WEIGHT`` (a weight of 0 counts as 1).

A cell is eligible when its generator holds a candidate and, for the first item of a root, one of the cell's two PDP buffers is free. A cell whose candidate is the first item of a root while both of its PDP buffers are busy is waiting: it has work, and only its own buffers hold it back. A cell is in the round from a decision cycle in which it is eligible until the next decision cycle in which it is neither eligible nor waiting. A decision is taken in a cycle where the output register is empty or being emptied, no end token is being loaded and neither generator is still reading its root list. In a decision cycle the arbiter acts as follows.

- A cell that is neither eligible nor waiting has its credit set to zero.
- An eligible cell that is not in the round joins. A join starts a new round, in which every eligible or waiting cell has its credit set to its quantum.
- A cell can pay when it is eligible and its credit is at least the cost of its candidate. If a cell can pay, one is granted and pays the cost. When both can pay, the first of these rules that separates them decides: a cell that joined in an earlier decision cycle and has not been granted since, a joining cell, the larger credit (on a join, the larger weight), the cell not granted last.
- If a cell is eligible but none can pay, every eligible cell adds its quantum, and so does every waiting cell whose credit is below the cost of its candidate. Nothing is granted in that cycle.
- A waiting cell is never granted, and it keeps its credit unless a join or the rule above changes it.

Credit therefore never falls below zero and never exceeds the quantum last set or added plus 3, at most 63. A joining cell can always pay, so it is granted in the decision cycle in which it joins, or in the next one when both cells join together. It waits at most for the item already in the output register and one item of the other cell. The cell that was already running also restarts at its quantum, because its credit at that moment depends on how far it had spent its own round. A cell whose first item waits for a PDP buffer after a time without work is not yet in the round, so it joins when the buffer comes back.

While both cells have work, the cell with more credit is granted, so the two credits fall toward each other, both cells run out of credit in the same round and they replenish together. Each round therefore gives each cell its quantum, and a cell of weight w1 against w2 receives w1/(w1 + w2) of the correlator. With equal weights and items of one size, two eligible cells alternate item by item. A cell that waits for its own PDP buffer keeps its credit and its place while the other cell is granted and spends its own credit, so the waiting cell comes back with the larger credit and is granted ahead of the other cell until their credits meet. A cell that cannot use its share alone, such as one with short roots whose two PDP buffers cannot cycle as fast as its items are transformed, therefore receives what it can use and the other cell takes the rest, except that each time its buffer comes back the items already granted to the other cell run first.

A cell with little credit waits while the other cell spends its credit down to the same level, so the longest wait is longer than under plain alternation. An eligible cell is granted within 120 decision cycles.

The choice between two payers compares the credit registers, or the weights on a join, so the compare runs beside the payment test and not behind the credit update.

PDP buffers
~~~~~~~~~~~

Each cell has two PDP buffers. The first item of a root takes the lower-numbered free buffer at its grant, and every item of the root carries that buffer in ``pdp_buf``. A root is open from the grant of its first item to the grant of its last. A root whose last item was granted is completed by the correlator even if its occasion is killed later, and its buffer is returned by ``recycle.buf_free``.

An open root of a killed occasion never reaches the detector. Its buffer is returned in the cycle of ``item.kill``, so the first item of another root can take it from the next cycle. This is safe because the correlator stops writing the killed root's buffer after the kill cycle. The end sequencer kills an occasion only when the output register holds none of its items, so the open root's last item can no longer be granted. After an expiry the next occasion of the cell therefore starts without waiting for the detector to return the slot.

Budgets and expiry
~~~~~~~~~~~~~~~~~~

The budget counter of a record starts at ``budget`` in the cycle after ``CapDone`` is taken and counts down once per cycle while the record is in wait or queued. When it reaches zero the occasion expires. An occasion also expires when ``CapReclaim`` names one of its halves, or when a third occasion of its cell becomes ready while it is the oldest queued. A reclaim that names a half of an occasion still in capture expires it when its ``CapDone`` arrives. The counter stops when the last item of the occasion is granted. The report of that grant, one cycle later, takes precedence over a budget or a reclaim of the same cycle, so an occasion whose items were all issued always ends with status ok. Each expiry pulses ``ctl.expired`` for its cell once, in the cycle its token is loaded.

Ending an occasion
~~~~~~~~~~~~~~~~~~

Every occasion ends exactly once, with the status below, and its end is then carried out by the end sequencer, one occasion at a time, alternating between the cells.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - cause
     - status
     - records in state
   * - last item of the occasion granted
     - ok
     - queued
   * - budget, reclaim or third ready occasion
     - expired
     - wait, queued
   * - ``ctl.abort`` of the cell
     - aborted
     - wait, queued, or ending with status ok
   * - ``CapAborted``
     - aborted
     - idle, open
   * - ``CapIncomplete``
     - incomplete
     - idle, open
   * - ``CapOverrun``
     - overrun
     - idle, open

For status expired or aborted the sequencer first waits until the output register holds no item of the occasion, then pulses ``item.kill`` with the cell and slot, and loads the ``ItemEnd`` token into the output register no earlier than the next cycle. For the other statuses it loads the token once the occasion's last item has left the output register. The token carries the status, the occasion's ``short_seq`` and e_max in ``root_exp`` (zero when no transform of the occasion was reported). An end token takes the output register ahead of a granted item.

Abort
~~~~~

While ``ctl.abort[c]`` is high, every record of cell c in wait or queued ends as aborted, and so does an ok end whose token has not yet been sent. Occasions still in capture end when the front end's ``CapAborted`` arrives. A ``CapDone`` that arrives during the abort ends its occasion at once. The other cell's items keep flowing. An occasion whose ok token was already sent before the abort still has its summary marked aborted by the report writer (see Intake and sequence numbers).

Half release
~~~~~~~~~~~~

The correlator may still read a half while the killed or last item of its occasion is in the IFFT, so halves are freed when the detector returns the slot (``recycle.slot_free``), after the occasion's token has passed the correlator. A transform that an ended occasion still has with the FFT is recorded as owed, and its half is freed when its ``fft_done`` arrives, whether or not the slot has been returned in the meantime. The owed repetitions are known exactly. ``CapDone`` hands every repetition to the FFT, so an occasion that ends after it owes each repetition not yet reported. ``CapIncomplete`` and ``CapAborted`` carry in ``handed`` the repetitions whose transform job was queued before the capture closed, and the occasion owes those of them not yet reported. ``CapOverrun`` and the refused and armed occasions hand nothing. An owed flag is cleared only by its ``fft_done``, never by a time-out.

Within a cell the FFT returns transforms in the order of their jobs, so an owed transform always arrives before any transform of a later occasion in the same slot and repetition, and ``fft_done`` is matched to the owed flag first. ``ctl.owed[c]`` is high while any occasion of cell c owes a transform.

One pending free is picked per cycle, from the halves in CORRELATE that the front end does not take in that cycle (``half.fe_take``) and that are not being freed, and it is issued on ``half.sched_free`` from a register in the next cycle, when the half is still in CORRELATE. The pending flag is cleared when the free is picked, so a half is freed once. A pending free is dropped if the half is found FREE or in CAPTURE. A reclaimed half is removed from its record, so it is never freed by the scheduler.

Report writer
-------------

Intake and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Records from the detector and the host are registered and reach the cell's intake one cycle later. A summary record from the detector with status complete (0) whose cell has ``ctl.cell_abort`` high in the cycle it is offered is registered with status aborted (2). Its other fields are kept. A cell takes up to two records per cycle. When the detector and the host deliver records for one cell in the same cycle, the detector's record takes the lower sequence number. Every record that reaches the intake takes the cell's next 16-bit sequence number, whether it is kept or dropped.

``rec.host_ready`` is high out of reset when the host register is empty, no drop pulse is owed and neither cell's intake stage holds two records. It is therefore low for at least the cycle after each accepted host record.

Report queues and the ring full test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each cell has a queue of 68 records. A record stays in it until its write is answered, so with four writes outstanding the queue still holds a root with 64 detections and its summary. The intake keeps a record when the queue has room and the ring is not full. The ring test counts every record already kept and not yet written or lost. With ``used`` = (records kept since reset) − (records lost to error responses) − ``RRING_RD`` modulo 2^16 and a ring of 2^L records (L = ``RRING_LOG2`` clamped to 12), the first record of a cycle is kept when ``used`` < 2^L and the second when ``used`` + 1 < 2^L. ``used`` is held in a register that is updated every cycle from the kept and lost records and the registered ``RRING_RD``, so a write of ``RRING_RD`` reaches the test in the second cycle after its access phase. The ring mask is registered from ``RRING_LOG2`` as well. A second record is never kept when the first was dropped. A dropped record pulses ``ctl.dropped`` once, at most one cycle late, and makes the cell's overflow flag pending in the cycle of the drop.

The queue is built from three parts, in order:

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - part
     - records
     - role
   * - intake stage
     - 2
     - registers that take up to two kept records per cycle and pass one per cycle to the memory
   * - queue memory
     - 64
     - ``ykp_ram_2p`` of 64 words of 218 bits
   * - output buffer
     - 4
     - registers fed by reads of the memory, which hold each record until its write is answered; the oldest record not yet written is offered to the writer

The queue is full when it holds 68 records, counting records in the stage, in the memory, in the output buffer and read from the memory but not yet arrived. The memory is read whenever it holds a record and the output buffer, with the reads in flight, has room. When the memory holds 64 records and is not read, the output buffer is full, so a queue of 68 never overflows the memory. The host waits while a stage holds two records, so a stage never needs a third. A kept record reaches the head of an empty queue five cycles after it reaches the intake.

A memory word holds only the bits that some record type uses: the type in 2 bits (types 1 to 3), the sequence number, subframe and tag, bits [47:0] of word 1 and all of words 2 and 3. The cell number and the overflow flag are added when the record is written. Word 1 bits [63:48] are written as zero.

Word 0 of a written record holds the type in [7:0], overflow in [8], cell in [9], sequence in [31:16], subframe in [47:32] and tag in [55:48], with the sequence number fixed at the intake and the overflow flag taken when the write is issued (see Overflow flag). Words 1 to 3 are ``payload[0]`` to ``payload[2]`` of the record.

AXI writes
~~~~~~~~~~

One burst is in progress at a time. A burst starts when both the AW and the W channel are idle and a cell offers a record. A cell offers the oldest record of its output buffer that has not been written when it has fewer than four writes without a response, no response of its own is taken in that cycle, no answer of a write to be made again is owed and its issue index did not move in the previous cycle. When both cells offer one, the cell not written last is taken. ``awvalid`` and the first ``wvalid`` rise in the same cycle, and the four beats follow as ``wready`` allows. The issue index is ``RRING_WR`` plus the writes of the cell without a response, and a record is written at ``RRING_BASE`` + 32 × (issue index mod 2^L). The address is registered from the issue index, which is why a cell waits a cycle after the index moves. The cells' writes overlap, so one cell's slow responses never hold the other's records, and at a latency of L cycles a cell writes about four records every L cycles.

Write responses
~~~~~~~~~~~~~~~

Responses of a cell answer its writes in order, so each answers the oldest write without a response. An OKAY response advances ``RRING_WR`` of its cell by one, pulses ``ctl.written`` and frees the record's entry in the output buffer. Any other response leaves ``RRING_WR`` where it is, pulses ``ctl.axi_error``, frees the entry and removes the record from the ring count. The other writes of the cell without a response are then owed as skipped answers: the issue index returns to ``RRING_WR``, the next responses of the cell, one per skipped write, change nothing, and when the last of them has arrived the records are written again from the oldest entry on. Both pulses come one cycle after the response. ``ctl.wr_pending[c]`` is high while cell c has a record in its intake register or queue, a write without its response, a skipped answer still owed or an owed drop pulse, so the host sees a record as pending from the cycle after the detector pushes it. The host holds an abort of the cell until it is low.

Overflow flag
~~~~~~~~~~~~~

Each cell holds its overflow flag in one register, which a drop sets. A write carries the flag when it is issued while the register is set or in the cycle of a drop, and each output buffer entry keeps one bit that says whether its last write may clear the flag. The bit is set at the issue from the flag that the write carries. A drop resets the bit of every entry except the one issued in the same cycle, so a flagged write that is already outstanding at a drop can no longer clear it. A counted OKAY response to an entry whose bit is set resets the register, unless a drop falls in the same cycle. An entry written again takes a new bit at its new issue.

Checkers and proofs
-------------------

``rtl/chk/ykp_sched_chk.sv`` and ``rtl/chk/ykp_rpt_chk.sv`` hold the concurrent assertions for simulation: the handshakes of ``item``, ``cap_evt``, ``fft_done``, ``rec`` and the AXI channels, one end token per occasion and no item after its token or kill, the kill ordering, frees only of halves in CORRELATE and pending in the cycle before, a ``cap_evt.ready`` that is low only behind a transform result, owed transforms set once and matched by their ``fft_done``, halves owned by a record in CORRELATE (or in CAPTURE until its reclaim event), no pending free of an owned half, the deficit bound, the kept credit of a waiting cell, the waits of an eligible and of a joining cell, the return of every root's PDP buffer before its slot, the report queue bound and the bounds of its stage, memory and output buffer, the record accounting and the overflow flag of every write. The proofs in ``formal/`` restate the central ones as single-expression assertions for SymbiYosys.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - proof
     - kind
     - property
   * - ``ykp_sched_deficit.sby``
     - unbounded (PDR)
     - for any sequence of eligible and waiting cells (never both for one cell), item sizes and weights: each cell's credit stays between 0 and the quantum it was last set to or given plus 3, never above 63, a cell that is neither eligible nor waiting in a decision cycle holds no credit afterwards, a waiting cell keeps its credit unless a join or a replenishment changes it, only an eligible cell that can pay is granted, an eligible cell waits at most 120 decision cycles, and a joining cell is granted before the other cell's second grant
   * - ``ykp_rpt_seq.sby``, task ``bmc``
     - bounded, 23 cycles from reset
     - with a queue memory of two records (a queue of six), a ring of eight records, any AXI timing and error responses, responses of a cell in the order of its writes and each after its last data beat: every record written carries the sequence number of its production order, the response that counts for each record follows the rule of the interface specification (an error response loses its record and the responses of the cell's writes raised up to its cycle are skipped), counted records come in production order without repetition, every write of a cell carries the overflow flag exactly while the flag is pending by the rule of the interface specification, every record produced is counted or dropped once the cell is idle, a cell has at most four writes outstanding, ``RRING_WR`` counts the OKAY responses that count, every write goes to the slot after ``RRING_WR`` and the writes before it and none starts while skipped answers are owed, and the queue, its stage and its memory stay within their sizes
   * - ``ykp_rpt_seq.sby``, task ``cover``
     - reachability, 32 cycles
     - a record kept while the overflow flag is pending, a write that carries the flag, such a write lost to an error response and a later counted OKAY response to a write with the flag, a counted OKAY response to a flagged write after a later drop and the next write of the cell carrying the flag, a record refused by the ring full test, an error response, an error response with a write raised behind it, a skipped response, the answer to a record written again, three writes outstanding, detector and host records for one cell in one cycle, and a full queue are reachable
