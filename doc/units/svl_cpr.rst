svl_cpr
=======

The carrier phase recovery unit removes the residual carrier phase of each
polarization in two steps. A feedforward Viterbi-and-Viterbi (V&V) estimator
takes the fourth power of every symbol, averages it over a sliding window of
2N+1 symbols and unwraps the quarter angle across the block. The parallel
second-order DPLL of "A Novel Low-Latency Parallel Architecture for Digital
PLL with Application to Ultra-High Speed Carrier Recovery Systems" (Section
2.3) then tracks what is left of the symbol angle. During acquisition a
frequency aid in the integral path of the DPLL pulls in residual offsets up
to 1/(8T), and it switches itself off once the residual it measures has
settled. The sum of both phases rotates every symbol. The unit also forms the
equalizer error for a quarter of the symbols of each block and returns it in
the equalizer output frame.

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
     - restart pulse (relock, loss of signal or a timing acquisition restart)
   * - ``pilot_lock_i``
     - 2
     - pilot lock per polarization, a falling edge re-arms the aid
   * - ``x_o``, ``y_o``
     - ``sym_t [P]``
     - rotated symbols
   * - ``side_o``
     - ``sym_side_t``
     - ``side_i`` delayed by ``LAT_CPR``, every field unchanged
   * - ``err_x_o``, ``err_y_o``
     - ``sym_t [P/4]``
     - equalizer error of lanes ``k = 4i + c`` (``k = c*P/4 + i`` with
       ``EQ_FD``)
   * - ``err_phase_o``
     - 2
     - ``c`` of the error block
   * - ``err_side_o``
     - ``side_t``
     - valid and epoch of the error block
   * - ``stat_o``
     - ``stat_cpr_t``
     - integral path frequency and CPR lock per polarization

Timing
------

A block on the input port in cycle t leaves on ``x_o``/``y_o`` with
``side_o`` in cycle t + 37 (``LAT_CPR``), and its error leaves on
``err_*_o`` in cycle t + 38 (``LAT_CPR_ERR``). This holds in every mode, with
either stage disabled and across restart. The data of an invalid block are
don't-care on both outputs, and such a block changes no state.

The main steps sit at these cycle offsets from the input port. Only the two
latencies are visible at the ports.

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
   * - 31
     - lane errors
   * - 32
     - wrapped lane differences of the aid
   * - 33
     - aid block sum, then the aid gate
   * - 35
     - total phase of every lane and its table values
   * - 36
     - rotation products, table values of the error lanes
   * - 37
     - rotated symbols on ``x_o`` and ``y_o``
   * - 38
     - equalizer error on ``err_x_o`` and ``err_y_o``

Blocks are numbered in the order in which valid blocks arrive. Block b is the
b-th valid block since the last reset or restart, starting at b = 0. Every
state update below is per valid block, so the results depend only on the
sequence of valid blocks and never on where the idle cycles fall, except for
the block that a DPLL clear or a pilot-loss re-arm marks (see Frequency aid).
Quantities of a block with negative number are zero.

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
   * - loop phase ``psi``, lane phase ``w``, block frequency ``u``
     - 16 integer and F fraction bits of the 16-bit angle, taken modulo
       2^(16+F)
   * - frequency ``f``
     - signed, F fraction bits, 79 bits
   * - integral error sum ``D``
     - signed, 16 fraction bits, ``|D| < 2^46``, held as a carry-save pair
       modulo 2^79
   * - ramp frequency ``g``
     - 24 fraction bits, taken modulo 2^40
   * - ramp correction ``delta``
     - signed, 8 fraction bits, 24 bits
   * - aid block sum ``A``
     - signed, 16-bit angle units, ``|A| <= P * 2^13``
   * - aid average ``G``
     - signed, ``A`` units with 3 fraction bits, 24 bits
   * - aid increment ``a``
     - signed, 24 fraction bits, 40 bits

