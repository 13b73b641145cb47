svl_eq
======

The equalizer is a 2x2 butterfly of four 15-tap T/2 FIR filters (xx, xy, yx,
yy). It takes 2P samples per polarization from the EB and produces P symbols
per polarization per clock. The taps adapt from errors that ``svl_cpr``
returns a fixed time later, averaged over four valid error blocks.

Start-up runs CMA on the X output alone until the X output passes a
dispersion test, restarting X from a perturbed start when it does not pass in
time. The Y filters are then seeded from the X filters and both outputs run
CMA. From then on, in every phase, the two outputs are compared at every lag
the filters can leave between them, and if they are found to carry the same
polarization, Y is seeded again in the phase it is in. 16QAM then runs
RDE, and both formats finish in DD-LMS when it is enabled.

The X-output taps also give a tap centroid that the timing loop uses to keep
the filters centred, and software can read a snapshot of all taps.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - returns taps and sequence to their reset state (a one-cycle pulse, or high
       throughout loss of signal)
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
   * - ``centroid_o``, ``centroid_valid_o``
     - 16 signed, 1
     - tap centroid, and a one-cycle pulse per tap update
   * - ``centroid_y_o``, ``centroid_joint_o``
     - 16 signed, 1
     - Y-output tap centroid, and high once the set is past the X-only phase
   * - ``tap_snap_i``
     - 1
     - one-cycle pulse, copies all taps into the snapshot bank
   * - ``tap_addr_i``, ``tap_rdata_o``
     - 6, 32
     - snapshot word address and its read data one cycle later
   * - ``stat_o``
     - ``stat_eq_t``
     - sequence state and counters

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
     - code
     - ``side_o.mode``
     - filters adapted
     - step s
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
   * - RDE
     - 3
     - ``ERR_RDE``
     - all four
     - ``mu_rde_shift``

The phase after reset and restart is X-only CMA. In that phase the errors for
Y are discarded. ``side_o.usable`` is high for blocks produced in any phase
but X-only CMA. ``svl_foe`` waits for it before it estimates.

Every update decides the next phase. The decision is made with the update of a
completed window, from the working configuration of that window (see
Configuration), and reaches the filters together with its taps. The following
are kept with the sequence:

- ``n``, the updates made in the current phase including this one, 16 bits,
  saturating at 65535,
- ``run``, the consecutive X-only updates that passed the dispersion test,
  8 bits, saturating at 255,
- ``gen``, one bit that toggles on every X restart and every Y seed,
- the ``restarts`` and ``reseeds`` counters of the status, 8 bits, wrapping.

All of them are zero after reset and restart. With ``Lx``, ``Lxy`` and
``Lrde`` the values of ``cma_x_updates``, ``cma_xy_updates`` and
``rde_updates`` (0 acts as 1) and ``q`` true when ``mod`` is ``MOD_16QAM``,
an update in each phase does the first of these that applies:

X-only CMA, with D the window dispersion and ``run' = run + 1`` if
``D < conv_thresh`` and 0 otherwise (the correlation guard does not run):

#. ``conv_count = 0`` and ``n >= Lx``: seed Y, go to joint CMA.
#. ``conv_count != 0`` and ``run' >= conv_count``: seed Y, go to joint CMA.
#. ``conv_count != 0`` and ``n >= Lx``: restart X, stay in X-only CMA.
#. Otherwise stay, with ``run = run'``.

In the three later phases the update first takes its part in the
correlation guard (see Correlation test), and a correlated update re-seeds:

Joint CMA:

#. Correlated: seed Y and ``reseeds += 1``, stay in joint CMA.
#. ``n >= Lxy`` and q: go to RDE.
#. ``n >= Lxy`` and ``dd_en``: go to DD-LMS, n kept.
#. Otherwise stay.

RDE:

#. Correlated: seed Y and ``reseeds += 1``, stay in RDE.
#. Not q: go to joint CMA, n kept.
#. ``n >= Lrde`` and ``dd_en``: go to DD-LMS, n kept.
#. Otherwise stay.

DD-LMS:

#. Correlated: seed Y and ``reseeds += 1``, stay in DD-LMS.
#. ``dd_en = 0``: go to RDE if q, else to joint CMA, n kept.
#. Otherwise stay, whatever the modulation.

