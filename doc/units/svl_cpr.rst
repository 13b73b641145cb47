svl_cpr
=======

The carrier phase recovery unit removes the residual carrier phase of each
polarization in two steps. A feedforward Viterbi-and-Viterbi (V&V) estimator
takes the fourth power of every symbol, averages it over a sliding window of
2N+1 symbols and unwraps the quarter angle across the block. The parallel
second-order DPLL of "A Novel Low-Latency Parallel Architecture for Digital
PLL with Application to Ultra-High Speed Carrier Recovery Systems" (Section
2.3) then tracks what is left of the symbol angle. The sum of both phases
rotates every symbol. The unit also forms the equalizer error for a quarter
of the symbols of each block and returns it in the equalizer output frame.

The two polarizations are processed identically and independently. They share
only the configuration, the sideband and the error phase counter. Everything
below is written for one polarization.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``cfg_i``
     - ``cfg_cpr_t``
     - active configuration, sampled by the epoch rule
   * - ``mod_i``
     - ``mod_e``
     - modulation format, sampled by the epoch rule
   * - ``x_i``, ``y_i``
     - ``sym_t [P]``
     - FOE output symbols, lane 0 oldest
   * - ``side_i``
     - ``sym_side_t``
     - valid, epoch, wanted error mode and the other sideband fields
   * - ``foe_ph0_i``, ``foe_dw_i``
     - 16 each
     - FOE phase of lane 0 and per-lane step of the same block
   * - ``restart_i``
     - 1
     - relock pulse
   * - ``x_o``, ``y_o``
     - ``sym_t [P]``
     - rotated symbols
   * - ``side_o``
     - ``sym_side_t``
     - ``side_i`` delayed by ``LAT_CPR``, every field unchanged
   * - ``err_x_o``, ``err_y_o``
     - ``sym_t [P/4]``
     - equalizer error of lanes ``k = 4i + c``
   * - ``err_phase_o``
     - 2
     - ``c`` of the error block
   * - ``err_side_o``
     - ``side_t``
     - valid and epoch of the error block
   * - ``stat_o``
     - ``stat_cpr_t``
     - integral path frequency per polarization

Timing
------

A block on the input port in cycle t leaves on ``x_o``/``y_o`` with
``side_o`` in cycle t + 37 (``LAT_CPR``), and its error leaves on
``err_*_o`` in cycle t + 38 (``LAT_CPR_ERR``). This holds in every mode, with
either stage disabled and across restart. The data of an invalid block are
don't-care on both outputs, and such a block changes no state.

The main steps sit at these cycle offsets from the input port. Only the two
latencies are visible at the ports. The offsets explain which state a loop
step can see.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 1
     - input registers
   * - 2
     - ring classes
   * - 7
     - V&V block waiting for its lookahead
   * - 11
     - V&V window sums
   * - 26
     - V&V window angle after 15 iterations
   * - 27
     - symbol angle, V&V quarter angle and lane wraps
   * - 28
     - V&V phase and DPLL input phase
   * - 29
     - ramp and lane low bits
   * - 30
     - low-bit sums, proportional loop cycle
   * - 35
     - total phase of every lane and its table values
   * - 36
     - rotation products, table values of the error lanes
   * - 37
     - rotated symbols on ``x_o`` and ``y_o``
   * - 38
     - equalizer error on ``err_x_o`` and ``err_y_o``

The angle of the V&V window sum takes one CORDIC iteration per cycle, because
two iterations on its 22 bits do not fit the clock. The symbol angles take
two per cycle and run beside V&V, so they add no latency.

Blocks are numbered in the order in which valid blocks arrive. Block b is the
b-th valid block since the last reset or restart, starting at b = 0. Every
state update below is per valid block, so the results depend only on the
sequence of valid blocks and never on where the idle cycles fall. Quantities
of a block with negative number are zero.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - quantity
     - format
   * - symbol angle, V&V phase, output phase
     - 16-bit binary angle, 2^16 = 2*pi
   * - wrapped lane error ``eps``
     - signed, 16-bit angle units, in [-2^13, 2^13)
   * - loop phase ``psi``, frequency ``f``
     - 40 bits, 16 integer and 24 fraction bits of the 16-bit angle, taken
       modulo 2^40
   * - integral error sum ``D``
     - signed, 16-bit angle units with 16 fraction bits, 48 bits
   * - quarter-turn count ``N``
     - signed, 16 bits