``M = ceil(log2(P))`` is 5 in the small build and 7 in the large. The loop
carries ``F = 47 + M`` fraction bits (52 and 54).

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
       window, not a bypass. V&V must be disabled while the frequency
       estimator is off, because the window cancels a residual offset beyond
       about 1/(4(2N+1)T).
   * - ``dpll_en``
     - DPLL enable. When low, the DPLL phase of the block is zero and the loop
       state is cleared.
   * - ``kp_shift``
     - ``Kp = 2^-kp_shift``, 0 to 15
   * - ``ki_shift``
     - ``Ki = 2^-ki_shift`` applied to the block-mean error (see below)
   * - ``l2``
     - integral latency: ``l = 2`` when set, else ``l = 1``
   * - ``aid_en``
     - frequency aid enable. When low the aid increment is zero. The gate,
       the lock bit and the no-lock count run in either case.
   * - ``aid_shift``
     - aid gain, 0 to 15
   * - ``aid_count``
     - close count, blocks in a row below ``aid_thresh`` that close the gate.
       0 acts as 1.
   * - ``aid_thresh``
     - close threshold, residual frequency in units of 2^-20 cycles per
       symbol
   * - ``reopen_thresh``
     - reopen threshold, in the units of ``aid_thresh``. 0 never reopens the
       gate.
   * - ``reopen_shift``
     - k, the slow average of the reopen rule runs over 2^k blocks, 0 to 15
   * - ``reopen_count``
     - reopen count, blocks in a row above ``reopen_thresh`` that reopen the
       gate. 0 acts as 1.
   * - ``nolock_blocks``
     - blocks in a row with the gate on after which the DPLL is cleared, 0
       for never

``mod_i`` selects the 16QAM forms of three steps: the ring selection of V&V,
the nearest-point detector of the DPLL and the equalizer errors. The
configuration fields mean the same in both formats.

Restart and reset
-----------------

After reset and after a restart the loop and history state is zero: the V&V
window history, the unwrap carry and previous raw phase, the DPLL phase
``psi``, the frequency ``f``, the stored integral sums ``D``, the aid state
and the error phase counter. A restart acts at a block boundary. Blocks that entered before
or in the cycle of ``restart_i`` finish with the old state. The first valid
block entering after that cycle is block 0 and sees every state at zero.
Configuration and latency are not affected. A restart held high for many
cycles makes every valid block in that time block 0, so the state stays at
zero, and the first valid block after the last high cycle starts the loops.

The top drives ``restart_i`` on a relock, during loss of signal and on every
restart of timing acquisition, so each of these clears the frequency and
re-arms the aid of both polarizations. A DPLL clear after the no-lock count
does the same for one polarization, and a loss of pilot lock re-arms the aid
of one polarization and keeps its loop state (see Frequency aid).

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
as 3x, so both rings reach the window with the same weight. A middle-ring
symbol has ``v = 0``.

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
and ``f(b-1)`` (integral frequency per symbol), and forms:

1. Frequency. The stored frequency enters the update clamped to the limit
   2^(F+13), which is 1/(8T):

   - ``fc = 2^(F+13)`` when ``f(b-1) >= 2^(F+13)``,
   - ``fc = -2^(F+13)`` when ``f(b-1) < -2^(F+13)``,
   - ``fc = f(b-1)`` otherwise.

   Then ``f(b) = fc + j(b) + a(b-5) * 2^(F-24)``, exact, with the integral
   step ``j(b) = D(b-l) * 2^(31 - ki_shift)`` and the aid increment ``a`` of
   the block five blocks earlier (see Frequency aid). ``u(b) = f(b) mod
   2^(16+F)`` is the frequency of block b, which steps 7 and 8 use.
2. Ramp. ``c_k = (((phi_k * 2^24 - k * g) mod 2^40) >> 24) mod 2^14`` with the
   ramp frequency ``g = (f(b-3) >> (F-24)) mod 2^40``.
3. Lane errors. With ``p = (psi(b) >> F) mod 2^14`` and
   ``t_k = (c_k - p) mod 2^14``, ``eps_k = t_k - 2^13`` for an inner or outer
   symbol. For a middle-ring symbol ``eps_k = t_k - 3356`` when
   ``t_k < 2^13`` and ``eps_k = t_k - 13028`` otherwise.
4. Ramp correction. ``delta = ((f(b-1) - f(b-3)) >> (F-8)) mod 2^24``, read
   as a signed 24-bit value with 8 fraction bits.
5. Sums. ``S = sum_k eps_k``, ``T = sum_k (P-1-k) * eps_k`` and
   ``S8 = S * 2^8 - (P*(P-1)/2) * delta``.
6. Integral sum. ``D(b) = S8 * 2^8 - T * 2^(16 - kp_shift)``, exact, with 16
   fraction bits.
7. Next block-start phase.
   ``psi(b+1) = (psi(b) + S8 * 2^(F - 8 - kp_shift) + P * u(b)) mod 2^(16+F)``.
8. Lane phase. With ``pre_m = eps_0 + ... + eps_m`` and
   ``pre8_m = pre_m * 2^8 - (m*(m+1)/2) * delta``,
   ``w_m = (psi(b) + pre8_m * 2^(F - 8 - kp_shift) + m * u(b)) mod 2^(16+F)``,
   and the DPLL phase of lane m is ``w_m >> F``.

In angle units the step of step 1 is ``Ki * D / 2^M``, so Ki acts on the
block mean in the small build and on 0.75 times it in the large.

