Measured targets
================

The small build is P = 32 at 10.24 GBd and the large build P = 96 at
30.72 GBd, both on one 320 MHz clock. The long sweeps run outside CI, and
each has a reduced CI test that measures some of its points with the same
code and fails on a miss. Every figure below names the make target that
measured it. The targets are those of the requirements.

Requirement targets
-------------------

.. list-table::
   :header-rows: 1

   * - target
     - required
     - measured
     - make target
   * - DPLL capture, small build, Kp = 2^-4, Ki = 2^-7, L = 32, QPSK,
       estimator off, frequency aid off
     - 0.1/T
     - BER 1e-3 at 0/T only (10.51 dB), not reached by 16 dB at any offset
       from 0.025/T on (missed)
     - ``cpr-capture AID_EN=0``
   * - the same with the design's frequency aid on (0.1/T is captured only
       with the aid)
     - 0.1/T
     - -0.125/T to +0.1/T, BER 1e-3 at 10.51 to 10.72 dB
     - ``cpr-capture``
   * - DPLL penalty against the serial loop at BER 1e-3, fj = 1 MHz,
       Aj 0 to 100 MHz, same settings
     - 0.3 dB
     - 0.54, 0.48 and 3.25 dB at Aj 0, 25 and 50 MHz, BER 1e-3 not reached
       from 75 MHz (missed)
     - ``cpr-jitter``
   * - DPLL penalty, large build at the small build's loop bandwidth
     - reported
     - -0.02, -0.06, 0.18 and 2.36 dB at Aj 0, 25, 50 and 75 MHz, BER 1e-3
       not reached at 100 MHz
     - ``cpr-jitter``
   * - whole-chain penalty against the floating-point twin at BER 1e-3, QPSK
     - 0.5 dB
     - +0.02 dB (twin 10.33 dB, chain 10.36 dB)
     - ``ber-sweep``
   * - the same, 16QAM
     - 1.0 dB
     - +0.27 dB (twin 17.46 dB, chain 17.73 dB)
     - ``ber-sweep-16qam``
   * - timing lock, 100 to 500 ppm with sinusoidal jitter, 12 dB
     - 20,000 symbols
     - 11,072 (small), 19,387 (large)
     - ``timing-sweep``, ``timing-sweep96``
   * - samples lost or repeated in 200,000 symbols per seed
     - none
     - none in either build
     - ``timing-sweep``, ``timing-sweep96``
   * - RMS timing error after lock against the channel's true phase
     - 2% UI
     - 1.09% (small), 0.82% (large). After the odd-parity relock of the
       large build 2.05% (missed)
     - ``timing-sweep``, ``timing-sweep96``, ``sim-tlock96``
   * - whole-chain penalty at DGD 0.5 with random states, QPSK, determinant
       form of the timing detector, seed 1
     - 0.5 dB
     - +0.09 dB (twin 10.29 dB, chain 10.38 dB), with the small build's
       8-block lag of the rate estimate that preceded the 16-block one
     - ``ber-sweep DGD=0.5 FORM=det BER_SEEDS=1``
   * - timing targets at DGD 0.5, determinant form, states at 45 degrees,
       seed 1 of the grid
     - 20,000 symbols, none lost, 2% UI
     - lock by 15,069 symbols (large) and by 15,872 symbols (small) but
       22,080 at 200 ppm and 3 MHz (missed), none lost, RMS at most 1.50%
       (small) and 0.94% (large) UI
     - ``timing-sweep DGD=0.5 FORM=det``, ``timing-sweep96 DGD=0.5 FORM=det``
   * - ADC-to-LLR latency, EB excluded, constant and in a register
     - 200 cycles (large build)
     - 132 (large), 137 (small), equal to ``LATENCY``
     - ``sim-top96``, ``sim-top_gaps``
   * - overlap-save SQNR against numpy.fft, worst case
     - 35 dB
     - 44.0 dB (small), 43.2 dB (large)
     - ``sim-cd_sqnr``, ``sim-cd_sqnr96``

Carrier recovery
----------------

