Grid reader
===========

The grid reader (``ykp_ul_rd``) owns the AXI4 read channel. It reads the resource grid of every item in the order the estimator and the equalizer consume it, returns the beats through one return buffer in read order, and carries the host's descriptor and allocation reads on their own ID. It contains three modules: ``ykp_ul_rd_gen`` keeps the item queue and walks the read order, ``ykp_ul_rd_buf`` holds the return buffer with its credits and drives the beat streams, and ``ykp_ul_rd`` arbitrates the address channel and passes host fetches through.

Read order
----------

Items are taken from ``ykp_ul_item_if`` into a queue of one when they fire, and the reader is ready for the next item once the walk has loaded the queued one. A deeper queue would let items of one cell that are granted but not yet read delay a cell that joins by more than one item. When the walk loads an item, the row addresses of its DMRS symbol and first data symbol are computed in three cycles (the symbol and resource block offsets, the low 28 bits of their sum with the grid address, then the high bits), so the walk itself needs only additions. These and the other address sums are split into short carry segments to meet the clock. Every read covers one chunk of one symbol: chunk c starts at subcarrier 48c of the allocation and has ``chunk_length`` beats (48, or the remainder of the last chunk). Its address is grid address + symbol × stride + 16 × (12 × first resource block + 48c).

The reads of an item with C chunks are issued in this order:

#. pass 1: DMRS chunks 0 to C − 1;
#. pass 2: DMRS chunks 0 to C − 1;
#. pass 3: DMRS chunks 0 and 1, then for each chunk c from 0 to C − 1 the DMRS of chunk c + 2 if it exists, followed by one read per data symbol of chunk c, in symbol order.

The next item is loaded as soon as the last data read of the current item has been handed to the page split, so its first pass 1 read reaches the page split three cycles after the current item's last read. The reads of the current item are still being issued in that time, because every read is a burst of up to 48 beats.

Page split and address channel
------------------------------

A read that would cross a 4 KB boundary is cut there into two bursts. Each piece is issued, reserved and tracked on its own. The address outputs are registered. Grid reads use ID 0 and host fetches ID 1, and when both have a burst ready the two sources take turns.

A host fetch of up to 64 beats is taken when the fetch path is idle and is split at 4 KB in the same way. Its beats go straight to the host, registered once, with ``rsp_error`` from ``rresp[1]`` and ``rsp_last`` on the last beat of the request. A fetch that has been taken is always read in full, also during an abort, because the host waits for its beats.

Credits and return buffer
-------------------------

The return buffer holds 256 beats in a two-port RAM wrapper. A grid burst is issued only when the free credit covers all its beats, and the credit is taken when the burst enters the address register. A credit comes back when its beat leaves the reader, either on a stream or by a discard. Up to 32 grid bursts can be outstanding, so 256 beats of memory latency can be covered. ``rready`` is high in every cycle after the first one out of reset.

Beats are written in arrival order. Each outstanding burst keeps its cell, stream, pass, beat count and end flags in a list of 32 entries, and a read error is recorded against the burst that it arrived in. The read side takes one beat per cycle from the RAM while its skid of four entries has room, and the beat then passes an output register. Strict read order holds across both streams: the head beat goes to ``dmrs`` (pass 1 to 3, ``last`` on the last beat of the pass) or to ``data`` (pass 0, ``last`` on the item's last data beat), and nothing behind it moves until it is taken.

Read status
-----------

Read errors are gathered per cell from the bursts of the current item. When the item's last data beat leaves the reader, one ``rdstat`` beat with the item's error flag is queued (two entries). The last data beat waits if that queue is full. A burst answered with an error still delivers all its beats unchanged.

Abort
-----

While ``ctl.abort[c]`` is high the reader drops queued items of cell c, stops the walk of its current item, and issues no further read of the cell. A burst already in the address register stays there until it is accepted. Returned beats of the cell are still taken from the bus and then discarded, either at the RAM read side or in the output register, and their credits come back. The cell's ``rdstat`` entries are discarded too. ``rd_busy[c]`` is high while any queued item, walk, read, outstanding burst, buffered beat, read status or host fetch of the cell is held. Beats of the other cell continue in their order.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - parameter
     - default
     - meaning
   * - ``Beats``
     - 256
     - return buffer size in beats
   * - ``PieceDepth``
     - 32
     - grid bursts outstanding or buffered
   * - ``FetchDepth``
     - 4
     - host fetch bursts outstanding

Verification
------------

The unit testbench (``dv/unit/ul_rd``) fires random items of both cells (1 to 100 resource blocks, normal and extended CP, shortened, both slots, grids placed so that reads cross 4 KB) against a memory model with random latency up to 100 cycles, interleaved IDs, random ``rvalid`` gaps and injected read errors, with random backpressure on both streams and on ``rdstat``. Host fetches run alongside. Every grid burst is compared with the read order computed independently in ``gen_ul_rd.py``, and every beat, pass, ``last`` flag and read status with the same model. The bench also aborts cell 1 three times and resets the unit in mid-traffic. The checker ``ykp_ul_rd_chk`` is bound in every run. The formal harness ``formal/ykp_ul_rd_credit`` checks, at 32 beats of buffer, that a grid read is issued only when the beats reserved and not yet gone leave room for all its beats, and that the credit register matches that count. It is a bounded proof of 17 cycles from reset. The harness ``formal/ykp_ul_rd_abort`` checks, at 12 beats of buffer with items of one resource block, no host fetches and every stream ready, that no grid read of a cell is chosen while its abort is high, as a bounded proof of 32 cycles from reset. Its cover statements reach an abort with reads of both cells open, and a cell let go after beats of it were thrown away. The checker asserts in every simulation that a cell is busy while any of its grid reads is open, and that once an aborting cell has no grid read or host fetch open, ``rd_busy`` of the cell falls within 262 cycles in which every stream is ready (the return buffer's 256 beats plus six). That bound is not proved, because at 12 beats of buffer the solver did not finish the first step at which the harness can reach it (step 20), in bounded or unbounded mode.