The middle-ring offsets 3356 and 13028 are ``2^13 -/+ H`` with
``H = 4836 = round(2^14 * atan(1/2) / (pi/2))``, the two points of the ring
in each quarter turn, so ``eps_k`` is the angle to the nearer of them.

``kp_shift``, ``ki_shift`` and l are those of block b. With l = 1, block b
uses the integral sums of every block up to b - 1, and with l = 2 up to b - 2.
The small build runs at l = 1 (L = 32). Both builds accept l = 2, and the
large build may run at it. A change of l between epochs uses one ``D`` twice
or skips one. A block with ``dpll_en`` low has DPLL phase zero and sets
``f(b) = D(b) = psi(b+1) = 0``. Its lane errors are still formed by steps 2
and 3 from ``psi(b)`` and ``f(b-3)``, and the frequency aid processes it like
any other block.

The clamp reads only the stored frequency, so a frequency beyond the limit
moves from the limit itself at the next update. It can pass the limit by one
step and one aid increment at most, and never wraps in its 79 bits.

``psi(b)`` is the loop phase of lane 0, and lane m lies m symbols later.

``D(b)`` is the linearised sum ``sum_k (1 - Kp*(P-1-k)) * eps_k`` of the
corrected errors. It carries no frequency information while lane errors leave
[-pi/4, pi/4), so the loop alone pulls in only about 0.03 cycles per symbol at
P = 32 and the frequency aid below supplies the pull-in.

The ramp of step 2 uses the frequency of three blocks earlier, because the
lane low bits are formed two cycles ahead of the loop cycle. Steps 4, 5 and 8
correct the errors to the frequency of the previous block.

The proportional loop closes in one cycle in compare-and-count form. Each lane
compares ``c_k`` with ``p`` (and a middle-ring lane also with
``p xor 2^13``), and the counts enter the sums as shifted operands. The result
equals steps 5 to 7 exactly. The integral sum is never carry-propagated and is
registered as a carry-save pair, and each half is shifted by
``31 - ki_shift`` on its own, so the split of ``D`` between the halves is not
visible.

Frequency aid
-------------

The aid measures the residual frequency of every block from its lane errors
``eps_k`` (step 3, every ring class) and adds a multiple of it to the DPLL
frequency while its gate is on. The gate closes, which is CPR lock, once a
fast average of the measure has stayed below the close threshold for the
close count. While the gate is closed a much slower average of the same
measure is kept, and the gate opens again only when that average has stayed
above the reopen threshold for the reopen count, or when pilot lock is lost.

Block b of the aid is numbered like the loop, from the latest restart or
DPLL clear. The aid state of block -1 is ``eps_(P-1) = 0``, ``G = 0``,
``H = 0``, gate on, ``run = 0``, ``up = 0`` and ``idle = 0``.

1. Lane differences. ``d_0 = wrap14(eps_0(b) - eps_(P-1)(b-1))`` and
   ``d_k = wrap14(eps_k(b) - eps_(k-1)(b))`` for k = 1 to P-1, where
   ``wrap14`` reduces modulo 2^14 into [-2^13, 2^13), that is [-pi/4, pi/4).
2. Block sum. ``A(b) = d_0 + ... + d_(P-1)``. ``A(b) / P`` is the residual
   frequency in 16-bit angle units per symbol, unambiguous up to 1/(8T).
3. Aid increment. ``a(b) = A(b) * 2^(24 - M - aid_shift)`` when ``aid_en`` is
   set and the gate is on before block b, else ``a(b) = 0``. It enters the
   frequency ``f(b+5)`` of step 1, so the aid latency is five blocks.
   Blocks below 5 get ``a(b-5) = 0``.
4. Fast average. ``G(b) = G(b-1) + A(b) - (G(b-1) >> 3)`` on every block.
   ``G / 8`` follows the block sum with a time constant of eight blocks.
5. Close rule. With the gate on before block b, the block is low when
   ``2 * |G(b)| < P * aid_thresh``. ``run`` (8 bits) counts the low blocks in
   a row, and a block that is not low sets it to 0. When ``run`` after the
   block is at least ``max(aid_count, 1)`` the gate closes and ``run`` is set
   to 0. An epoch that lowers ``aid_count`` below the current ``run``
   therefore closes the gate at the next low block.
6. Reopen rule. With the gate off before block b,
   ``H(b) = H(b-1) + A(b) - (H(b-1) >> k)`` with ``k = reopen_shift``, and
   the block is high when ``reopen_thresh`` is not zero and
   ``16 * |H(b)| >= P * reopen_thresh * 2^k``. ``up`` (12 bits) counts the
   high blocks in a row, and a block that is not high sets it to 0. When
   ``up`` after the block is at least ``max(reopen_count, 1)`` the gate opens
   and ``H`` and ``up`` are set to 0. With the gate on before block b, ``H``
   and ``up`` stay 0.
