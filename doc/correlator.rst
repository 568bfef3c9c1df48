Correlator
----------

The correlator (``ykp_corr``) runs one IFFT per work item. For each item it reads the stored spectrum of one antenna and repetition from the sample memory, aligns it to the occasion's exponent, multiplies it by the conjugate root spectrum from the root generator, transforms the products with a two-path pipeline IFFT (``ykp_ifft2``), forms the squared magnitude and combines it into the root's PDP buffer (``ykp_pdp``). Items start every M/2 cycles with no bubble between them, whatever their cell, root, antenna, repetition or size, except where a 256-point item waits for its root (see below). The first item of a root (``first``) writes the buffer, later items add to it, and when the item marked ``last`` has been combined, a ``pdp_done`` record goes to the detector.

Item flow
~~~~~~~~~

The correlator holds one accepted item in an input register (``item.ready`` is high while the register is empty), so the scheduler can hand over the next item while the current one streams. An item starts when all of the following hold:

- the previous item started at least M/2 cycles earlier (M of the previous item);
- the root generator holds the item's root and size;
- fewer than eight started items have not yet left the IFFT.

If the prepared root or size differs from the item's, the correlator requests a new preparation (``prep_valid`` until ``prep_ready``) as soon as the item is in the input register. The new root counts as prepared from the cycle after ``prep_ready`` is seen high again after the transfer, or 400 cycles after the transfer, whichever comes first, because the root generator holds ``prep_ready`` low while it prepares. Consecutive items of one root are started without a new preparation. The root generator prepares a root within 27 cycles of the transfer, which fits in the previous item at both sizes, so a change of root or size leaves no bubble.

For an item started in cycle I:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cycle
     - event
   * - I + 1
     - ``root.start``
   * - I + 7 + t
     - sample memory read of word 512·(antenna div 2) + t, bank antenna mod 2, t = 0 .. M/2 − 1
   * - I + 9 + t
     - spectrum word t and root bin pair t taken
   * - I + 15 + t
     - products of word t enter the IFFT
   * - I + 556 + p
     - IFFT output pair p
   * - I + 566 + M/2
     - combine of the item complete
   * - I + 567 + M/2
     - ``done.valid`` for the root's last item, if the output queue was empty

An ``ItemEnd`` token takes no IFFT time. It leaves the input register at once into a token queue of eight entries and is passed to the detector after every item started before it has been combined, and after the ``pdp_done`` of any root that those items completed. Tokens and ``pdp_done`` records share one output queue of 16 entries, so the detector sees them in the order in which they became ready. ``pdp_done`` of an ``ItemIfft`` record has status 0. A token's record carries the token's cell, slot and status, and its total is zero.

Arithmetic
~~~~~~~~~~

Every rounding below is half up: a right shift by s of x + 2^(s−1), with ``>>>`` for signed values. Every value fits its stated width for any input, so no saturation is needed before the power.

Alignment. The stored bin S (16-bit I and Q) is shifted right by the item's ``align_shift``, clamped to 17: S' = (S + 2^(s−1)) >>> s for s ≥ 1 and S' = S for s = 0. The result fits 16 bits, and any shift of 17 or more gives zero.

Conjugate multiply. With the root bin G = (G_i, G_q):

- P_i = (S'_i·G_i + S'_q·G_q + 2^14) >>> 15
- P_q = (S'_q·G_i − S'_i·G_q + 2^14) >>> 15

P is 18-bit signed and enters the IFFT at input t (lane 0) and t + M/2 (lane 1), so the products sit at the inputs of their own FFT bins and the unoccupied bins are zero.

IFFT. The IFFT computes z[n] = Σ P[f]·e^(+j2πfn/M) / 2^K with K = 7 for M = 1,024 and K = 5 for M = 256, in 20-bit signed I and Q. It is a radix-2 decimation-in-frequency transform. Its first stage pairs the two inputs of a clock, a[t] = P[t] + P[t + M/2] and b[t] = T(P[t] − P[t + M/2], (1,024/M)·t), without scaling. The sequences a and b, each of N = M/2 points in order t, then pass through two identical half-size transforms (the even path and the odd path), which give z[2r] and z[2r + 1].

