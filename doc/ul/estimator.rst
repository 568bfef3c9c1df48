Channel estimator
=================

The channel estimator (``ykp_ul_chest``) turns the three DMRS passes of an item into the slope of every layer (pass 1), the noise variance and the layer powers (pass 2) and the slope-free channel of every group (pass 3). Each pass is processed at one subcarrier per clock. A DMRS beat is multiplied by the conjugate reference value of its subcarrier, rotated per layer by the cyclic shift, and despread once per group by a triangular window. The despread values of a group are then handled one layer per clock, which is always fast enough because the spacing G is at least the number of layers L.

Conventions
-----------

All arithmetic is on two's complement integers and every sum is exact unless a rounding or a saturation is stated.

* ``rnd(x, s) = (x + 2^(s−1)) >>> s`` for s ≥ 1 rounds to nearest with ties towards plus infinity. ``>>>`` is an arithmetic right shift.
* ``sat_n(x)`` clamps x to the n-bit signed range.
* ``round()`` in a table formula rounds half away from zero and is evaluated in double precision.
* A complex value is written (I, Q), and conj(a) = (a_I, −a_Q).

Item fields and the constants derived from them:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - symbol
     - meaning
   * - N, M
     - ``num_rb`` and M = 12·N, subcarriers k = 0 to M − 1
   * - L
     - ``layers``, 1 to 4; layer l runs from 0 to L − 1
   * - G
     - ``spacing``, 1, 2, 3, 4 or 6, with L ≤ G
   * - S, h
     - ``smooth``, odd, 3 to 15, and h = (S − 1)/2
   * - n_l, w_l
     - ``shift[l]`` (0 to 11) and −1 when ``occ_neg[l]`` is set, +1 otherwise
   * - N_g
     - M/G, the number of groups, g = 0 to N_g − 1
   * - floor
     - ``noise_floor``, in the units of the record's noise field

.. list-table:: Constants of the spacing
   :header-rows: 1

   * - G
     - c0
     - s_G
     - κ_G
     - μ_G
   * - 1
     - 0
     - 0
     - 1
     - 64
   * - 2
     - 0
     - 2
     - 1
     - 64
   * - 3
     - 1
     - 3
     - 9/8
     - 81
   * - 4
     - 1
     - 4
     - 1
     - 64
   * - 6
     - 2
     - 5
     - 9/8
     - 81

c0 = (G − 1) >> 1 is the centre of group 0, s_G = floor(log2(G²)), κ_G = G²/2^s_G and μ_G = 64·κ_G².

Ports
-----

The unit has ``clk``, ``rst_n`` and these modports: ``item`` (``ykp_ul_item_if.chest``), ``dmrs`` (``ykp_ul_beat_if.dst``), ``refseq`` (``ykp_ul_ref_if.chest``), ``chan`` (``ykp_ul_chan_if.chest``), ``slope`` (``ykp_ul_slope_if.chest``), ``est`` (``ykp_ul_est_if.chest``) and ``ctl`` (``ykp_ul_ctl_if.chest``).

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - stream
     - beats per item
     - content
   * - ``dmrs`` in
     - 3·M
     - passes 1, 2 and 3 of the item, k = 0 to M − 1 each, ``pass`` = 1, 2, 3, ``last`` on k = M − 1
   * - ``refseq`` in
     - 3·M
     - r(k) for the same subcarriers, through a FIFO of two entries; a DMRS beat and the reference value at the head of the FIFO are always used together
   * - ``slope`` out
     - 1
     - ``step[l]`` and ``start[l]``, after pass 1
   * - ``est`` out
     - 1
     - ``noise``, ``power[l]`` and ``offset[l]``, after pass 2
   * - ``chan`` out
     - N_g
     - one beat per group in pass 3, with ``sigma``, ``scale``, ``first`` on g = 0 and ``last`` on g = N_g − 1

Every output carries the item's cell. Fields of layers from L up are zero in every output.

Operation
---------

