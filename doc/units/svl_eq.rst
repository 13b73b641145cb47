svl_eq
======

The equalizer is a 2x2 butterfly of four 15-tap T/2 FIR filters (xx, xy, yx,
yy). It takes 2P samples per polarization from the EB and produces P symbols
per polarization per clock. The taps adapt from errors that ``svl_cpr``
returns a fixed time later, averaged over four valid error blocks. The start-up
sequence runs CMA on the X output alone, seeds the Y filters from the X
filters, runs CMA on both outputs and then, if enabled, DD-LMS for QPSK.

Not built yet: RDE, DD-LMS for 16QAM, the CMA convergence test with timeout
and perturbed restart, the X/Y correlation re-seed, the tap centroid output,
``cfg.freeze`` and tap readback. ``cfg.freeze`` is ignored. Phase codes 3 to 7
and the error mode ``ERR_RDE`` are left free for them.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - one-cycle pulse, returns taps and sequence to their reset state
   * - ``cfg_i``, ``mod_i``
     - ``cfg_eq_t``, ``mod_e``
     - active configuration
   * - ``x_i``, ``y_i``, ``side_i``
     - ``smp_t [2P]``, ``side_t``
     - EB output block
   * - ``x_o``, ``y_o``, ``side_o``
     - ``sym_t [P]``, ``sym_side_t``
     - equalized symbols
   * - ``err_x_i``, ``err_y_i``
     - ``sym_t [P/4]``
     - returned errors, element i belongs to symbol ``4i + c``
   * - ``err_side_i``, ``err_phase_i``
     - ``side_t``, 2
     - valid and epoch of the error block, and ``c``
   * - ``stat_o``
     - ``stat_eq_t``
     - sequence phase and update count

Filter
------

For each block the window ``x[-13 .. 2P-1]`` is formed from the last 13
samples of the previous valid block (``x[-13]`` oldest) and the 2P samples of
the current block. The same holds for ``y``. The history loads on valid
blocks only and is zero after reset. Restart does not clear it.

Output symbol j (0 to P-1) is

.. code-block:: text

   X_j = sum over t = 0..14 of  h_xx[t] * x[2j+1-t] + h_xy[t] * y[2j+1-t]
   Y_j = sum over t = 0..14 of  h_yx[t] * x[2j+1-t] + h_yy[t] * y[2j+1-t]

so tap t multiplies an even sample (symbol centre) when t is odd and a
midpoint when t is even. The centre tap 7 multiplies ``x[2j-6]``.

Taps are complex, 16-bit signed per component, with 12 fraction bits (4096
is 1.0). Every complex product is formed exactly and each component is
rounded half up by 8 bits:

.. code-block:: text

   pr = rnd(hr*xr - hi*xi, 8)        pi = rnd(hr*xi + hi*xr, 8)

Each product component lies in [-2^17, 2^17]. The 30 rounded products of an
output component are added in a 24-bit accumulator, which cannot overflow.
The result is rounded half up by 4 bits and saturated to 12 bits:

.. code-block:: text

   X_j.re = sat12(rnd(sum of the 30 pr, 4))

The addition order does not matter because no intermediate step rounds or
saturates. All four filters of a block use the tap set in force for that block
(see Gradient and update).

Initial taps
------------

After reset and restart, ``h_xx[7] = h_yy[7] = 16384 + 0j`` (gain 4.0) and
every other tap of all four filters is zero. The front end's AGC target of
RMS 128 per component then gives about ``SYM_ONE`` = 512 per component at the
output.

Start-up sequence
-----------------

.. list-table::
   :header-rows: 1

   * - phase
     - ``stat_o.phase``
     - ``side_o.mode``
     - filters adapted
     - step
   * - X-only CMA
     - 0
     - ``ERR_CMA``
     - xx, xy (yx, yy held)
     - ``mu_cma_shift``
   * - joint CMA
     - 1
     - ``ERR_CMA``
     - all four
     - ``mu_cma_shift``
   * - DD-LMS
     - 2
     - ``ERR_DD``
     - all four
     - ``mu_dd_shift``

