Uplink equalizer interface
==========================

The uplink channel estimator and MIMO equalizer (``ykp_ul_top``) estimates the channel of every layer of a PUSCH allocation from the slot's demodulation reference signal, computes MMSE weights and writes the equalized symbols of every layer to memory. It serves two cells of four receive antennas at 20 MHz (100 resource blocks). Software places one descriptor per cell and subframe in a descriptor ring once the subframe's resource grid is in memory, and reads one record per allocation and slot, and a summary per descriptor, from a report ring per cell. Everything in this document is observable at the ports of ``ykp_ul_top``. The arithmetic behind the outputs and the record fields is given in the datapath documents (``reference.rst``, ``estimator.rst``, ``weights.rst`` and ``equalizer.rst`` in this folder).

Clock and reset
---------------

The block has one clock, ``clk``, at 80 MHz, and one synchronous active-low reset, ``rst_n``. The same signal is ARESETn of the AXI4 master and PRESETn of APB4, so the memory and the interconnect are reset with the block and no transfer survives a reset on either side.

While ``rst_n`` is low, every register, counter, queue and index returns to its reset value, all work in flight is dropped, ``s_apb_pready`` is low, every AXI valid and ready output is low and ``irq`` is low. In the first cycle after ``rst_n`` rises an APB access is accepted normally. Every AXI valid and ready output is low in that first cycle too, because these outputs are registered from reset.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock, 80 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - high out of reset, no wait states
   * - ``s_apb_pslverr``
     - out
     - 1
     - error response, see Registers
   * - ``m_axi_ar*``
     - out
     -
     - ``arid`` 1, ``araddr`` 40, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arlock`` 1, ``arcache`` 4, ``arprot`` 3, ``arqos`` 4, ``arvalid``; ``arready`` in
   * - ``m_axi_r*``
     - in
     -
     - ``rid`` 1, ``rdata`` 128, ``rresp`` 2, ``rlast``, ``rvalid``; ``rready`` out
   * - ``m_axi_aw*``
     - out
     -
     - ``awid`` 1, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awlock`` 1, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4, ``awvalid``; ``awready`` in
   * - ``m_axi_w*``
     - out
     -
     - ``wdata`` 128, ``wstrb`` 16, ``wlast``, ``wvalid``; ``wready`` in
   * - ``m_axi_b*``
     - in
     -
     - ``bid`` 1, ``bresp`` 2, ``bvalid``; ``bready`` out
   * - ``irq``
     - out
     - 2
     - level interrupt of cell 0 in bit 0 and cell 1 in bit 1

AXI master
----------

Every transfer is an INCR burst of 128-bit beats (``axsize`` 4) with ``axlock`` 0, ``axcache`` 4'b0011, ``axprot`` 3'b000 and ``axqos`` 0, ``wstrb`` all ones, and no burst crosses a 4 KB boundary. A transfer that would cross one is split there into two bursts, and each piece is answered and counted on its own.

Reads use two IDs. ID 1 carries descriptor and allocation reads of both cells, and ID 0 carries every grid read. Grid reads are bursts of at most 48 beats. The block accepts read data of the two IDs interleaved beat by beat, as AXI4 allows. Several bursts of either ID can be outstanding. Writes carry the cell as ``awid``: output bursts of at most 12 beats and record writes of four beats. Write data follows the order of the write addresses, and ``awvalid`` of a burst is never later than its first ``wvalid``. Several writes of each cell can be outstanding.

Both cells share every channel, and the order of their bursts on a channel is free. A cell whose write responses are held back keeps its bursts in the shared output buffer and can stall the pipeline for both cells.

Registers
---------

Registers are 32 bits wide at word addresses. ``pstrb`` is honoured per byte on writes. Reserved bits read as zero and ignore writes. An access to an address not listed, including one whose two low bits are not zero, completes with ``pslverr`` high, reads zero and changes nothing. A write to a read-only register completes without an error and changes nothing. Counters are 16 bits, saturate at 65,535 and are cleared by any write, whatever its strobes. An event in the cycle of the clearing write is counted, so the counter then reads 1.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 14 42

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x594B5501
     - block identifier and revision