A re-seed keeps the phase, because the X filter that seeds Y has been
through it. Going back to joint CMA at a fast CMA step can undo the
separation that DD-LMS or RDE has reached.

Where a rule does not say that n is kept, a change of phase, a seed and a
restart set n and run to zero. With ``conv_count = 0`` and
``corr_thresh = 0`` a QPSK start-up has a fixed length.

Seeding Y takes the X taps of this update, after their step, and replaces
both Y filters:

.. code-block:: text

   h_yy[k] = conj(h_xx[14-k])        h_yx[k] = -conj(h_xy[14-k])

Negation saturates (-32768 becomes 32767). Seeding toggles ``gen``.

Restarting X discards the step of this update for xx and xy, sets them to
start r, where r is the new value of ``restarts`` (restarts is incremented
first), and toggles ``gen``. The Y filters are not touched. Start r has every
xx and xy tap zero except

.. code-block:: text

   h_xx[7] = 14189 + 0j                       (4 cos 30 degrees)
   h_xy[7] = 8192 * j^u,  u = (r - 1) mod 4   (8192, 8192j, -8192, -8192j)

so that successive restarts try four mixes of X and Y in the X output. One
of the four gives a power ratio of at least 6 dB between the polarizations in
the X output, whatever their relative phase, while the reset start sits on
the CMA saddle at exactly 45 degree equal-power mixing.

Dispersion test
---------------

The dispersion is taken from the X output, symbols j = 0 to 31 of every
block. With the ring ``R = 2^19`` for a QPSK block and ``R = 692221``
(13.2 ``SYM_QAM_D^2``) for a 16QAM block, the term of symbol j is

.. code-block:: text

   m = X_j.re^2 + X_j.im^2
   v = min(|m - R| >> 8, 4095)
   a = (v * v) >> 8

and the block dispersion ``S`` is the sum of the 32 terms (21 bits). The
modulation of a block is the ``mod`` in force for its epoch at the filters
(see Configuration). The window dispersion of an update is
``D = (S1 + S2 + S3 + S4) >> 7`` over its four participating blocks. D is
16384 for a mean of ``((|X|^2 - R) / 2^19)^2`` of 1.0.

A separated QPSK output gives a normalized dispersion of 0.15 at 10 dB SNR
and 0.04 at 17 dB, and the 45 degree saddle gives at least 1/3. Without
noise, 16QAM gives 0.42 separated and 0.69 on the saddle.

Correlation test
----------------

The correlation is taken between the quadrant decisions of the two outputs.
With ``qr(v) = +1`` for ``v.re >= 0`` and -1 otherwise, and likewise
``qi(v)`` for ``v.im``, every block gives for each lag d from -7 to 7 the
sums over the 24 pairs ``(X_j, Y_j+d)`` whose later symbol
``max(j, j + d)`` is 8 to 31 (j = 8 to 31 for d < 0, j = 8 - d to 31 - d for
d >= 0)

.. code-block:: text

   A_d = sum over j of  qr(X_j)*qr(Y_j+d) + qi(X_j)*qi(Y_j+d)
   B_d = sum over j of  qi(X_j)*qr(Y_j+d) - qr(X_j)*qi(Y_j+d)

which is the complex sum of ``q(X_j) * conj(q(Y_j+d))``. Each lies in
[-48, 48], and their sums over the four participating blocks of a window in
[-192, 192]. The 15 taps leave the outputs at most 7 symbols apart, so the
lags cover every distance between them.

The correlation guard adds the window sums of eight updates. The guard count
h (0 to 7) and the guard sums ``GA_d`` and ``GB_d`` are zero after reset and
restart, and every seed and X restart clears them. An update decided outside
X-only CMA adds its window sums of ``A_d`` and ``B_d`` to ``GA_d`` and
``GB_d``. The update that finds h at 7 takes the test with the sums that
include its own window,

.. code-block:: text

   M = max over d of  |GA_d| + |GB_d|          (0 to 1536)
   correlated:  corr_thresh != 0  and  65536 * M > 1536 * corr_thresh