``rsat(v, s, w)`` denotes round half up by s bits followed by saturation to w
signed bits, ``(v + 2^(s-1)) >> s`` with an arithmetic shift. ``>>`` on a
signed value is an arithmetic shift (floor). ``W = 14`` is the number of bits
of pi/2 in the 16-bit angle.

Configuration
-------------

The unit keeps a working copy of ``cfg_i`` and ``mod_i``. It loads it with the
first valid block after reset and with every valid block whose epoch differs
from the working copy's epoch. Each block carries its copy through the
pipeline, so every step of a block uses the configuration of that block's own
epoch.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``vv_en``
     - V&V enable. When low, the V&V phase of the block is zero.
   * - ``vv_n``
     - half window N. Values above 16 act as 16. N = 0 is a one-symbol
       window, not a bypass. The window cancels a residual offset beyond
       about 1/(4(2N+1)T), so V&V must be disabled while the frequency
       estimator is off.
   * - ``dpll_en``
     - DPLL enable. When low, the DPLL phase of the block is zero and the loop
       state is cleared.
   * - ``kp_shift``
     - ``Kp = 2^-kp_shift``, 0 to 15
   * - ``ki_shift``
     - ``Ki = 2^-ki_shift`` applied to the block-mean error (see below)
   * - ``l2``
     - integral latency: ``l = 2`` when set, else ``l = 1``

``mod_i`` selects the 16QAM forms of three steps: the ring selection of V&V,
the nearest-point detector of the DPLL and the equalizer errors. The
configuration fields mean the same in both formats.

Restart and reset
-----------------

After reset and after a restart the loop and history state is zero: the V&V
window history, the unwrap carry and previous raw phase, the DPLL phase
``psi``, the frequency ``f``, the stored integral sums ``D``, the stored
quarter-turn counts ``N`` and the error phase counter. A restart acts at a block boundary. Blocks that entered before
or in the cycle of ``restart_i`` finish with the old state. The first valid
block entering after that cycle is block 0 and sees every state at zero.
Configuration and latency are not affected. A restart held high for many
cycles makes every valid block in that time block 0, so the state stays at
zero, and the first valid block after the last high cycle starts the loops.

Ring classes
------------

In a 16QAM block every input symbol is given a ring from its power
``m = re*re + im*im``, taken exactly. With ``d = SYM_QAM_D = 229`` the ideal
powers are 2d^2, 10d^2 and 18d^2, and the thresholds lie halfway between them.

.. list-table::
   :header-rows: 1

   * - ring
     - power
     - points
   * - inner
     - ``m < 314646`` (6d^2)
     - (+/-d, +/-d)
   * - middle
     - ``314646 <= m < 734174``
     - (+/-3d, +/-d) and (+/-d, +/-3d)
   * - outer
     - ``m >= 734174`` (14d^2)
     - (+/-3d, +/-3d)

The inner and outer rings hold QPSK-like points at odd multiples of pi/4. In a
QPSK block every symbol counts as outer, so none of the 16QAM rules below
changes a QPSK result. The ring of a symbol is taken once, at the input, and
serves both V&V and the DPLL.

Polar conversion
----------------

The angle ``theta_k`` of every input symbol is computed by the vectoring
CORDIC below with ``IN_W = 12`` on ``(re, im)``.

The CORDIC takes a signed input pair (X, Y) of ``IN_W`` bits and works on
``IN_W + 2`` bits with a 20-bit angle accumulator z (2^20 = 2*pi).

1. If X < 0, then X = -X, Y = -Y and z = 2^19. Otherwise z = 0.
2. For i = 0 to 15: if Y >= 0, then X' = X + (Y >> i), Y' = Y - (X >> i) and
   z' = z + AT[i]. Otherwise X' = X - (Y >> i), Y' = Y + (X >> i) and
   z' = z - AT[i]. Both updates use the old X and Y.
3. The angle is ``((z + 8) >> 4) mod 2^16``.

``AT[i] = round(2^20 * atan(2^-i) / (2*pi))`` for i = 0 to 15:

.. code-block:: text

   131072 77376 40884 20753 10417 5213 2607 1304 652 326 163 81 41 20 10 5

Viterbi-and-Viterbi
-------------------

Fourth power of each symbol, with x = (re, im). An inner-ring symbol enters
as 3x, exactly the ratio of the outer to the inner radius, so both rings reach
the window with the same weight. A middle-ring symbol has ``v = 0``, so only
the QPSK-like points are summed.