The sweeps run on the bit-true model of ``svl_cpr`` (``dv/model/cpr.py``),
because a point takes tens of thousands of blocks. ``make sim-cpr_targets``
and ``make sim-cpr_targets96`` drive the unit with the sweeps' own stimulus
at three points per build, among them the 0.1/T capture point and the
100 MHz jitter point, and every output symbol and equalizer error equals the
model's. The reference is the serial DPLL of Section 2.2 of "A Novel
Low-Latency Parallel Architecture for Digital PLL with Application to
Ultra-High Speed Carrier Recovery Systems" at Kp = 0.12 and Ki = 0.001 in
floating point, on the same symbols and noise.

- The stimulus is QPSK of unit power, SNR = 2/sigma^2, quantized to the unit's
  12-bit input at +/-512 per component. V&V and the estimator are off and
  l = 1.
- The frequency aid is not part of the reference DPLL. It runs at its reset
  settings in every sweep, except the capture of ``make cpr-capture
  AID_EN=0`` and the "aid off" columns and rows, which set
  ``CPR_AID.AID_EN`` to 0.
- A point runs 120,000 symbols. Errors are counted over the last 100,000
  with the quadrant that fits the whole window best, so a cycle slip counts.
- The SNR at BER 1e-3 is found by stepping from 9 dB in 0.5 dB steps and
  interpolating log BER. While the BER is above 2e-2 the step is 2 dB, and a
  2 dB step that crosses 1e-3 is walked again in 0.5 dB steps. An offset
  counts as captured when BER 1e-3 is reached at 16 dB or below.
- Offsets run from -0.125/T to +0.125/T in steps of 0.025/T. The frequency
  jitter is a sinusoid at fj = 1 MHz with peak Aj from 0 to 100 MHz in steps
  of 25 MHz.

.. table:: Settings

   ===================== ==== ========= ====== ============
   setting               P    rate      Kp     ``ki_shift``
   ===================== ==== ========= ====== ============
   small, stated         32   10.24 GBd 2^-4   7
   small, reset value    32   10.24 GBd 2^-5   7
   large                 96   30.72 GBd 2^-6   8
   ===================== ==== ========= ====== ============

The large build keeps the small build's loop bandwidth in Hz. At three times
the symbol rate the nearest powers of two are Kp = 2^-6 and ``ki_shift`` 8.
In the small build ``python3 dv/model/dpll_float.py`` gives a response of 187 MHz with
15.9 dB of peaking at Kp = 2^-4, and 101 MHz with 0.73 dB at Kp = 2^-5.

.. table:: Capture, SNR (dB) at BER 1e-3, ``make cpr-capture``

   ============ ============ ============ ============ ============
   offset (1/T) small 2^-4   small 2^-5   large 2^-6   serial loop
   ============ ============ ============ ============ ============
   -0.125       10.54        10.40        not reached  not reached
   -0.100       10.72        9.98         9.98         not reached
   -0.075       10.51        9.92         9.98         10.00
   -0.050       10.53        9.97         9.78         10.00
   -0.025       10.59        9.99         9.99         10.04
   0.000        10.53        9.89         9.98         10.00
   +0.025       10.51        9.84         9.86         9.92
   +0.050       10.56        9.98         9.84         10.02
   +0.075       10.61        9.91         9.88         10.02
   +0.100       10.55        9.88         9.91         not reached
   +0.125       not reached  15.75        not reached  not reached
   ============ ============ ============ ============ ============

.. table:: Capture with the aid off, SNR (dB) at BER 1e-3, ``make cpr-capture AID_EN=0``

   ================================= ============ ============ ============
   offset (1/T)                      small 2^-4   small 2^-5   large 2^-6
   ================================= ============ ============ ============
   0.000                             10.51        9.89         9.84
   every other offset of the sweep   not reached  not reached  not reached
   ================================= ============ ============ ============

.. table:: Frequency jitter at 1 MHz, SNR (dB) at BER 1e-3 and, in brackets, the penalty against the serial loop, ``make cpr-jitter``

   ======== ============= ============= ============= ============= ============= =============
   Aj (MHz) small 2^-4    aid off       small 2^-5    aid off       large 2^-6    aid off
   ======== ============= ============= ============= ============= ============= =============
   0        10.53 (0.54)  10.51 (0.51)  9.89 (-0.11)  9.89 (-0.11)  9.98 (-0.02)  9.84 (-0.15)
   25       10.51 (0.48)  10.57 (0.54)  9.99 (-0.04)  9.92 (-0.11)  9.87 (-0.06)  9.87 (-0.06)
   50       13.34 (3.25)  13.34 (3.24)  10.21 (0.11)  10.21 (0.11)  10.13 (0.18)  10.13 (0.18)
   75       not reached   not reached   10.41 (0.41)  10.41 (0.41)  12.27 (2.36)  12.29 (2.37)
   100      not reached   not reached   12.35 (2.41)  12.35 (2.41)  not reached   not reached
   ======== ============= ============= ============= ============= ============= =============