Items are taken from the item interface in order. ``chest_ready`` is high while fewer than two items wait, so the unit holds at most three: one whose passes run and two more. The unit moves through pass 1, pass 2 and pass 3 of an item and then starts pass 1 of the next. The smoothing and the chan values of the last groups of pass 3 finish beside the next item's pass 1, with parameters (cell, L, S, N_g and the pass) that they take at the start of pass 2, and the next item's pass 2 starts only after they have. It waits three times per item:

* after the last beat of pass 1, until the CORDIC is at most 7 cycles from the slope of every layer (pipeline drain and CORDIC);
* after the last beat of pass 2, until the smoothing window has passed the last group and the noise variance, the powers and the scale are at most 16 cycles from being known;
* after the last beat of pass 3, until the front end and the slope removal have drained and the est beat has been pushed.

Meanwhile ``dmrs.ready`` is low. The reference values enter a FIFO of two entries, so ``refseq.ready`` is high whenever that FIFO has room, and ``dmrs.ready`` does not depend on ``refseq.valid``. Pass 2 can start before the slope is known because its first value reaches the slope removal at least 9 cycles after its first DMRS beat is taken (the shortest measured, at G = 1). The slope beat is pushed as soon as the slope is known, which can be during pass 2, and the checker asserts that no value of pass 2 reaches the slope removal before its item's slope. Pass 3 can start before the scale is known because its first chan value is formed at least 24 cycles after its first DMRS beat is taken (the shortest measured, at G = 1, L = 1 and S = 3). The unit testbench at seed 1 found at least 9 cycles between the scale and the first chan value of every item, and the checker asserts that no chan value is formed before its item's scale. In pass 3 the chan values of a group are written layer by layer into a buffer of 16 groups, from which the head group is read into one of two output registers while the other waits at ``chan``. The unit takes the first beat of a group only while the buffer has room for that group and every group begun before it, so backpressure on ``chan`` never loses a value. The smoothing holds back h + 2 groups before the first chan beat, which 16 groups cover for every S. The slope and est outputs go through FIFOs of two entries, so the unit waits for their consumers only when two beats are already waiting. The est beat is pushed as soon as the noise and the powers are known, which can be during pass 3, and the item does not end before it has been pushed. The weight unit's backpressure on ``chan`` holds pass 3, and the next item's pass 1 starts only after it.

Least squares
-------------

For every subcarrier k and antenna a (0 to 3), with y_a(k) the DMRS sample (16-bit I and Q) and r(k) the reference value (1.0 = 16,384):

* z_a,I(k) = rnd(y_I·r_I + y_Q·r_Q, 13)
* z_a,Q(k) = rnd(y_Q·r_I − y_I·r_Q, 13)

z is y·conj(r) in units of half an input LSB, 18 bits signed (|z_I|, |z_Q| ≤ 92,691).

Cyclic shift and OCC
--------------------

Layer l removes its cyclic shift with the rotation index m_l(k) = (n_l·k) mod 12, kept as a counter that adds n_l per subcarrier and subtracts 12 when it reaches 12 or more. The rotation by −30°·m is a selection and an addition, with √3·x formed as H(x) = rnd(56,756·x, 15) (56,756 = round(√3·2^15)). With x = z_I and y = z_Q, the rotated value u = z·exp(−jπm/6) in units of a quarter LSB is:

.. list-table::
   :header-rows: 1

   * - m
     - u_I
     - u_Q
     - m
     - u_I
     - u_Q
   * - 0
     - 2x
     - 2y
     - 6
     - −2x
     - −2y
   * - 1
     - H(x) + y
     - H(y) − x
     - 7
     - −H(x) − y
     - −H(y) + x
   * - 2
     - x + H(y)
     - y − H(x)
     - 8
     - −x − H(y)
     - −y + H(x)
   * - 3
     - 2y
     - −2x
     - 9
     - −2y
     - 2x
   * - 4
     - −x + H(y)
     - −y − H(x)
     - 10
     - x − H(y)
     - y + H(x)
   * - 5
     - −H(x) + y
     - −H(y) − x
     - 11
     - H(x) − y
     - H(y) + x

The OCC sign follows: v_l,a(k) = w_l·u. v is 19 bits signed.

Despreading
-----------