- ``q.re = rsat(re*re - im*im, 10, 14)``, ``q.im = rsat(2*re*im, 10, 14)``
- ``v.re = rsat(q.re*q.re - q.im*q.im, 10, 14)``,
  ``v.im = rsat(2*q.re*q.im, 10, 14)``

Window sum of lane k with ``N = min(vv_n, 16)``, both components exact:

``V_k = sum of v_j for j = k-N .. k+N``

Index j < 0 is lane P + j of the previous valid block and j >= P is lane
j - P of the next valid block. The unit waits one fixed extra cycle for the
next valid block, so the lookahead never depends on idle cycles. The previous
block of block 0 is all zeros. The next block of any block is simply the next
valid block to arrive, even when it belongs to a new epoch or comes after a
restart.

``a_k`` is the CORDIC angle of ``V_k`` with ``IN_W = 20``. The quarter angle is
``r_k = sign16(a_k - 2^15) >> 2``, where ``sign16`` reads a 16-bit value as
signed, so ``r_k`` lies in [-2^13, 2^13).

Unwrap across the block:

- ``d_k = wrap14(r_k - r_(k-1))``, where ``wrap14`` reduces modulo 2^14 into
  [-2^13, 2^13) and ``r_(-1)`` is the stored raw phase.
- ``u_k = (C + d_0 + ... + d_k) mod 2^16``, where C is the stored carry.
- After the block, C = u_(P-1) and the stored raw phase is r_(P-1).

The V&V phase is ``vv_k = u_k`` when ``vv_en`` is set. A block with ``vv_en``
low gets ``vv_k = 0`` and sets C and the stored raw phase to zero. The window
history loads from every valid block regardless of ``vv_en``.

Parallel DPLL
-------------

The DPLL works on ``phi_k = (theta_k - vv_k) mod 2^16``. Block b uses the
state ``psi(b)`` (block-start phase, proportional and integral parts together)
and ``f(b)`` (integral frequency per symbol), and forms:

1. Frequency. ``f(b) = (f(b-1) + step(D(b-l))) mod 2^40``, with
   ``step(D) = D >> s`` for ``s = ki_shift + M - 8 >= 0`` and ``D << -s``
   otherwise. ``M = ceil(log2(P))`` (5 in the small build, 7 in the large), so
   ``Ki = 2^-ki_shift`` acts on the block mean in the small build.
2. Ramp. ``c_k = (((phi_k * 2^24 - k * g) mod 2^40) >> 24) mod 2^14`` with the
   ramp frequency ``g = f(b-3)``.
3. Lane errors. With ``p = (psi(b) >> 24) mod 2^14`` and
   ``t_k = (c_k - p) mod 2^14``, ``eps_k = t_k - 2^13`` for an inner or outer
   symbol. For a middle-ring symbol ``eps_k = t_k - 3356`` when
   ``t_k < 2^13`` and ``eps_k = t_k - 13028`` otherwise.
4. Ramp correction. ``delta = sign40(f(b-1) - f(b-3)) >> 16``, where
   ``sign40`` reads the 40-bit difference modulo 2^40 as signed, so delta is
   signed with 8 fraction bits.
5. Sums. ``S = sum_k eps_k``, ``T = sum_k (P-1-k) * eps_k`` and
   ``S8 = S * 2^8 - (P*(P-1)/2) * delta``.
6. Integral sum. ``D(b) = S8 * 2^8 - T * 2^(16 - kp_shift) - N(b-9) * 2^30``,
   exact, with 16 fraction bits, where N is the quarter-turn count of step 9.
7. Next block-start phase.
   ``psi(b+1) = (psi(b) + S8 * 2^(16 - kp_shift) + P * f(b)) mod 2^40``.
8. Lane phase. With ``pre_m = eps_0 + ... + eps_m`` and
   ``pre8_m = pre_m * 2^8 - (m*(m+1)/2) * delta``,
   ``w_m = (psi(b) + pre8_m * 2^(16 - kp_shift) + (m+1) * f(b)) mod 2^40``,
   and the DPLL phase of lane m is ``w_m >> 24``.