and h and the sums are zero again after it. Every other such update
increments h and is not correlated. A new working configuration leaves the
guard as it stands. M is 1536 when Y carries the polarization of X at any lag of up
to 7 symbols and any phase, with no wrong decision. For two independent
outputs each ``GA_d`` and ``GB_d`` has a standard deviation of 39.2 and
``|GA_d| + |GB_d|`` a mean of about 63. A frozen window (see Freeze) takes no part.

Gradient and update
-------------------

Each input block is copied at 8 bits per component,
``x8 = sat8(rnd(x, 2))``, window included, into a delay line. The error block
on ``err_*_i`` in cycle E belongs to the input block that was on ``x_i`` in
cycle ``E - PAIR``, where ``PAIR = D_RET + LAT_EQ`` comes from ``svl_pkg``
(56 with ``D_RET`` = 46). The delay line is 64 words deep, so ``PAIR`` must not
exceed 64 and ``D_RET`` must not exceed 54. A parameter check stops the
simulation at its start on a larger value. The line is written every cycle,
so error and input pair up whatever idle cycles lie between.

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

where ``rnd(v, 0) = v`` and s is the step of the phase in which the window was
gathered.

Windows, updates and the sequence are decided in the order of the error
blocks, and the update is put into the filters at a fixed count of valid input
blocks, so idle cycles never change a result. Number the valid input blocks
k = 0, 1, 2 and so on (modulo 128 in the hardware).

An error block participates when all of these hold:

- ``err_side_i.valid`` is high,
- its input block was valid and was on the input port in or after the cycle
  of the last restart pulse,
- the phase and ``gen`` that filtered its input block equal the phase and
  ``gen`` decided by the error blocks before it.

The fourth participating block completes the window. Its update is computed
at once, from the tap set of the previous update, and it decides the next
phase, ``gen`` and the counts. Every later error block is judged against them,
so after a phase change, a seed or a restart all errors from blocks filtered
with the old taps are dropped. No window then completes for about LEAD / 4
updates' worth of blocks.

If the completing block belongs to input block k, the new taps and phase are in
force for input block k + LEAD and every later block, with
``LEAD = PAIR + 8`` (64 with ``D_RET`` = 46). The update is ready LEAD cycles
after block k was at the input port, which is never later than block k + LEAD
arrives. An update still waiting for its block when the next one
is ready (possible only when the input stalls for longer than the EB ever
does) is put in force in that cycle.

Freeze
------

When the working configuration of a completed window has ``freeze = 1``, the
window is discarded and nothing else happens: taps, phase, n, run, ``gen``,
the guard and the counters are unchanged, no tap set is put in force and no centroid is
produced. The filters keep running with the taps in force, and the next
window starts with the next participating block.

Tap centroid
------------

Each tap set put in force gives the energy-weighted moment of the X-output
filters (xx and xy):

.. code-block:: text

   e_f[k] = (h_f[k].re^2 + h_f[k].im^2) >> 16          f = xx, xy
   centroid = sat16(sum over k = 0..14 of  (k - 7) * (e_xx[k] + e_xy[k]))

A centroid of 4096 means that the energy of a unit-gain X filter has moved
one tap (T/2) towards the older samples. If the set entered the filters for the input block of cycle U,
``centroid_o`` takes the new value and ``centroid_valid_o`` is high in cycle
U + 7. ``centroid_o`` holds its value between pulses and is zero after reset
and restart, which produce no pulse. A centroid still in its pipeline at a
restart is dropped. ``stat_o.centroid`` equals
``centroid_o``.

``centroid_y_o`` is the same moment of the Y-output filters (yx and yy),
with the same scale, saturation and timing, positive when the Y filters
weight older samples. ``centroid_joint_o`` is high when the set behind the
value on ``centroid_o`` was put in force outside the X-only CMA phase. Both
change in the cycles in which ``centroid_o`` changes and are zero after
reset and restart.

Tap snapshot
------------

A pulse on ``tap_snap_i`` copies all 60 taps into the snapshot bank in that
cycle. The copy is the tap set as it stands in the pulse cycle, so it always
holds one consistent set. An update put in force for the input block of the
pulse cycle is loaded at the end of that cycle, is not in the copy and shows
in the next snapshot. The bank is zero after
reset and is not cleared by restart.