The twiddle T(x, k) multiplies x by W^k = e^(+j2πk/1,024) taken from the table C[j] = round(32767·cos(2πj/1,024)), j = 0 .. 256, rounded to nearest with ties away from zero. With r = k mod 256 and q = k div 256, c = C[r] and s = C[256 − r], the twiddle (W_i, W_q) is (c, s), (−s, c), (−c, −s) or (s, −c) for q = 0, 1, 2 or 3. Then

- T_i = (x_i·W_i − x_q·W_q + 2^14) >>> 15
- T_q = (x_i·W_q + x_q·W_i + 2^14) >>> 15

A half-size transform works on a stream y[p], p = 0 .. N − 1, through the stages below in order. A butterfly stage of distance D takes, in every block of 2D consecutive points, u = y[p] and v = y[p + D] for the first D points p of the block, and writes y[p] = H(u + v) and y[p + D] = H(u − v). H is (x + 1) >>> 1 where the table marks the stage scaled and x otherwise. In the second stage of a pair, v is first replaced by j·v, that is (−v_q, v_i), in every block whose index (p div 2D) is odd. After the second stage of a pair with first distance D1, every point is replaced by T(y[p], e·(512/D1)) with e = (p mod D1/2)·(b1 + 2·b2), b1 = bit log2(D1) of p and b2 = bit log2(D1) − 1 of p.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - step
     - role
     - M = 1,024
     - M = 256
   * - D = 256
     - first of pair
     - not scaled
     - skipped
   * - D = 128
     - second of pair
     - not scaled
     - skipped
   * - twiddle, D1 = 256
     -
     - applied
     - skipped
   * - D = 64
     - first of pair
     - scaled
     - not scaled
   * - D = 32
     - second of pair
     - scaled
     - not scaled
   * - twiddle, D1 = 64
     -
     - applied
     - applied
   * - D = 16
     - first of pair
     - scaled
     - scaled
   * - D = 8
     - second of pair
     - scaled
     - scaled
   * - twiddle, D1 = 16
     -
     - applied
     - applied
   * - D = 4
     - first of pair
     - scaled
     - scaled
   * - D = 2
     - second of pair
     - scaled
     - scaled
   * - twiddle, D1 = 4
     -
     - applied
     - applied
   * - D = 1
     - single stage
     - scaled
     - scaled

The result at stream position p is the point of index rev(p), where rev reverses the log2(N) bits of p, so the even path gives z[2·rev(p)] and the odd path z[2·rev(p) + 1]. Values stay in 20 bits: a stage that is not scaled at most doubles the largest magnitude, and with three such stages an input of magnitude up to 46,341 (the largest magnitude of P) reaches at most about 370,800 against a limit of 524,287. A full-scale single peak therefore never overflows.

Power. Each output point gives pt = min(2^32 − 1, z_i² + z_q²). The forward FFT keeps the energy of a stored spectrum below M·2^23, so by the Cauchy-Schwarz inequality a point stays below NZC·M·2^23 / 4^K, which is 2^28.7 for the long and 2^28.1 for the short sequence. The sum of eight long items (2^31.7) or four short items (2^30.1) therefore does not saturate.

Combine. The first item of a root writes pt into the root's buffer. Every later item writes min(2^32 − 1, B + pt), where B is the buffer's point. The total in ``pdp_done`` is the sum of the M points written by the root's last item, 42 bits wide, with no rounding or saturation.

PDP exponent. The detector receives the occasion's largest block exponent e_max in ``pdp_done.root_exp``. For every delay n::

   sum over items of abs(sum over f of X[f]·conj(G[f])·2^−15·e^(+j2πfn/M))² ≈ PDP[n]·2^(2·e_max + E)