Each cell c has a register block at 0x100 (cell 0) and 0x200 (cell 1). Offsets below are from that base.

.. list-table::
   :header-rows: 1
   :widths: 10 20 12 14 44

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE, [1] ABORT (write 1 to start an abort, reads 1 until it completes)
   * - 0x04
     - ``STATUS``
     - RO
     - 0
     - [0] enabled, [1] aborting, [2] fetch read error, [3] report write error, [5:4] descriptors held
   * - 0x08
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] summary written, [1] error, [2] fetch read error, [3] report write error, [4] record dropped, [5] abort done
   * - 0x0C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [5:0] one enable per ``IRQ_STATUS`` bit
   * - 0x10
     - ``DRING_BASE_LO``
     - RW
     - 0
     - [31:4] descriptor ring address [31:4]; [3:0] read as zero
   * - 0x14
     - ``DRING_BASE_HI``
     - RW
     - 0
     - [7:0] descriptor ring address [39:32]
   * - 0x18
     - ``DRING_LOG2``
     - RW
     - 0
     - [3:0] log2 of the number of descriptors, 0 to 12 (larger values act as 12)
   * - 0x1C
     - ``DRING_PROD``
     - RW
     - 0
     - [15:0] producer index, written by software
   * - 0x20
     - ``DRING_CONS``
     - RO
     - 0
     - [15:0] consumer index, advanced by the block
   * - 0x24
     - ``RRING_BASE_LO``
     - RW
     - 0
     - [31:6] report ring address [31:6]; [5:0] read as zero
   * - 0x28
     - ``RRING_BASE_HI``
     - RW
     - 0
     - [7:0] report ring address [39:32]
   * - 0x2C
     - ``RRING_LOG2``
     - RW
     - 0
     - [3:0] log2 of the number of records, 0 to 12 (larger values act as 12)
   * - 0x30
     - ``RRING_WR``
     - RO
     - 0
     - [15:0] write index, advanced by the block
   * - 0x34
     - ``RRING_RD``
     - RW
     - 0
     - [15:0] read index, written by software
   * - 0x38
     - ``BUDGET``
     - RW
     - 80000
     - [19:0] cycles from a descriptor's activation to the expiry of its items not yet started
   * - 0x3C
     - ``WEIGHT``
     - RW
     - 1
     - [3:0] scheduler weight in units of 100 resource blocks, 1 to 15 (0 acts as 1)
   * - 0x40
     - ``NOISE_FLOOR``
     - RW
     - 0x100
     - [31:0] lowest noise variance, in the units of the record's noise field
   * - 0x44
     - ``CNT_ITEMS``
     - RO, write clears
     - 0
     - items processed by the pipeline, with or without read or write errors
   * - 0x48
     - ``CNT_DROPPED``
     - RO, write clears
     - 0
     - records dropped because the ring or the report queue was full
   * - 0x4C
     - ``CNT_DESC_ERROR``
     - RO, write clears
     - 0
     - descriptors consumed with an error record
   * - 0x50
     - ``CNT_ALLOC_ERROR``
     - RO, write clears
     - 0
     - items of invalid allocations
   * - 0x54
     - ``CNT_RD_ERROR``
     - RO, write clears
     - 0
     - items with a grid read answered with an error
   * - 0x58
     - ``CNT_WR_ERROR``
     - RO, write clears
     - 0
     - items with an output write answered with an error
   * - 0x5C
     - ``CNT_RPT_ERROR``
     - RO, write clears
     - 0
     - record writes answered with an error
   * - 0x60
     - ``CNT_EXPIRED``
     - RO, write clears
     - 0
     - items expired by the budget

``NOISE_FLOOR`` is sampled when an item is issued to the pipeline, ``BUDGET`` when a descriptor is activated, and ``WEIGHT`` at the scheduler's next replenishment. ``STATUS`` bits 2 and 3 are sticky and are cleared by a write of ``CTRL`` that sets ENABLE. Counters count when the record that reports the event is produced, whether or not it is later dropped.

Descriptor ring
---------------

