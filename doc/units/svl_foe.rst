svl_foe
=======

The frequency offset estimator measures the carrier offset from the fourth
power of the differential product of successive symbols, summed over both
polarizations and a window of blocks, and removes it by a feedforward
rotation of every lane. Its range is +/-1/(8T). The rotation phase of each
lane travels with the block (``ph0_o``, ``dw_o``) so that ``svl_cpr`` can undo
it for the error return.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - returns the estimator and phase to their reset state (a one-cycle pulse, or high
       throughout loss of signal)
   * - ``cfg_i``
     - ``cfg_foe_t``
     - active configuration
   * - ``x_i``, ``y_i``, ``side_i``
     - ``sym_t [P]``, ``sym_side_t``
     - equalizer output
   * - ``x_o``, ``y_o``, ``side_o``
     - ``sym_t [P]``, ``sym_side_t``
     - derotated symbols, sideband unchanged
   * - ``ph0_o``, ``dw_o``
     - 16, 16
     - phase of lane 0 and step per lane of the output block
   * - ``stat_o``
     - ``stat_foe_t``
     - ``dw`` applied to the last valid input block

Phases are binary angles, 2^16 for 2*pi.

Derotation
----------

Every valid block b gets a start phase ``ph0(b)`` and a step ``dw(b)``.
Lane k (0 to P-1) of both polarizations is rotated by
``-2*pi*theta_k/2^16`` with

.. code-block:: text

   theta_k = (ph0(b) + k*dw(b)) mod 2^16
   ph0(b+1) = (ph0(b) + P*dw(b)) mod 2^16

where b+1 is the next valid block. ``dw(b)`` is ``dw_manual`` when the
estimator is disabled and the estimate ``dw_est`` otherwise (see
Timing for which estimate). ``ph0`` is zero after reset and restart.

The rotation uses a 10-bit phase, ``u = ((theta_k + 32) >> 6) mod 1024``,
split into quadrant ``q = u >> 8`` and index ``r = u mod 256``. With the
table

.. code-block:: text

   T[n] = round(4096 * cos(2*pi*n/1024)),  n = 0..256   (T[0] = 4096, T[256] = 0)

``c0 = T[r]`` and ``s0 = T[256 - r]``, and (cos, sin) is (c0, s0), (-s0, c0),
(-c0, -s0) or (s0, -c0) for q = 0, 1, 2, 3. Python's ``round`` (half to
even) gives the table, and no entry falls on a half. The output is

.. code-block:: text

   out.re = sat12(rnd(yr*cos + yi*sin, 12))
   out.im = sat12(rnd(yi*cos - yr*sin, 12))

``ph0_o`` and ``dw_o`` are ``ph0(b)`` and ``dw(b)`` of the output block. On
idle cycles data, ``ph0_o`` and ``dw_o`` are don't-care and no state moves.

Estimate per block
------------------

For each valid block and each polarization, with ``y_-1`` the last symbol of
the previous valid block (zero after reset, not cleared by restart):

.. code-block:: text

   d_k  = y_k * conj(y_(k-1))        exact, then d1 = rnd(d, 12)     (13 bits)
   s_k  = d1^2                        exact, then s1 = rnd(s, 7)      (18 bits)
   q_k  = s1^2                        exact, then q1 = rnd(q, 7)      (27 bits)

using ``a*conj(b) = (ar*br + ai*bi) + j(ai*br - ar*bi)`` and
``a^2 = (ar^2 - ai^2) + j(2*ar*ai)``, rounding each component half up. The
block sum B is the sum of ``q1`` over the P lanes of both polarizations. None
of these steps saturates or overflows.

Window and angle
----------------

A window is ``2^win_log2`` participating blocks, or four times that for the
acquisition window. Its complex sum S (52 bits, no overflow) becomes an angle
in three steps.

1. Normalization. ``n`` is the smaller of the counts of redundant sign bits of
   ``S.re`` and ``S.im`` in 52 bits (bits below the sign bit equal to it,
   0 to 51). ``X0`` and ``Y0`` are bits 51 to 28 of ``S.re << n`` and
   ``S.im << n`` (24-bit signed, truncation).
2. CORDIC in vectoring mode, 26-bit X and Y, 20-bit angle Z (2^20 for 2*pi,
   wrapping). If ``X0 < 0`` start from ``(-X0, -Y0, 2^19)``, else from
   ``(X0, Y0, 0)``. Then for i = 0..15: if ``Y >= 0``,
   ``(X, Y, Z) = (X + (Y >>> i), Y - (X >>> i), Z + A_i)``, else
   ``(X - (Y >>> i), Y + (X >>> i), Z - A_i)``, both updates from the old X
   and Y.
3. The angle is ``a = ((Z + 8) >> 4) mod 2^16``, read as signed.

``A_i`` = 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
81, 41, 20, 10, 5 (``round(atan(2^-i) * 2^20 / (2*pi))``).

A window with ``S = 0`` in both components is flagged as empty.

Smoothing
---------

The smoothed estimate ``est`` holds 4*dw with 16 fraction bits in 32 bits,
which is one turn of the fourth-power angle, read as signed. Every result is
taken modulo 2^32 into [-2^31, 2^31), so ``est`` always lies within +/-pi.
``dw_est = rnd(est, 18)`` is formed without overflow and lies in
[-2^13, 2^13], the estimator's range of +/-1/(8T), and is sign-extended to
16 bits.