The phase after reset and restart is X-only CMA. In that phase the errors for
Y are discarded. ``side_o.usable`` is high for blocks produced in joint CMA
or DD-LMS. ``svl_foe`` waits for it before it estimates.

A transition is decided with the update of a completed window and reaches the
filters together with its taps. Let ``n`` be the number of updates made in the
current phase including this one (a 16-bit count that saturates
at 65535), and let ``dd_ok`` be ``cfg.dd_en = 1`` and ``mod = MOD_QPSK``.

- X-only CMA to joint CMA when ``n >= max(cma_x_updates, 1)``. The X taps are
  updated first and the Y filters are then seeded from the new X taps:
  ``h_yy[k] = conj(h_xx[14-k])`` and ``h_yx[k] = -conj(h_xy[14-k])``.
  Negation saturates (-32768 becomes 32767). The count restarts at zero.
- Joint CMA to DD-LMS when ``n >= max(cma_xy_updates, 1)`` and ``dd_ok``.
- DD-LMS back to joint CMA when ``dd_ok`` no longer holds.

The count is not cleared by the last two transitions, so joint CMA that has
already run its length moves to DD-LMS at the first update where ``dd_ok``
holds again.

Gradient and update
-------------------

Each input block is copied at 8 bits per component,
``x8 = sat8(rnd(x, 2))``, window included, into a delay line. The error block
on ``err_*_i`` in cycle E belongs to the input block that was on ``x_i`` in
cycle ``E - 56`` (``D_RET + LAT_EQ``, 46 + 10). The delay line is written
every cycle, the word of the block on the input port in cycle t is written at
the end of cycle t + 1, and it is read with its address presented in cycle
t + 56. Error and input therefore pair up whatever idle cycles lie between.

For an error block with phase ``c``, ``err_x_i[i]`` is the error ``e`` of
X symbol ``j = 4i + c`` and ``err_y_i[i]`` that of Y symbol j. The block
gradient of tap t is

.. code-block:: text

   g_xx[t] = sum over i of  e_x[i] * conj(x8[2j+1-t])
   g_xy[t] = sum over i of  e_x[i] * conj(y8[2j+1-t])
   g_yx[t] = sum over i of  e_y[i] * conj(x8[2j+1-t])
   g_yy[t] = sum over i of  e_y[i] * conj(y8[2j+1-t])

with ``e * conj(v) = (er*vr + ei*vi) + j(ei*vr - er*vi)``, exact. The window
sum G of a tap is the sum of the block gradients of four participating error
blocks, held in 28 bits, which cannot overflow. The fourth participating block
completes the window and triggers the update of every adapted filter:

.. code-block:: text

   h.re = sat16(h.re + rnd(G.re, s))     h.im = sat16(h.im + rnd(G.im, s))

where ``rnd(v, 0) = v`` and s is ``mu_dd_shift`` in DD-LMS and
``mu_cma_shift`` otherwise. The error ``e`` is "wanted minus actual", so
this is ``h += mu * sum(e * conj(x))``.

Windows, updates and the sequence are decided in the order of the error
blocks, and the update is put into the filters at a fixed count of valid input
blocks, so idle cycles never change a result. Number the valid input blocks
k = 0, 1, 2 and so on (modulo 128 in the hardware).

An error block participates when all of these hold:

- ``err_side_i.valid`` is high,
- its input block was valid and was on the input port in or after the cycle
  of the last restart pulse,
- the phase that filtered its input block equals the sequence phase decided by
  the error blocks before it.

The fourth participating block completes the window. Its update is computed
at once, from the tap set of the previous update, and it decides the next
phase and the count. Every later error block is judged against that new phase,
so after a phase change all errors from blocks filtered in the old phase are
dropped.

If the completing block belongs to input block k, the new taps and phase are in
force for input block k + 64 (``LEAD``) and every later block. The update is
ready 64 cycles after block k was at the input port, which is never later than
block k + 64 arrives. An update still waiting for its block when the next one
is ready (possible only when the input stalls for longer than the EB ever
does) is put in force in that cycle.

The parameters of an update (s, the phase lengths, ``dd_en`` and ``mod``)
come from the working configuration in force for the completing block.