``tap_rdata_o`` shows the word of the ``tap_addr_i`` presented one cycle
earlier. Word w (0 to 59) holds filter ``w / 15`` in the order xx, xy, yx,
yy and tap ``w mod 15``, with the real part in bits 31:16 and the imaginary
part in bits 15:0. Words 60 to 63 read as zero. A read in the cycle after a
snapshot pulse returns the new copy.

Timing
------

A block on ``x_i`` in cycle t leaves on ``x_o``/``y_o`` in cycle t + 10
(``LAT_EQ``) with its ``valid`` and ``epoch``. The taps, the phase and
therefore ``mode`` and ``usable`` of that block are those in force for it
(see Gradient and update).

Restart in cycle R puts taps, phase, counts, window and waiting updates back to
their reset state at the end of cycle R. The input block of cycle R is the
first one filtered with the restart taps. Blocks that entered before R never
participate. Pipelines and history keep running. Restart may be held high for
many cycles (the loss-of-signal response does this). Every such cycle acts as a
restart, so the unit leaves with the block of the last high cycle as its first
block.

The sequence is decided in cycle E + 6 of the completing error block of
cycle E. The new tap set is formed in cycle E + 8 and is either loaded into
the filters at the end of that cycle or waits for its block.

Configuration
-------------

The adaptation uses a working copy of ``cfg_eq_t`` and ``mod``. It is loaded
from ``cfg_i`` and ``mod_i`` when a valid error block reaches the accumulation
stage (cycle E + 6) with an epoch different from the working copy's, and by
the first valid error block after reset.

The filter side keeps its own copy of ``mod`` for the dispersion ring. It is
loaded from ``mod_i`` when a valid input block arrives with an epoch
different from the copy's, and by the first valid input block after reset,
and that block already uses it. The reset value is ``MOD_QPSK``.

.. list-table::
   :header-rows: 1

   * - field
     - reset
     - use
   * - ``freeze``
     - 0
     - holds the taps and the sequence (see Freeze)
   * - ``dd_en``
     - 1
     - allows DD-LMS after joint CMA or RDE
   * - ``mu_cma_shift``
     - 12 (small), 13 (large)
     - step s of CMA updates (0 to 31)
   * - ``mu_rde_shift``
     - 13 (small), 14 (large)
     - step s of RDE updates
   * - ``mu_dd_shift``
     - 12 (small), 13 (large)
     - step s of DD-LMS updates
   * - ``cma_x_updates``
     - 256
     - X-only time-out in updates, or the X-only length when
       ``conv_count = 0``
   * - ``conv_thresh``
     - 4096
     - D below this passes the dispersion test (16384 is 1.0)
   * - ``conv_count``
     - 8
     - passing updates in a row that end X-only CMA, 0 turns the test off
   * - ``cma_xy_updates``
     - 256
     - joint CMA updates before the next phase
   * - ``corr_thresh``
     - 32768
     - guard correlation above ``corr_thresh / 65536`` re-seeds Y, 0 turns
       the test off
   * - ``rde_updates``
     - 256
     - RDE updates before DD-LMS (16QAM)

For 16QAM the bring-up turns the dispersion test off with ``conv_count`` 0,
because at the SNR of the BER setting a separated 16QAM output does not lie
reliably below the saddle (Interface specification, Bring-up). ``conv_count``
of 8 asks for eight windows in a row, 1024 measured symbols.
``corr_thresh`` of 0.5 puts the limit at M = 768, about 18 standard
deviations of a lag sum above the mean of two independent outputs, so that
separated outputs are not re-seeded however long the link runs. With
``corr_thresh`` 0 nothing keeps the two outputs apart after the seed; it is
meant for links that carry the same data on both polarizations, which the
test cannot tell from one polarization on both outputs.

Errors
------

The errors are those of svl_cpr (Equalizer error), formed in the equalizer
output frame. The format of a block comes from ``mod`` of its epoch in
svl_cpr, so a QPSK to 16QAM change switches the error on the first block of
the new epoch.

Status
------

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``phase``
     - phase in force at the filters: 0 X-only CMA, 1 joint CMA, 2 DD-LMS,
       3 RDE
   * - ``updates``
     - updates put in force since reset or restart, modulo 2^16
   * - ``restarts``
     - X restarts after the time-out since reset or restart, modulo 256
   * - ``reseeds``
     - Y seeds by the correlation guard since reset or restart, modulo 256
   * - ``centroid``
     - ``centroid_o``