"Not reached" means the BER stayed above 1e-3 up to 16 dB. The serial loop
needs 9.92 to 10.09 dB under jitter. "Aid off" runs the same loop and gate
with ``aid_en`` 0.

- Capture at the stated settings is met only with the frequency aid. With
  the aid, +0.125/T is not reached and -0.125/T is, since exactly 1/(8T) is
  ambiguous for QPSK. With ``CPR_AID.AID_EN`` 0 the loop reaches BER 1e-3 at
  0/T alone in every setting, so the 0.1/T target at the reference
  documents' settings is missed. The loop's own pull-in is far below
  0.025/T (0.00275/T at the small build's reset gains, ``make cpr-reach``).
  The serial loop pulls in +/-0.1/T more slowly than the 20,000-symbol
  acquisition allows.
- The jitter penalty at the stated settings misses 0.3 dB at every point.
  At P = 32 and Kp = 2^-4 the block-start phase moves by P*Kp = 2 times the
  block's mean error, which puts a pole of the block recursion at -1. The aid
  is not the cause, since the loop with the aid off needs the same within
  0.06 dB. The small build resets to Kp = 2^-5 for this reason.
- The aid costs 0.07 dB at Kp = 2^-5 and 25 MHz and 0.14 dB in the large
  build at Aj = 0. Both come from acquisitions near 9.5 dB, below the SNR of
  BER 1e-3, where the gate closes late or the pull-in leaves a quadrant slip
  in the measured window.

``make sim-cpr_targets`` repeats, at the stated settings on 60,000 symbols a
point, the capture at -0.1, 0.05 and 0.1/T with the aid, the capture at
+0.1/T with the aid off, and the jitter at 50 and 100 MHz. The capture with
the aid passes (10.59, 10.62 and 10.67 dB). The capture with the aid off
fails with no BER 1e-3 up to 16 dB. The jitter test fails with 13.29 dB at
50 MHz, a penalty of 3.29 dB, and no BER 1e-3 at 100 MHz. Both failures are
listed in the known failures.

Frequency aid and its gate
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. table:: Aid settings, SNR (dB) at BER 1e-3 and lock changes in 3,750 blocks (1,250 at P = 96) at 10 dB, ``make cpr-aid``

   ================= ================== ======= ============ ============
   setting           aid                Aj = 0  Aj = 50 MHz  lock changes
   ================= ================== ======= ============ ============
   small, 2^-4       reset              10.53   13.34        1
   small, 2^-4       disabled           10.51   13.34        1
   small, 2^-4       no reopening       10.53   13.34        1
   small, 2^-5       reset              9.89    10.21        1
   small, 2^-5       disabled           9.89    10.21        1
   small, 2^-5       no reopening       9.89    10.21        1
   large, 2^-6       reset              9.98    10.13        1
   large, 2^-6       disabled           9.84    10.13        1
   large, 2^-6       no reopening       9.98    10.13        1
   ================= ================== ======= ============ ============

The one change in each row is the close after the first lock.

.. table:: Lock changes after the first lock, QPSK at 0.05/T and 11.4 dB, ``make sim-cpr_aid`` and ``make sim-cpr_aid96``

   ============ ============ ============= ============ ============= =============
   build        unit blocks  unit changes  model blocks model lock at model changes
   ============ ============ ============= ============ ============= =============
   small, 2^-4  400          0 and 0       3,750        block 62      0
   large, 2^-6  160          0 and 0       1,250        block 66      0
   ============ ============ ============= ============ ============= =============

The unit figures are for X and Y, and every unit block equals the model's.

``make cpr-reach`` starts the loop locked with the aid disabled and applies a
frequency step at block 64, QPSK without noise and at 11.4 dB, two seeds and
both signs. The reach is the largest step below which every run ends within
5% of the step after 8,192 blocks.

.. table:: Reach of the loop without the aid, ``make cpr-reach``

   ========================== ========= ================================
   build                      reach     next step
   ========================== ========= ================================
   P = 32, Kp 2^-5, Ki 2^-10  0.00275/T 0.00300/T, lost in 8 of 8 runs
   P = 96, Kp 2^-6, Ki 2^-10  0.0008/T  0.0009/T, lost in 3 of 8 runs
   ========================== ========= ================================

``make cpr-gate`` captures at the SNR of BER 1e-3 (QPSK 11.4 dB, 16QAM
19.4 dB) and runs 10^6 symbols, seeds 1 and 2. A run misses when its first
true lock comes later than 2,000 blocks or the lock bit changes after it.
The jitter rows take the jitter target's gains and the largest Aj at which
that loop reaches BER 1e-3 (50 MHz at P = 32, 75 MHz at P = 96).

.. table:: Lock changes after the first true lock in 10^6 symbols, seeds 1 and 2, ``make cpr-gate``

   =========================== ======== ======== ======== ========
   case                        32 QPSK  32 16QAM 96 QPSK  96 16QAM
   =========================== ======== ======== ======== ========
   capture from +0.1/T         0, 0     0, 0     0, 0     0, 0
   capture from -0.1/T         0, 0     0, 0     0, 0     0, 0
   after a restart             0, 0     0, 0     0, 0     0, 0
   after a pilot-loss re-arm   0, 0     0, 0     0, 0     0, 0
   jitter, jitter target gains 2, 10    14, 12   0, 0     2, 0
   =========================== ======== ======== ======== ========

In the large build with 16QAM, seed 1 locks 2,042 blocks after the restart
and 9,743 blocks after the re-arm, and under jitter seed 2 locks at block
2,620. The small build misses the no-reopen rule under the jitter at its
stated gains, because the loop slips there (the pole at -1) and the slow
average reads above the reach. ``make cpr-gate-qam`` runs the same at the
small build's 16QAM bring-up values and fails, because the gate changes state
88 and 94 times in 10^6 symbols under the jitter.

``make cpr-step`` locks at zero offset and steps the frequency by 1.05, 1.25
and 2 times the reach at block 500, QPSK without noise and at 11.4 dB and
16QAM at 19.4 dB, both signs, seeds 1 and 2. A run must end locked within 5%
of the step.

.. table:: Steps beyond the reach after lock, ``make cpr-step``

   ====== ================ ====================== =================
   build  QPSK on the step blocks to the reopen   16QAM on the step
   ====== ================ ====================== =================
   P = 32 24 of 24         268 to 771             9 of 12
   P = 96 24 of 24         242 to 384             9 of 12
   ====== ================ ====================== =================

The 16QAM runs that end off the step come from the detector, which reads a
16QAM residual of a quarter turn per block at a fraction of its size. These
model runs have no pilots, so the pilot-loss re-arm that covers them in the
chain does not act.

Timing recovery
---------------

``make timing-sweep`` and ``make timing-sweep96`` close the interpolator, EB
and timing loop (``svl_timing_tb``) on the channel model at 12 dB with the
dispersion compensated. The loop runs at its reset values (``acq_log2`` 7,
``kp_shift`` 8, ``ki_shift`` 7 at P = 32, and 6, 11 and 10 at P = 96), with
the acquisition time-out off.

- The far end runs 100 to 500 ppm below nominal with sinusoidal timing
  jitter of 0.05 UI peak at 100 kHz and 0.05 UI x (100 kHz / fj) above, at
  fj = 100 kHz, 1 MHz and 3 MHz.
- Every run covers 200,000 symbols and is checked bit for bit against the
  closed-loop model.
- Lock is the first EB block after which the RMS error of the symbol centres
  against the channel's true phase, over a sliding window of 512 symbols,
  stays below 0.05 UI.
- After lock the symbol index of every EB centre must step by one, and the
  EB counters must equal the samples written and read.

.. table:: Small build, seeds 2 to 5, ``make timing-sweep``

   ==== ======= ========= ============ ========= =====================
   ppm  fj      jitter    worst lock   worst RMS lost or repeated
   ==== ======= ========= ============ ========= =====================
   100  100 kHz 0.0500 UI 9,280        1.00% UI  0
   100  1 MHz   0.0050 UI 9,248        1.09% UI  0
   100  3 MHz   0.0017 UI 9,216        1.01% UI  0
   200  100 kHz 0.0500 UI 11,072       0.81% UI  0
   200  1 MHz   0.0050 UI 7,935        0.90% UI  0
   200  3 MHz   0.0017 UI 7,871        0.80% UI  0
   300  100 kHz 0.0500 UI 9,919        0.73% UI  0
   300  1 MHz   0.0050 UI 10,303       0.86% UI  0
   300  3 MHz   0.0017 UI 9,951        0.75% UI  0
   400  100 kHz 0.0500 UI 6,110        0.95% UI  0
   400  1 MHz   0.0050 UI 6,782        1.05% UI  0
   400  3 MHz   0.0017 UI 8,062        0.89% UI  0
   500  100 kHz 0.0500 UI 8,414        0.81% UI  0
   500  1 MHz   0.0050 UI 10,622       0.90% UI  0
   500  3 MHz   0.0017 UI 8,382        0.83% UI  0
   ==== ======= ========= ============ ========= =====================

Seed 1 ran at every point
(``COCOTB_TEST_FILTER='test_grid_.*_seed1$' make timing-sweep``), locked
within 8,894 symbols, lost or repeated no sample and stayed at or below
1.09% UI. The older ``test_sweep_300ppm_fast_jitter`` of the same target
applies 0.05 UI at about 1 MHz, ten times the mask at that rate. Its error
stays above the 0.05 UI lock bound until 212,063 symbols
(``make timing-sweep``), so it fails on the lock time (known failures).

.. table:: Large build, seeds 1 to 3, ``make timing-sweep96``

   ==== ======= ========= ============ ========= =====================
   ppm  fj      jitter    worst lock   worst RMS lost or repeated
   ==== ======= ========= ============ ========= =====================
   100  100 kHz 0.0500 UI 16,319       0.68% UI  0
   100  1 MHz   0.0050 UI 15,935       0.80% UI  0
   100  3 MHz   0.0017 UI 16,223       0.70% UI  0
   300  100 kHz 0.0500 UI 14,301       0.78% UI  0
   300  1 MHz   0.0050 UI 14,877       0.82% UI  0
   300  3 MHz   0.0017 UI 12,285       0.78% UI  0
   500  100 kHz 0.0500 UI 19,003       0.62% UI  0
   500  1 MHz   0.0050 UI 19,387       0.75% UI  0
   500  3 MHz   0.0017 UI 19,003       0.65% UI  0
   ==== ======= ========= ============ ========= =====================

The large build meets the targets with little margin on lock at 500 ppm.

.. table:: CI points, one seed of 40,000 symbols, ``make sim-timing_targets`` and ``make sim-timing_targets96``

   ================ ========== ========= ========== =========
   point            small lock small RMS large lock large RMS
   ================ ========== ========= ========== =========
   500 ppm, 100 kHz 7,358      0.93% UI  11,227     0.55% UI
   100 ppm, 1 MHz   8,320      0.95% UI  11,039     0.59% UI
   300 ppm, 3 MHz   8,319      0.70% UI  11,229     1.11% UI
   ================ ========== ========= ========== =========

.. table:: Acquisition through the time-out, ``make sim-tlock`` and ``make sim-tlock96``

   ========================================= ================ ================
   case                                      small (symbols)  large (symbols)
   ========================================= ================ ================
   start at -3 dB that clears to 12 dB       42,419           50,673
   loss of lock without LOS, then return     27,346           26,675
   ========================================= ================ ================

The figures count from the moment the channel clears or the far end returns,
at a time-out of 640 (small) and 320 (large) blocks. The relock at odd EB
parity in the large build locks after 17,563 symbols, but its RMS error after
lock is 2.05% UI, and the bit-true closed-loop model gives the same. The
preload leaves about 0.045 UI of phase error and the loop rings once within
the 289 blocks measured. No other pair of reset gains passed every
large-build timing test (Known issues).

Half a symbol of DGD
~~~~~~~~~~~~~~~~~~~~

At a DGD of half a symbol the two principal states cancel in the Gardner sum,
so the timing targets are measured there in both detector forms. The stimulus
is that of the sweeps above with the DGD split evenly between the states, so
the channel's true timing phase is the mean of the two states. The seeds turn
the principal states from 45 degrees to random states and to X and Y. In the
determinant form the symbol centres may sit on either EB parity, and the error
is measured at the parity that the loop settled on. The loop runs at the reset
gains with the determinant form's lock thresholds (``lock_on`` 24576,
``lock_off`` 28672).

