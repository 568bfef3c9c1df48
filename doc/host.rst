Host and queues
===============

The host unit (``ykp_host``) holds the register file, fetches descriptors from the two descriptor rings, keeps each cell's four descriptor slots and hands occasions to the front end. It contains the APB register file ``ykp_regs``, the shared AXI read channel ``ykp_desc_fetch``, one ``ykp_cell_ctrl`` per cell and one root list store ``ykp_host_roots`` per cell. This document covers the behaviour that the interface specification leaves to the implementation. Register fields, the descriptor layout and the record layouts are given there and are not repeated.

Register access
---------------

Every APB transfer completes in its access phase without wait states. The address is decoded in the setup phase and the read data and ``pslverr`` are registered at the end of it, so a read returns the register value of the setup cycle. A write takes effect at the end of the access phase, so a read in the next transfer sees it. An address with ``paddr[1:0]`` not zero is not listed and ends with ``pslverr``. ``pready`` follows ``rst_n`` directly, which lets a transfer complete in the first cycle after reset.

A write to a counter clears it whatever the strobes. If the counted event falls in the cycle of the clearing write, the counter reads 1 afterwards, so no event is lost. A counter stops at 65,535. Writes to ``CTRL`` and ``IRQ_STATUS`` act only when ``pstrb[0]`` is set. Writes to read-only registers are ignored without an error.

``WEIGHT`` of 0 reaches the scheduler as 1, and ring sizes above 12 reach the fetch and the report writer as 12. Both registers read back the value written.

Descriptor fetch
----------------

A cell starts a fetch when it is enabled and not aborting, ``DRING_PROD`` differs from ``DRING_CONS``, a descriptor slot is free and the cell has no descriptor of its own in progress (fetching, in the shadow or waiting to send an error record). The lowest free slot is taken and counts in ``STATUS`` bits 6:4 from then until it is freed. ``THRESH_A``, ``THRESH_B``, ``SIDELOBE``, ``PRE_THRESH``, ``BUDGET`` and ``GUARD`` are copied into the slot in that cycle. The entry address is ``DRING_BASE`` + 256 × (``DRING_CONS`` mod 2^``DRING_LOG2``). The entry address is computed ahead of the fetch in two register steps, so a new ``DRING_LOG2`` applies to fetches that start from the third cycle after its write.

The two cells share one address register on the AR channel. When both cells request, the grant alternates, so a cell waits at most one address handshake of the other. A cell has at most one read outstanding, counted from the cycle its address enters the register until its last beat has been taken in. ``rready`` is high whenever the block is out of reset. R beats are registered once and routed by ``rid``. A beat for a cell with no read outstanding is ignored.

The header and the roots are checked as the beats arrive. Roots are written into the slot's root list on the fly, four per beat. ``DRING_CONS`` advances in the cycle after the last beat unless a beat of the burst carried an error response.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - outcome of the burst
     - effect
   * - every beat OKAY, descriptor valid
     - the descriptor becomes the shadow of the cell
   * - every beat OKAY, descriptor invalid
     - error record with code 1, slot freed when the record is accepted
   * - any beat not OKAY
     - slot freed, ``DRING_CONS`` unchanged, ``ENABLE`` cleared, ``STATUS`` bit 2 and ``IRQ_STATUS`` bit 2 set
   * - burst completes during an abort
     - slot freed without a record, ``DRING_CONS`` advances unless a beat was not OKAY, in which case ``STATUS`` bit 2 and ``IRQ_STATUS`` bit 2 are set as well

Clearing ``ENABLE`` stops new fetches only. A fetch in flight completes and its descriptor is armed as usual.

Shadow and arming
-----------------

A cell holds at most one shadow descriptor, and it is offered to the front end (``arm_valid``) in every cycle of the shadow state outside an abort. The descriptor is consumed in the first cycle in which ``arm_ready`` is high. In that cycle the lead L = (S − C − m) mod 2^16 decides, where S is the start subframe, C the cell's ``SUBFRAME`` count and m the marker of the same cycle. The descriptor is late when L is 0 or at least 2^15. The host computes the result for m = 0 and m = 1 a cycle ahead and gives both to the front end with the offer (``late_plain``, ``late_marker``), which picks one by its marker. A descriptor that is not late is armed in that cycle with its slot number and configuration, and its slot stays in use until the detector releases it. A late descriptor is not armed and produces an error record with code 2.