7. Lock. ``stat_o.lock[p]`` is high while the gate of polarization p is off.
   It takes the gate state after the latest valid block that passed steps 5
   and 6, and it is low after reset. The first block after a restart or a
   DPLL clear starts from the gate on, so the lock bit normally falls there.
8. No-lock count. ``idle(b) = idle(b-1) + 1`` when the gate is on after
   block b, else 0, saturating at 2^16 - 1. When ``nolock_blocks`` is not
   zero and ``idle(b)`` equals it, block b requests a DPLL clear of its
   polarization. ``idle`` then stays 0 until a block 0 of the aid (the
   cleared block or the first block of a restart) has passed this step.

``H`` and ``up`` are zero whenever the gate closes, so the residual of a
pull-in never reaches the slow average. ``|H| <= 2^k * (P * 2^13 + 1)``. Both
thresholds are in units of 2^-20 cycles per symbol, the unit of
``16 * A / P``.

The aid and the gate use the configuration of the block being processed, so
a new epoch changes the gain, thresholds, counts and ``k`` from its first
block on without touching the gate state, the averages or the counts.

DPLL clear and pilot-loss re-arm
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A DPLL clear and a pilot-loss re-arm of polarization p are requests that
travel as flags with a block. A request raised in cycle t marks the first
valid block on the input ports in cycle t or later, and it waits for that
block however long the input stays idle. These two flags are the only
results that depend on where the idle cycles fall.

- No-lock clear. Block b, on the input ports in cycle t_b, raises its request
  in cycle t_b + 34. Without an idle cycle in between it marks block b + 34,
  with one it marks block b + 33. A restart whose first block enters after
  block b and no later than the block the request would mark cancels it.
- Pilot-loss re-arm. When ``pilot_lock_i[p]`` is high in cycle t - 1 and low
  in cycle t, the re-arm of p is raised in cycle t + 1.

A block marked with a clear is DPLL block 0 of polarization p. ``psi``,
``f``, ``D``, the ramp history and the aid state of that polarization restart
from zero, so the gate is on again. The V&V state, the error phase counter,
the other polarization and the latency are not affected.

A block marked with a re-arm whose gate is off before it starts with
``G = 0``, gate on, ``run = 0``, ``H = 0`` and ``up = 0``, so steps 3 to 8
treat it like the first block after a restart. ``psi``, ``f``, ``D``, the
ramp history, ``eps_(P-1)`` of the previous block and the increments ``a``
already formed are kept. With the gate on the flag has no effect.

The re-arm keeps the frequency, so after a frequency step the aid pulls in
only the step. A frequency that is far off is still cleared by the no-lock
count, which runs again from the re-arm.

The top drives ``pilot_lock_i`` with ``stat_o.lock`` of svl_pilot, which falls
in cycle t + 4 for the block that entered the pilot unit in cycle t, 37 cycles
after it entered this unit. A loss of pilot lock found on block b of this
unit therefore re-arms block b + 42, or b + 41 with an idle between, at the
aid step in cycle 33 of that block, and its aid increment reaches the
frequency five blocks later. A restart also takes the pilot lock down. That
fall marks a block a few blocks after block 0, where the gate is still on
unless ``aid_count`` is below 5, so it changes nothing.

One block can carry a restart, a clear and a re-arm at once. A restart
implies the clear of both polarizations and a clear implies the re-arm, so
the block is block 0 of the DPLL and the aid. A commit landing on the same
block only selects the configuration the block is processed with. None of
the presets depends on the configuration, so the order is free.

The aid gain acts on the block sum scaled by 2^-M like the integral sum, so
in the large build it is 0.75 times the nominal 2^-aid_shift per block.

Reset values of the gate
~~~~~~~~~~~~~~~~~~~~~~~~

The close rule takes ``aid_thresh`` 1049 (about 0.001 cycles per symbol) and
``aid_count`` 16. The reopen threshold must lie below the reach of the loop
without the aid, and the slow average must stay below it on noise and jitter
at the SNR of BER 1e-3. Every figure below comes from the bit-true model at
the reset gains, two seeds per case.

``make cpr-reach`` locks the loop, switches the aid off and applies frequency
steps of both signs (QPSK, 8192 blocks, no noise and 11.4 dB). The reach is
the largest step that every run pulled in, and the reopen threshold is set
to about three quarters of it.