S-curves come from ``make sim-tloop_scurve`` (small build, in CI) and
``make sim-tloop_scurve96`` (large build). The NCO is forced through 16
offsets a symbol on a noise-free channel, and the RTL matches the model in
every cycle. The slope is that of a fit of three harmonics of the symbol rate
to the whole curve, given relative to the same form's slope at zero DGD. The
float twin gives the same relative slopes within 0.04.

.. list-table:: Detector slope relative to zero DGD, bit-true model on the RTL's EB blocks
   :header-rows: 1

   * - DGD (symbols)
     - states
     - trace, small
     - determinant, small
     - trace, large
     - determinant, large
   * - 0.25
     - X and Y
     - 0.65
     - 0.81
     - 0.70
     - 0.78
   * - 0.25
     - 45 degrees
     - 0.71
     - 1.00
     - 0.72
     - 1.01
   * - 0.5
     - X and Y
     - 0.06
     - 1.05
     - 0.14
     - 1.07
   * - 0.5
     - 45 degrees
     - -0.02
     - 0.96
     - 0.02
     - 1.07
   * - 7.5
     - X and Y
     - 0.02
     - 0.88
     - 0.01
     - 0.90
   * - 7.5
     - 45 degrees
     - 0.00
     - 0.97
     - 0.02
     - 0.98

