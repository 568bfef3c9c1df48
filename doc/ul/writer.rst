Writer
======

The writer (``ykp_ul_wr``) owns the AXI4 write channel. It writes the equalizer's output bursts, turns the pipeline's results and the scheduler's notes into report records, and writes the records into each cell's report ring. It contains ``ykp_ul_wr_out`` (output burst buffer and page split), one ``ykp_ul_wr_cell`` per cell (entries, figures, record production, report queue and ring state), ``ykp_ul_wr_data`` (write data in address order) and the address arbitration in ``ykp_ul_wr``.

Output writes
-------------

Output beats are collected in a buffer of 64 beats until the burst's ``last`` beat has arrived. Only a whole burst is offered to the address channel, and a burst that crosses a 4 KB boundary is offered as two pieces. Each piece has its own address handshake, its own response, and counts on its own. The writes of a cell carry the cell as ``awid``.

Address and data are registered. Every address handshake that is granted pushes a job into a queue of four, and the data side reads the job's beats from the output buffer or the record memory, two cycles later, through a skid of four into the ``w`` register. ``awvalid`` of a burst is therefore high at least two cycles before its first ``wvalid``. ``bready`` is high in every cycle after the first one out of reset.

The two cells take turns on the address channel. Within a cell, an output piece and a record write take turns when both are ready. A cell issues a write only if its response list of 16 entries has room. A cell whose write responses are held back keeps its bursts in the shared output buffer and can stall the pipeline for both cells.

Entries and figures
-------------------

Each cell keeps its entries in order in a queue of 16. An entry is a fired item of the cell (``ykp_ul_item_if``) or a note (``ykp_ul_note_if``). A cell holds at most four fired items whose records are not yet produced, and ``wr_ready`` is low for it at that limit. If an item and a note of one cell arrive in the same cycle, the note waits.

The estimator's, weight unit's and reader's beats (``est``, ``gain``, ``rdstat``) are queued per cell, four deep. Write responses of the cell's output pieces are gathered per item: the response to the piece that carries ``item_last`` closes the item and queues its write error flag.

Record production
-----------------

The entry at the head of a cell's queue produces its record when it is ready:

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - entry
     - ready when
     - record
   * - fired item
     - ``est``, ``gain``, ``rdstat`` and the closed item are all queued
     - item record, status bit 1 from ``rdstat``, bit 2 from the write responses, noise, power, offset and gain fields
   * - fired item during an abort
     - no output write of the cell is outstanding
     - item record with status bit 4 only, zero fields
   * - skip note
     - always
     - item record with the note's status and zero fields
   * - summary note
     - always
     - summary record with the note's status, counts and descriptor index
   * - descriptor error note
     - always
     - descriptor error record with status 1 and the descriptor index

Every record produced takes the cell's next sequence number. A record is assembled in one cycle and written into the cell's record memory (16 records of four beats, beat 3 not stored) in the next three. The next record can be produced in the cycle of the third write. Events to the host are raised one cycle after production: ``item_done`` for a fired item that was not aborted, ``alloc_error``, ``read_error``, ``write_error`` and ``expired`` for an item record with the matching status bit, and ``desc_error`` for a descriptor error record.

Report queue and ring
---------------------

The report queue counts records produced and not yet written for the first time. A record produced while it holds eight is dropped. A record that finds the ring full when it is next to be written is dropped there. Each drop raises ``dropped`` and sets the overflow flag of the next record written for the cell, which is the record issued in the same cycle if there is one. The ring is full when the next write index minus ``RRING_RD`` equals the ring size. ``RRING_RD`` is registered in the writer, so a new value reaches the full test in the second cycle after its write. ``RRING_BASE`` and ``RRING_LOG2`` are registered too, and a change reaches the record address and the full test up to three cycles later, which matters only if they are changed while the cell has records to write.

Up to eight record writes of a cell can be outstanding. A record is written to slot ``RRING_WR`` plus the records in flight, and ``RRING_WR`` advances by one for each OKAY response in sequence order. ``summary_written`` is raised on that response for a summary. A record stays in the record memory until its write is answered OKAY and counted, so that it can be written again.

Record write errors
-------------------

A record write answered with an error raises ``report_error``, and the record is lost. ``RRING_WR`` stays at the failed slot. No further record of the cell is issued until every outstanding record write of the cell has been answered. A record write decided in the cycle of the error response is raised in the next cycle. It counts as one of the writes behind the error, and its record is written again with theirs. The responses in that interval do not move ``RRING_WR``. A write among them answered with an error also loses its record, and its record is skipped in the rewrite. The remaining records are then written again in order, from the failed slot on. If a lost record carried the overflow flag, the flag moves to the next record written.

Abort
-----

While ``ctl.abort[c]`` is high the writer takes every ``out``, ``est``, ``gain`` and ``rdstat`` beat of cell c and discards it. A burst of the cell still being collected is removed from the buffer, and a whole burst whose address has not been issued is skipped when it reaches the head. A piece whose address was issued is completed with its data. Queued figures of the cell are cleared, and every fired item of the cell produces an aborted record once the cell's output writes already issued have been answered. Notes keep producing their records. ``wr_busy[c]`` is high while the cell has entries, figures, records stored, writes outstanding or output beats in the buffer.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - parameter
     - default
     - meaning
   * - ``OutBeats``
     - 64
     - output burst buffer in beats
   * - ``EntryDepth``
     - 16
     - entries per cell
   * - ``ItemLimit``
     - 4
     - fired items per cell without a record, and depth of the figure queues
   * - ``QueueRecords``
     - 8
     - report queue per cell
   * - ``RecordWrites``
     - 8
     - record writes outstanding per cell
   * - ``RespDepth``
     - 16
     - writes outstanding per cell

``QueueRecords`` + ``RecordWrites`` must be a power of two.

Verification
------------

The unit testbench (``dv/unit/ul_wr``) draws a script of 400 entries over both cells (items with one to eight output bursts of 3 to 12 beats placed so that many cross 4 KB, skip notes, summaries and descriptor errors) and drives it against a memory model with random ready signals, responses reordered between the IDs with latency up to 150 cycles, and injected errors on output and record writes. A software model advances ``RRING_RD`` with random lag and reads each record when ``RRING_WR`` passes it. Every record is compared with the one computed from its entry, sequence numbers must increase, and every sequence number must be seen, dropped or lost. Output data is compared at the end. The bench aborts cell 1 up to three times. The checkers ``ykp_ul_wr_chk`` and ``ykp_ul_wr_cell_chk`` are bound in every run. The formal harness ``formal/ykp_ul_wr_seq`` checks, with notes only and two records of queue and two writes in flight per cell, that ``RRING_WR`` steps one slot at a time onto a slot written OKAY with a newer record of the cell, that no sequence number is seen before it is produced, that records are seen numbered 0, 1, 2 and so on while none is dropped or lost, and that seen, dropped and lost records add up to the records produced whenever the cell is idle. It is a bounded proof of 20 cycles from reset. A witness task of the same harness finds a record written OKAY and seen after a lost one, at step 29.