.. list-table::
   :header-rows: 1

   * - build
     - reach
     - first step lost
     - ``reopen_thresh``
   * - P = 32, Kp = 2^-5, Ki = 2^-10
     - 0.00275/T
     - 0.00300/T
     - 2048 (0.00195/T)
   * - P = 96, Kp = 2^-6, Ki = 2^-10
     - 0.0008/T
     - 0.0009/T
     - 640 (0.00061/T)

``make cpr-gate`` captures from +/-0.1/T and then runs 10^6 symbols, also
after a restart and after a pilot-loss re-arm. With ``reopen_shift`` 8 or 9
the gate never reopened after a true lock (frequency within 0.0002/T), for
QPSK at 11.4 dB and 16QAM at 19.4 dB in both builds. The peak of
``16 * |H| / (P * 2^k)`` after lock at k = 9 is given below, in the units of
``reopen_thresh``.

.. list-table::
   :header-rows: 1

   * - build
     - QPSK, 11.4 dB
     - 16QAM, 19.4 dB
   * - P = 32
     - 280 to 351
     - 81 to 96
   * - P = 96
     - 132 to 197
     - 35 to 89

``make cpr-jitter`` adds the frequency jitter of the jitter target at the
SNR where that loop reaches BER 1e-3. At P = 96 (Kp = 2^-6, Ki = 2^-8,
75 MHz, 12.27 dB) the gate reopened 10 times per seed at k = 8 and never at
k = 9 (peak 502 to 676, never for 64 blocks in a row), which sets
``reopen_shift`` to 9 in both builds.

``make cpr-step`` applies steps of 1.05, 1.25 and 2 times the reach after
lock (QPSK, no noise and 11.4 dB, both signs). Every run ended locked on the
step in both builds. Where the loop alone could not pull the step in, the
gate reopened 270 to 800 blocks after the step at k = 9.

The reset aid gain suits QPSK but not 16QAM at the SNR of BER 1e-3 in the
small build, where noise wraps of the lane differences keep the fast average
above the close threshold. On the recorded CPR input of the start-up runs at
19.4 dB the standard deviation of ``A`` from block 2,000 on is 5,700 to 7,700
with the gate closed and 18,000 to 21,000 while the aid runs
(``make cpr-replay``). The small build's 16QAM bring-up therefore sets
``aid_shift`` 4 (Interface specification, Bring-up). With the bring-up
values (``aid_shift`` 4, ``reopen_thresh`` 512) ``make cpr-gate-qam``
captures +/-0.1/T at 19.4 dB by block 313 to 476 (140 to 358 at
``aid_shift`` 3). After a capture, a restart or a pilot-loss re-arm the gate
did not reopen in 10^6 symbols, and every step of 1.05, 1.25 and 2 times the
reach ended locked on the step (``make cpr-step-qam``), as at ``aid_shift``
3. Under the frequency jitter of the jitter target at the stated gains the
gate changed state 88 and 94 times in 10^6 symbols (94 and 98 at
``aid_shift`` 3), because the slow average then peaks at 946 to 1,203, above
the threshold of 512.

Integral path by cycle
----------------------

Both builds use the same schedule. They differ only in their widths and in
how many shifted operands a constant product takes.

.. list-table::
   :header-rows: 1

   * - quantity
     - P = 32
     - P = 96
   * - M, F
     - 5, 52
     - 7, 54
   * - ``psi``, ``u``, lane ramp (bits)
     - 68
     - 70
   * - ``f`` and the pair of ``D`` (bits)
     - 79
     - 79
   * - operands of ``P * x``
     - 1 (``x << 5``)
     - 2 (``x << 6``, ``x << 5``)
   * - ``P*(P-1)/2``
     - 496
     - 4560
   * - lane groups, 8 lanes each
     - 4
     - 12
   * - l
     - 1 (L = 32)
     - 1 or 2 (L = 96 or 192)

Cycle c below starts from the registers of row c of the timing table and ends
in those of row c + 1, so the loop cycle 30 starts from the low-bit sums and
ends in the lane errors. The rows are those of block b. A register that feeds
a whole block (the pair, ``f``, ``a``, ``psi``, ``delta`` and the Kp shift)
is copied once per lane group, and each group reads its own copy.