- The acquisition window loads ``est = a << 16`` (zero if it is empty).
- Every later window updates
  ``est = wrap32(est + rnd(wrap32((a << 16) - est), avg_shift))``, where
  ``wrap32`` takes a value modulo 2^32 as a signed value and
  ``rnd(v, 0) = v``. An empty window leaves ``est`` unchanged.

An estimate beyond +/-1/(8T) is the quarter-turn alias of an offset within
the range. The alias leaves a quarter turn per symbol after the derotation,
which the fourth power, the DPLL and pilots spaced by a multiple of 4 cannot
see, so ``est`` is held within one turn. Near the ends of the range the
window angles wrap across +/-pi, and ``est`` follows them across and back.

Estimator states
----------------

The estimate pipeline advances only on valid input blocks. Counting valid
blocks b = 0, 1, 2 and so on, block b is accumulated when block b + 7 arrives,
so the decisions below are taken in block order whatever idles lie between.

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - hold
     - waits for the equalizer, ``est = 0``, no window open
   * - acquire
     - sums the acquisition window, then loads ``est``
   * - track
     - sums windows of ``2^win_log2`` blocks, each updates ``est``

For each block that is accumulated, in this order:

- If the working ``en`` is low or ``side_i.usable`` of the block is low, the
  state becomes hold, ``est`` and ``dw_est`` are cleared, and every window
  result still in the pipeline is discarded.
- Otherwise, in hold the state becomes acquire and the block opens the
  acquisition window.
- Otherwise, if the block is the first of a new epoch, the open window is
  dropped and the block opens a new one of the same kind.
- Otherwise, if no window is open (after a full window), the block opens the
  next one.
- Otherwise the block is added to the open window.

A full acquisition window is handed on as the load and the state becomes
track. A full track window is handed on as an update. Restart and reset put
the state to hold and clear ``est``, ``dw_est``, ``ph0`` and every window
result in flight.

Timing
------

A block on ``x_i`` in cycle t leaves on ``x_o``/``y_o`` in cycle t + 8
(``LAT_FOE``) with its sideband, ``ph0_o`` and ``dw_o``. The output is the
same in every mode, enabled or not.

``ph0(b)`` and ``dw(b)`` are taken when block b is at the input port. In
valid-block counts:

- the result of a window whose last block is b is in ``dw_est`` for blocks
  b + 31 and later (``EST_DELAY`` = 31 blocks),
- a change to hold taken when block b is accumulated clears ``dw_est`` for
  blocks b + 9 and later.

Idle cycles therefore never change a result. The estimate pipeline holds block
b, after valid block b + m has arrived, at these steps: m = 0 input register,
1 differential products, 2 squares, 3 fourth powers, 4 to 7 adder tree, 8
window sum, 9 and 10 normalization, 11 CORDIC start, 12 to 27 CORDIC (one
iteration each), 28 angle, 29 ``est``, 30 ``dw_est``.

Restart in cycle R makes the input block of cycle R (or the first valid block
after R) the first one with ``ph0 = 0`` and ``dw_est = 0``, and the first one
that can enter a window. Blocks that arrived before R are dropped from the
estimate. A restart held high over many cycles acts in each of them, so the
block of the last high cycle is the first that can enter a window.

Configuration
-------------

Two working copies are loaded from ``cfg_i`` when the first block of a new
epoch (or the first valid block after reset) reaches them. The input stage
uses ``en`` and ``dw_manual``, and the accumulation stage uses ``en``,
``win_log2`` and ``avg_shift``. Each window result carries the ``avg_shift`` of
its last block.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``en``
     - 1 applies ``dw_est``, 0 applies ``dw_manual`` and holds the estimator
   * - ``win_log2``
     - window of ``2^win_log2`` blocks, 0 to 15
   * - ``avg_shift``
     - smoothing shift, 0 to 15
   * - ``dw_manual``
     - step per symbol while disabled

Assertions
----------

- The state code is one of the three states.
- Output sideband, ``ph0_o`` and ``dw_o`` are never unknown after reset on
  valid blocks.

Tests
-----

The bit-true unit testbench is written from this document. Beside it,
``test_foe_offset`` compares ``dw_o`` with the channel's true offset. The
channel is DP-QPSK at 12 dB SNR with sinusoidal frequency jitter of 0.0003/T
(period 12,800 symbols) and one idle cycle in 67. The estimator runs with
``win_log2`` = 4 and ``avg_shift`` = 4, and every valid output block after the
first 400 cycles is judged.

.. list-table::
   :header-rows: 1

   * - offset
     - pass mark
     - ``make sim-foe_offset`` (P = 32)
     - ``make sim-foe_offset96`` (P = 96)
   * - +(1/8 - 0.002)/T
     - 0.002/T
     - 0.00083/T
     - 0.00051/T
   * - -(1/8 - 0.002)/T
     - 0.002/T
     - 0.00095/T
     - 0.00056/T
   * - 0.05/T
     - 0.002/T
     - 0.00098/T
     - 0.00075/T
   * - 0
     - 0.002/T
     - 0.00077/T
     - 0.00054/T

The worst error is given. Both tests also pass on Verilator
(``make sim-verilator-foe_offset``, ``make sim-verilator-foe_offset96``).

No unit test runs the estimator behind a converging equalizer. The top-level
tests run it there.