The determinant form's zero lies within 0.005 symbol of the states' mean
timing in every case. At zero DGD its slope is 0.71 (small) and 1.22 (large)
of the trace form's on this fit, which weighs the whole curve. The
specification's 0.82 and 1.40 are the slope at lock.

CI runs one seed of 40,000 symbols at three points in each build
(``make sim-timing_dgd``, ``make sim-timing_dgd96``):

.. list-table:: Determinant form at DGD 0.5, one seed of 40,000 symbols
   :header-rows: 1

   * - point
     - states
     - small build lock (symbols)
     - small build RMS error
     - large build lock (symbols)
     - large build RMS error
   * - 500 ppm, 100 kHz
     - X and Y
     - 6,238
     - 0.0095 UI
     - 11,323
     - 0.0059 UI
   * - 100 ppm, 1 MHz
     - 45 degrees
     - 6,240
     - 0.0172 UI
     - 16,223
     - 0.0100 UI
   * - 300 ppm, 3 MHz
     - random
     - 6,239
     - 0.0150 UI
     - 11,613
     - 0.0109 UI

The sweeps ran on seed 1 of the grid, whose principal states sit at 45
degrees (``COCOTB_TEST_FILTER='test_grid_.*_seed1_dgd0p5_det'``). Seeds 2 to 5
(small) and 2 and 3 (large) were not run. Every point but one meets the
targets: at 200 ppm and 3 MHz the small build locks after 22,080 symbols.