The descriptor ring of a cell holds 2^``DRING_LOG2`` descriptors of 16 bytes at ``DRING_BASE``, which must be 16-byte aligned. Index i refers to the entry at ``DRING_BASE`` + 16 × (i mod 2^``DRING_LOG2``). Indices are 16 bits and wrap. Descriptors i with ``DRING_CONS`` ≤ i < ``DRING_PROD`` (modulo 2^16) are pending, and software must keep ``DRING_PROD`` − ``DRING_CONS`` within the ring size.

A cell holds at most two descriptors, the active one and one fetched ahead. While a cell is enabled and not aborting, it fetches the descriptor at ``DRING_CONS`` whenever one is pending and it holds fewer than two. A fetch reads the descriptor and then, if the descriptor is valid, its allocation table in one read (split at 4 KB). ``DRING_CONS`` advances by one when the fetch completes, whether the descriptor is valid or not. A descriptor is held from the start of its fetch until every one of its items has been issued to the pipeline or reported without processing, and its summary, or its error record, has been passed to the report writer. The summary itself is produced once the records of all its items have been, so a cell can hold two descriptors while the items of a third are still in the pipeline. A write of ``DRING_PROD`` in the cycle a fetch decision is taken is seen from the next cycle. The ring registers should be changed only while the cell is disabled and idle; otherwise which descriptors are fetched from the old and the new ring is unspecified.

A descriptor is one little-endian 128-bit word:

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - bits
     - field
     - meaning
   * - [39:0]
     - grid address
     - byte address of symbol 0, subcarrier 0 of the subframe's grid, 16-byte aligned
   * - [63:40]
     - stride
     - bytes from one symbol of the grid to the next, a multiple of 16 and at least 19,200
   * - [103:64]
     - allocation table
     - byte address of the first allocation record, 64-byte aligned
   * - [108:104]
     - allocation count
     - 1 to 16
   * - [110:109]
     - CP
     - 0 normal cyclic prefix (14 symbols), 1 extended (12 symbols)
   * - [127:112]
     - tag
     - copied into every record of the descriptor

A descriptor whose grid address, stride or allocation table breaks the rules above, whose allocation count is 0 or over 16, or whose CP field is 2 or 3, is invalid. It is consumed without reading its allocation table and produces a descriptor error record. Reserved bits are ignored.

Allocation records
------------------

An allocation record is 64 bytes, four 128-bit words. Word w holds bits [128w+127:128w] of the table below. Words 2 and 3 have the same layout, for slot 0 and slot 1.

.. list-table::
   :header-rows: 1
   :widths: 10 16 20 54

   * - word
     - bits
     - field
     - meaning
   * - 0
     - [39:0]
     - output 0
     - byte address of layer 0's output, 16-byte aligned
   * - 0
     - [79:40]
     - output 1
     - layer 1's output
   * - 0
     - [119:80]
     - output 2
     - layer 2's output
   * - 1
     - [39:0]
     - output 3
     - layer 3's output
   * - 1
     - [46:40]
     - N
     - resource blocks, 1 to 100 (M = 12N subcarriers)
   * - 1
     - [50:48]
     - L
     - layers, 1 to 4
   * - 1
     - [54:52]
     - G
     - despreading spacing, 1, 2, 3, 4 or 6, at least L
   * - 1
     - [59:56]
     - S
     - smoothing length in groups, odd, 3 to 15
   * - 1
     - [60]
     - shortened
     - the subframe's last symbol is not data for this allocation
   * - 1
     - [67:64]
     - OCC
     - bit l set: layer l's DMRS in slot 1 has sign −1
   * - 2, 3
     - [6:0]
     - first resource block
     - of the slot's allocation, so frequency hopping needs nothing more
   * - 2, 3
     - [31:16]
     - cyclic shifts
     - layer l in bits [16+4l+3:16+4l], 0 to 11
   * - 2, 3
     - [42:32]
     - q
     - ZC root, for N of 3 or more
   * - 2, 3
     - [58:48]
     - N_ZC
     - ZC length, for N of 3 or more
   * - 2, 3
     - [111:64]
     - phase list
     - for N of 1 or 2: value n in bits [64+2n+1:64+2n], code c meaning φ(n) = 2c − 3

