Root generator
--------------

The root generator (``ykp_rootgen``) produces the root spectrum G of the datapath section "Root spectrum" on the fly, two bins per clock, in the order in which the IFFT of the correlator takes its inputs. No spectrum is stored. The generator holds one prepared root, computed from the physical root u while the previous root streams, and streams it once for every ``start``.

Ports
~~~~~

The unit has ``clk``, ``rst_n`` and the ``gen`` modport of ``ykp_root_if``.

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - signal
     - dir
     - width
     - meaning
   * - ``prep_valid``
     - in
     - 1
     - a root to prepare is offered; held with its payload until ``prep_ready``
   * - ``prep_ready``
     - out
     - 1
     - high while no preparation is running; the transfer happens in a cycle where both are high
   * - ``prep_root``
     - in
     - 10
     - physical root u, 1 to NZC−1
   * - ``prep_short``
     - in
     - 1
     - 1 for NZC 139 and M = 256, 0 for NZC 839 and M = 1,024
   * - ``start``
     - in
     - 1
     - one-cycle pulse that streams the prepared root once
   * - ``bin_valid``
     - out
     - 1
     - high for the M/2 cycles of one stream
   * - ``bin``
     - out
     - 2 × 32
     - ``bin[0]`` for IFFT input t, ``bin[1]`` for input t + M/2, each I in [15:0] and Q in [31:16]

Operation
~~~~~~~~~

A root is prepared by one transfer on ``prep_valid`` and ``prep_ready``. ``prep_ready`` falls in the cycle after the transfer and rises again when the root is prepared, at most 27 cycles after the transfer cycle. The prepared root replaces the previous one only at that moment, so streams started while a preparation runs still use the previous root. A ``start`` in cycle s streams the root prepared before cycle s, with its own length: bin pair t (t = 0 to M/2−1) is presented in cycle s + 8 + t (``RootGenLat`` = 8) with ``bin_valid`` high. The next ``start`` may come in cycle s + M/2 at the earliest, which gives back-to-back streams with no idle cycle, also when the root or the length changes. A preparation requested in the first cycles of a stream is complete long before the stream ends, even for M = 256 (128 cycles), so a change of root never delays the next item. A ``start`` before any preparation since reset streams u = 0 parameters (every bin equal to (32767, 0) in the band) and is a usage error flagged by the checker.

Preparation
~~~~~~~~~~~

All arithmetic of the preparation is exact integer arithmetic on values below 2·NZC, with additions, subtractions and shifts only. Halving modulo the odd NZC maps an even x to x/2 and an odd x to (x + NZC)/2.

1. The inverse u⁻¹ mod NZC is found by the binary extended Euclidean algorithm. Registers l, r, c_l and c_r start at u, NZC, 1 and 0, and keep l ≡ c_l·u and r ≡ c_r·u (mod NZC). Each cycle makes one step: if l is even, l and c_l are halved; otherwise, if r is even, r and c_r are halved; otherwise the larger of l and r is reduced by the smaller, and its coefficient by the other coefficient modulo NZC. The search ends when l or r equals 1, whose coefficient is u⁻¹. It takes at most 22 steps for any 10-bit u. A u that shares a factor with NZC (0 or a multiple of NZC) ends the search when l reaches 0 and gives meaningless parameters.
2. a = u·(u⁻¹)² mod 2·NZC and b = u·u⁻¹ mod 2·NZC need no product. Modulo NZC, a is u⁻¹ and b is 1, and both have the parity of u·u⁻¹, so a is u⁻¹ or u⁻¹ + NZC and b is 1 or NZC + 1, whichever has that parity.
3. The phase at the centre subcarrier k₀ = (NZC−1)/2 is φ₀ = (a·k₀² + b·k₀) mod 2·NZC. Because 2·k₀ ≡ −1 (mod NZC), φ₀ ≡ (u⁻¹ − 2)/4 (mod NZC), which is formed by two modular halvings, and because k₀ is odd for both lengths, φ₀ has the parity of a + b. φ₀ is the residue below NZC or that residue plus NZC, whichever has that parity. The first difference is d₀ = (a·NZC + b) mod 2·NZC, where a·NZC mod 2·NZC is NZC for odd a and 0 for even a. 2a mod 2·NZC and (a + b) mod 2·NZC are kept for the recursion.

The search runs from the cycle after the transfer and needs one more cycle to see its end. The residues of step 2, the halvings of step 3 and the final sums take one cycle each, so ``prep_ready`` rises n + 5 cycles after the transfer for a search of n steps, at most 27 cycles.

Streaming
~~~~~~~~~

Each lane runs a second-order recursion on the subcarrier index k, the phase φ(k) = (a·k² + b·k) mod 2·NZC and its difference d(k) = φ(k+1) − φ(k) mod 2·NZC. A step from k to k+1 sets φ to φ + d and d to d + 2a, both mod 2·NZC. When k reaches M−1 the next step wraps k to 0 with φ = 0 and d = (a + b) mod 2·NZC. Lane 0 starts at k = k₀ (FFT bin 0) with φ₀ and d₀, lane 1 starts at k = k₀ + M/2 (FFT bin M/2), which lies in the unoccupied band for both lengths, so its phase is only needed after the wrap. A lane emits zero while k ≥ NZC.

The phase is looked up on a grid of 4·NZC steps per turn, so that cosine and sine come from one quarter-wave table. With j = 2φ, the sine is S(j) and the cosine S((j + NZC) mod 4·NZC), where S folds its argument onto the table T[i] = round(32767·sin(π·i/(2·NZC))), i = 0 to NZC, rounded half away from zero:

.. list-table::
   :header-rows: 1

   * - argument p
     - S(p)
   * - 0 ≤ p < NZC
     - T[p]
   * - NZC ≤ p < 2·NZC
     - T[2·NZC − p]
   * - 2·NZC ≤ p < 3·NZC
     - −T[p − 2·NZC]
   * - 3·NZC ≤ p < 4·NZC
     - −T[4·NZC − p]

The fold reproduces round(32767·cos(πφ/NZC)) and round(32767·sin(πφ/NZC)) for every φ of both lengths. The generator script checks this identity before it writes the table, so the output is exactly G[k] of the datapath section. The tables (840 and 140 entries of 15 bits) are the module ``ykp_rootgen_sine``, generated by ``scripts/gen_root_tables.py``. Each lane looks up sine and cosine in its own copies.

The lane pipeline is: start delay of 3 cycles, recursion state, grid positions, quadrant fold, table, sign and zeroing, which places pair t at s + 8 + t.

Checks
~~~~~~

The checker ``ykp_rootgen_chk`` asserts that ``prep_valid`` and its payload are held until ``prep_ready``, that ``prep_ready`` is low in reset, that every preparation ends within 27 cycles of its transfer, that no ``start`` comes before the first preparation or before the previous stream has started its last pair, and that ``bin_valid`` is high in exactly the cycles of a stream.