.. list-table::
   :header-rows: 1

   * - cycle
     - integral path
   * - 27
     - The ramp copies take ``g = (f(b-3) >> (F-24)) mod 2^40``. This is the
       frequency of the loop cycle running in the same cycle when blocks b - 3
       to b follow each other, else the stored frequency or the one before
       it. Blocks 0 to 2 take ``g = 0``.
   * - 28
     - Lane low bits ``c_k`` (step 2).
   * - 29
     - Lane offset sums. The loop input registers take ``a(b-5)`` from the
       aid history, the shift ``31 - ki_shift``, l and every Kp shift
       amount.
   * - 30
     - Loop cycle, described below.
   * - 31
     - The lane ramp pair of every lane is closed by one carry-propagate
       add, modulo 2^(16+F). Wrapped lane differences of the aid.
   * - 32
     - Lane base ``psi(b) + m * u(b) - (m*(m+1)/2) * delta * 2^(F-8-kp_shift)``
       plus the V&V phase and the table rounding, at full width, then kept
       to 24 fraction bits. Aid block sum ``A(b)``.
   * - 33
     - Aid average, sides, gate and no-lock count. ``a(b)`` is written to the
       aid history.
   * - 34
     - Lane phase: the base plus ``pre_m * 2^(24-kp_shift)`` gives ``w_m``
       and its table values.

The loop cycle of block b starts from ``psi(b)``, the stored ``f(b-1)``, the
registered ``a(b-5)`` and the pair of ``D(b-1)``, or of ``D(b-2)`` with
l = 2. The pair of ``D(b-1)`` was registered by the loop cycle of block
b - 1, which can be the cycle before. The cycle forms:

- The compares, the counts and the weighted constant tree, and the reduction
  of every operand of ``D(b)`` (step 6) to a carry-save pair of 79 bits,
  which is registered. No carry-propagate add acts on ``D(b)``.
- ``fc`` from bits 78 down to F+13 of ``f(b-1)``.
- The two halves of ``j(b)``, each shifted left by ``31 - ki_shift``
  modulo 2^79.

The block frequency ``u(b)`` then enters four sums in this cycle, always as
the four operands ``fc``, both halves of ``j(b)`` and
``a(b-5) * 2^(F-24)``:

1. the start-phase sum ``psi(b+1)`` of step 7, one carry-save tree with the
   counts and one carry-propagate add into the ``psi`` register,
2. the frequency update ``f(b)`` of step 1, one carry-propagate add,
3. the lane ramp ``m * u(b)`` of every lane m: each lane group reduces the
   four operands to a pair, and each lane sums one shifted copy of that pair
   per set bit of m in a carry-save tree, registered as a pair,
4. the ramp correction ``delta(b+1)`` of the next block's lane sums (step 4),
   from the four operands and the stored ``f(b-2)``, with one carry-propagate
   add.

An integral sum ``D(b)`` with l = 1 therefore first moves the lane phases of
block b + 1 (through ``m * u(b+1)``, lane 0 not at all), then the start phase
of block b + 2 and the lane sums of block b + 2 through ``delta(b+2)``.
With l = 2 every step is one block later. The aid measured on block b
reaches block b + 5, the earliest block whose loop input is chosen after
``a(b)`` is written with at most one idle between valid blocks.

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

RDE takes the squared radius of the ring that the ring classes above give for
``|x|^2``, so in QPSK it equals CMA.

The decision error slices the output symbol z of the lane. In QPSK
``s.re = +1`` if ``z.re >= 0``, else -1. In 16QAM ``s.re`` is +/-3 when
``|z.re| >= 2d = 458`` and +/-1 otherwise, with the sign of ``z.re``. ``s.im``
follows from ``z.im`` alike. With (Cb, Sb) the table values of ``beta_k``,

- ``g.re = s.re*Cb - s.im*Sb`` and ``g.im = s.re*Sb + s.im*Cb``
- ``e.re = sat12(((g.re * A + 2^11) >> 12) - y.re)``, likewise ``e.im``

This is the decision point minus z, rotated back by ``beta_k``. Every error
has the sign of wanted minus actual.

Error return of the frequency-domain builds
-------------------------------------------

With the parameter ``EQ_FD`` set, the equalizer takes errors only from the
blocks whose sideband bit ``mark`` is set, and it takes all P errors of each
of them. The error logic keeps its width of P/4 lanes, so a marked block
returns its errors over four cycles, one quarter of the block per cycle. The
unit holds the symbols, the lane phases and the output symbols of the other
three quarters for that time.

A valid block with ``mark`` set that is on the input port in cycle t is
returned in the four cycles t + 38 + c (``LAT_CPR_ERR + c``), c = 0 to 3. In
cycle t + 38 + c:

- ``err_side_o.valid`` is high and ``err_side_o.epoch`` is the epoch of the
  marked block,
- ``err_phase_o`` is c,
- error lane i of ``err_x_o`` and ``err_y_o`` (i = 0 to P/4 - 1) is the
  error of symbol lane ``k = c*P/4 + i`` of the marked block.

