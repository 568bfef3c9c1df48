Interface
=========

Yakima-PRACH is seen through four sample lanes, an APB4 register port, one 64-bit AXI4 master and two interrupt lines. Software places occasion descriptors in a ring per cell and reads detection, summary and error records from a second ring per cell. Everything in this document is observable at the ports of ``ykp_top``. The arithmetic behind the records is given in the datapath specification.

Clock and reset
---------------

The block has one clock, ``clk``, at 80 MHz, and one synchronous active-low reset, ``rst_n``. The same signal is ARESETn of the AXI4 and AXI4-Stream interfaces and PRESETn of APB4, so the memory, the interconnect, the radio interface and the host are reset with the block and no transfer survives a reset on either side.

While ``rst_n`` is low, every register, counter, queue and index returns to its reset value, all work in flight is dropped, ``s_lane*_tready`` and ``s_apb_pready`` are low, every AXI valid and ready output is low and ``irq`` is low. In the first cycle after ``rst_n`` rises, an APB access and a lane beat are accepted normally. Every AXI valid and ready output is also low in that first cycle, because these outputs are registered from reset. A per-cell abort, described below, acts like a reset confined to one cell.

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
   * - ``s_laneL_tvalid`` (L = 0 to 3)
     - in
     - 1
     - beat valid
   * - ``s_laneL_tready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``s_laneL_tdata``
     - in
     - 32
     - I in [15:0], Q in [31:16], two's complement
   * - ``s_laneL_tuser``
     - in
     - 4
     - [3] subframe marker, [2] cell, [1:0] antenna
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, word aligned
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - byte strobes, see Registers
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
     - ``rid`` 1, ``rdata`` 64, ``rresp`` 2, ``rlast``, ``rvalid``; ``rready`` out
   * - ``m_axi_aw*``
     - out
     - 
     - ``awid`` 1, ``awaddr`` 40, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awlock`` 1, ``awcache`` 4, ``awprot`` 3, ``awqos`` 4, ``awvalid``; ``awready`` in
   * - ``m_axi_w*``
     - out
     - 
     - ``wdata`` 64, ``wstrb`` 8, ``wlast``, ``wvalid``; ``wready`` in
   * - ``m_axi_b*``
     - in
     - 
     - ``bid`` 1, ``bresp`` 2, ``bvalid``; ``bready`` out
   * - ``irq``
     - out
     - 2
     - level interrupt of cell 0 in bit 0 and cell 1 in bit 1

Sample lanes
------------

Lane L carries cell L/2 and the antennas 2(L mod 2) and 2(L mod 2)+1, time-shared beat by beat in any order. A beat whose ``tuser[2]`` differs from L/2 or whose ``tuser[1]`` differs from L mod 2 is dropped and counted in the lane's ``LANE_ERRORS`` register. The radio cannot be stalled, so ``tready`` is high whenever the block is out of reset. Samples arrive at 30.72 Msps per antenna, so a lane averages 0.768 beats per clock and the block accepts one beat per clock on every lane.

``tuser[3]`` marks the first sample of a subframe on that antenna stream. Each cell counts the markers of its antenna-0 stream in the 16-bit ``SUBFRAME`` register, which wraps. The first marker after reset gives count 0. The radio keeps the four streams of a cell within 64 beats of each other. A marker on another antenna that arrives more than 64 of that antenna's beats away from the antenna-0 marker of the same subframe is counted in ``CNT_STREAM_ERROR`` and ignored. A beat of that antenna in the cycle of the earlier of the two markers does not count, and one in the cycle of the later marker does.

AXI master
----------

Every AXI transfer is a naturally aligned INCR burst of 64-bit beats (``axsize`` 3) with ``axlock`` 0, ``axcache`` 4'b0011, ``axprot`` 3'b000 and ``axqos`` 0. The ID is the cell. Reads fetch descriptors (``arlen`` 17, 18 beats). Writes store records (``awlen`` 3, four beats, ``wstrb`` all ones). A cell has at most one descriptor read and at most four record writes outstanding. Write data follows the order of the write addresses, and ``awvalid`` of a burst is never later than its first ``wvalid``. A read response other than OKAY disables the cell, and a write response other than OKAY loses that record (see Report ring).