An allocation is invalid when any of these hold: N is 0 or over 100; L is 0 or over 4; G is not 1, 2, 3, 4 or 6; L is over G; S is even or outside 3 to 15; in either slot, the first resource block plus N is over 100, a cyclic shift of a layer below L is over 11, or two layers below L have cyclic shifts whose difference modulo 12 is not a non-zero multiple of 12/G; for N of 3 or more in either slot, q is 0 or not below N_ZC, or N_ZC is below 31 or not below M; an output address of a layer below L is not 16-byte aligned. Fields of layers from L up are ignored.

Grid and base sequence
----------------------

Symbol n of the subframe (0 to 13, or 0 to 11 with extended CP) begins at grid address + n × stride, and subcarrier k (0 to 1,199) of it at a further 16k bytes. Its 16 bytes hold antennas 0 to 3, antenna a in bits [32a+31:32a], with I in the low 16 bits and Q in the high 16 bits, two's complement. The DMRS of slot 0 is symbol 3 (2 with extended CP) and that of slot 1 is symbol 10 (8). The other symbols of each slot carry data, except that the subframe's last symbol is left out for a shortened allocation.

The item of allocation a and slot s covers the M subcarriers from 12 × (first resource block of slot s) on, and k below counts them from 0. Its base sequence is r(k) = x_q(k mod N_ZC) with x_q(m) = exp(−jπqm(m+1)/N_ZC) for N of 3 or more, and r(k) = exp(jφ(k)π/4) from the phase list for N of 1 or 2 (TS 36.211, section 5.5.1). Layer l's DMRS is w_l · exp(jα_l k) · r(k) with α_l = 2π n_l/12 for its cyclic shift n_l, and w_l = −1 in slot 1 when its OCC bit is set, +1 otherwise (TS 36.211, section 5.5.2.1). The block assumes the data of every layer has the average power of its DMRS.

Processing order
----------------

Each valid allocation gives two items, slot 0 and slot 1. Items of a cell are processed in descriptor order, allocation by allocation, slot 0 before slot 1. The items of an invalid allocation are not processed: each produces an item record with the invalid status, and no grid read is made for it.

For every item the block reads the slot's DMRS three times and its data symbols once, in chunks of 48 subcarriers (the last chunk of an allocation has M mod 48 subcarriers when that is not zero). The estimation method, the weights and the output arithmetic are given in the datapath documents. The grid must stay unchanged from the descriptor's posting until its summary has been written.

Output layout
-------------

Layer l of an item writes one 32-bit symbol per data resource element at output l: data symbol j of the subframe's output and subcarrier k at output l + 4 × (j × M + k), with I in bits [15:0] and Q in [31:16], signed, 1.0 = 4096. Data symbols are counted over the subframe, slot 0 first: six per slot with normal CP and five with extended CP, so slot 1's first data symbol is j = 6 (or 5), and a shortened allocation has one fewer in slot 1. An allocation's outputs therefore occupy 4 × M × (number of data symbols) bytes per layer, which software must not overlap with anything the block reads or writes. Outputs of an item whose grid read failed are written but their values are undefined.

Report ring
-----------

The report ring of a cell holds 2^``RRING_LOG2`` records of 64 bytes at ``RRING_BASE``, which must be 64-byte aligned. Record index i is at ``RRING_BASE`` + 64 × (i mod 2^``RRING_LOG2``). Every record produced for a cell takes the cell's next 16-bit sequence number, which starts at 0 after reset and is never reset by an abort. Records are written in sequence order to the slot of index ``RRING_WR`` and the slots after it, and ``RRING_WR`` advances by one for each record whose write is answered OKAY, in sequence order, so software never sees a record before it is in memory. The ring is full when ``RRING_WR`` plus the records in flight minus ``RRING_RD`` (modulo 2^16) equals its size. A write of ``RRING_RD`` is seen by the full test from the second cycle after its access phase.

An item's record is produced only after every output write of the item has been answered, so software that sees the record can read the outputs. Records of a cell are produced in descriptor order: the item records of a descriptor in item order, then its summary, and the records of the next descriptor, including a descriptor error record, only after that summary. Records of the two cells are independent.