Group g holds subcarriers gG to gG + G − 1 and has the centre k_g = gG + c0, which is an integer for every G. The triangular window of group g covers k_g − G + 1 to k_g + G − 1. Where it lies inside the allocation (k_g ≥ G − 1 and k_g + G − 1 ≤ M − 1) the group is an inner group:

T_l,a(g) = Σ_{j = −(G−1)}^{G−1} (G − |j|)·v_l,a(k_g + j)

Otherwise the group is a fallback group and uses the plain sum of its own subcarriers, scaled to the same gain:

T_l,a(g) = G·Σ_{i = 0}^{G−1} v_l,a(gG + i)

The fallback groups are g = 0 for G ≥ 2 and g = N_g − 1 for G ≥ 3. Both sums are exact and fit 24 bits signed. The despread value is

P_l,a(g) = rnd(T_l,a(g), s_G + 1)

which is 2κ_G times the window's weighted mean in input LSB, 18 bits signed. The centroid of a fallback group is gG + (G − 1)/2, which for even G lies half a subcarrier after k_g. This offset is not corrected (see the error budget).

In hardware the triangle is two running sums per layer, antenna and component, sampled once per group (second difference of the double sum at k_g − 1), computed modulo 2^24, which gives the exact sum because the result fits 24 bits.

Pass 1: slope
-------------

For every layer the correlation of neighbouring groups is accumulated exactly (48 bits signed per component):

C_l = Σ_{g = 1}^{N_g − 1} Σ_{a = 0}^{3} P_l,a(g)·conj(P_l,a(g − 1))

Fallback groups take part like inner ones. At the end of the pass the angle of C_l is found by a CORDIC in vectoring mode that accumulates the angle per subcarrier, θ_l/G, directly. The steps below are the same for every layer.

1. Normalization. n is the smallest n ≥ 0 for which C_l,I >>> n and C_l,Q >>> n both lie in −2^22 to 2^22 − 1. x = C_l,I >>> n and y = C_l,Q >>> n. If x and y are both zero, step_l = 0 and the remaining steps are skipped.
2. Half-plane. If x < 0, x and y are negated and the angle register A starts at +H_G when the original y is 0 or more and at −H_G otherwise. Else A starts at 0. H_G = round(2^27/G).
3. Iterations i = 0 to 21. With x and y from the previous iteration: if y ≥ 0, x' = x + (y >>> i), y' = y − (x >>> i) and A' = A + a_G(i); otherwise x' = x − (y >>> i), y' = y + (x >>> i) and A' = A − a_G(i). a_G(i) = round(2^28·atan(2^−i)/(2π·G)). x and y are 26 bits signed and A is 30 bits signed; none of them can overflow.
4. step_l = rnd(A, 4), taken modulo 2^24 as a signed 24-bit value. Its unit is 2^−24 turn per subcarrier.

θ_l = G·step_l modulo 2^24 (signed 24 bits, 2^−24 turn per group) is the slope that passes 2 and 3 remove, so that removal and the equalizer's rotation use exactly the same angle.

The slope beat is sent after the CORDIC, one per item: ``step[l]`` = −step_l and ``start[l]`` = c0·step_l modulo 2^24. The equalizer then turns subcarrier k by −(k − c0)·step_l, which at the centre k_g of group g is exactly −g·θ_l. Passes 2 and 3 took the slope out of the channel, not out of the data, so the equalized symbol of subcarrier k still carries (k − c0)·step_l, and this turn takes it off.

The record's timing offset is ``offset[l]`` = sat_16(−rnd(step_l, 8)), in units of 2^−16 turn per subcarrier, positive for a late arrival.

Passes 2 and 3: slope removal and smoothing
-------------------------------------------

Group g of layer l is turned by the phase φ_l(g) = (−g·θ_l) mod 2^24, an unsigned 24-bit fraction of a turn, formed by subtracting θ_l once per group from zero at g = 0. The index j = ((φ_l(g) + 2^11) >> 12) mod 4,096 selects the phasor e = (S((j + 1,024) mod 4,096), S(j)) from the reference generator's quarter-wave table and fold (1.0 = 16,384). Then:

* X_I = rnd(P_I·e_I − P_Q·e_Q, 14)
* X_Q = rnd(P_I·e_Q + P_Q·e_I, 14)