Both cells' reads share the AR channel and both cells' writes share the AW and W channels. Between the cells the order of bursts is free (the block arbitrates round robin); within a cell, records are written in sequence order.

Registers
---------

Registers are 32 bits wide at word addresses. ``pstrb`` is honoured per byte on writes. Reserved bits read as zero and ignore writes. An access to an address not listed, including one whose two low bits are not zero, completes with ``pslverr`` high, reads zero and changes nothing. A write to a read-only register completes without an error and changes nothing. Counters are 16 bits, saturate at 65,535 and are cleared by any write, whatever its strobes. An event in the cycle of the clearing write is counted, so the counter then reads 1.

Global registers:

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
     - 0x594B5001
     - block identifier and revision
   * - 0x010 + 4L
     - ``LANE_ERRORS`` L (L = 0 to 3)
     - RO, write clears
     - 0
     - [15:0] beats dropped on lane L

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
     - [0] enabled, [1] aborting, [2] descriptor read error, [3] report write error, [6:4] descriptor slots in use
   * - 0x08
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] record written, [1] descriptor error, [2] descriptor read error, [3] report write error, [4] record dropped, [5] overrun, [6] abort done, [7] stream error
   * - 0x0C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [7:0] one enable per ``IRQ_STATUS`` bit
   * - 0x10
     - ``DRING_BASE_LO``
     - RW
     - 0
     - [31:8] descriptor ring address [31:8]; [7:0] read as zero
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
     - [31:5] report ring address [31:5]; [4:0] read as zero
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
     - ``THRESH_A``
     - RW
     - 0x0A00
     - [15:0] group threshold factor, unsigned 8.8
   * - 0x3C
     - ``THRESH_B``
     - RW
     - 0
     - [31:0] absolute threshold, compared with peak·2^e as the detector section of the datapath specification gives it
   * - 0x40
     - ``SIDELOBE``
     - RW
     - 0x0A00
     - [15:0] margin above the sidelobe envelope, unsigned 8.8, 0 turns the rejection off (the detector section of the datapath specification gives the rule)
   * - 0x44
     - ``PRE_THRESH``
     - RW
     - 0x0200
     - [15:0] noise pre-threshold factor, unsigned 8.8
   * - 0x48
     - ``BUDGET``
     - RW
     - 80000
     - [19:0] cycles from an occasion's last sample to its expiry
   * - 0x4C
     - ``WEIGHT``
     - RW
     - 1
     - [3:0] quanta per round, 1 to 15 (0 acts as 1). A quantum is 512 correlator cycles, one 1,024-point or four 256-point transforms, so while both cells have work a cell receives ``WEIGHT`` / (sum of both cells' ``WEIGHT``) of the correlator at either sequence length. A cell that cannot use that share alone, for example one with short roots that waits for its PDP buffers, gets what it can use less the other cell's items already granted each time a buffer comes back (Arbitration in the scheduler and report writer document)
   * - 0x50
     - ``SUBFRAME``
     - RO
     - 0xFFFF
     - [15:0] count of antenna-0 subframe markers
   * - 0x54
     - ``CNT_DROPPED``
     - RO, write clears
     - 0
     - records dropped because the ring or the report queue was full
   * - 0x58
     - ``CNT_OVERRUN``
     - RO, write clears
     - 0
     - occasions not captured because their half was still being transformed
   * - 0x5C
     - ``CNT_DESC_ERROR``
     - RO, write clears
     - 0
     - descriptors consumed with an error record
   * - 0x60
     - ``CNT_RPT_ERROR``
     - RO, write clears
     - 0
     - report writes answered with an error
   * - 0x64
     - ``CNT_STREAM_ERROR``
     - RO, write clears
     - 0
     - markers outside the stream skew
   * - 0x68
     - ``CNT_EXPIRED``
     - RO, write clears
     - 0
     - occasions ended by budget, half reclaim or the processing limit
   * - 0x6C
     - ``GUARD``
     - RW
     - 2
     - [1:0] window guard in points, 0 to 3 (the detector section of the datapath specification gives its use)
   * - 0x70
     - ``CNT_FFT_SAT``
     - RO, write clears
     - 0
     - antenna blocks of the cell whose forward transform saturated at least one value

``THRESH_A``, ``THRESH_B``, ``SIDELOBE``, ``PRE_THRESH``, ``BUDGET`` and ``GUARD`` are sampled into the occasion in the cycle its descriptor fetch is started, so a write affects only descriptors fetched after it. ``WEIGHT`` is used by the scheduler from the second cycle after its access phase, at its next join or replenishment.

Descriptor ring
---------------

The descriptor ring of a cell holds 2^``DRING_LOG2`` descriptors of 256 bytes at ``DRING_BASE``, which must be 256-byte aligned. Index i refers to the entry at ``DRING_BASE`` + 256 × (i mod 2^``DRING_LOG2``). Indices are 16 bits and wrap. Descriptors i with ``DRING_CONS`` ≤ i < ``DRING_PROD`` (modulo 2^16) are pending, and software must keep ``DRING_PROD`` − ``DRING_CONS`` within the ring size.

While a cell is enabled and not aborting, it fetches the descriptor at ``DRING_CONS`` whenever one is pending and a descriptor slot is free (a cell has four slots). A slot is taken when the fetch starts and stays in use until the occasion's summary has been produced, or until the descriptor's error record has been accepted, so a root list is never replaced while its occasion is processed. A descriptor that waits for a slot until its start subframe has passed is late. ``DRING_CONS`` advances by one when the fetch completes, whether the descriptor is valid or not. A write of ``DRING_PROD`` in the cycle a fetch decision is taken is seen from the next cycle, and a fetch already issued is never affected. The ring registers should be changed only while the cell is disabled and idle; otherwise which descriptors are fetched from the old and the new ring is unspecified.

A descriptor is 18 little-endian 64-bit words (the rest of its 256 bytes is not read):

.. list-table::
   :header-rows: 1
   :widths: 10 14 22 54

   * - word
     - bits
     - field
     - meaning
   * - 0
     - [15:0]
     - start subframe
     - ``SUBFRAME`` count of the marker at which the occasion starts
   * - 0
     - [35:16]
     - sample offset
     - input samples from the marker sample to the first CP sample
   * - 0
     - [51:36]
     - CP length
     - input samples of cyclic prefix
   * - 0
     - [61:52]
     - Ncs
     - cyclic shift, 0 to NZC−1
   * - 1
     - [31:0]
     - frequency shift
     - NCO phase increment per input sample, two's complement, 2^32 is one turn
   * - 1
     - [39:32]
     - decimation ratio
     - 24 or 16
   * - 1
     - [43:40]
     - FFT size
     - log2: 10 or 8
   * - 1
     - [47:44]
     - repetitions
     - 1 or 2
   * - 1
     - [54:48]
     - root count
     - 1 to 64
   * - 1
     - [63:56]
     - tag
     - copied into every record of the occasion
   * - 2 to 17
     - 16 bits each
     - root list
     - root r in word 2 + r/4, bits [16(r mod 4)+9 : 16(r mod 4)]; other bits ignored

The valid combinations are ratio 24 with FFT size 10 (NZC 839, one or two repetitions) and ratio 16 with FFT size 8 (NZC 139, one repetition). Ncs must be below NZC, and each of the first root-count roots must lie in 1 to NZC−1. Reserved bits are ignored. A descriptor that breaks any of these rules is consumed and produces a descriptor error record with code 1, and the next descriptor is fetched.

Occasions
---------

The occasion of a valid descriptor starts at the antenna-0 marker whose ``SUBFRAME`` count equals its start subframe. Each antenna stream times its capture from its own marker of that subframe. A repetition is 24,576 input samples (ratio 24) or 4,096 (ratio 16). The second repetition follows the first without a gap. The sequence starts sample offset plus CP length samples after the marker sample.

A descriptor is late when, in the cycle it is taken for capture, its start subframe S and the count C that the marker of that cycle leaves satisfy (S − C) mod 2^16 = 0 or ≥ 2^15. A late descriptor is consumed with a descriptor error record of code 2. A descriptor whose start subframe is S is taken for capture once the previous occasion of the cell has started its capture, even while that capture is still open, so the earliest start that can follow an occasion at S0 is S0 + 1. Subframes without a matching descriptor are not captured. An occasion whose start marker arrives while the previous occasion of the cell is still capturing is not captured: it ends with a summary of status incomplete, sent once its own capture would have reached its deadline, and the capture in progress continues. A capture can stay open until 32 samples after the last input sample that it uses on any of its antenna streams (sample p0 + E in the front end section of the datapath specification), and is never open later unless it runs to its deadline. The next descriptor is taken for capture right after that start marker, so a capture that runs to its deadline never holds back the occasions after the refused one. A cell times at most two refused occasions. An occasion refused while two others of its cell are still being timed is not timed, and its incomplete summary is sent right after its start marker. Markers that arrive during a capture are otherwise ignored.

A capture that has not ended one subframe (30,720 samples) after its expected end is closed: its half is freed and the occasion is reported with status incomplete and no detections. If the half that a capture needs is still being transformed, the occasion is not captured, ``CNT_OVERRUN`` counts it and its summary has status overrun. If the half is still being correlated, the occasion that holds it expires.

Every occasion taken for capture ends with exactly one summary record. A cell keeps at most two occasions in processing; when a third becomes ready, the oldest expires. An occasion also expires when ``BUDGET`` cycles have passed since its last sample. An expired occasion reports the roots that were complete when it expired and a summary with status expired and the number of completed roots.

Report ring
-----------

The report ring of a cell holds 2^``RRING_LOG2`` records of 32 bytes at ``RRING_BASE``, which must be 32-byte aligned. Record index i is at ``RRING_BASE`` + 32 × (i mod 2^``RRING_LOG2``). The records of a cell are written in sequence order, each to the slot after the one before, so that up to four writes are outstanding at the slots ``RRING_WR`` to ``RRING_WR`` + 3. The responses carry the cell's ID and therefore arrive in the order of the writes. ``RRING_WR`` advances by one with each OKAY response, so software never sees a record before it is in memory and the slots up to ``RRING_WR`` hold the records in sequence order. The ring is full when ``RRING_WR`` plus the records accepted and not yet answered with a counted OKAY minus ``RRING_RD`` (modulo 2^16) equals its size. A record that waits to be written again keeps its place in this count and in the report queue. A write of ``RRING_RD`` is seen by the full test from the second cycle after its access phase, and records tested earlier see the old value.

A write response other than OKAY loses the record in it: ``RRING_WR`` stays at the slot of that record, ``CNT_RPT_ERROR`` counts the record, and ``STATUS`` bit 3 and ``IRQ_STATUS`` bit 3 are set. The writes of the cell behind it went to the slots after the failed one, so they are written again. These are the writes whose ``awvalid`` was raised before or in the cycle of the error response, because no write of a cell is started in a cycle in which one of its responses is taken. Their own responses, OKAY or not, change no register and set no status bit. Once the last of them has arrived, their records are written again in sequence order from the failed slot on, and no other write of the cell is issued before then. A lost record keeps its sequence number, so software sees the loss as a gap in the sequence numbers. Every slot below ``RRING_WR`` holds the record that was written there with an OKAY response that counted, and a slot never holds a record of an earlier lap once ``RRING_WR`` has passed it. A slot at or above ``RRING_WR`` can hold a record that will be written again elsewhere, and software must not read it.

For four writes A, B, C and D of a cell outstanding at the slots k to k + 3, the first response other than OKAY decides the outcome:

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 40

   * - responses
     - record lost
     - ``RRING_WR`` after the four responses
     - writes again
   * - all OKAY
     - none
     - k + 4
     - none
   * - A not OKAY
     - A
     - k
     - B, C and D to k, k + 1 and k + 2
   * - A OKAY, B not OKAY
     - B
     - k + 1
     - C and D to k + 1 and k + 2
   * - A and B OKAY, C not OKAY
     - C
     - k + 2
     - D to k + 2
   * - A, B and C OKAY, D not OKAY
     - D
     - k + 3
     - none

The responses of the writes behind the first error response do not count, whatever they are. Each write made again is answered and counted like a first write, and ``RRING_WR`` advances with its OKAY response. Responses of the other cell may fall anywhere between these and have no effect on them.

Every record produced for a cell takes the cell's next 16-bit sequence number, which starts at 0 after reset and is never reset by an abort. A record that finds the ring full or the cell's report queue full is dropped: ``CNT_DROPPED`` counts it, ``IRQ_STATUS`` bit 4 is set and the cell's overflow flag becomes pending. Every record written or written again while the flag is pending carries it. The flag stays pending until a record that carries it, and whose write was issued in or after the cycle of the last drop, is answered OKAY and counted, so neither a record lost to a write error nor a write already outstanding at a later drop takes the flag with it. An abort leaves the flag as it is. A write issued in the cycle of the drop, whose ``awvalid`` rises in the next cycle, carries the flag, and so does a write whose ``awvalid`` rises in the cycle of that OKAY response. A record already in the report queue at the drop can therefore carry the flag. So the sequence numbers that software reads are contiguous once the dropped records and the records lost to write errors are added. The report writer never stalls the detector or the other cell.

A record is four little-endian 64-bit words. Word 0 is common:

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - bits
     - field
     - meaning
   * - [7:0]
     - type
     - 1 detection, 2 occasion summary, 3 descriptor error
   * - [8]
     - overflow
     - the record was written while the cell's overflow flag was pending
   * - [9]
     - cell
     - cell number
   * - [31:16]
     - sequence
     - the cell's sequence number
   * - [47:32]
     - subframe
     - start subframe of the occasion or descriptor
   * - [55:48]
     - tag
     - tag of the descriptor

Bits that no field names are written as zero.

Detection record:

.. list-table::
   :header-rows: 1
   :widths: 10 14 22 54

   * - word
     - bits
     - field
     - meaning
   * - 1
     - [5:0]
     - preamble
     - preamble index, 0 to 63
   * - 1
     - [13:8]
     - root position
     - index of the root in the descriptor's root list
   * - 1
     - [25:16]
     - root
     - physical root u
   * - 1
     - [47:32]
     - timing advance
     - unsigned, 12 integer and 4 fraction bits, in samples after decimation (0.78125 µs long, 0.5208 µs short)
   * - 2
     - [31:0]
     - peak power
     - window peak in PDP units
   * - 2
     - [37:32]
     - exponent
     - the occasion's block exponent e, signed; the correlation power is peak·2^(2e+E) with E as the datapath specification gives it
   * - 3
     - [31:0]
     - noise
     - noise estimate of the root in PDP units

Occasion summary record:

.. list-table::
   :header-rows: 1
   :widths: 10 14 22 54

   * - word
     - bits
     - field
     - meaning
   * - 1
     - [2:0]
     - status
     - 0 complete, 1 expired, 2 aborted, 3 incomplete capture, 4 overrun
   * - 1
     - [14:8]
     - roots completed
     - roots whose PDP was detected
   * - 1
     - [22:16]
     - detections
     - detection records produced for the occasion, including dropped ones
   * - 2
     - [31:0]
     - noise
     - largest noise estimate over the completed roots, in PDP units
   * - 2
     - [37:32]
     - exponent
     - block exponent e of the occasion, as in the detection record

Descriptor error record:

.. list-table::
   :header-rows: 1
   :widths: 10 14 22 54

   * - word
     - bits
     - field
     - meaning
   * - 1
     - [7:0]
     - code
     - 1 invalid field, 2 late
   * - 1
     - [23:8]
     - index
     - descriptor ring index of the descriptor
   * - 2
     - [63:0]
     - word 0
     - descriptor word 0 as read
   * - 3
     - [63:0]
     - word 1
     - descriptor word 1 as read

Records of one occasion are produced in this order: the detections of each root in root-list order and, within a root, in increasing preamble index, then the summary. No record of an occasion follows its summary. The order of records of different occasions of a cell is free. In particular the summary of an occasion that produced no detections (refused, overrun, incomplete or aborted before processing) may fall between the records of another occasion, and error records take their sequence numbers when they are produced, so they may fall between the records of an occasion in progress. Software should assign records to occasions by their subframe and tag, not by their position in the ring. The sequence numbers give the order of production in every case.

Interrupts
----------

``irq[c]`` is the OR of cell c's ``IRQ_STATUS`` bits that are enabled in ``IRQ_ENABLE``. A status bit is set by its event and cleared by writing 1 to it. If the event and the clearing write fall in the same cycle, the bit stays set.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - event
     - effect
     - visible as
   * - invalid descriptor
     - consumed, next one fetched
     - error record (code 1), ``CNT_DESC_ERROR``, ``IRQ_STATUS`` bit 1
   * - late descriptor
     - consumed, next one fetched
     - error record (code 2), ``CNT_DESC_ERROR``, ``IRQ_STATUS`` bit 1
   * - error response on a descriptor read
     - cell disabled, descriptor not consumed, other cell unaffected
     - ``STATUS`` bit 2, ``IRQ_STATUS`` bit 2
   * - error response on a report write
     - record lost, ``RRING_WR`` stays, the records behind it written again from the same slot
     - ``CNT_RPT_ERROR``, ``STATUS`` bit 3, ``IRQ_STATUS`` bit 3
   * - ring or report queue full
     - record dropped
     - ``CNT_DROPPED``, overflow flag pending, ``IRQ_STATUS`` bit 4
   * - half still transformed at capture start
     - occasion not captured
     - overrun summary, ``CNT_OVERRUN``, ``IRQ_STATUS`` bit 5
   * - budget, reclaim or processing limit
     - partial occasion
     - expired summary with roots completed, ``CNT_EXPIRED``
   * - capture not ended in time
     - occasion dropped
     - incomplete summary
   * - marker outside the skew
     - marker ignored
     - ``CNT_STREAM_ERROR``, ``IRQ_STATUS`` bit 7
   * - beat on the wrong lane
     - beat dropped
     - ``LANE_ERRORS``

``STATUS`` bits 2 and 3 are cleared by writing ``CTRL.ENABLE`` to 1.

Enable and abort
----------------

Writing ``CTRL.ENABLE`` to 1 starts descriptor fetch. Writing it to 0 stops further fetches and lets the occasions already fetched finish. Writing ``CTRL.ABORT`` to 1 aborts the cell; if the same write sets ENABLE, the abort wins and ENABLE is cleared. During an abort:

- descriptor fetch stops and the descriptor waiting in the shadow slot, if any, is discarded without a record (``DRING_CONS`` already counts it);
- a descriptor read in flight completes and its descriptor is discarded without a record (``DRING_CONS`` counts it unless the read returned an error);
- every occasion taken for capture and not yet reported ends with a summary of status aborted, and any capture in progress ends. This includes an occasion that had already finished its processing, whose summary would report status complete, when that summary reaches the report writer after the abort write. Summaries with status expired, incomplete or overrun keep their status;
- items of the cell that were not yet correlated are dropped, and items already in the correlator finish but are discarded;
- transform jobs of the cell that have not started are dropped and their halves freed, and a transform of the cell already running completes and is discarded;
- records already accepted by the report writer are written.

The abort completes when the cell will make no further access for work from before it: every descriptor slot of the cell is free, so every summary has been produced, the forward FFT, the correlator and the detector hold no work of the cell, every record of the cell has left the report queue (written with a counted OKAY response, dropped because the ring or the queue was full, or lost to an error response, so a full ring never holds the abort back), and no AXI read or write of the cell is outstanding. ``CTRL.ABORT`` and ``STATUS`` bit 1 then read 0, ENABLE reads 0 and ``IRQ_STATUS`` bit 6 is set. This happens within 6,144 cycles of the later of the abort write and the cell's last AXI response. The bound covers a transform of the cell that is running when the abort is written, which ends at most about 5,300 cycles later (1,024 points, started while the transform ahead of it still writes). The other cell is never disturbed. Writes to ``CTRL`` other than clearing ENABLE are ignored while an abort is in progress.