Each cell has a report queue of eight records that wait for their first write, and up to eight record writes of the cell can be outstanding, so a cell can hold 16 records whose writes have not been answered. A record holds its entry in the queue from its production until its write is issued, and its slot in the ring from then until its write is answered OKAY and counted, or until it is lost. A write that is answered after an earlier error of the cell, and is therefore made again, keeps both. A record that is produced while the queue is full, or that finds the ring full when it is next to be written, is dropped: ``CNT_DROPPED`` counts it, ``IRQ_STATUS`` bit 4 is set and the next record written for that cell has its overflow flag set. A record whose write is issued in the cycle of the drop counts as the next one. The flag is set when a record is written or written again, and stays pending until a record that carries it is answered OKAY and counted, so a lost record never takes the flag with it. The dropped record keeps its sequence number. The block never stalls the pipeline or the other cell for a record.

A record write answered with an error is lost: its sequence number is not used again, ``CNT_RPT_ERROR`` counts it, and ``STATUS`` bit 3 and ``IRQ_STATUS`` bit 3 are set. ``RRING_WR`` stays at the failed slot. The records behind it whose writes were already issued are written again, in order, starting at the failed slot, once every outstanding record write of the cell has been answered. A record write decided in the cycle of the error response is raised in the next cycle. It counts as one of the writes behind the error, and its record is written again with theirs. So the slots below ``RRING_WR`` hold records in increasing sequence order, and a slot is never stale once ``RRING_WR`` has passed it. Software sees a lost record as a gap in the sequence numbers that neither ``CNT_DROPPED`` nor an overflow flag accounts for.

A record is four little-endian 128-bit words. Word 0 is common:

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - bits
     - field
     - meaning
   * - [15:0]
     - sequence
     - the cell's record sequence number
   * - [23:16]
     - type
     - 1 item, 2 summary, 3 descriptor error
   * - [24]
     - overflow
     - one or more records of the cell were dropped since the last record written
   * - [47:32]
     - tag
     - the descriptor's tag
   * - [51:48]
     - allocation
     - index of the allocation in its table (item records)
   * - [52]
     - slot
     - slot of the item (item records)
   * - [63:56]
     - status
     - see below

An item record's status has bit 0 invalid allocation, bit 1 grid read error, bit 2 output write error, bit 3 expired and bit 4 aborted. Its word 0 bits [95:64] hold the noise variance per resource element and antenna, unsigned, in units of 2^-8 of the squared input LSB, after the floor. Words 1 and 2 hold one 64-bit entry per layer, layer l at bits [64(l mod 2)+63:64(l mod 2)] of word 1 + l/2:

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - bits
     - field
     - meaning
   * - [31:0]
     - power
     - DMRS power of the layer per resource element and antenna, in the units of the noise variance
   * - [47:32]
     - timing offset
     - signed, in units of 2^-16 turn of phase per subcarrier, positive for a late arrival (1 LSB is about 1.017 ns)
   * - [63:48]
     - gain
     - mean MMSE gain g of the layer, unsigned, 1.0 = 32,768

Entries of layers from L up are zero. An item record with the invalid, expired or aborted status has zero in every field after the status. The post-equalization SINR of layer l is g/(1 − g), and the de-precoded symbols of a layer are scaled by 1/g.

A summary record's status has bit 3 set when the budget ran out before every item had started and bit 4 when the cell was aborted. Its word 0 holds, at [71:64], [79:72], [87:80] and [95:88], the number of the descriptor's items that were issued to the pipeline, expired, invalid and dropped by an abort before their issue, which add up to twice the allocation count. An item that an abort stops in the pipeline counts as issued, and its own record carries the aborted status, and at [111:96] the descriptor's index in the ring. A descriptor error record has status 1 and the descriptor's index at [111:96]. Other bits are zero.

Scheduling and budget
---------------------

The cells share one pipeline, which takes one item at a time in the order the scheduler grants them. An item costs its number of resource blocks. The scheduler is a deficit-weighted round robin over the cells that have an item ready, with ``WEIGHT`` in units of 100 resource blocks, and it interleaves grants item by item, so with equal weights the cells alternate. A cell that becomes eligible waits for at most one item of the other cell.

