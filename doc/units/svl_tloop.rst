svl_tloop
=========

The timing loop steers the interpolator NCO. A Gardner detector on the EB
output measures the timing error of every valid block, and a second-order loop
filter with power-of-two gains turns it into the NCO step ``nco_delta_o``. The
loop delay keeps its pull-in range far below 500 ppm, so acquisition is
frequency aided. A feedforward spectral-line estimator on the CD output measures the rate offset
over a window of blocks, and its result preloads the loop integrator and the
NCO position in one ``nco_load_o`` pulse before the Gardner loop takes over.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``restart_i``
     - 1
     - restart acquisition, configuration untouched
   * - ``cfg_i``
     - ``cfg_tl_t``
     - ``acq_en``, ``acq_log2``, ``kp_shift``, ``ki_shift``, ``acq_timeout``,
       ``ted_det`` and the lock and centroid fields
   * - ``cd_x_i``, ``cd_y_i``, ``cd_side_i``
     - ``smp_t [2P]``, ``side_t``
     - CD output, the interpolator's input in the same cycle
   * - ``eb_x_i``, ``eb_y_i``, ``eb_side_i``
     - ``smp_t [2P]``, ``side_t``
     - EB output
   * - ``eb_parity_i``
     - 1
     - EB write parity
   * - ``centroid_i``, ``centroid_valid_i``
     - 16 signed, 1
     - equalizer tap centroid and its update pulse
   * - ``centroid_y_i``, ``centroid_joint_i``
     - 16 signed, 1
     - Y-output tap centroid, and high once the equalizer is past its X-only
       phase, both valid with ``centroid_i``
   * - ``nco_delta_o``
     - 24
     - NCO step excess ``d``, never above 65536
   * - ``nco_load_o``
     - 1
     - one-cycle preload of the NCO position
   * - ``nco_phase_o``
     - 25
     - preloaded position, valid with ``nco_load_o``
   * - ``stat_o``
     - ``stat_tl_t``
     - ``acq_done``, ``lock``, ``freq``, ``lock_metric``, ``acq_restart``

Gardner detector
----------------

Even positions of an EB block are symbol centres and odd positions are
midpoints. For each valid EB block ``X[0 .. 2P-1]`` of one polarization,
``X[-1]`` and ``X[-2]`` are samples 2P-1 and 2P-2 of the previous valid EB
block (zero after reset, kept across restart). For j = 0 .. P-1:

.. code-block:: text

   m = X[2j-1]      a = X[2j-2]      b = X[2j]
   e[j] = m.re*(a.re - b.re) + m.im*(a.im - b.im)

The block error ``S`` is the exact integer sum of ``e[j]`` over j and over both
polarizations (30 bits in the large build). A positive ``S`` means the
interpolator samples too early, so it raises the step.

Loop filter
-----------

The integrator ``I`` holds the step with 8 fraction bits. For every valid EB
block that the loop uses:

.. code-block:: text

   S' = S - B
   I  = clamp(I + (S' >>> ki_shift), 0, 2^24)
   d  = clamp((I >>> 8) + (S' >>> kp_shift), 0, 65536)

``B`` is the tap-centroid bias (see below). It is zero unless ``cent_en`` is
set, and then the loop behaves exactly as without it.

Shifts are arithmetic (floor). ``d`` is registered onto ``nco_delta_o`` and
holds between valid blocks. The clamps match the interpolator's range of
``Delta`` in [1, 1 + 2^-8], which also keeps the integrator from winding up.
``stat_o.freq`` is ``I``. It shows the new integrator one cycle before
``nco_delta_o`` shows the step of the same block, so a restart can show one
last update on ``stat_o.freq`` whose step never reaches ``nco_delta_o``.

Spectral-line estimator
-----------------------

For every valid CD block, with ``u = x >>> 2`` applied to every component (an
8-bit copy) and ``u[-1]`` the last sample of the previous valid CD block:

.. code-block:: text

   p[k] = |ux[k]|^2 + |uy[k]|^2
   q[k] = Re(ux[k] * conj(ux[k-1])) + Re(uy[k] * conj(uy[k-1]))
   zr   = sum over k of (-1)^k * p[k]
   zi   = sum over k of (-1)^k * q[k]
   Z    = (sat18(zr >>> ZS), sat18(zi >>> ZS))      ZS = clog2(2P) - 4

``zi`` is used unscaled as the quadrature part. ``Z`` turns by
``-2*pi*P*eps`` per block for a far end that is ``eps`` slow, and its angle
refers to the middle of the block. The rotation is taken over a two-block lag
because the noise of adjacent blocks is correlated and a one-block lag is
biased.

.. code-block:: text

   rr[n] = (Zr[n]*Zr[n-2] + Zi[n]*Zi[n-2]) >>> 16
   ri[n] = (Zi[n]*Zr[n-2] - Zr[n]*Zi[n-2]) >>> 16
   acc  += (rr[n], ri[n])                          40 bits each

Acquisition schedule
--------------------

Valid CD blocks are numbered n = 0, 1, 2, ... from the first one on the port
after reset or after the restart cycle. Blocks 0 to 15 are discarded, which
lets every skip block from an earlier step drain from the interpolator. Blocks
16 and 17 only fill the lag history. Blocks 18 to 17 + 2^acq_log2 are
accumulated, and the last of them is called block E. During acquisition
``nco_delta_o`` is zero, so the interpolator produces no skip and the EB write
parity stays fixed.

The square-law line vanishes under uncompensated dispersion. Acquisition after
reset runs with the CD unit in bypass, so a relock must follow the first
coefficient commit whenever the link has dispersion.

Solving
-------

The accumulated rotation and ``Z[E]`` each go through the same normalization
and CORDIC. A pair ``(a, b)`` is sign-extended to 40 bits, and ``s`` is the
largest shift in 0 .. 39 for which ``a*2^s`` and ``b*2^s`` both fit in 40-bit
two's complement. The CORDIC inputs are ``x0 = (a*2^s) >>> 16`` and
``y0 = (b*2^s) >>> 16``. A pair of zeros gives angle 0.

The CORDIC works on 27-bit ``x``, ``y`` and a 20-bit angle ``z`` (2*pi = 2^20,
wrapping):

.. code-block:: text

   if x0 < 0: x, y, z = -x0, -y0, 2^19
   else:      x, y, z =  x0,  y0, 0
   for i in 0 .. 15:
       if y >= 0: x, y, z = x + (y >>> i), y - (x >>> i), z + ATAN[i]
       else:      x, y, z = x - (y >>> i), y + (x >>> i), z - ATAN[i]

   ATAN = 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
          652, 326, 163, 81, 41, 20, 10, 5

``ATAN[i]`` is ``round(2^20 * atan(2^-i) / (2*pi))``. The three updates of one
iteration use the values from before it.

With ``rot`` the angle of ``acc`` as a signed 20-bit value, ``ph`` the angle of
``Z[E]`` and ``D_EXT`` the distance in blocks from block E to the block that
takes the preload (31 small, 32 large, see below):

.. code-block:: text

   d0    = clamp((-rot*K + 2^15) >>> 16, 0, 65536)     K = round(2^19 / P)
   phl   = (ph + (((2*D_EXT - 1)*rot) >>> 2)) mod 2^20
   c     = (-phl) mod 2^20
   phase = (c*32 + parity*2^24) mod 2^25

``K`` is 16384 in the small build and 5461 in the large build. ``c*32`` is the
position of the first symbol centre in the preloaded block, in units of 2^-24
input samples. ``parity`` is ``eb_parity_i`` one cycle before the pulse.

Odd parity rule
~~~~~~~~~~~~~~~

Output 0 of the preloaded block lands on the EB position whose parity
``eb_parity_i`` gives. When that parity is odd, output 0 must be a midpoint,
so one input sample is added to the position, which wraps modulo 2^25. A
position of 1 or more starts with a skip block. Without the rule the loop
would start at the detector's unstable null.

Preload
-------

In the cycle of the pulse ``nco_load_o`` is high, ``nco_phase_o`` carries
``phase`` and ``nco_delta_o`` carries ``d0``. The integrator becomes
``I = d0*256`` and ``stat_o.acq_done`` rises. The loop then holds for 16
cycles. EB blocks on the port earlier than 16 cycles after the pulse are not
used, because they hold samples produced before the preload.

Latency
-------

.. list-table::
   :header-rows: 1

   * - path
     - small (P = 32)
     - large (P = 96)
   * - block E on ``cd_x_i`` to ``nco_load_o`` high
     - 30 cycles
     - 31 cycles
   * - ``D_EXT`` (pulse cycle + 1 - cycle of block E)
     - 31
     - 32
   * - EB block on ``eb_x_i`` to its integrator on ``stat_o.freq``
     - 8 cycles
     - 9 cycles
   * - EB block on ``eb_x_i`` to its step on ``nco_delta_o``
     - 9 cycles
     - 10 cycles
   * - loop delay, step to step
     - 22 cycles
     - 23 cycles

The EB-to-step latency counts from the cycle the block is on the port to the
first cycle its new ``d`` is visible. The loop delay adds the interpolator
(block t uses the step of cycle t-1, ``LAT_INTERP`` = 10) and the EB
(``LAT_EB`` = 2, with no residency). An EB block is used when the loop is
tracking in the cycle the block is on the port.

States
------

.. list-table::
   :header-rows: 1

   * - state
     - ``nco_delta_o``
     - leaves when
   * - START
     - 0
     - first valid CD block, to ACQ if ``acq_en`` else TRACK
   * - ACQ
     - 0
     - block E accumulated
   * - SOLVE
     - 0
     - the pulse (fixed number of cycles)
   * - HOLD
     - ``d0``
     - 16 cycles after the pulse
   * - TRACK
     - loop filter
     - restart

With ``acq_en`` low the loop starts tracking from ``I = 0`` with no pulse, and
``acq_done`` stays low.

Restart and reset
-----------------

``restart_i`` in cycle r returns the loop to START with ``I = 0``,
``nco_delta_o = 0``, no pulse pending, ``acq_done`` and ``lock`` low,
``lock_metric`` at 65535, the centroid integrator ``A`` at zero, and every
block in the estimator, detector and lock pipelines dropped, so blocks on the ports
in cycle r or earlier never count. The working configuration and the
detector's history samples are kept.

The restart can be held high for any number of cycles, as the top level does
during loss of signal. Every cycle of it has the effect above, so
``nco_delta_o`` stays 0 and the interpolator steps by exactly one input sample
per output, with no skip and a frozen NCO position. Acquisition starts from
START with the first valid CD block after the last restart cycle. Reset does
the same, and also clears the history and the working copy.

The acquisition time-out (below) restarts the loop in the same way from
inside, in the cycle of its ``stat_o.acq_restart`` pulse.

Configuration
-------------

The loop keeps two working copies. ``acq_en``, ``acq_log2`` and
``acq_timeout`` reload from
``cfg_i`` on the first valid CD block after reset and on every valid CD block
whose epoch differs from the copy's epoch. ``kp_shift`` and ``ki_shift`` do the
same on the EB stream, and a block's loop update uses the gains of its own
epoch. ``acq_log2`` must be at most 15.

Lock window, thresholds and centroid fields follow the EB stream copy with
the loop gains. ``lock_win_log2`` must be at most 15.

Recommended reset values:

.. list-table::
   :header-rows: 1

   * - field
     - small (P = 32)
     - large (P = 96)
   * - ``acq_en``
     - 1
     - 1
   * - ``acq_log2``
     - 7
     - 6
   * - ``kp_shift``
     - 8
     - 11
   * - ``ki_shift``
     - 7
     - 10
   * - ``lock_win_log2``
     - 7
     - 5
   * - ``lock_on``
     - 31457
     - 31457
   * - ``lock_off``
     - 32113
     - 32113
   * - ``cent_en``
     - 0
     - 0
   * - ``cent_shift``
     - 5
     - 5
   * - ``cent_dead``
     - 128
     - 128
   * - ``acq_timeout``
     - 1024
     - 384

They serve 100, 300 and 500 ppm alike, since the preload removes the offset.
Stronger gains let the proportional term swing ``d`` onto its zero clamp at
100 ppm, where the nominal step is only about 1,700. The large build keeps
little margin on the RMS target: in ``make sim-tlock96`` the 100 ppm case
ends at 0.0149 UI and the odd-parity relock case at 0.0205 UI.

Lock detector
-------------

The detector measures the share of the signal power on the midpoints of the
EB blocks. A locked loop reads below one half, and noise or a loop half a
symbol off reads one half or more. For every EB block that the loop uses (the same blocks that update the loop
filter), with ``pw[k] = x[k].re^2 + x[k].im^2 + y[k].re^2 + y[k].im^2``:

.. code-block:: text

   mid = sum over j = 0..P-1 of pw[2j+1]
   cen = sum over j = 0..P-1 of pw[2j]

The used blocks are counted from 0 after reset, restart and every window end.
``MID`` and ``TOT`` accumulate ``mid`` and ``mid + cen`` exactly. The block
whose count reaches ``2^lock_win_log2 - 1`` (or more, after a change of the
window) ends the window, with its own configuration. Then

.. code-block:: text

   metric = min(floor(MID * 2^16 / TOT), 65535)       65535 when TOT = 0

``stat_o.lock_metric`` takes the metric, and the lock flag follows with
hysteresis:

- ``lock`` rises when it is low and ``metric <= lock_on``.
- ``lock`` falls when it is high and ``metric > lock_off``.

Both show in the cycle D_LOCK after the last block of the window was on
``eb_x_i`` (22 cycles small, 23 large). ``lock_metric`` is 65535 and ``lock``
is low after reset and restart. Restart drops every window in flight. A window
that would end while a restart is pending does not count.

``lock_on`` must be below ``lock_off``. A locked loop at 12 dB SNR and
roll-off 0.2 reads 29,270 to 29,720 per window, and noise alone reads 32,800
to 33,400 (``make sim-tlock``, small build). The reset values put ``lock_on``
at 0.48 and ``lock_off`` at 0.49 of the full scale.

Loss of signal drops lock through the restart that the top level holds while
LOS is set.

Acquisition time-out
--------------------

A loop that has gone ``acq_timeout`` valid CD blocks without timing lock is
started again by the loop itself, and this repeats until lock. The count runs
whenever ``stat_o.lock`` is low, both during an acquisition and after a lock
that was lost, so a loop that starts on a noisy channel or loses lock without
LOS acquires again with no relock from software. Every such restart shows as a
one-cycle pulse on ``stat_o.acq_restart``. The top ORs the pulse into the
restart of the units behind the EB, as it does for a relock, and the monitor
counts it. A lock dip shorter than ``T`` blocks is reported only through the
loss-of-lock interrupt.

The count ``N`` is 16 bits wide and saturates at 65535. With ``T`` the
``acq_timeout`` of the CD working copy (the value of the block's own epoch
when a valid CD block in that cycle reloads the copy), each cycle c does the
first of the following that applies:

- If ``restart_i`` is high in c, ``stat_o.acq_restart`` is high in c or
  ``stat_o.lock`` is high in c, ``N`` becomes 0.
- If a valid CD block is on ``cd_x_i`` in c, ``N`` becomes
  ``min(N + 1, 65535)``. When ``T`` is not 0 and the new ``N`` is ``T`` or
  more, ``N`` becomes 0 instead and ``stat_o.acq_restart`` is high in cycle
  c + 1.
- Otherwise ``N`` holds.

Invalid CD cycles neither count nor clear. Every valid CD block with lock low
counts, in every state, so ``T`` covers the discarded blocks, the estimator
window, the hold and the tracking up to the end of the first lock window that
reports lock. After a loss of lock the first counted block is the one in the
cycle in which ``stat_o.lock`` is first low.

In the cycle r in which ``stat_o.acq_restart`` is high the loop does exactly
what ``restart_i`` high in cycle r does (see Restart and reset). The CD block
of cycle r is therefore not counted, and block n = 0 of the new acquisition is
the first valid CD block after r. With every CD block valid the pulses are
``T + 1`` cycles apart.

Interaction with the other restarts and with configuration:

- ``restart_i`` high in the cycle of the pulse acts with it as one restart,
  and the pulse still shows. ``restart_i`` high in cycle c stops the block of
  cycle c from counting, so no pulse follows in c + 1.
- While ``restart_i`` is held high (loss of signal at the top level) ``N``
  stays 0 and no pulse occurs. Counting starts with the first valid CD block
  after the last restart cycle, as after a relock.
- A restart (``restart_i`` or the pulse) and a high ``stat_o.lock`` in the
  same cycle both clear ``N``, and the restart drops the lock. So a lock that
  rises in the cycle of the pulse shows for that one cycle only.
- A software relock after a loss of lock clears ``N`` like any restart, so the
  loss-of-lock interrupt can still be served by a relock. A time-out that has
  already restarted the loop makes that relock unnecessary but harmless.
- The time-out acts whatever ``acq_en`` is. With ``acq_en`` low a time-out
  returns the loop to tracking from ``I = 0``.
- A commit that lowers ``T`` to the current count or below times out on the
  next counted block. ``T = 0`` never times out.

``T`` must exceed the acquisition (16 + 2 + 2^acq_log2 blocks and the hold)
plus at least one lock window of 2^lock_win_log2 used blocks, or the loop never
locks. On a clean channel ``stat_o.lock`` rose at the latest after 468 blocks
in the small build (``make sim-timing``, 500 ppm) and 183 blocks in the large
build (``make sim-tlock96``). The reset values, 1,024 and 384 blocks, are about
twice that. ``T`` should also exceed the longest lock dip expected in service,
because the count runs after a lock too. The latency from the ADC to the LLR is
the same across a time-out as across a relock.

Tap centroid
------------

The equalizer's tap centroid (4096 per tap, positive when the X filters weight
older samples, as in svl_eq) is positive when the EB samples are late. The
loop turns the centroid outside the dead band into a bias that is subtracted
from the detector output. The bias is a leaky integral of the centroid excess
with a time constant of 512 pulses, longer than the equalizer needs to
re-centre its taps.

A centroid pulse is used when ``cent_en`` is set, ``lock`` is high and 1,024
earlier pulses have arrived in cycles with ``lock`` high since ``lock`` last
rose, so pulse 1,025 after the rise is the first one used. The count runs
whatever ``cent_en`` is, and it returns to zero in every cycle with ``lock``
low. The first pulses are skipped because the taps are still converging.

.. code-block:: text

   x = centroid_i - cent_dead     when centroid_i >  cent_dead and the pulse is used
   x = centroid_i + cent_dead     when centroid_i < -cent_dead and the pulse is used
   x = 0                          otherwise

   A = sat32(A + x * 256 - (A >>> 9))                  on every pulse while cent_en is set
   B = sat(A >>> cent_shift)                           to the width of S

A constant excess ``x`` therefore settles ``B`` at ``x * 2^(17 - cent_shift)``.
A pulse that is not used still leaks ``A``, so the bias fades while the loop is
out of lock or within the first 1,024 pulses after the rise.

The centroid fields are taken from the working copy as it stood at the start
of the cycle, so a reload reaches them one cycle later. A pulse in cycle p is
judged and its ``x`` formed in cycle p, and ``A`` takes it at the end of cycle
p + 1. ``A`` is cleared in every cycle with ``cent_en`` low, with restart and
on reset, and a pulse in a restart cycle neither adds nor leaks. ``B`` is a
register that follows ``A`` one cycle later, saturated to the width of ``S``
(28 bits small, 30 bits large). An EB block on ``eb_x_i`` in cycle c has its
``S`` at the loop filter in cycle u = c + 6 (small) or c + 7 (large), two
cycles before ``stat_o.freq`` shows its integrator, and it uses the ``B`` of
cycle u.

The bias leaks rather than integrating purely because the detector sums both
polarizations. Centring the X filters fully would move the Y samples off their
centres by the whole DGD and raise the lock metric past ``lock_off``.

``cent_shift`` must be 5 or more, or the bias outruns the equalizer and the
timing lock can drop while the X centroid crosses zero. In
``make sim-top_centroid`` (small build, DGD ramping to 0.4 symbol,
``cent_shift`` 5, ``cent_dead`` 16) the X centroid is at -171 when the
feedback starts and reads -30 to -57 over the last 1,200 cycles while the DGD
keeps growing.

The centroid pulls the phase by at most half a symbol, so the integer
alignment of the equalizer and the latency from the ADC to the EB input are
kept.

Status
------

``stat_o.freq`` is ``I``, ``stat_o.acq_done`` rises with the preload pulse,
and ``stat_o.lock`` and ``stat_o.lock_metric`` come from the lock detector.
All fall or return to their reset values on restart and reset.
``stat_o.acq_restart`` is the time-out pulse, low after reset.

Results
-------

``make sim-timing`` closes the interpolator, EB and loop on the channel
model (small build, 12 dB SNR, roll-off 0.2, no dispersion, no jitter, the
recommended reset values). The lock column is measured against the channel
model's true phase, and ``stat_o.lock`` is the first cycle the detector shows
lock, counted in symbols from the first ADC block.

.. list-table::
   :header-rows: 1

   * - case
     - lock after (symbols)
     - RMS timing error after lock
     - samples lost or repeated
     - ``stat_o.lock`` rises (symbols)
   * - 100 ppm
     - 6,112
     - 0.0092 UI
     - 0
     - 10,880
   * - 300 ppm
     - 9,695
     - 0.0106 UI
     - 0
     - 10,880
   * - 500 ppm
     - 10,494
     - 0.0097 UI
     - 0
     - 14,976
   * - relock after a restart, 300 ppm
     - 6,148
     - 0.0052 UI
     - 0
     - not logged

``make sim-timing96`` runs the large build at 500 ppm with the same
settings. It locks after 15,835 symbols with an RMS timing error of 0.0159 UI
and no sample lost or repeated, and ``stat_o.lock`` rises after 17,472
symbols. The first 32-block window after the preload is the one that locks, so
a 64-block window would miss the 20,000-symbol limit in the large build.

``make sim-tlock`` and ``make sim-tlock96`` start the same 300 ppm channel at
-3 dB or 4 dB SNR, issue one relock on the noisy channel and clear the channel
to 12 dB ``T`` + 41 cycles after that relock, with ``acq_timeout`` at its reset
value. The ``stat_o.acq_restart`` pulses must fall exactly in the cycles that
the count rule gives for the recorded ``stat_o.lock``, the loop must lock after
its last restart and hold lock, and the timing after lock is checked as above
from the last restart or from the clear, whichever is later.

.. list-table::
   :header-rows: 1

   * - case
     - time-outs
     - ``stat_o.lock`` after the last restart (symbols)
     - ``stat_o.lock`` after the clear (symbols)
     - RMS timing error after lock
   * - small, -3 dB
     - 2
     - 10,909
     - 42,419
     - 0.0100 UI
   * - small, 4 dB
     - 1
     - 15,003
     - 13,724
     - 0.0096 UI
   * - large, -3 dB
     - 2
     - 17,563
     - 50,673
     - 0.0065 UI
   * - large, 4 dB
     - 0
     - 23,801
     - locked before the clear
     - 0.0056 UI

The large build acquires at 4 dB without a time-out. No run lost or repeated
a sample after lock.

The same tests also lock a 100 ppm channel, replace it with 300 cycles of noise
at the signal's power and then bring the far end back at 500 ppm, which the
Gardner loop alone cannot pull in. ``T`` is 640 blocks in the small build and
320 in the large build, to keep the run short. Lock must fall during the noise,
the pulses must follow the count rule, and lock must return within ``T``
blocks plus 20,000 symbols of the return with no restart from outside.

.. list-table::
   :header-rows: 1

   * - build
     - lock falls after the noise starts (cycles)
     - time-out after the fall (cycles)
     - ``stat_o.lock`` after the return (symbols)
     - limit (symbols)
     - RMS timing error after lock
   * - small
     - 174
     - 640
     - 27,346
     - 40,480
     - 0.0080 UI
   * - large
     - 75
     - 320
     - 26,675
     - 50,720
     - 0.0069 UI

Each run covers about 20,000 symbols after lock. ``make timing-sweep`` and
``make timing-sweep96`` run 200,000 symbols per point, with and without
sinusoidal timing jitter, outside CI. Their figures are in Measured targets,
Timing recovery. Near 1e-4 cycles per symbol (about 1 MHz in the small build)
the loop amplifies jitter instead of tracking it. The requirements name no
jitter amplitude or rate, so no tolerance point is specified.

Determinant form
----------------

At a DGD of half a symbol the two principal states reach the detector half a
symbol apart. Their Gardner outputs then cancel in the sum over both
polarizations at every state of polarization, and the spectral line of the
estimator vanishes with them. The determinant form removes this blind spot.
Per block we form two 2x2 Hermitian matrices over both polarizations, ``G``
from the Gardner products and ``Q`` from the in-phase part of the 2-sps tone,
and take ``C = Q + jG``. In the frame of the principal states ``C`` is
diagonal with one tone phasor per state, so ``det C`` turns with twice the
mean timing phase of the two states whatever the DGD and the rotation. The
detector is ``Im(det C)``. ``Im(tr C)`` is the Gardner sum ``S`` above, which
is why the trace form is the release detector, unchanged.

``cfg_i.ted_det`` selects the form, 0 (the reset value) for the trace form.
It follows the CD working copy (see Configuration). Everything in this
section applies only while the working copy has ``ted_det`` set.

Matrix entries of the detector
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each valid EB block, with ``X[-2]`` and ``X[-1]`` the history samples of
the Gardner detector, ``u = X >>> 2`` applied to every component of both
polarizations (8-bit copies), ``s(n) = (-1)^n`` and
``e_x[j]``, ``e_y[j]`` the per-polarization terms ``e[j]`` of the Gardner
detector:

.. code-block:: text

   Gxx = sum over j = 0..P-1 of e_x[j]
   Gyy = sum over j = 0..P-1 of e_y[j]

   Qxx = sum over n = 0..2P-1 of s(n) * |ux[n]|^2
   Qyy = sum over n = 0..2P-1 of s(n) * |uy[n]|^2
   Qxy = sum over n = 0..2P-1 of s(n) * ux[n] * conj(uy[n])

   m = u[2j-1]      d = u[2j-2] - u[2j]                      per polarization
   Hxy = sum over j = 0..P-1 of mx[j] * conj(dy[j]) + conj(my[j]) * dx[j]

All sums are exact integers. ``Hxy`` is twice the off-diagonal entry of the
Hermitian part of ``sum m (a - b)^H``, and ``Qxy`` is the off-diagonal entry
of ``Q``. The entries are then brought to 16 bits, with ``ES`` = 6 in the
small build and 7 in the large build:

.. code-block:: text

   gxx = sat16(Gxx >>> ES)          gyy = sat16(Gyy >>> ES)
   qxx = sat16(Qxx >>> (ES - 4))    qyy = sat16(Qyy >>> (ES - 4))
   qr  = sat16(Re(Qxy) >>> (ES - 4))    qi = sat16(Im(Qxy) >>> (ES - 4))
   gr  = sat16(Re(Hxy) >>> (ES - 3))    gi = sat16(Im(Hxy) >>> (ES - 3))

Shifts are arithmetic (floor), and ``sat16`` limits to -32768 .. 32767. The
8-bit copies carry a quarter of the amplitude, so the extra 4 in the shifts
puts all entries on one scale.

Determinant
~~~~~~~~~~~

The matrix is ``C = Q + jG`` with ``Cxx = qxx + j*gxx``, ``Cyy = qyy + j*gyy``,
``Cxy = (qr + j*qi) + j*(gr + j*gi)`` and ``Cyx = (qr - j*qi) + j*(gr - j*gi)``.
Its determinant is formed exactly, in 34-bit signed arithmetic, which no
input can overflow:

.. code-block:: text

   Im_det = qxx*gyy + gxx*qyy - 2*(qr*gr + qi*gi)
   Re_det = qxx*qyy - gxx*gyy + (gr*gr + gi*gi) - (qr*qr + qi*qi)

The detector output is ``D = Im_det >>> DS``, with ``DS`` = 6 in the small
build and 5 in the large build, which fits the width of ``S`` (28 bits
small, 30 bits large) without saturation. ``D`` takes the place of
``S`` in the loop filter, the centroid bias and the clamps are unchanged.
``DS`` puts the slope of ``D`` at lock near that of ``S`` at the AGC target
power and zero DGD. On the noise-free channel model the slope of ``D``,
computed bit for bit as above, is 0.82 of that of ``S`` in the small build
and 1.40 in the large build, the nearest power of two in both.

The acquisition estimator forms the same kind of determinant (below), so
``det C`` near lock is a positive real number at either parity, and ``D``
has the sign of ``S`` for the same timing error.

Either parity
~~~~~~~~~~~~~

At zero DGD a half-symbol offset of both states changes the sign of both
tone phasors and leaves ``det C`` as it was, so the determinant form cannot
tell symbol centres from midpoints. It accepts either parity. The preload
drops the odd parity rule and places output 0 at the estimated position
within one input sample (below), and the loop then settles at whichever
parity is nearer. The equalizer absorbs the extra sample with its taps.

Acquisition estimator
~~~~~~~~~~~~~~~~~~~~~

The estimator forms the tone matrix of each valid CD block from the same
8-bit copies ``u`` and history sample ``u[-1]`` as the trace form, with
``s(k) = (-1)^k`` and k = 0 .. 2P-1:

.. code-block:: text

   Txx = sum s(k) * |ux[k]|^2          Tyy = sum s(k) * |uy[k]|^2
   Txy = sum s(k) * ux[k] * conj(uy[k])
   Ixx = sum s(k) * Re(ux[k] * conj(ux[k-1]))
   Iyy = sum s(k) * Re(uy[k] * conj(uy[k-1]))
   Kxy = sum s(k) * (ux[k] * conj(uy[k-1]) + conj(uy[k]) * ux[k-1])

``zr = Txx + Tyy`` and ``zi = Ixx + Iyy`` are the trace form's sums. With
``EE`` = 1 in the small build and 3 in the large build:

.. code-block:: text

   qxx = sat16(Txx >>> EE)        qyy = sat16(Tyy >>> EE)
   qr  = sat16(Re(Txy) >>> EE)    qi  = sat16(Im(Txy) >>> EE)
   gxx = sat16(Ixx >>> EE)        gyy = sat16(Iyy >>> EE)
   gr  = sat16(Re(Kxy) >>> (EE + 1))    gi = sat16(Im(Kxy) >>> (EE + 1))

``Re_det`` and ``Im_det`` follow from these exactly as for the detector, and
the phasor of the block is

.. code-block:: text

   Z = (sat18(Re_det >>> 13), sat18(Im_det >>> 13))

``Z`` turns at twice the timing rate. One block's ``Z`` is too noisy for the
phase, so the phasors of blocks E - 2, E - 1 and E are added exactly (20 bits
each part), and ``ph`` is the angle of that sum through the normalization and
CORDIC of the trace form. It refers to the middle of block E - 1.

The determinant is too noisy block by block to measure the rate, because the
self-noise of the off-diagonal entries enters it as a product of two noise
terms. The rate is therefore measured on the matrix itself. With the entries written as four complex values

.. code-block:: text

   c[0] = (qxx, gxx)                c[1] = (qyy, gyy)
   c[2] = (qr - gi, qi + gr)        c[3] = (qr + gi, gr - qi)

(17-bit signed, the entries of ``C``), the inner product of the matrices of
blocks n and n - L is

.. code-block:: text

   fr[n] = sum over e of  c[n][e].re*c[n-L][e].re + c[n][e].im*c[n-L][e].im
   fi[n] = sum over e of  c[n][e].im*c[n-L][e].re - c[n][e].re*c[n-L][e].im
   acc  += (fr[n] >>> 16, fi[n] >>> 16)                   40 bits each

In the frame of the principal states this is ``|c_a|^2`` and ``|c_b|^2``
turned by L blocks of the timing rate, so it never vanishes and carries no
product of two noise terms of the same block. ``L`` is 16 in the small build
and 4 in the large build, which keeps the rotation at 500 ppm to 1.61 rad
and 1.21 rad. Blocks 16 to 15 + L only fill the history, and blocks 16 + L to
E are accumulated, so ``acq_log2`` must be at least 4 (small) or 2 (large)
in the determinant form. The history holds the matrices of the last L
blocks that had a tag (history, sum or last), as in the trace form.

``acc`` goes through the normalization and CORDIC of the trace form and
gives ``rot``, the rotation over L blocks. The solution becomes

.. code-block:: text

   d0    = clamp((-rot*KD + 2^15) >>> 16, 0, 65536)      KD = round(2^20 / (L*P))
   phl   = (ph + (((2*D_EXT + 1)*rot) >>> log2(L))) mod 2^20
   phase = ((-phl) mod 2^20) * 16

``KD`` is 2048 in the small build and 2731 in the large build. ``D_EXT`` is
that of the determinant form (35 small, 36 large, see Latency below).
``phase`` lies below one input sample, and no parity term is added.

Lock detector
~~~~~~~~~~~~~

The midpoint share cannot serve the determinant form, because at a DGD of
half a symbol a locked loop samples both states a quarter symbol off their
centres, and at the other parity midpoints carry more power than centres. The
lock detector therefore measures how far ``det C`` lies from the positive real
axis. For every used EB block, from the detector's ``Re_det`` and ``Im_det``:

.. code-block:: text

   a   = |Im_det| >> 9
   b   = |Re_det| >> 9
   mid = a + 2*b      if Re_det < 0, else a
   cen = a + 2*b      if Re_det >= 0, else a

``mid`` and ``cen`` take the place of the block sums of the trace form. The
window, the accumulators ``MID`` and ``TOT``, the division, the hysteresis
and the restart rules are those of the trace form. Noise alone reads about
0.62 of 65536, a loop sweeping at 500 ppm about 0.53, and a locked loop at
12 dB SNR 0.26 in the small build and 0.13 in the large build, at DGD 0 to
0.5 symbol (floating-point model on the channel model, 16 windows per case).
The reset thresholds of ``TL_LOCK`` are those of the trace form and must be
changed with the form:

.. list-table::
   :header-rows: 1

   * - field
     - trace form
     - determinant form
   * - ``lock_on``
     - 31457 (0.48)
     - 24576 (0.375)
   * - ``lock_off``
     - 32113 (0.49)
     - 28672 (0.4375)

The highest locked window seen was 0.31 (small) and 0.18 (large). The lowest
windows of noise alone were 0.57 (small) and 0.44 (large), and those of a
sweeping loop 0.45 and 0.41, the large build's 32-block window being the
noisier one.

Tap centroid
~~~~~~~~~~~~

The determinant form locks at the mean timing of the two states, so the X
centroid alone carries half the DGD and would pull the loop off. The value
that enters the centroid rule in place of ``centroid_i`` is

.. code-block:: text

   c = (centroid_i + centroid_y_i + 1) >>> 1      when centroid_joint_i is 1
   c = 0                                          otherwise

a mean rounded half up, which always fits 16 bits. The conjugate-reversed Y
seed makes the two centroids equal and opposite, so a DGD split between the
outputs cancels and only a common drift reaches the loop. During X-only CMA
the pulses still count, leak ``A`` and settle, but add nothing. Dead band,
gain, leak and timing are those of the trace form.

Latency
~~~~~~~

The entry sums are ready in the same cycle as ``S``. One stage scales the
entries, one holds the multiplies, and two hold the adds, so every path
that uses the determinant is four cycles longer than in the trace form, and
the lock path another four for the magnitudes and ``mid``/``cen``.

.. list-table::
   :header-rows: 1

   * - path, determinant form
     - small (P = 32)
     - large (P = 96)
   * - block E on ``cd_x_i`` to ``nco_load_o`` high
     - 34 cycles
     - 35 cycles
   * - ``D_EXT``
     - 35
     - 36
   * - EB block on ``eb_x_i`` to its integrator on ``stat_o.freq``
     - 12 cycles
     - 13 cycles
   * - EB block on ``eb_x_i`` to its step on ``nco_delta_o``
     - 13 cycles
     - 14 cycles
   * - loop delay, step to step
     - 26 cycles
     - 27 cycles
   * - D_LOCK
     - 30 cycles
     - 31 cycles

An EB block on ``eb_x_i`` in cycle c has its ``D`` at the loop filter in
cycle c + 10 (small) or c + 11 (large), and uses the centroid bias ``B`` of
that cycle. The recommended gains serve both forms and hold the longer loop
delay, because the loop bandwidth is far below the rate at which four more
cycles of delay matter.

Changing the form
~~~~~~~~~~~~~~~~~

The form is a field of the CD working copy, reloaded with ``acq_en`` on the
first valid CD block of a new epoch. A reload that changes ``ted_det`` in
cycle c restarts the loop exactly as the acquisition time-out does: the pulse
on ``stat_o.acq_restart`` is high in cycle c + 1, the loop drops lock and
every block in flight, the units behind the EB restart with it, and
acquisition starts again in the new form from the first valid CD block after
c + 1. Blocks of the two forms therefore never meet in a pipeline, and an
acquisition never changes form. The monitor counts the pulse with the
time-outs. A reload in a cycle with ``restart_i`` high gives no pulse,
because that restart already starts the new form. The first load after reset
gives no pulse either.
