Equalizer
---------

The equalizer (``ykp_ul_eq``) applies the weights of the weight unit to every data resource element of an item, one subcarrier of four antennas per clock at any layer count, turns each layer's result back by its timing slope and writes it as 16-bit symbols in output bursts. At four layers it makes 16 complex multiply-accumulates and four rotations per clock. This section defines the arithmetic to the bit and the order of everything it consumes and produces. The operators rnd, sat and bits are those of the weight unit section.

Equalization
~~~~~~~~~~~~

A data beat carries y_a, the sample of antenna a (16-bit I and Q), of subcarrier k of the item, where k counts from the allocation's first subcarrier. The group of subcarrier k is floor(k / G), with G the item's despreading spacing. Because G divides 12 and every chunk holds a multiple of 12 subcarriers, the groups of a chunk are its own, and chunk c uses the weight beats of groups 48·c/G to (48·c + chunk_length(c))/G - 1. The weights ``weight[l][a]`` and the exponent E of that group give, for every layer l below L:

   x_l = Σ_a weight[l][a]·y_a

x_l is exact: every part of a product is below 2^31 in magnitude and the sum of four complex products fits in 35 bits. The true symbol is x_l·2^E. It is brought to Q14 (1.0 = 2^14) with two guard bits over the output format:

   v_l = sat_18(rnd(x_l, -E - 14))

The shift -E - 14 lies in [-45, 18]. Limiting it to [-18, 36] changes no result, because a 35-bit part shifted right by 36 or more rounds to 0 and a non-zero part shifted left by 18 or more saturates. v_l saturates at ±8 per part, the same range as the output.

Slope rotation
~~~~~~~~~~~~~~

The item's slope beat gives ``start[l]`` and ``step[l]`` (24 bits, 2^-24 turn). The phase of layer l at subcarrier k is

   φ_l(k) = (start[l] + k·step[l]) mod 2^24

formed by exact modular addition: φ at the first subcarrier of chunk c is start + 48·c·step, and each further subcarrier of the chunk adds step. Every data symbol of a chunk starts again from the chunk's first phase.

The phase is rounded to 4,096 steps per turn and looked up in a quarter-wave table of 1,025 entries:

   p = floor((φ + 2^11) / 2^12) mod 4096,   q = floor(p / 1024),   r = p mod 1024

   T[i] = round(32767·sin(π·i / 2048)),   i = 0 to 1024, rounded half away from zero

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - quadrant q
     - cosine C
     - sine S
   * - 0
     - T[1024 - r]
     - T[r]
   * - 1
     - -T[r]
     - T[1024 - r]
   * - 2
     - -T[1024 - r]
     - -T[r]
   * - 3
     - T[r]
     - -T[1024 - r]

T[0] = 0, T[512] = 23170 and T[1024] = 32767. C and S are Q15 values (1.0 = 32768, so the table has a gain of 32767/32768). The output turns v_l by exp(+j·2π·φ_l(k)/2^24):

   out_I = sat_16(rnd(Re(v_l)·C - Im(v_l)·S, 17))

   out_Q = sat_16(rnd(Re(v_l)·S + Im(v_l)·C, 17))

The output is Q12 (1.0 = 4096), rounded to nearest with ties toward plus infinity and saturated to [-32768, 32767]. A layer with ``start`` and ``step`` of zero passes through with the table's gain (C = 32767, S = 0).

Output bursts
~~~~~~~~~~~~~

The outputs of one layer, one data symbol and one chunk form one burst on ``out`` of chunk_length(c)/4 beats (12 for a full chunk). Beat b holds subcarriers k0 + 4b to k0 + 4b + 3, subcarrier k0 + 4b + i in bits [32i + 31 : 32i], with I in the low and Q in the high 16 bits. The address of the burst, given with its first beat, is

   ``out_addr[l]`` + 4·((output_symbol_base(slot) + j)·M + k0)

where j is the index of the data symbol within the slot (0 first), M = 12·N the item's subcarrier count and k0 = 48·c the chunk's first subcarrier. ``first`` marks the first and ``last`` the last beat of every burst, and ``item_last`` the last beat of the item's last burst.

Bursts come in this order: for every chunk, for every data symbol of the slot, layers 0 to L-1. The data of the chunk arrives in the same order of chunks and symbols, so the equalizer collects one data symbol of a chunk for all layers before it sends that symbol's bursts.

Consumption and buffers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - interface
     - use
   * - ``item``
     - one entry per item into a queue of two; fields used are the cell, slot, CP type, shortening bit, first and number of resource blocks, layer count, spacing and output addresses
   * - ``slope``
     - one beat per item, taken into a queue of two in item order
   * - ``weight``
     - one beat per group, in group order, written into the weight buffer
   * - ``data``
     - one beat per data resource element, in read order: for every chunk, every data symbol, every subcarrier of the chunk; ``last`` on the item's last beat
   * - ``out``
     - output bursts as above
   * - ``ctl``
     - abort of a cell and the unit's busy flags