A descriptor becomes active when the previous descriptor of the cell has issued all its items, or at its fetch if there is none. ``BUDGET`` cycles after activation, its items not yet issued expire: each produces an item record with the expired status, ``CNT_EXPIRED`` counts it, and the descriptor's summary has status bit 3. The item in progress completes normally.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - event
     - effect
     - visible as
   * - invalid descriptor
     - consumed, nothing read for it
     - descriptor error record, ``CNT_DESC_ERROR``, ``IRQ_STATUS`` bit 1
   * - invalid allocation
     - its two items are not processed, the others are
     - item records with status bit 0, ``CNT_ALLOC_ERROR``, bit 1
   * - read error on a descriptor or allocation read
     - the cell is disabled (ENABLE cleared), the descriptor is not consumed, the descriptors already held finish
     - ``STATUS`` bit 2, ``IRQ_STATUS`` bit 2
   * - read error on a grid read
     - the item completes, its outputs are undefined
     - item record with status bit 1, ``CNT_RD_ERROR``, bit 1
   * - write error on an output write
     - the item completes
     - item record with status bit 2, ``CNT_WR_ERROR``, bit 1
   * - record write error
     - the record is lost, later records rewritten from its slot
     - ``CNT_RPT_ERROR``, ``STATUS`` and ``IRQ_STATUS`` bit 3
   * - report ring or report queue full
     - record dropped, never a stall
     - ``CNT_DROPPED``, bit 4, overflow flag in the next record
   * - budget runs out
     - items not yet issued expire
     - expired item records, summary status bit 3, ``CNT_EXPIRED``, bit 1

Interrupts
----------

``irq[c]`` is high while any bit of cell c's ``IRQ_STATUS`` is set together with its ``IRQ_ENABLE`` bit. Bit 0 is set when a summary record's write is answered OKAY, bit 1 when a record with an error or expiry is produced (a descriptor error record, or an item record with any of status bits 0 to 3), and the other bits as the tables above say. Writing 1 to a bit clears it. If an event sets a bit in the cycle it is written with 1, the bit stays set.

Enable and abort
----------------

Writing ``CTRL.ENABLE`` to 1 starts descriptor fetch. Writing it to 0 stops further fetches and lets the descriptors already held finish. Writing ``CTRL.ABORT`` to 1 aborts the cell; if the same write sets ENABLE, the abort wins and ENABLE is cleared. During an abort:

- no descriptor is fetched. A fetch already issued completes on the bus, its data is discarded and ``DRING_CONS`` does not advance for it;
- items not yet issued to the pipeline are dropped without records of their own;
- an item in the pipeline stops reading at once, the grid data that still returns for it is discarded, and every output write already issued is completed. It then produces an item record with status bit 4;
- every descriptor held produces a summary with status bit 4, after the records of its items.

The abort completes when no AXI request of the cell is outstanding, the pipeline holds nothing of the cell, the aborted records and summaries have been produced and every record of the cell has left the report queue (answered OKAY, dropped or lost). A full ring therefore never holds an abort back. ``CTRL.ABORT`` and ``STATUS`` bit 1 then read 0, ENABLE reads 0 and ``IRQ_STATUS`` bit 5 is set. This happens within 4,096 cycles of the latest of the abort write and the cell's last AXI response. The other cell is never disturbed. Writes to ``CTRL`` other than clearing ENABLE are ignored while an abort is in progress. After the abort, software can change the ring registers and enable the cell again.

Concurrent requests
-------------------

Where two requests meet on one register or resource in one cycle the outcome is:

- an abort write and an enable in one ``CTRL`` write: the abort wins;
- an ``IRQ_STATUS`` write of 1 and a new event on the same bit: the bit stays set;
- a counter clear and an event: the counter reads 1;
- a ``DRING_PROD`` write and a fetch decision: the fetch sees the old value;
- a ``RRING_RD`` write and a full test: the test sees the new value from the second cycle after the access phase;
- the two cells' reads on AR, and their writes on AW and W: the order between the cells is free, within a cell it is as described above.