Timing
------

A block on ``x_i`` in cycle t leaves on ``x_o``/``y_o`` in cycle t + 10
(``LAT_EQ``) with its ``valid`` and ``epoch``. The taps, the phase and
therefore ``mode`` and ``usable`` of that block are those in force for it
(see Gradient and update).

Restart in cycle R puts taps, phase, count, window and waiting updates back to
their reset state at the end of cycle R. The input block of cycle R is the
first one filtered with the restart taps. Blocks that entered before R never
participate. Pipelines and history keep running.

Register k of the filter pipeline holds block t in cycle t + k:

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - R1
     - window, sideband (the delay line is written from it)
   * - R2
     - rounded complex products, with the tap set in force for the block
   * - R3, R4
     - adder tree, two levels per stage
   * - R5
     - rounding and saturation to 12 bits
   * - R6 to R10
     - delay to the output port

The gradient pipeline holds the error block of cycle E in: E + 1 error and
delay-line word, E + 2 selected samples, E + 3 products, E + 4 to E + 6 adder
tree, E + 7 window sum, E + 8 rounded step. The new tap set is formed in cycle
E + 8 and is either loaded into the filters at the end of that cycle or waits
for its block.

Configuration
-------------

The working copy of ``cfg_eq_t`` and ``mod`` is loaded from ``cfg_i`` and
``mod_i`` when a valid error block reaches the accumulation stage (cycle
E + 6) with an epoch different from the working copy's, and by the first valid
error block after reset. The filter side uses no configuration.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - ``dd_en``
     - allows DD-LMS after joint CMA
   * - ``mu_cma_shift``, ``mu_dd_shift``
     - step s of CMA and DD-LMS updates (0 to 31)
   * - ``cma_x_updates``, ``cma_xy_updates``
     - lengths of the two CMA phases in updates (0 acts as 1)
   * - ``freeze``
     - not built, ignored

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``phase``
     - phase in force at the filters: 0 X-only CMA, 1 joint CMA, 2 DD-LMS
   * - ``updates``
     - updates put in force since reset or restart, modulo 2^16

Sideband
--------

``side_o.mode`` is ``ERR_CMA`` or ``ERR_DD`` from the table above on valid
blocks and ``ERR_NONE`` on idle cycles. ``side_o.usable`` follows the phase
on every cycle.

Assertions
----------

- ``err_side_i.valid`` equals the valid bit of the paired input block for every
  input block that entered after the last reset or restart, and the epochs agree
  on valid blocks.
- The phase code is never above 2.
- Output sideband is never unknown after reset.

Tests
-----

The bit-true unit testbench is written from this document. Beside it, a
closed-loop test checks that the adaptation converges, against the transmitted
symbols. The testbench forms the CMA and DD errors as ``svl_cpr`` would, with
no carrier offset, and returns them ``D_RET`` cycles after each output block.
The channel is DP-QPSK at two samples per symbol with linear midpoints, rotated
by 30 degrees, with noise of 10 LSB per component and one idle cycle in 67.

.. list-table::
   :header-rows: 1

   * - target
     - build
     - steps and phase lengths
     - result
   * - ``make sim-eq_cma``
     - P = 32, 2000 blocks
     - shift 12 (CMA) and 13 (DD), 150 updates per CMA phase
     - X 0.998 / 0.013, Y 0.013 / 0.998, dispersion 0.0098, SNR 23.0 and
       23.1 dB
   * - ``make sim-eq_cma96``
     - P = 96, 1000 blocks
     - shift 14 and 15, 80 updates per CMA phase
     - X 0.997 / 0.012, Y 0.018 / 0.997, dispersion 0.0109, SNR 22.6 dB

The pass marks are: each output correlates 0.95 or more with one transmitted
polarization and 0.2 or less with the other, the two outputs pick different
polarizations, the CM dispersion is 0.05 or less, the decision SNR is 18 dB or
more, and the sequence has reached DD-LMS. The correlations above are given
against the X and Y transmitted streams. ``make sim-verilator-eq_cma`` passes
as well.

Not run yet: the 45 degree equal-power start, which needs the convergence test
that is not built.
