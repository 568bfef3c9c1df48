Weight unit
-----------

The weight unit (``ykp_ul_mmse``) turns the slope-free channel H of every group into the MMSE weights W = (H^H·H + σ·I)^-1·H^H of that group and the MMSE gain g_l of every layer, and it reports the mean gain of every item. It takes one beat of ``ykp_ul_chan_if`` per group and gives one beat of ``ykp_ul_weight_if`` per group, in the same order. The matrix is factored as L·D·L^H, and W is formed by applying the inverse in factored form, L^-H·D^-1·L^-1, to H^H, so A^-1 itself is never stored. All arithmetic is integer arithmetic on two's complement values, and this section defines it to the bit.

Notation
~~~~~~~~

L is the item's layer count (1 to 4) and a = 0 to 3 the antenna. h_al is ``chan[a][l]`` as a complex integer (I + j·Q), σ is ``sigma`` and s is ``scale``. Only layers below L take part, and the values of ``chan`` for layers L and above are ignored.

The following operators are used throughout.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - operator
     - definition
   * - rnd(x, n)
     - for n > 0, floor((x + 2^(n-1)) / 2^n), that is rounding to nearest with ties toward plus infinity, done with an arithmetic right shift; for n ≤ 0, x·2^-n exactly
   * - sat_b(x)
     - x limited to [-2^(b-1), 2^(b-1) - 1]
   * - bits(x)
     - for x ≥ 0 the number of bits of x (0 for 0); for x < 0 the number of bits of -x - 1, so that -2^bits(x) ≤ x < 2^bits(x)
   * - Re, Im
     - real and imaginary part; complex values are stored as two integers of the width given, and sat, rnd and bits act on each part
   * - conj
     - complex conjugate

Products and sums inside one step are exact. A rounding or saturation happens only where a step names it. A complex product (a + jb)(c + jd) is formed as (ac - bd) + j(ad + bc).

Gram matrix
~~~~~~~~~~~

For 0 ≤ j ≤ i < L, the lower triangle of A in chan-LSB² is exact:

   A_ij = Σ_a conj(h_ai)·h_aj, plus σ on the diagonal.

A diagonal entry is real and below 2^34, and every part of an off-diagonal entry is below 2^33 in magnitude. Only the lower triangle is formed, because A is Hermitian.

Column exponents
~~~~~~~~~~~~~~~~

Every layer l gets its own exponent e_l, so that the scaled diagonal lies in [2^20, 2^22), and the matrix is equilibrated with these powers of two:

   e_l = floor((bits(A_ll) - 21) / 2)

   A'_ij = floor(A_ij / 2^(e_i + e_j))   (exact left shift where e_i + e_j < 0)

   h'_al = h_al·2^(11 - e_l)   (exact)

e_l lies in [-11, 6]. A' is held in Q22 (1.0 = 2^22) and h' in Q22 as well, both as 24-bit signed parts. \|A'_ij\| < 2^22 and \|h'_al\| < 2^22 hold by construction. A layer whose column is zero with σ = 0 gets e_l = -11 and A'_ll = 0 and is caught by the pivot floor below.

The weights found from A' and h' (read as Q22 values) equal row l of the weights of A and h times 2^(11 + e_l). The exponent of the group takes this out again.

Reciprocal
~~~~~~~~~~

recip(d) gives y ≈ 2^43 / d, a Q21 value of 1/d for a Q22 argument d in [2^21, 2^22) (0.5 ≤ d < 1). It starts from a seed table of 64 entries indexed by bits 20 to 15 of d and takes two Newton steps.

   T[i] = floor((2^29 + floor((129 + 2i) / 2)) / (129 + 2i)),   i = 0 to 63

   y_0 = T[(d >> 15) mod 64]

   t_n = rnd(d·y_n, 21),   u_n = 2^23 - t_n,   y_(n+1) = rnd(y_n·u_n, 22),   n = 0, 1

   recip(d) = y_2

T[i] is 2^21 divided by the middle of the seed's interval, (129 + 2i)/256, rounded to nearest, so its relative error is below 2^-7. T[0] = 4161790 and T[63] = 2105376. t_n is the product d·y_n in Q22 and u_n is 2 - d·y_n in Q22. All of d, y_n, t_n and u_n fit in 24-bit signed values. Over every d the relative error of y_2 is below 3.6·10^-7 (2^-21.4).

Factorization
~~~~~~~~~~~~~