``restarts`` and ``reseeds`` change at the end of cycle E + 6 of the
completing error block.

Sideband
--------

``side_o.mode`` follows the phase of the block as in the table of the
start-up sequence on valid blocks and is ``ERR_NONE`` on idle cycles.
``side_o.usable`` follows the phase on every cycle.

Assertions
----------

- ``err_side_i.valid`` equals the valid bit of the paired input block for every
  input block that entered after the last reset or restart, and the epochs agree
  on valid blocks.
- Two windows never complete in consecutive cycles, and an update is never
  ready after its block.
- Joint CMA goes to RDE only when the working ``mod`` is 16QAM.
- Output sideband and centroid pulse are never unknown after reset.

Tests
-----

``make sim-eq`` and ``make sim-eq96`` compare the unit bit-true with the
model. A closed-loop test checks that the adaptation converges, against the transmitted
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
as well. These runs leave ``conv_count`` and ``corr_thresh`` at zero.

The start-up tests run with them on. ``make sim-eq45`` mixes the two
polarizations at exactly 45 degrees and equal power (P = 32, 2000 blocks,
shifts 11 and 12, ``cma_x_updates`` and ``cma_xy_updates`` of 60, the reset
thresholds). All 20 seeds (200 to 219) recover both polarizations, each on its
own output, with a correlation of 0.998 or more. Every seed leaves the saddle
through an X restart, 16 after one and 4 after two. The RTL runs seeds 200,
208 and 212 bit-exact with the model, and ``make sim-eq45_sweep`` (outside
CI) runs all twenty on the RTL.

Three tests of ``make sim-eq`` and ``make sim-eq96`` check the correlation
guard, bit-true with the model. All errors are zero, so the taps keep their
start and the Y output is the Y input filtered exactly as X. Re-seeds are read
from ``stat_o.reseeds`` and the phase from ``side_o.mode``.

.. list-table::
   :header-rows: 1

   * - test
     - Y input
     - settings
     - checked
   * - ``test_guard_joint``
     - copy of X
     - ``cma_xy_updates`` 60, ``corr_thresh`` 0.5, 80 blocks frozen, a
       restart with four or five windows in the guard
     - every re-seed completes the eighth unfrozen window after the first
       block filtered with the last seed, and the phase never leaves joint
       CMA
   * - ``test_guard_lags``
     - X delayed by 4, -4, 5, -5, 6, -6, 7, -7 and 8 symbols, 130 blocks each
     - ``corr_thresh`` 65535, so only M = 1536 re-seeds
     - every lag up to 7 symbols re-seeds at least once, 8 never
   * - ``test_guard_dd_rde``
     - copy of X
     - ``cma_xy_updates`` 2, ``corr_thresh`` 0 for 350 blocks, then 0.5 in
       QPSK, then 16QAM with ``dd_en`` 0
     - no re-seed with ``corr_thresh`` 0 through six guard tests in DD-LMS,
       then at least two re-seeds in DD-LMS and two in RDE, each keeping its
       phase in force through the LEAD blocks after it, and every further
       guard in that phase re-seeding again, one ``reseeds`` step each

``make sim-eq96_seeds`` (outside CI) runs seeds 73 to 77 on the large build,
bit-exact with the model, with rotations of 1.6, 88.0, 55.0, 63.9 and 47.1
degrees.

.. list-table::
   :header-rows: 1

   * - test
     - settings
     - result
   * - ``test_convergence_seeds``
     - 2000 blocks, shifts 13 (CMA) and 14 (DD), 60 updates per CMA phase,
       reset thresholds
     - all five pass, SNR 24.6 dB or more, dispersion 0.0067 or less, seed 75
       after one X restart and seed 77 after two
   * - ``test_convergence_reset_steps``
     - 4000 blocks, every field at the large build's reset value
     - all five pass, SNR 26.8 dB or more, dispersion 0.0042 or less

The large build takes reset steps one shift finer than the small build,
because at a shift of 12 its CMA phases ring through the gradient delay.