.. list-table:: Determinant form at DGD 0.5, 200,000 symbols, seed 1
   :header-rows: 1

   * - ppm below nominal
     - small build lock at 100 kHz, 1 MHz, 3 MHz (symbols)
     - small build RMS error
     - large build lock (symbols)
     - large build RMS error
   * - 100
     - 4,896, 6,944, 6,240
     - 0.0118, 0.0133, 0.0113 UI
     - 11,519, 11,615, 11,615
     - 0.0077, 0.0094, 0.0078 UI
   * - 200
     - 6,207, 15,872, 22,080 (miss)
     - 0.0116, 0.0142, 0.0129 UI
     - not in the large grid
     -
   * - 300
     - 6,239, 6,239, 6,239
     - 0.0112, 0.0128, 0.0114 UI
     - 14,589, 15,069, 14,397
     - 0.0077, 0.0090, 0.0083 UI
   * - 400
     - 9,726, 10,654, 10,334
     - 0.0138, 0.0150, 0.0135 UI
     - not in the large grid
     -
   * - 500
     - 14,302, 14,622, 14,718
     - 0.0136, 0.0145, 0.0135 UI
     - 11,323, 11,323, 11,323
     - 0.0085, 0.0089, 0.0090 UI

No sample was lost or repeated after lock. The whole chain at DGD 0.5 with
random states and rotation (``make ber-sweep DGD=0.5 FORM=det BER_SEEDS=1``,
the BER setting otherwise) reaches BER 1e-3 at 10.38 dB on the bit-true chain
model and 10.29 dB on the float twin, a penalty of 0.09 dB. The twin gives
10.33 dB over three seeds. In the trace form the twin stays at a BER of 0.50
from 10 to 11 dB, and no seed of the bit-true chain holds pilot lock at
10 dB (``make ber-sweep DGD=0.5 FORM=trace``, stopped after that point).