with X the unscaled DFT of the stored time samples of the item's antenna and repetition, G the generated root bin of FFT bin f, and E = 2·K, that is 14 for M = 1,024 and 10 for M = 256. The approximation covers the roundings above and the saturation of the points.

PDP buffers
~~~~~~~~~~~

Each cell has two buffers, and each buffer is two ``ykp_ram_2p`` of 512 words of 32 bits: point n < M/2 at address n of the low memory, point n + M/2 at address n of the high memory. A 256-point root uses addresses 0 to 127. The IFFT delivers points in pairs (n, n + M/2), so the combine reads two points and writes two points per clock. Output pair p of the two paths is regrouped over two cycles, first z[2r] with z[2r + M/2] at address 2r, then z[2r + 1] with z[2r + 1 + M/2] at address 2r + 1, where r = rev(p) for the even p of the pair.

The combine reads a buffer only for the second and later items of a root, and the detector reads through ``pdp_rd`` with the data two cycles after ``en`` (``rdata[0]`` point w, ``rdata[1]`` point w + M/2). The scheduler gives a buffer to a root only after the detector has released it, so the combine and the detector never address one buffer in the same cycle. If they did, the combine would win and the detector would read the wrong word. The checker flags it.

Kill
~~~~

``item.kill`` with a cell and slot discards the root of that occasion whose last item has not yet been accepted, if there is one. Its item in the input register is dropped, its started items run through the IFFT without writing the buffer (writes stop from the cycle after the kill), and it gets no ``pdp_done``. The scheduler may give its buffer to another root from the cycle after the kill, because the next write of a new root comes more than 500 cycles later and a root's first item overwrites every point. A root whose last item was accepted before the kill, or in the kill cycle, is completed and passed on as usual, and its buffer comes back from the detector. Items of other occasions, and ``ItemEnd`` tokens, are not affected.

Reset
~~~~~

Reset drops every item, token and result in the correlator and forgets the prepared root, so the first item after reset waits for a new preparation. ``item.ready`` is low during reset and rises in the second cycle after ``rst_n`` rises. ``done.valid`` and ``prep_valid`` are low from the first clock edge of reset. The PDP buffers keep their contents, which the first item of the next root overwrites.

IFFT unit
~~~~~~~~~

``ykp_ifft2`` can be used alone. It takes pairs of inputs (t, t + M/2) at clock t, one transform after another with or without gaps and with any change of size, and gives the even and odd paths as above.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - port
     - width
     - meaning
   * - ``in_valid``
     - 1
     - input pair present
   * - ``in_first``
     - 1
     - first pair (t = 0) of a transform; the M/2 pairs of a transform come in consecutive cycles
   * - ``in_short``
     - 1
     - 256-point transform, held for the whole transform
   * - ``in_i``, ``in_q``
     - 2 x 18
     - signed inputs, element 0 at t and element 1 at t + M/2
   * - ``out_valid``
     - 1
     - output pair present
   * - ``out_first``
     - 1
     - stream position p = 0 of a transform
   * - ``out_short``
     - 1
     - size of the transform on the output
   * - ``out_i``, ``out_q``
     - 2 x 20
     - signed outputs, element 0 z[2·rev(p)], element 1 z[2·rev(p) + 1]

The output pair of stream position p leaves 550 cycles after the input pair t = p, for both sizes. The 256-point transform passes the skipped stages as plain delays, which keeps the latency equal and lets transforms of different sizes follow one another. Delays of more than 4,096 bits are ``ykp_ram_2p`` (the two largest of each path), the others are registers. Control state is reset, and the memories' contents are ignored until they have been written once after reset.

Checks
~~~~~~

The checker ``ykp_corr_chk`` asserts that ``item``, ``prep`` and ``done`` hold valid and payload until ready, that root bins are present whenever spectrum words arrive, that the sample memory is only read, that no queue overflows, that every transform leaving the IFFT has its context, and that the combine and the detector never read or write one buffer in the same cycle.