This holds whatever the valid bits of the cycles after the marked block are.
The blocks behind it leave ``x_o``, ``y_o`` and ``side_o`` as usual, because
only the error lanes are held. In every other cycle ``err_side_o.valid`` is
low and the error lanes carry no defined value. A block without ``mark``
returns no error, whatever its mode, and the error phase counter of the
15-tap builds is not used.

The error of lane k is the one that the previous section defines for that
lane, with the mode of the marked block (``side_i.mode``) and its format,
from the input symbol of lane k, its FOE phase ``e_k``, its total phase
``ph_k`` and its output symbol ``z_k``. It equals the error that a 15-tap
build would return for lane k of the same block at error phase ``k mod 4``.

Marked blocks must enter at least four cycles apart, so that their error
cycles never overlap. The equalizer marks one valid block in U, with U at
least 32. Assertions check the spacing at the input and check that every
error cycle with phase c comes c + 1 cycles after its marked block leaves
``side_o``.

``mark`` leaves on ``side_o`` with the other sideband fields, and it does the
same through the FOE unit. With ``EQ_FD`` clear the unit ignores ``mark`` and
returns errors as in the previous section.

Status
------

``stat_o.freq[p]`` is ``(f >> F) mod 2^16`` (the integer part, signed) of
polarization p, taken from the latest valid block that has passed the loop
cycle, including the last block before a restart or a DPLL clear. It is zero
after reset. ``stat_o.lock[p]`` is the lock bit of the frequency aid.

Floating-point model
--------------------

``dv/model/dpll_float.py`` holds the serial DPLL of the reference paper and the
parallel loop above without quantization, with either the exact ramp of the
paper or the ramp of this unit, and the frequency aid and limit in the form
above. ``python3 dv/model/dpll_float.py`` prints every table of this section (10 GBd,
small-signal phase transfer, and for the pull-in QPSK, V&V off, l = 1 and
3000 blocks).

.. list-table::
   :header-rows: 1

   * - loop
     - bandwidth
     - peaking
   * - serial, Kp = 0.12, Ki = 0.001
     - 216 MHz
     - 0.45 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 1, block sum
     - 209 MHz
     - 7.5 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 1, block mean
     - 203 MHz
     - 0.30 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 2, block mean
     - 196 MHz
     - 0.31 dB
   * - P = 16, Kp = 2^-4, Ki = 2^-7, l = 1, ramp of this unit
     - 203 MHz
     - 0.31 dB
   * - P = 32, Kp = 2^-4, Ki = 2^-7, l = 1, ramp of this unit
     - 187 MHz
     - 15.9 dB
   * - P = 32, Kp = 2^-5, Ki = 2^-7, l = 1, ramp of this unit
     - 101 MHz
     - 0.69 dB
   * - P = 32, Kp = 2^-5, Ki = 2^-7, l = 1, exact ramp
     - 101 MHz
     - 0.46 dB

Only the block mean reproduces the reference response (about 200 MHz and
0.3 dB), so the integral sum is scaled as a block mean. The P = 32 rows at
Kp = 2^-4 show the block recursion pole at -1.

Without the aid the loop keeps no offset beyond its proportional range. The
final frequency at P = 32, Kp = 2^-5, Ki = 2^-7 and 10 dB SNR is:

.. list-table::
   :header-rows: 1

   * - offset (cycles per symbol)
     - this unit without the aid
     - per-lane sum of the reference paper
   * - 0.005
     - -0.0025
     - 0.0051
   * - 0.010
     - 0.0015
     - 0.0099
   * - 0.020
     - -0.0041
     - 0.0199
   * - 0.030
     - -0.0020
     - 0.0301
   * - 0.050
     - 0.0011
     - 0.0209

With the aid and its gate at their reset settings (``aid_shift`` 3,
``aid_thresh`` 1049, about 0.001 cycles per symbol, ``aid_count`` 16, and the
reopen settings of the build) every offset of +/-0.1,
+/-0.05 (one sign), -0.02 and 0.005 cycles per symbol was captured over two
seeds. The table gives the largest final frequency error and the latest block
in which the gate switched off. Ki of the large build is given as the
``ki_shift`` of the unit.

.. list-table::
   :header-rows: 1

   * - loop
     - 16 dB
     - 13 dB
     - 10 dB
   * - P = 32, Kp = 2^-4, Ki = 2^-7
     - 0.00014, block 72
     - 0.00013, block 124
     - 0.00025, block 1003
   * - P = 32, Kp = 2^-5, Ki = 2^-7
     - 0.00005, block 64
     - 0.00007, block 84
     - 0.00008, block 650
   * - P = 32, Kp = 2^-5, Ki = 2^-10
     - 0.00001, block 78
     - 0.00002, block 97
     - 0.00003, block 587
   * - P = 96, Kp = 2^-6, ``ki_shift`` 8
     - 0.00001, block 62
     - 0.00002, block 72
     - 0.00003, block 170
   * - P = 96, Kp = 2^-6, ``ki_shift`` 10
     - 0.00001, block 69
     - 0.00001, block 73
     - 0.00001, block 142