The trace form on the same kind
of channel (``make sim-timing_dgd_trace`` and ``make sim-timing_dgd_trace96``,
300 ppm, 100 kHz, states at 45 degrees) never locks in either build. Its lock
metric stays between 32,437 and 65,535 (0.49 to 1.0) after the preload, and
the timing error never settles.

Latency
-------

The latency from ADC block to LLR beat, EB residency excluded, is measured
with the configuration epoch.

.. list-table:: Latency, ``make sim-top_gaps``, ``make sim-top_frontend``, ``make sim-top_reset``, ``make sim-top96``
   :header-rows: 1

   * - build
     - measured
     - ``LATENCY``
     - measured after
   * - small, P = 32
     - 137 cycles
     - 137
     - lock, a relock, a switch to 16QAM, a commit with bank swap on an EB
       idle, a reset with the dispersion set in use, a loss of signal
   * - large, P = 96
     - 132 cycles
     - 132
     - lock, a relock, a switch to 16QAM, a reset

Every unit's passage equals its budget in both builds (FE 10, CD 40,
interpolator 10, EB 2 plus residency, EQ 10, FOE 8, CPR 37, pilot 14 or 9,
demapper 6).

Chain and unit results
----------------------

Small build unless stated. Figures come from the RTL on the simulator or,
where stated, from the bit-true chain model, which ``make sim-top_bittrue``
and ``make sim-top_ber`` show equal to the RTL for QPSK at P = 32 and
``make sim-top_qam_bittrue96`` for 16QAM at P = 96 up to pilot lock. The
check column gives the test's own pass rule where the requirements state no
figure.