9. Quarter-turn count. With ``eps8_k = eps_k * 2^8 - k * delta`` (so that
   ``pre8_m`` is the sum of ``eps8_0 .. eps8_m``) and ``pre8_(-1) = 0``,
   ``v_k = eps8_k - (pre8_(k-1) >> kp_shift)`` and
   ``n_k = sat8((v_k + 2^21) >> 22)``, where ``sat8`` clamps to [-128, 127].
   ``N(b) = n_0 + ... + n_(P-1)``.

The middle ring has two points in every quarter turn, at pi/4 -/+ atan(1/2).
With ``H = 4836 = round(2^14 * atan(1/2) / (pi/2))`` they sit at
``2^13 - H = 3356`` and ``2^13 + H = 13028``, and the nearest of them is the
reference, so ``eps_k`` is the angle to the nearest 16QAM point of the ring.
The boundary between them lies at ``t_k = 2^13`` and at the quarter-turn
wrap, so the detector keeps the period pi/2 of the QPSK one. Step 9 treats
every ring alike, so a middle-ring lane is corrected by whole quarter turns and
never by the spacing of its two points.

``kp_shift``, ``ki_shift`` and l are those of block b. With l = 1, block b
uses the integral sums of every block up to b - 1, and with l = 2 up to b - 2.
A change of l between epochs uses one ``D`` twice or skips one. A block with
``dpll_en`` low has DPLL phase zero and sets ``f(b) = D(b) = N(b) = psi(b+1) =
0``. Step 8 at m = P-1 equals step 7. ``D`` is held in 48 bits and N in 16
bits, two's complement, and neither can overflow.

Without its last term, ``D(b)`` is the linearised sum
``sum_k (1 - Kp*(P-1-k)) * eps_k`` of the corrected errors. That sum is exact
only while no lane error, taken against its own lane phase, leaves
[-pi/4, pi/4). During pull-in nearly every block has such lanes and the
linearised sum then carries no frequency information. Step 9 compares each
lane error with its own lane phase, as the reference paper does, and counts the
quarter turns that this removes. The count needs the error prefix, so it is
ready seven cycles after the loop cycle, and it enters the integral sum nine
blocks later. The integral path proper keeps its latency l. The count is zero
while no lane wraps, so the small-signal response is unchanged.

The ramp of step 2 uses the frequency of three blocks earlier, because the
lane low bits ``c_k`` and their sums are formed two cycles ahead of the loop
cycle. The correction of steps 4, 5 and 8 then moves the errors linearly
(without a new wrap) to the frequency of the previous block. Only the newest
integral step is missing from the errors of a block. It still enters its
phase through ``f(b)``. The floating-point model below gives the cost of this
ramp.

The proportional loop closes in one cycle in compare-and-count form. Each
lane has an offset ``o_k``, 2^13 for an inner or outer symbol and 3356 for a
middle-ring one. The sum ``A = sum_k (c_k - o_k)``, the weighted sum
``sum_k (P-1-k) * (c_k - o_k)``, the count ``n`` of middle-ring lanes and
``9672 * n`` (9672 = 2H) are registered a cycle ahead. In the loop cycle every
lane compares ``c_k < p`` and every middle-ring lane also compares
``c_k < p'`` with ``p' = p xor 2^13``. With B the number of lanes below p and
``B1`` and ``B2`` the middle-ring lanes below p and below p',

``S = A - P*p + 2^14 * B - 9672 * (B1 - B2 + n * (1 - p[13]))``

