Host and queues
===============

The host unit (``ykp_ul_host``) holds the register file of the uplink equalizer, fetches descriptors and allocation tables for both cells, checks every field, stores the allocation records and hands each descriptor to the scheduler. It also runs the per-cell abort and forms the interrupts. It contains the APB register file ``ykp_ul_host_regs``, the fetch engine ``ykp_ul_host_fetch`` with the allocation checker ``ykp_ul_host_check``, and the allocation store, a ``ykp_ram_2p`` of 64 records. Register fields and the descriptor, allocation and record layouts are given in the interface specification and are not repeated here.

Register access
---------------

Every APB transfer completes in its access phase without wait states. The address is decoded in the setup phase, and the read data and ``pslverr`` are registered at the end of it, so a read returns the value of the setup cycle. A write takes effect at the end of the access phase. ``pready`` follows ``rst_n``, so a transfer can complete in the first cycle after reset. An address with ``paddr[1:0]`` not zero, an address between 0x004 and 0x0FC, an offset above 0x60 in a cell block and any address from 0x300 up end with ``pslverr``.

Writes honour ``pstrb`` per byte. ``CTRL``, ``IRQ_STATUS``, ``IRQ_ENABLE``, ``DRING_LOG2``, ``RRING_LOG2`` and ``WEIGHT`` have their fields in byte 0 and act only when ``pstrb[0]`` is set. A write to a counter clears it whatever the strobes, and an event in the cycle of the clearing write leaves the counter at 1. A counter stops at 65,535. ``WEIGHT`` of 0 reaches the scheduler as 1, and ring sizes above 12 reach the fetch and the report writer as 12. Both registers read back the value written.

A write of ``CTRL`` during an abort is ignored. Otherwise bit 1 starts an abort and clears ``ENABLE``, and a write without bit 1 sets ``ENABLE`` to bit 0. ``STATUS`` bits 2 and 3 are cleared by a ``CTRL`` write that sets ``ENABLE``. A fetch read error in the same cycle wins, so the bit stays set and ``ENABLE`` is cleared.

Descriptor fetch
----------------

Each cell has its own fetch sequence. The two cells share one request register on the fetch port, and when both want it the cell not served last goes first. A request is held with its address, length and cell until the reader takes it.

A cell starts a fetch when it is enabled and not aborting, ``DRING_PROD`` differs from ``DRING_CONS``, it holds fewer than two descriptors and no fetch of its own is in progress. It takes the lower free descriptor slot in that cycle, and the slot counts in ``STATUS`` bits 5:4 from then until it is freed. The fetch then runs through these steps:

1. The descriptor is read as one beat at ``DRING_BASE`` + 16 × (``DRING_CONS`` mod 2^``DRING_LOG2``).
2. The beat is checked when it arrives. An invalid descriptor is consumed without a further read.
3. For a valid descriptor, the allocation table is read as one request of 4 × count beats at the table address. The reader splits it at 4 KB boundaries and returns the beats in order.
4. Each record is checked when its fourth beat arrives and written to the store one cycle later, together with its valid bit.
5. ``DRING_CONS`` advances and the descriptor is offered to the scheduler.

A fetch is issued only for a slot that the cell holds, so the store always has room for the table. Response beats are registered once and routed by ``rsp_cell``. The host counts the beats of each request itself and takes every beat without back pressure.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - outcome
     - effect
   * - descriptor valid, every beat OKAY
     - ``DRING_CONS`` advances, the descriptor goes to the scheduler
   * - descriptor invalid, beat OKAY
     - ``DRING_CONS`` advances, the descriptor goes to the scheduler marked as an error, and the scheduler produces its error record
   * - any beat of the descriptor or the table with an error
     - slot freed, ``DRING_CONS`` unchanged, ``ENABLE`` cleared, ``STATUS`` bit 2 and ``IRQ_STATUS`` bit 2 set, after the last beat of the request
   * - abort while the fetch is in flight
     - the remaining beats are taken and dropped, the slot is freed, ``DRING_CONS`` unchanged, and a read error is not reported

Clearing ``ENABLE`` stops new fetches only. A fetch in progress, including its table read, completes and its descriptor is handed over as usual. A write of ``DRING_PROD`` takes effect at the end of its access phase, so a fetch decision in that cycle sees the old value.

Checks
------

The descriptor and each allocation record are checked as a whole, every rule at once, so there is no order among the rules and a single broken rule makes the descriptor or the allocation invalid. A descriptor is invalid when its grid address is not 16-byte aligned, its stride is not a multiple of 16 or is below 19,200, its table address is not 64-byte aligned, its allocation count is 0 or above 16, or its CP field is 2 or 3.