.. list-table::
   :header-rows: 1

   * - result
     - figure
     - check
     - make target
   * - end-to-end QPSK (CD, 300 ppm, rotation, offset, phase noise, 16 dB)
     - hard decisions equal to the transmitted bits after lock, both builds
     - equal
     - ``sim-top``, ``sim-top96``
   * - end-to-end 16QAM (CD, 300 ppm, rotation, T/4 DGD, offset, phase noise)
     - 19,200 symbols per polarization equal, and QPSK to 16QAM and back
       under traffic. The large build locks 1,776 cycles after the commit
     - equal
     - ``sim-top_qam``, ``sim-top_qam96`` (long), ``sim-top_qam96_short``
   * - chain model against the RTL
     - bit-exact on the QPSK scenario and at the BER setting
     - equal
     - ``sim-top_bittrue``, ``sim-top_ber``
   * - quadrant slip, QPSK and 16QAM, S up to 256, across an EB idle
     - wrong decisions only from the slip to the next pilot
     - one pilot period
     - ``sim-top_slip_reach``, ``sim-top_slip_reach96``,
       ``sim-top_slip_qam``, ``sim-top_slip_idle``
   * - Wiener phase-noise burst, QPSK and 16QAM
     - one slip counted, wrong decisions only to the next pilot, pilot lock
       held
     - one pilot period
     - ``sim-top_pn_burst``, ``sim-top_pn_burst96``
   * - differential decoding with a quarter-turn slip
     - one wrong data symbol per polarization, pilots right
     - one or two data symbols next to the slip
     - ``sim-top_diff``
   * - acquisition from reset at the BER setting, QPSK 11.4 dB, 5 seeds
       (chain model)
     - 5 of 5 acquire, pilot lock held from clock 1,256 at the latest, and
       5 of 5 at 10.9 dB
     - every seed
     - ``acq-sweep``
   * - the same, 16QAM 19.4 dB with the bring-up writes
     - 5 of 5 acquire, pilot lock held from clock 1,988 at the latest, and
       5 of 5 at 21.0 dB
     - every seed
     - ``acq-sweep-16qam``
   * - the same on the RTL, QPSK seeds 1 and 2
     - bit-exact with the chain model, both acquire (BER 4.3e-4 and 5.5e-4)
     - every seed
     - ``sim-top_acq_seeds`` (long)
   * - 16QAM bring-up from reset at 30 dB (Interface specification,
       Bring-up)
     - RTL 5 of 5 seeds lock, chain model 20 of 20 usable at P = 32 and 5 of
       5 at P = 96, no bit error
     - every seed
     - ``sim-top_qam_seeds`` (long), ``startup-16qam``, ``startup-16qam96``
   * - start at -3 dB that clears to 16 dB, no register write
     - timing, EQ, CPR and pilot lock on their own, data equal, bit-exact
       with the chain model
     - equal
     - ``sim-top_acq_noisy``
   * - 45 degree equal-power CMA start, 20 seeds
     - 20 of 20 seeds put each output on a different polarization, on the
       chain model, 3 of them also on the RTL bit for bit. No result of the
       20 seeds on the RTL (``sim-eq45_sweep``, long) is recorded
     - every seed
     - ``sim-eq45``
   * - large-build equalizer start-up, mixes of 1.6 to 88 degrees
     - 5 of 5 seeds separate, SNR 26.8 dB or more, bit-exact with the model
     - every seed
     - ``sim-eq96_seeds`` (long)
   * - chain at +/-0.1/T, estimator and V&V off, QPSK, 16 dB
     - P = 32 data equal, locks held, latency equal to ``LATENCY``. P = 96
       equal at -0.1/T, one wrong symbol in 19,200 at +0.1/T (channel noise)
     - 0.1/T, equal
     - ``sim-top_offset``, ``sim-top_offset96``, ``cpr-event``
   * - chain, 16QAM, largest offset captured with the estimator off
     - +/-0.08/T (+0.1/T also, -0.1/T not)
     - reported
     - ``sim-top_offset_qam``, ``sim-top_offset_qam_search`` (long)
   * - noise alone above the LOS threshold, then the far end at +0.1/T
     - locks 1,056 cycles after the far end appears, then one wrong symbol in
       19,200 after lock (channel noise)
     - equal
     - ``sim-top_noise_start``, ``cpr-event``
   * - loss-of-lock interrupts: pilots stop, then the signal
     - PILOT_LOSS and CPR_LOSS set with their counts, TL_LOSS clear. Then LOS
       and TL_LOSS set, one timing-lock loss counted
     - as specified
     - ``sim-top_frontend``
   * - register header against the register map, every write field read back
     - every offset, bit and field macro equal
     - equal
     - ``sim-regs_header``
   * - CD at 4.0 T^2 with noise, error power per output position against an
       ideal compensator, band-limited set
     - worst position -22.1 dB (small), -22.0 dB (large). The whole-band set
       reaches -12.0 dB at the block ends
     - -18 dB (specification)
     - ``sim-cd_wrap``, ``sim-cd_wrap96``
   * - CD SQNR against numpy.fft, random, low level and dispersed input,
       worse polarization
     - 53.0, 44.0 and 52.5 dB (small), and 52.8, 43.2 and 52.7 dB (large)
     - 35 dB
     - ``sim-cd_sqnr``, ``sim-cd_sqnr96``
   * - frequency estimate at +/-(1/8 - 0.002)/T, 0.05/T and 0 with frequency
       jitter, 12 dB
     - worst error 0.00096/T (small), 0.00076/T (large)
     - 0.002/T (specification), range +/-1/(8T)
     - ``sim-foe_offset``, ``sim-foe_offset96``

The one wrong symbol of the +0.1/T runs, and that of the step test after a
reopen (``make sim-top_step``), were traced on the bit-true model and the
floating-point receiver by ``make cpr-event``. No loop moves at those symbols,
and each is channel noise that the tests' expectation of no error does not
allow for.