because a middle-ring lane has ``t_k >= 2^13`` exactly when
``[c_k < p] - [c_k < p'] + (1 - p[13])`` is one. T is formed the same way with
the weights ``P-1-k``. This gives exactly the sums of step 5. In QPSK ``n`` and
both middle counts are zero and the form reduces to
``S = A - P*p + 2^14 * B``.

The loop cycle is built so that only the counts arrive late. B, B1 and B2
enter the next ``psi`` as shifted operands, one for each set bit of 9672, and
the integral sum takes the lane terms
``2^14 [c_k < p] - 9672 ([c_k < p] - [c_k < p'])`` (the middle part for
middle-ring lanes only) and the same terms times ``P-1-k`` from carry-save
trees. Products by P and by ``P*(P-1)/2`` are split into shifted operands in
the same way, subtracted terms enter as complements, and every Kp shift amount
is registered a cycle ahead.

The integral sum of a block is formed in its own loop cycle, and the next
loop cycle adds its step. The integral phase is folded into ``psi``, so it is
part of the common compare threshold and never a per-lane term.

Output rotation
---------------

The total phase of lane k is ``ph_k = (dpll_k + vv_k) mod 2^16``. Sine and
cosine come from a quarter-wave table of 257 entries
``TS[i] = floor(4096 * sin(2*pi*i/1024) + 0.5)``, i = 0 to 256. For an angle
a, ``idx = ((a + 32) >> 6) mod 1024``, quadrant ``h = idx >> 8`` and
``r = idx mod 256``:

.. list-table::
   :header-rows: 1

   * - h
     - cos
     - sin
   * - 0
     - TS[256 - r]
     - TS[r]
   * - 1
     - -TS[r]
     - TS[256 - r]
   * - 2
     - -TS[256 - r]
     - -TS[r]
   * - 3
     - TS[r]
     - -TS[256 - r]

With (Co, Si) from ``ph_k``, the output symbol is

- ``z.re = rsat(re*Co + im*Si, 12, 12)``
- ``z.im = rsat(im*Co - re*Si, 12, 12)``

With both stages disabled the output equals the input.

Equalizer error
---------------

The error phase c of block b is ``b mod 4``. Error lane i (0 to P/4 - 1) is
symbol lane ``k = 4i + c``. Its FOE phase is
``e_k = (foe_ph0 + k * foe_dw) mod 2^16`` and its back-rotation angle is
``beta_k = (ph_k + e_k) mod 2^16``. With (Cf, Sf) the table values of
``e_k``, the symbol in the equalizer output frame is

- ``y.re = rsat(re*Cf - im*Sf, 12, 12)``
- ``y.im = rsat(im*Cf + re*Sf, 12, 12)``

The error depends on ``side_i.mode`` and on the format of the block. With
``|x|^2 = re*re + im*im`` of the input symbol and ``R`` from the table below,
the modulus error is ``rsat(y * (R - |x|^2), 19, 12)`` per component.

.. list-table::
   :header-rows: 1

   * - mode
     - QPSK
     - 16QAM
   * - ``ERR_CMA``
     - modulus error, ``R = 2^19``
     - modulus error, ``R = 692221``
   * - ``ERR_RDE``
     - modulus error, ``R = 2^19``
     - modulus error, R from the ring of ``|x|^2``: 104882 (inner), 524410
       (middle) or 943938 (outer)
   * - ``ERR_DD``
     - decision error, ``A = 512``
     - decision error, ``A = 229``
   * - ``ERR_NONE``
     - zero
     - zero

The CMA modulus is ``E|s|^4 / E|s|^2`` of the constellation: 2^19 for QPSK at
512 per component and ``round(13.2 * d^2) = 692221`` for 16QAM. RDE takes the
squared radius of the ring that the ring classes above give for ``|x|^2``, so
in QPSK it equals CMA. Both use ``|x|^2`` in place of ``|z|^2`` because the
rotations do not change the modulus.

The decision error slices the output symbol z of the lane. In QPSK
``s.re = +1`` if ``z.re >= 0``, else -1. In 16QAM ``s.re`` is +/-3 when
``|z.re| >= 2d = 458`` and +/-1 otherwise, with the sign of ``z.re``. ``s.im``
follows from ``z.im`` alike. With (Cb, Sb) the table values of ``beta_k``,

- ``g.re = s.re*Cb - s.im*Sb`` and ``g.im = s.re*Sb + s.im*Cb``
- ``e.re = sat12(((g.re * A + 2^11) >> 12) - y.re)``, likewise ``e.im``

This is the decision point minus z, rotated back by ``beta_k``. The term z
rotated back is the input symbol rotated by the FOE phase alone, which is y.
In QPSK ``(g * 512 + 2^11) >> 12`` equals ``(g + 4) >> 3``. Every error has
the sign of wanted minus actual.

Status
------

``stat_o.freq[p]`` is ``f >> 24`` (the integer part, signed) of polarization p,
taken from the latest valid block that has passed the loop cycle. It is zero
after reset.

Floating-point model
--------------------

``dv/model/dpll_float.py`` holds the serial DPLL of the reference paper and the
parallel loop above without quantization, with either the exact ramp of the
paper or the ramp of this unit. Running ``python3 dv/model/dpll_float.py``
prints the responses below (10 GBd, small-signal phase transfer).

.. list-table::
   :header-rows: 1

   * - loop
     - bandwidth
     - peaking
   * - serial, Kp = 0.12, Ki = 0.001
     - 216 MHz
     - 0.45 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 1, block sum
     - 216 MHz
     - 8.1 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 1, block mean
     - 204 MHz
     - 0.34 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 2, block mean
     - 195 MHz
     - 0.35 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 1, ramp of this unit
     - 204 MHz
     - 0.35 dB
   * - P = 32, Kp = 2^-4, Ki = 2^-7, l = 1, ramp of this unit
     - 187 MHz
     - 15.9 dB
   * - P = 32, Kp = 2^-5, Ki = 2^-7, l = 1, ramp of this unit
     - 101 MHz
     - 0.73 dB
   * - P = 32, Kp = 2^-5, Ki = 2^-7, l = 1, exact ramp
     - 102 MHz
     - 0.50 dB

The same run gives the pull-in over 3000 blocks at P = 32, Kp = 2^-5,
Ki = 2^-7, l = 1 and 10 dB SNR (final integral frequency in cycles per symbol,
QPSK, V&V off).

.. list-table::
   :header-rows: 1

   * - offset
     - this unit
     - without the quarter-turn count
     - per-lane sum of the reference paper
   * - 0.005
     - 0.0051
     - -0.0025
     - 0.0051
   * - 0.010
     - 0.0099
     - 0.0015
     - 0.0099
   * - 0.020
     - 0.0199
     - -0.0041
     - 0.0199
   * - 0.030
     - 0.0301
     - -0.0020
     - 0.0301
   * - 0.050
     - 0.0289
     - 0.0011
     - 0.0209

Only the block mean reproduces the reference response (about 200 MHz and
0.3 dB), so the integral sum is scaled as a block mean (``M`` in step 1). The
P = 32 rows at Kp = 2^-4 show the block recursion pole at -1.

Comparison with the floating-point loops
----------------------------------------

``make sim-cpr_float`` (P = 32) and ``make sim-cpr_float96``
(P = 96) run the unit on quantized QPSK and compare the phase it applies,
``angle(x_i) - angle(x_o)``, with the float loops of ``dv/model/dpll_float.py``
on the angles of the same input. The limits are 0.006 rad RMS and 0.03 rad
peak. The DPLL runs at Kp = 2^-5 in the small build and 2^-7 in the large
build (P*Kp = 1 and 0.75), with ``ki_shift`` = 7. In the float model the small
build's stimulus moves the phase by 0.04 rad RMS for Ki twice too large, by
0.026 for l = 2 instead of 1 and by 0.014 for the exact ramp, so the limits
separate these.

.. list-table::
   :header-rows: 1

   * - test
     - setting
     - RMS at P = 32
     - RMS at P = 96
   * - ``test_dpll_float``
     - DPLL alone, l = 1 and 2, offset and sinusoidal phase
     - 0.0019 rad
     - 0.0019 rad
   * - ``test_vv_float``
     - V&V alone, N = 8, noisy symbols (N = 7 or 9 differs by 0.009 rad)
     - 0.0019 rad
     - 0.0018 rad
   * - ``test_pull_in``
     - offset 0.02 (P = 32) or 0.005 (P = 96) cycles per symbol, frequency
       within 1 % after 400 blocks, RMS after lock
     - 0.0019 rad
     - 0.0018 rad

Known limits
------------

- At P = 32 and Kp = 2^-4 the loop peaks by about 16 dB, so the capture and
  jitter targets at those settings are expected to fail.
- The ramp lag costs about 0.23 dB of peaking at P = 32 and Kp = 2^-5.
- The quarter-turn count reaches the integral sum nine blocks after its block,
  outside the integral latency l of at most 2 blocks.
- No bit-true model of the 16QAM forms is in the suite yet. ``make
  sim-cpr_qam`` and ``make sim-cpr_qam96`` check them from the ports alone:
  after lock the output lies on the 16QAM grid (error vector magnitude below
  0.11 at 22 dB SNR, 0.079 and 0.083 measured at P = 32), and every error has
  the size its definition gives, within rounding and, for the decision error,
  the 1.5 table steps by which beta can differ from the two rotations.
- The loop pulls in up to about 0.03 cycles per symbol at P = 32, Kp = 2^-5
  and Ki = 2^-7 in the floating-point model, far short of the 0.1/T capture
  target. The per-lane sum of the reference paper gets no further at these
  settings.
- The input must not resume after two idle cycles in a row (valid, idle, idle,
  valid), because the lookahead of the first block would then miss the next
  one. An assertion checks it. A stream that stops is allowed.