A' = L·D·L^H is found column by column (j = 0 to L-1), with L unit lower triangular and D diagonal. N_ij = L_ij·D_j is kept for the later columns, so that each entry of L costs one reciprocal product.

   D_j = min(max(A'_jj - rnd(Σ_(k<j) Re(N_jk·conj(L_jk)), 16), 1), 2^22 - 1)

   c_j = 22 - bits(D_j),   y_j = recip(D_j·2^c_j)

   N_ij = sat_24(A'_ij - rnd(Σ_(k<j) N_ik·conj(L_jk), 16)),   i > j

   L_ij = sat_24(rnd(N_ij·y_j, 27 - c_j)),   i > j

D_j and N_ij are Q22, L_ij is Q16 (1.0 = 2^16, range ±128) and y_j is the Q21 mantissa of 1/D_j = y_j·2^(c_j - 21)·2^22 in Q22 terms. c_j lies in [0, 21], so the shift 27 - c_j is at least 6. The floor of one LSB on D_j keeps a rank-deficient matrix finite. The sums over k are empty for j = 0.

Forward and back substitution
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows of H'^H are solved through L, scaled by D^-1 and solved back through L^H, for every antenna a.

   B_ia = sat_24(conj(h'_ai) - rnd(Σ_(k<i) L_ik·B_ka, 16)),   i = 0 to L-1

   c_max = max_(i<L) c_i,   z = floor((c_max + 1) / 2)

   C_ia = sat_24(rnd(B_ia·y_i, 22 + z - c_i))

   V_ia = sat_24(C_ia - rnd(Σ_(i<k<L) V_ka·conj(L_ki), 16)),   i = L-1 down to 0

B is Q22 and stays below 1, because Σ_a \|B_ia\|² ≤ D_i in exact arithmetic. C and V are Q(21 - z), a format shared by all rows of the group and chosen from the smallest pivot, so that \|C_ia\| < 2^21.5 in exact arithmetic and V has about one and a half bits of headroom. The shift 22 + z - c_i is at least 11. V is the weight matrix of the equilibrated problem: W_chan, the weights in units of 1/chan-LSB, has row l equal to V_l·2^(z - 32 - e_l).

Gain
~~~~

The gain of layer l is the diagonal of W·H, which equals 1 - σ·[A^-1]_ll because W·H = A^-1·(A - σ·I):

   g_l = min(max(rnd(Σ_a Re(V_la·h'_al), 21 - z), 0), 2^22)

g_l is Q22 (1.0 = 2^22). The shift 21 - z is at least 10.

Exponent and weights
~~~~~~~~~~~~~~~~~~~~

The group gets one exponent E, and the weights of every layer are rounded to 16 bits under it. With ρ_l = z - 32 - e_l - s, the true weight (input-sample LSB to symbol units) of layer l is V_la·2^ρ_l. The largest part of all layers' weights is placed just below 2^15:

   m_l = max over a and over I and Q of bits(V_la)

   E = min(max(max_(l<L)(m_l + ρ_l) - 15, -32), 31)

   weight[l][a] = sat_16(rnd(V_la, E - ρ_l)),   l < L

   weight[l][a] = 0,   l ≥ L

``exponent`` is E, and W_true = ``weight``·2^E. The scale of the item is part of ρ_l, so no later unit sees it. Only a clamped E can make a weight saturate or vanish. Limiting the shift E - ρ_l to [-16, 25] does not change any result, because a 24-bit part shifted right by 25 or more rounds to 0 and a non-zero part shifted left by 16 or more saturates.

A single exponent serves all layers, so a layer whose weights are 2^k below the largest keeps about 15 - k significant bits.

Mean gain
~~~~~~~~~

The unit sums the g_l of every group of an item, in Q22, over its n groups (the chan beats from ``first`` to ``last``, at most 1,200, so the sum is below 2^33). The mean is formed with the reciprocal of n instead of a division:

   b = bits(n),   y = recip(n·2^(22 - b))

   gain[l] = min(rnd(Σ_groups g_l · y, 28 + b), 32768),   l < L

   gain[l] = 0,   l ≥ L

``gain`` is unsigned with 1.0 = 32768. The value n·2^(22 - b) lies in [2^21, 2^22), and 1/n = y·2^(-21 - b).

Interfaces and order
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - interface
     - use
   * - ``item``
     - one entry per item into a queue of two; the unit uses the layer count and the cell, and the entry leaves the queue with the item's last group
   * - ``chan``
     - one beat per group; ``first`` and ``last`` delimit the item; ``sigma`` and ``scale`` are read on every beat and must be the same for the whole item
   * - ``weight``
     - one beat per group in the order of ``chan``, with ``first``, ``last`` and ``cell_id`` of its chan beat
   * - ``gain``
     - one beat per item, after the weight beat of its last group has been presented
   * - ``ctl``
     - abort of a cell and the unit's busy flags

The unit accepts one group of an L-layer item every 6·L cycles (24 cycles at four layers) and presents the weight beat of a group at most 200 cycles after its chan beat was accepted, when ``weight.ready`` stays high. A group whose weight beat is held back by ``weight.ready`` low holds back the groups behind it and, once the internal queue is full, ``chan.ready``.

Implementation
~~~~~~~~~~~~~~

Eight group engines (``ykp_ul_mmse_core``) do the work. An engine takes one group at a time and runs the steps above in order, with four complex multipliers of 24 × 24 bits that serve the four antennas or the terms of a sum in parallel. Independent operations of a step issue in consecutive cycles, and a step that needs a result waits for it.

The products leave the multipliers three cycles after their issue. The real products of the reciprocal steps, of the entries of L and of the scaled rows C have a zero imaginary operand and are written back in that cycle, so such a step takes four cycles. Complex products are registered in that cycle, and the running sum of each lane over the terms of one substitution row and the sum over the lanes are registered one cycle later. A step that writes back a complex product or a sum (Gram matrix, the later columns of the factorization, substitution rows, gains) therefore takes six cycles. The exponent E and the rounding shift of every layer are formed in three register steps while the gains are computed. The weights are rounded in two cycles: the first shifts each part of V to one bit below its rounding point and limits it to 18 bits, which keeps every saturation, and the second adds that bit and saturates to 16 bits.

An engine takes 39, 82, 129 and 180 cycles for a group of 1, 2, 3 and 4 layers. The accepted chan beat is registered before it reaches its engine and the collection takes one cycle, so a group's latency is two cycles longer when nothing waits ahead of it.

Groups are handed to the engines in ring order and their weight beats are collected in the same order, so the output keeps the order of ``chan``. After the last group of an item, the next engine in the ring receives the item's mean-gain job. It forms the reciprocal of the item's group count at once, with the same reciprocal steps as the factorization, and takes the gain sums only when the collection reaches it, so that they hold every group of the item. The gains of a collected group are added to the sums one cycle after the collection. An engine is free again once its result has been collected. ``chan.ready`` is high while the next engine in the ring is free and no mean job is owed.

The unit testbench (``dv/unit/ul_mmse``, the Makefile's unit rule ``unit_ul_mmse``, seed 1) measured these figures with no gaps at the input and no backpressure at the output:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - layers
     - cycles per group, mean over an item of 100 groups
     - largest gap between two groups
     - latency, largest
   * - 1
     - 5
     - 34
     - 182
   * - 2
     - 10
     - 34
     - 84
   * - 3
     - 16
     - 36
     - 131
   * - 4
     - 22
     - 40
     - 182

The rate is met as a mean. Single groups can wait up to 40 cycles, when the collection waits for a slower group or for a mean job ahead of them, and a group of a short item that follows a 4-layer item can wait for that item's groups (182 cycles at 1 layer).

Abort
~~~~~

While ``ctl.abort[c]`` is high, the unit drops the queued items of cell c, takes and discards chan beats of cell c, drops the groups of cell c in its pipeline before they reach ``weight`` and gives no gain beat for an item of cell c that had not completed. ``ctl.mmse_busy[c]`` is high while the unit holds an item, a group or a partial gain sum of cell c.

Resources
~~~~~~~~~

The eight engines hold 128 multipliers of 24 × 24 bits. Each engine keeps its group's state in flops (the chan values, A, A', h', N, L, D, the reciprocals, B, C or V, the complex products, running sums and lane sums, the exponent steps and the rounded weights). The seed table is a constant table of 64 entries. The unit uses no RAM.

Synthesis of the unit alone at the slow corner (``make synth TOP=ykp_ul_mmse``, two synthesis threads) gives these figures. The clock of 80 MHz is not met yet.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - cells
     - 1,074,259
   * - registers
     - 83,609
   * - area
     - 13.40 mm²
   * - timing by the tool's layout estimate
     - missed by 0.85 ns
   * - worst slack at ideal clocks before repair
     - −3.19 ns

The latest paths are single carry chains of 49 to 52 bits in one cycle: the complex product of a lane, the running sum and the sum over the lanes. In the synthesis estimate of the engine by itself every path meets the clock, and the timing of the whole unit, with its longer wires, is about 3 ns later on the same paths.

Error budget
~~~~~~~~~~~~

The budget is stated against the exact MMSE solution of the same chan, σ and scale in floating point.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - stage
     - error
   * - Gram matrix, h'
     - none
   * - A'
     - below 1 LSB of Q22 per part (truncation), at most 2^-20 relative to each diagonal entry
   * - reciprocal
     - relative error below 2^-21.4
   * - factorization, substitution
     - one rounding of half an LSB per entry and step; the loss grows with the condition number of A'
   * - weights
     - half an LSB of 16 bits on the largest part of the group; 2^k less precision for a layer 2^k weaker
   * - gain
     - half an LSB of Q22 per group and half an LSB of the 16-bit mean

For a condition number of A up to 100, the residual ‖A·W_true - H_true^H‖ / ‖H_true^H‖ (Frobenius norms) must be below -65 dB and every g_l within 5·10^-4 of 1 - σ·[A^-1]_ll. Up to 10^4 the residual must be below -45 dB and g_l within 2·10^-2. Beyond that the result is finite but not bounded by this budget. A group whose exponent E is clamped to -32 or 31 is outside the budget as well, which happens only for a true channel far above the input range.