An allocation is checked against every rule of the interface specification. The cyclic shift rule is checked per slot for every pair of layers below L, with the difference taken modulo 12 and compared with the allowed set of the spacing G (6 for G of 2, 4 and 8 for G of 3, 3, 6 and 9 for G of 4, and the even values 2 to 10 for G of 6). The root rules apply to both slots when N is 3 or more. Fields of layers from L up are not checked. The result is stored as ``alloc_t.valid``.

Allocation store and lookup
---------------------------

The store holds 2 cells × 2 slots × 16 allocations, each as the unpacked ``alloc_t`` of 369 bits. It is addressed by cell, descriptor slot and allocation index. The scheduler reads it on ``alloc``, and ``rsp_valid`` and ``rsp_alloc`` follow ``req_valid`` by exactly two cycles, which is the read latency of the RAM wrapper. A lookup of an allocation beyond the descriptor's count returns whatever was last written there. A slot is written only while the cell holds it for a fetch and read only while the scheduler holds it, so a read never meets a write of the same record.

Descriptor handoff and release
------------------------------

A fetched descriptor is offered on ``desc`` with its slot, ring index, error flag, tag, grid address, stride, CP and allocation count, and is held until the scheduler takes it. When both cells have one, the cell not served last goes first. The slot stays held until the scheduler returns it on ``release``, which it does after the descriptor's summary or error record has been taken by the writer. ``STATUS`` bits 5:4 count held slots, including one whose fetch is in progress.

Abort
-----

A write of ``CTRL`` with bit 1 set starts an abort unless one is in progress. ``ENABLE`` is cleared at once, and ``ctl.abort`` of the cell is high from the next cycle until the abort completes. During the abort no fetch starts, a fetch whose request has not been taken by the register is withdrawn, and a request already in the register or on the bus completes with its data dropped. A descriptor whose fetch completed before the abort is still handed to the scheduler, which then produces its aborted summary or its error record.

The abort completes when ``sched_busy``, ``rd_busy``, ``ref_busy``, ``chest_busy``, ``mmse_busy``, ``eq_busy`` and ``wr_busy`` of the cell are low, the cell has no fetch in progress, and this has held for two cycles in a row. The second cycle covers a record that is passing between two units. ``ctl.abort`` must also have been high for at least one cycle. ``CTRL.ABORT`` and ``STATUS`` bit 1 then read 0 and ``IRQ_STATUS`` bit 5 is set. ``DRING_CONS`` keeps its value, so a re-enabled cell continues with the first descriptor not consumed.

Events, counters and interrupts
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 36 36 28

   * - source
     - counter or status
     - ``IRQ_STATUS`` bit
   * - ``evt.item_done[c]``
     - ``CNT_ITEMS``
     - none
   * - ``evt.summary_written[c]``
     - none
     - 0
   * - ``evt.desc_error[c]``
     - ``CNT_DESC_ERROR``
     - 1
   * - ``evt.alloc_error[c]``
     - ``CNT_ALLOC_ERROR``
     - 1
   * - ``evt.read_error[c]``
     - ``CNT_RD_ERROR``
     - 1
   * - ``evt.write_error[c]``
     - ``CNT_WR_ERROR``
     - 1
   * - ``evt.expired[c]``
     - ``CNT_EXPIRED``
     - 1
   * - fetch read error
     - ``STATUS`` bit 2
     - 2
   * - ``evt.report_error[c]``
     - ``CNT_RPT_ERROR``, ``STATUS`` bit 3
     - 3
   * - ``evt.dropped[c]``
     - ``CNT_DROPPED``
     - 4
   * - abort complete
     - none
     - 5

Each source is a one-cycle pulse and counts once per cycle. ``irq[c]`` is formed from the registered ``IRQ_STATUS`` and ``IRQ_ENABLE`` without a further register, so it rises in the cycle after the event.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - path
     - cycles
   * - fetch decision to ``fetch.req_valid``
     - 2 or more
   * - descriptor beat at ``fetch`` to ``fetch.req_valid`` of the table read
     - 3 or more
   * - last table beat at ``fetch`` to ``DRING_CONS`` advancing and ``desc.valid``
     - 3
   * - invalid descriptor beat at ``fetch`` to ``DRING_CONS`` advancing and ``desc.valid``
     - 2
   * - ``alloc.req_valid`` to ``alloc.rsp_valid``
     - 2
   * - abort write to ``ctl.abort``
     - 1
   * - last busy signal low to ``IRQ_STATUS`` bit 5
     - 2