X is 18 bits signed. Group g is smoothed over the groups lo(g) = max(0, g − h) to hi(g) = min(N_g − 1, g + h), so the window is shortened at both allocation edges, and also everywhere when N_g is below S. With c(g) = hi − lo + 1 groups:

* Σ_l,a(g) = Σ_{i = lo}^{hi} X_l,a(i), exact, 22 bits signed;
* pass 2: Y_l,a(g) = rnd(Σ·ρ2(c), 15), component by component;
* pass 3: Y'_l,a(g) = rnd(Σ·ρ3(c), 15), component by component.

The division by the count is a multiplication by a reciprocal table, and in pass 3 the table also removes κ_G:

* ρ2(c) = round(2^15/c), c = 1 to 15;
* ρ3(c) = round(2^15/(κ_G·c)), c = 1 to 15, one column for κ_G = 1 and one for 9/8.

Y is in the units of P (2κ_G per input LSB) and Y' in units of half an input LSB, both 18 bits signed.

Pass 2: noise and power
-----------------------

The residual of every group is E_l,a(g) = X_l,a(g) − Y_l,a(g), and pass 2 accumulates exactly:

* NE = Σ_l Σ_a Σ_g (E_I² + E_Q²) over layers below L, 56 bits;
* PS_l = Σ_a Σ_g (Y_I² + Y_Q²) for every layer, 48 bits;
* QS = Σ_g Q_G(c(g), b(g)), with b(g) the number of neighbours of g in its window, b = [g ≥ 1] + [g ≤ N_g − 2].

The window correction Q_G(c, b) is a constant table:

Q_G(c, b) = round(2^12·16·κ_G²·τ_G·q), with q = 1 − 1/c − 2bρ_G/c + 2(c − 1)ρ_G/c², τ_G = (2G² + 1)/(3G³) and ρ_G = (G² − 1)/(2(2G² + 1)).

τ_G is Σ_j t(j)², the despread noise variance per unit noise variance per resource element, and ρ_G is the correlation of the despread noise of neighbouring inner groups, whose windows overlap. q is the expected residual power, in units of the despread noise variance, of a group whose window has c groups and b neighbours of g, with neighbouring groups correlated by ρ_G and groups further apart uncorrelated. The table treats fallback groups as inner ones. For c = 1 the residual is zero and so is q.

When the last group has left the smoothing window, five quotients are formed by restoring division, two quotient bits per cycle, with no divide operator. A quotient that would reach 2^40 is 2^40 − 1. In hardware the three trial subtractions of a cycle (by D, 2D and 3D) run side by side, and the sums NE and PS_l are kept in halves whose upper half takes the carry one cycle later.

* noise40 = floor(2^20·NE / (L·QS))
* power40_l = floor(2^10·PS_l / (μ_G·N_g)) for every layer below L

noise40 and power40 are in the record's units, 2^−8 of the squared input LSB per resource element and antenna. The noise variance after the floor is noiseF = max(noise40, floor). The est beat holds ``noise`` = min(noiseF, 2^32 − 1), ``power[l]`` = min(power40_l, 2^32 − 1) and the offsets of pass 1.

The power of a layer is the mean of |Y|² over antennas and groups, that is of the smoothed, slope-free estimate. It therefore contains the part of the noise that the smoothing leaves, about τ_G/S of the noise variance.

Scale and sigma
~~~~~~~~~~~~~~~

The item's ``scale`` comes from the larger of the strongest layer's power and the noise variance. With B the bit length of p = max(noiseF, max_l power40_l) (B = 0 for p = 0, otherwise the position of the highest one plus one):

scale = (B − 31) >>> 1

which lies in −16 to 4. When a layer is the larger, the root-mean-square of its chan values lies between 2^11 and 2^12. When the noise is the larger, the chan values are smaller by the square root of the ratio, so that ``sigma`` stays below 2^24. Only the rounding of a noise variance at the very top of its range can reach 2^24, which the limit below clips by one unit. With e = 8 + 2·scale, the noise variance in chan units is:

* ``sigma`` = min(rnd(noiseF, e), 2^24 − 1) for e ≥ 1;
* ``sigma`` = min(noiseF·2^(−e), 2^24 − 1) for e ≤ 0.