A slot is held from the fetch decision until the detector releases it with the occasion's summary, or until the host frees it for an error record, a read error or an abort. A root list is therefore never overwritten while its occasion can still generate items. With four slots a cell can hold two occasions in processing, one in capture, one armed in the front end and none in the shadow. The next fetch therefore starts as soon as the detector releases the oldest slot. When a cell falls behind, for example at 64 roots with an occasion every millisecond, a descriptor may wait for a slot past its start subframe and is then consumed as late.

Error records
-------------

Error records of both cells share the host record port. The record is held with its payload unchanged until the report writer accepts it. When both cells have a record, the cell not served last goes first. ``CNT_DESC_ERROR`` and ``IRQ_STATUS`` bit 1 count a record in the cycle it is accepted, and the slot of the descriptor is freed then. Payload words 1 to 3 of ``record_t`` are placed in ``payload[0]`` to ``payload[2]``.

Root lists
----------

Each cell keeps 4 × 64 roots of 10 bits in flip-flops. A lookup presents cell, slot and position and gets the root in the next cycle. A lookup of a position beyond the slot's root count, or of a slot not in use, returns whatever was last written there.

Abort
-----

A write of ``CTRL`` with bit 1 set starts an abort unless one is in progress. ``ENABLE`` is cleared in the same cycle, and ``arm.abort``, ``sched_ctl.abort`` and ``rpt_ctl.cell_abort`` of the cell are held high from the next cycle until the abort completes. During the abort:

- no fetch is started, and a fetch request that has not reached the AR channel is withdrawn;
- the shadow descriptor is discarded and its slot freed without a record;
- a read in flight completes and its descriptor is discarded;
- an error record already offered stays offered until it is accepted;
- the slots held by the front end, the scheduler and the detector are freed as their aborted summaries are produced.

The abort completes when every slot of the cell is free, no read of the cell is outstanding, ``rpt_ctl.wr_pending`` of the cell is low and ``sched_ctl.owed`` of the cell is low, and these conditions have held for four consecutive cycles. A free slot means that the occasion's summary has been produced, which happens after its end token has passed the correlator and the detector. ``wr_pending`` covers the report queue and the outstanding writes, and ``owed`` covers transforms still with the front end's job queue or the forward FFT, which drops the jobs of an aborting cell that have not started. The margin covers a summary pushed to the report writer in the cycle of the last slot release. ``CTRL.ABORT`` and ``STATUS`` bit 1 then read 0 and ``IRQ_STATUS`` bit 6 is set. ``DRING_CONS`` keeps its value, so a re-enabled cell continues with the next descriptor of the ring.

Events and counters
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 34 32

   * - source
     - counter
     - ``IRQ_STATUS`` bit
   * - ``fe_stat.lane_error[L]``
     - ``LANE_ERRORS`` L
     - none
   * - ``fe_stat.stream_error[c]``
     - ``CNT_STREAM_ERROR``
     - 7
   * - ``fe_stat.overrun[c]``
     - ``CNT_OVERRUN``
     - 5
   * - ``rpt_ctl.written[c]``
     - none
     - 0
   * - ``rpt_ctl.dropped[c]``
     - ``CNT_DROPPED``
     - 4
   * - ``rpt_ctl.axi_error[c]``
     - ``CNT_RPT_ERROR``, ``STATUS`` bit 3
     - 3
   * - ``sched_ctl.expired[c]``
     - ``CNT_EXPIRED``
     - none
   * - ``fft_stat.sat[c]``
     - ``CNT_FFT_SAT``
     - none
   * - error record accepted
     - ``CNT_DESC_ERROR``
     - 1
   * - descriptor read error
     - ``STATUS`` bit 2
     - 2
   * - abort complete
     - none
     - 6

Each source is a one-cycle pulse and counts once per cycle. ``irq[c]`` is formed from the registered ``IRQ_STATUS`` and ``IRQ_ENABLE`` without a further register, so it rises in the cycle after the event.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - path
     - cycles
   * - fetch decision to ``arvalid``
     - 2 or more
   * - last R beat at the port to ``DRING_CONS`` advancing
     - 2
   * - last R beat at the port to the first arm offer
     - 3
   * - root lookup to data
     - 1
   * - abort write to ``arm.abort``
     - 1
   * - first cycle of the drain condition to ``IRQ_STATUS`` bit 6
     - 4