At the SNR of BER 1e-3 (QPSK at 11.4 dB, 16QAM at 19.4 dB) the gate made no
change after its first switch-off in 3000 blocks at offsets 0, 0.002, 0.01,
-0.02 and -0.05 with two seeds, and every final frequency was within 0.0002
cycles per symbol, in every row above except 16QAM at P = 96. There one run
with ``ki_shift`` 8 and five with ``ki_shift`` 10 changed state two to four
times after the first switch-off, and the worst final error was 0.0029 and
0.0024 cycles per symbol, about a quarter turn per block (see Known limits).

Below that SNR the gate can open again after lock. At offset 0 over 3750
blocks (seeds 1 and 2 at 9.5, 10.0 and 10.5 dB) it changed state after its
first switch-off in one of six runs at P = 32 and Kp = 2^-4 (two changes at
10.0 dB), in none at Kp = 2^-5 with either Ki, and in one of six at P = 96
with either ``ki_shift`` (at 9.5 dB).

Comparison with the floating-point loops
----------------------------------------

``make sim-cpr_float`` (P = 32) and ``make sim-cpr_float96``
(P = 96) run the unit on quantized QPSK and compare the phase it applies,
``angle(x_i) - angle(x_o)``, with the float loops of ``dv/model/dpll_float.py``
on the angles of the same input. The limits are 0.006 rad RMS and 0.03 rad
peak. The DPLL runs at Kp = 2^-5 in the small build and 2^-7 in the large
build (P*Kp = 1 and 0.75), with ``ki_shift`` = 7.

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

``make cpr-replay`` records the CPR input of the five start-up runs of
``make startup-ber-16qam`` and runs it on the bit-true loop and on a
floating-point twin in ``dv/tb/cpr_replay.py`` that keeps every block rule of
the unit. Run one block at a time from the same state, the two agree in the
frequency to 5e-13 angle units per symbol and in the aid block sum and its
fast average within one unit. The bit-true integral sum is 0.9 to 1.1 units
above the float one on average, because step 4 floors the ramp correction.
Run freely the loops part at block 76 to 1,124. Over 20 rotated copies of each
of the ten records both lock and hold to the end in 200 of 200 runs at
``aid_shift`` 4, and in 191 (bit-true) and 192 (float) of 200 at
``aid_shift`` 3.

Known limits
------------

- At P = 32 and Kp = 2^-4 the loop peaks by about 16 dB, so the capture and
  jitter targets at those settings are expected to fail.
- The ramp lag costs about 0.23 dB of peaking at P = 32 and Kp = 2^-5.
- ``make sim-cpr_qam`` and ``make sim-cpr_qam96`` check the 16QAM forms from
  the ports alone, to an error vector magnitude below 0.11 at 22 dB SNR
  (0.079 and 0.083 measured at P = 32) and, for the decision error, within
  the 1.5 table steps by which beta can differ from the two rotations.
- A reopen threshold above the residual that the loop can hold leaves a
  loop that slips on a smaller step with the gate off until pilot lock is
  lost. The reset reopen thresholds lie below the measured reach.
- At P = 96 the 16QAM detector reads a residual of about a quarter turn per
  block (-0.0017/T to -0.0027/T) at about a fifth of its size, so the gate
  can close on it during a pull-in at 19.4 dB (``make cpr-gate``). The reopen
  rule opens it again after about 570 blocks at k = 8.
- For the same reason a 16QAM step beyond the reach (19.4 dB,
  ``make cpr-step``) ended off the step in 4 or 5 of 12 runs per build at any
  k. Either the gate stayed closed on a slipping loop or the aid locked on a
  quarter turn per block. Only the pilot-loss re-arm can catch these. The
  unit runs have no pilots, so the re-arm is not measured there.
- At P = 32 and the stated gains (Kp = 2^-4, Ki = 2^-7) with the jitter of
  the jitter target at 13.33 dB (``make cpr-jitter``) the gate reopened 2 to
  34 times per run at k = 8, 9 and 10, because that loop slips under the
  jitter. That loop reaches BER 1e-3 at the same SNR with and without the
  aid (13.33 and 13.34 dB).
- The input must not resume after two idle cycles in a row (valid, idle, idle,
  valid), because the lookahead of the first block would then miss the next
  one. An assertion checks it. A stream that stops is allowed.