Items are handled strictly in order. The slope beat and the weight beats of an item are consumed in order and belong to the oldest item whose data is not yet complete, or, once all its weights are in, to the next one. The grid reader returns the DMRS of an item's pass 3 only after the data of the previous item, so the weights of an item never arrive while the data of the previous item is incomplete. The weight buffer relies on this order: it holds the chunks of one item at a time, and an abort of the item in progress frees all three chunk places.

The weight buffer holds the weights and exponents of three chunks of groups (at most 48 groups each). Weight beats of a chunk are written as they come, and they are accepted while one of the three chunk places is free. A place is freed when the last data beat of its chunk has been taken. The data of chunk c is taken once the item's slope beat is there and either all of chunk c's weights are in or, in the chunk whose weights are still being written, the weights of the group after the beat's own group were written in an earlier cycle. The data of the first chunk of an item therefore follows its weights group by group instead of waiting for the whole chunk. Because the grid reader sends the DMRS of chunk c + 2 ahead of the data of chunk c, the weights of chunks c + 1 and c + 2 can arrive while the data of chunk c is processed.

The output buffer holds four data symbols of a chunk for all four layers (one data symbol is 48 outputs per layer). A data beat that starts a data symbol is taken only if a symbol place is free, and the place is freed when the last beat of its last burst has been read out for ``out``. With four places the equalizer takes one data beat every clock while ``out`` is ready, because a symbol takes 48 clocks to fill and at most 48 clocks to send.

Implementation
~~~~~~~~~~~~~~

A data beat is taken in cycle t when its chunk's place is open, the item's slope is there and, for the first beat of a data symbol, an output place is free. A place is open while it is full and, in the chunk whose weights are being written, while the counters of cycle t - 1 show the group after the data side's current one written. The data side moves by at most one group a cycle, so the beat's own weights are in the buffer. The open flags are registered per place, and the path to ``data.ready`` selects them as it selected the full flags. In the same cycle the weight buffer is read at the chunk's place and the subcarrier's group (two cycles), and the phase of every layer is formed and rounded to its table index. Each layer has its own datapath (``ykp_ul_eq_layer``), eleven cycles in all: 16 multipliers of 16 × 16 bits over two stages, the antenna sum over three (two antennas per half, then the low and the high bits of the total), the exponent shift over two (the truncated shift, then the rounding bit added on the 18 bits that survive saturation), four multipliers of 18 × 16 bits over three stages for the rotation, and the output rounding. The outputs of the four layers reach the packing registers in cycle t + 13. The burst addresses of a symbol place are added in the cycle after the place is reserved. Four subcarriers of a layer form a beat, which is written to the symbol store, layer 0 at once and layers 1 to 3 in the next three cycles. A symbol place whose last beat is written is read out burst by burst into an output FIFO of four beats.

The weight buffer is one two-port RAM of 256 words of 518 bits (three places of 64 groups, 512 bits of weights and 6 of exponent). The symbol store is one two-port RAM of 256 words of 128 bits (four places of four layers and 16 beats). Each layer has its own table of 1,024 entries of 30 bits (the sine and cosine pair of the table above), so 80 multipliers and four tables serve the four layers.

The unit testbench (``dv/unit/ul_eq``, the Makefile's unit rule ``unit_ul_eq``) compares every output beat bit for bit with a NumPy model of this section, for 12 random items per seed (1 to 100 resource blocks, 1 to 4 layers, every G, both slots and CP types, shortened items, random slopes and exponents, one item with no slope) with random gaps on every input and backpressure on ``out``. Without gaps and backpressure (``+gap=0 +ready=100``, seed 1) it took 40,739 data beats and held data back in 270 cycles, which waited for weights or a slope at the start of an item. The bench also cuts a pass by a reset in mid-traffic and aborts one cell in mid-traffic, in which the other cell's outputs must stay exact.

Abort
~~~~~

While ``ctl.abort[c]`` is high, the equalizer drops the queued items of cell c, and if the item in progress belongs to cell c, it stops it: its weight buffer and slope are freed, and its data, weight and slope beats at the inputs are taken and discarded. Outputs of cell c already computed are dropped, except that a burst whose first beat has been read out for ``out`` is completed, because the writer has issued its address. ``ctl.eq_busy[c]`` is high while the equalizer holds an item, a slope, weights, data in its pipeline or outputs of cell c.

Error budget
~~~~~~~~~~~~

The budget is stated per layer output against x_l·2^E turned exactly by 2π·φ_l(k)/2^24, in symbol units, with weights and data taken as given.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - stage
     - error
   * - multiply-accumulate
     - none
   * - exponent shift
     - half an LSB of Q14 per part (3.1·10^-5)
   * - rotation table
     - phase at most π/4,096 rad (7.7·10^-4 relative, -62 dB), table magnitude at most 1.5·10^-5 relative plus the gain 32767/32768
   * - output rounding
     - half an LSB of Q12 per part (1.2·10^-4)

Away from saturation the error of every output part is below 8.2·10^-4·|x| + 1.7·10^-4 in symbol units.