Pass 3: channel
---------------

With s = 1 + scale, every component of Y' becomes

* chan = sat_16(rnd(Y', s)) for s ≥ 1;
* chan = sat_16(Y'·2^(−s)) for s ≤ 0;

so that the channel in input LSB is chan·2^scale. The chan beat of group g holds chan[a][l] for every antenna and every layer below L, zeros for the other layers, the item's ``sigma`` and ``scale``, ``first`` for g = 0 and ``last`` for g = N_g − 1.

Tables
------

Every table is a constant generated by ``scripts/gen_ul_tables.py``, which writes the package ``ykp_ul_chest_tables_pkg``:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - table
     - size
     - entries
   * - a_G(i)
     - 5 × 22, 26 bits
     - CORDIC angle steps per subcarrier, 2^−28 turn
   * - H_G
     - 5, 28 bits
     - half a turn per subcarrier, 2^−28 turn
   * - ρ2, ρ3
     - 15 and 2 × 15, 17 bits
     - smoothing reciprocals
   * - Q_G(c, b)
     - 5 × 15 × 3, 18 bits
     - noise window correction

Error budget
------------

The rounding steps add noise to the channel estimate of every group. The table gives each as noise power in input LSB², referred to the channel per resource element, and relative to a layer whose channel has a root-mean-square of 2^10 input LSB (about −30 dB from full scale at the input). For a layer of amplitude A the relative figures change by 20·log10(2^10/A) dB. Quantization of the input itself (1/6 LSB²) is −68 dB on the same scale.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - stage
     - rounding
     - LSB²
     - dB
   * - reference value
     - phase to 2^−12 turn, value to 2^−14 (relative error)
     - 
     - −67
   * - least squares
     - z to 1/2 LSB, per subcarrier, then reduced by the window
     - 0.042·τ_G
     - −74
   * - √3 rotation
     - H(x) to 1/4 LSB, on two thirds of the shifts
     - 0.011·τ_G
     - −80
   * - despread value P
     - to 1/(2κ_G) LSB
     - 0.042
     - −74
   * - slope removal
     - phasor to 2^−12 turn and 2^−14, X to 1 unit of P
     - 
     - −67, −74
   * - smoothing
     - reciprocal table (gain error below c·2^−16) and Y' to 1/2 LSB
     - 0.042
     - −73, −74
   * - chan
     - to 2^scale LSB, strongest layer at 2^11 to 2^12 chan LSB rms unless the noise is larger
     - 
     - −74 or better
   * - slope angle
     - CORDIC residual and table roundings, below 2 units of 2^−24 turn per subcarrier
     - 
     - removed and put back with the same value

Together they come to about −62 dB for a layer of 2^10 LSB. A layer 20 dB weaker (2^6.7 LSB) sees about −46 dB, because the absolute roundings grow by 20 dB and its chan values have about 2^8 LSB rms. The accuracy target's 0.2 dB of SINR at 30 dB SNR allows added noise 13 dB below the noise, that is −43 dB, so the budget holds for layers of about 2^6 input LSB rms or more.

The method's own approximations, which the floating-point model of the same method shares:

* The fallback groups of even G are centred half a subcarrier after k_g. With a timing offset of τ the group is turned by π·15 kHz·τ too little (1.4° at 0.5 µs, −32 dB on one or two groups, spread by the smoothing over h neighbours).
* The noise correction Q ignores the fallback groups' own noise variance (1/G instead of τ_G, 1.2 dB more for G = 2 and 0.25 dB more for G = 6 on those groups) and the factor cos θ on the neighbour correlation after slope removal (0.04 dB at G = 6 and 0.5 µs).
* Channel variation inside the smoothing window adds to the residual and so to the noise variance, most at high SNR with a long S and a frequency-selective channel.
* The residual of the fallback groups also reaches the noise variance. On a noiseless pure-delay channel with G = 6 and four layers the reported noise lies only about 28 dB below the layer power, where G = 1 gives 63 dB.

Fixed cost
----------

The waits at the ends of the passes are the unit's per-item fixed cost. After pass 1 the pipeline drains, the CORDIC finds the normalization of every layer in the cycle it starts, shifts every layer in the next cycle and takes the half-plane in the one after, and then runs its 22 iterations on all layers together, one iteration per cycle. Pass 2 overlaps the last four iterations, the store and the two cycles until the slope reaches the slope removal. After pass 2 the smoothing window passes the last h groups (h·L cycles) and the squares drain. The division then takes 21 cycles and the floor, scale and sigma take five more, of which pass 3 overlaps the last 16. After pass 3 only the front end and the slope removal drain before the next item's pass 1 starts, and the smoothing of the last groups overlaps that pass. The unit testbench (``make test``, test ``unit_ul_chest``, seed 1) measured these waits without backpressure:

.. list-table::
   :header-rows: 1

   * - wait
     - L = 1
     - L = 4
   * - after pass 1
     - 39
     - 42 to 43
   * - after pass 2
     - 41 to 47
     - 47 to 72
   * - after pass 3
     - 18
     - 21 to 22

At G = 1 and G = 2 pass 3 also takes fewer than one beat per clock, because the chan buffer limits the groups in flight (about 2.5 cycles per group at G = 1 and L = 1). The weight unit takes at least 6 cycles per group, so this stays below its own rate.

Abort
-----

While ``ctl.abort[c]`` is high, waiting items of cell c are dropped, an item of cell c whose passes run is stopped and its statistics are cleared, DMRS beats and reference values of cell c are taken and discarded, values of cell c in the pipeline produce no output, and entries of cell c in the chan buffer, the reference FIFO and the slope and est FIFOs are removed, one per cycle and FIFO, without being presented. ``ctl.chest_busy[c]`` is high while the unit holds any of these for cell c and falls at most 16 cycles after the abort rises. An item of the other cell is neither dropped nor changed. The pipeline holds the statistics of one item at a time, so an item of the other cell waits in the queue until the stopped item is cleared, which happens in the cycle the abort rises.

Resources
---------

Multipliers: 16 of 16 × 16 bits (least squares, two stages), 16 of 18 × 18 bits shared by the pass 1 correlation and the slope removal, 8 of 22 × 17 bits for the smoothing, 8 of 19 × 19 bits for the residual squares and 8 of 18 × 18 bits for the power squares (all three stages). The slope removal holds two copies of the reference generator's sine table. Two RAMs of 64 words of 144 bits hold the last 16 groups of X for the smoothing window and for the centre of the residual, and one RAM of 64 words of 128 bits is the chan buffer (16 groups of 4 layers), 26,624 bits in all. The two chan output registers hold 512 bits each, and the reference, slope and est FIFOs two entries each.

Checks
------

The checker ``ykp_ul_chest_chk`` asserts that ``chest_ready`` is low in reset and no output is valid in the cycle after it, that every output holds its payload until it is taken unless its cell aborts, that chan beats of an item run from ``first`` to ``last``, that every DMRS beat and reference value taken belongs to the cell and pass in progress and ends the pass exactly on k = M − 1, that the chan buffer is never committed beyond its 16 groups, that no chan value is formed before its item's scale is known, and that ``chest_busy[c]`` is low once the abort of cell c has been held for 16 cycles.

The unit testbench (``dv/unit/ul_chest``) drives 37 to 40 items per seed and compares every slope, est and chan beat bit for bit with a NumPy model written from this document. The items are noiseless pure delays at every G with 1 to 4 layers, four layers with OCC at a common 0.5 µs (shifts 0, 6, 3, 9), two UEs 20 dB apart (shifts 0 and 3, G = 4), S of 3 and 15 on allocations of 1 to 5 resource blocks, full-band items at G = 1 and G = 6, a floor above the noise, an allocation with no UE transmitting, a near full-scale input and random ones, with random gaps on both inputs and backpressure on the outputs. The bench prints the estimate's error against the true channel at the group centres with the slope put back. At seed 1 this is −71 dB at G = 1, −61 dB at G = 2 and −41 to −50 dB at G = 6 for the pure delays, −46 to −47 dB for the four OCC layers and −34 dB for the weaker of the two UEs. Abort and reset are not exercised by this bench.
