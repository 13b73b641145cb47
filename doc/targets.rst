Measured targets
================

These are the measurements of the requirements' targets for carrier recovery,
timing recovery and latency. Each figure names the make target that produced
it. The long sweeps run outside CI. Each has a reduced CI test that measures
some of its points with the same code and fails on a miss.

Carrier recovery
----------------

We measure the parallel DPLL on the bit-true model of ``svl_cpr``
(``dv/model/cpr.py``) and the serial DPLL of the reference paper (Section 2.2
of "A Novel Low-Latency Parallel Architecture for Digital PLL with Application
to Ultra-High Speed Carrier Recovery Systems") at Kp = 0.12 and Ki = 0.001 in
floating point, on the same symbols and noise. The serial loop rotates symbol
n by psi(n-1), the phase its error is measured against. The sweeps run on the
model because a point takes tens of thousands of blocks.
``test_model_at_sweep_points`` (``make sim-cpr_targets`` and
``make sim-cpr_targets96``) drives the unit with the sweeps' own stimulus at
three points per build, including the 0.1/T capture point and the 100 MHz
jitter point, and every output symbol and equalizer error equals the model's.

The stimulus is QPSK of unit power with complex Gaussian noise at
SNR = 2/sigma^2 for symbols of energy 2 (Es/N0), quantized to the unit's
12-bit input at +/-512 per component. V&V and the frequency estimator are off
and l = 1. The frequency aid runs at its reset settings (``aid_shift`` 3,
``aid_count`` 16, ``aid_thresh`` 1049, ``nolock_blocks`` 1536,
``reopen_thresh`` 2048 at P = 32 and 640 at P = 96, ``reopen_shift`` 9,
``reopen_count`` 64). A point runs 120,000 symbols, and bit errors are
counted over the last 100,000 after a 20,000-symbol acquisition, with the one
quadrant that fits the whole window best. A cycle slip therefore counts as
errors. The SNR at BER 1e-3 is found by stepping the SNR from 9 dB in steps
of 0.5 dB and interpolating log BER between the two points around 1e-3.
While the BER is above 2e-2 the search steps by 2 dB, and once such a step
crosses 1e-3 it walks that interval again in 0.5 dB steps, so that a slip at
the low end does not bend the interpolation over 2 dB. Offsets
run from -0.125/T to +0.125/T in steps of 0.025/T, and the frequency jitter is
a sinusoid at fj = 1 MHz with peak Aj from 0 to 100 MHz in steps of 25 MHz.
An offset counts as captured when BER 1e-3 is reached at 16 dB or below.

.. list-table:: Settings
   :header-rows: 1

   * - setting
     - P
     - symbol rate
     - Kp
     - ``ki_shift``
   * - small, stated
     - 32
     - 10.24 GBd
     - 2^-4
     - 7
   * - small, for information
     - 32
     - 10.24 GBd
     - 2^-5
     - 7
   * - large
     - 96
     - 30.72 GBd
     - 2^-6
     - 8

The large build keeps the small build's bandwidth in Hz. At three times the
symbol rate Kp falls by three and the per-symbol integral gain by nine, and
the nearest powers of two are Kp = 2^-6 and ``ki_shift`` = 8 (the integral
path divides the block sum by 2^7 at P = 96). ``make dpll-float`` gives the
small build's responses: 187 MHz with 15.9 dB of peaking at Kp = 2^-4 and
101 MHz with 0.73 dB at Kp = 2^-5. With the aid off after lock these are the
loop's responses. No make target reports the large build's response.

.. list-table:: Capture, SNR (dB) at BER 1e-3, ``make cpr-capture``
   :header-rows: 1

   * - offset (1/T)
     - small, Kp 2^-4, Ki 2^-7
     - small, Kp 2^-5, Ki 2^-7
     - large, Kp 2^-6, Ki 2^-8
     - serial loop
   * - -0.125
     - 10.54
     - 10.40
     - not reached
     - not reached
   * - -0.100
     - 10.72
     - 9.98
     - 9.98
     - not reached
   * - -0.075
     - 10.51
     - 9.92
     - 9.98
     - 10.00
   * - -0.050
     - 10.53
     - 9.97
     - 9.78
     - 10.00
   * - -0.025
     - 10.59
     - 9.99
     - 9.99
     - 10.04
   * - 0.000
     - 10.53
     - 9.89
     - 9.98
     - 10.00
   * - +0.025
     - 10.51
     - 9.84
     - 9.86
     - 9.92
   * - +0.050
     - 10.56
     - 9.98
     - 9.84
     - 10.02
   * - +0.075
     - 10.61
     - 9.91
     - 9.88
     - 10.02
   * - +0.100
     - 10.55
     - 9.88
     - 9.91
     - not reached
   * - +0.125
     - not reached
     - 15.75
     - not reached
     - not reached

.. list-table:: Frequency jitter at 1 MHz, SNR (dB) at BER 1e-3 and penalty against the serial loop, ``make cpr-jitter``
   :header-rows: 1

   * - Aj (MHz)
     - small, Kp 2^-4, Ki 2^-7
     - same, aid off
     - small, Kp 2^-5, Ki 2^-7
     - same, aid off
     - large, Kp 2^-6, Ki 2^-8
     - same, aid off
   * - 0
     - 10.53 (0.54)
     - 10.51 (0.51)
     - 9.89 (-0.11)
     - 9.89 (-0.11)
     - 9.98 (-0.02)
     - 9.84 (-0.15)
   * - 25
     - 10.51 (0.48)
     - 10.57 (0.54)
     - 9.99 (-0.04)
     - 9.92 (-0.11)
     - 9.87 (-0.06)
     - 9.87 (-0.06)
   * - 50
     - 13.34 (3.25)
     - 13.34 (3.24)
     - 10.21 (0.11)
     - 10.21 (0.11)
     - 10.13 (0.18)
     - 10.13 (0.18)
   * - 75
     - not reached
     - not reached
     - 10.41 (0.41)
     - 10.41 (0.41)
     - 12.27 (2.36)
     - 12.29 (2.37)
   * - 100
     - not reached
     - not reached
     - 12.35 (2.41)
     - 12.35 (2.41)
     - not reached
     - not reached

In the jitter table each entry is the SNR at BER 1e-3 of the parallel loop
and, in brackets, its penalty against the serial loop on the same stimulus.
The serial loop needs 9.92 to 10.09 dB. "Not reached" means that the BER
stayed above 1e-3 up to 16 dB. "Aid off" runs the same loop and gate with
``aid_en`` 0.

Results against the targets:

- Capture up to 0.1/T at the stated settings is reached. The small build at
  Kp = 2^-4 reaches BER 1e-3 at 10.51 to 10.72 dB for every offset from
  -0.125/T to +0.1/T. +0.125/T is not reached and -0.125/T is, since exactly
  1/(8T) is ambiguous for QPSK. At Kp = 2^-5 every offset is captured, at
  9.84 to 10.40 dB up to +/-0.125/T except +0.125/T at 15.75 dB. The large
  build captures +/-0.1/T at 9.78 to 9.99 dB and misses +/-0.125/T. The
  serial loop reaches BER 1e-3 at about 10.0 dB up to +/-0.075/T, and at
  +/-0.1/T it pulls in more slowly than the 20,000-symbol acquisition allows.
- The jitter penalty at the stated settings is 0.54 dB at Aj = 0, 0.48 dB at
  25 MHz and 3.25 dB at 50 MHz, and BER 1e-3 is not reached from 75 MHz on,
  so the 0.3 dB limit is missed at every point. The aid is not the cause,
  because the loop with the aid off needs the same within 0.06 dB. The block
  recursion pole at -1 is.
- At Kp = 2^-5 the penalty is -0.11 to 0.41 dB up to 75 MHz and 2.41 dB at
  100 MHz. The large build, at the small build's bandwidth, has a penalty of
  -0.06 to 0.18 dB up to 50 MHz and 2.36 dB at 75 MHz, and it does not reach
  BER 1e-3 at 100 MHz.
- With the aid the penalty must be no worse than without it at Kp = 2^-5 and
  in the large build. It is equal at every Aj but two. At Kp = 2^-5 and
  25 MHz the aid costs 0.07 dB, because at 9.5 dB the gate closes only after
  1,772 blocks, inside the measured window. With ``aid_thresh`` 2098 this
  point needs 9.92 dB, the SNR without the aid. In the large build at Aj = 0
  it costs 0.14 dB, because at 9.5 dB the acquisition leaves a quadrant slip
  inside the measured window. The same run with reopening disabled is worse,
  and ``aid_thresh`` 640 gives the same 9.98 dB. Both points lie below the
  SNR of BER 1e-3, where the interpolation reads them.

.. list-table:: Aid settings, SNR (dB) at BER 1e-3 at Aj = 0 and 50 MHz, and lock changes in 3,750 blocks (1,250 at P = 96) at 10 dB, ``make cpr-aid``
   :header-rows: 1

   * - setting
     - aid
     - Aj = 0
     - Aj = 50 MHz
     - lock changes
   * - small, Kp 2^-4, Ki 2^-7
     - reset
     - 10.53
     - 13.34
     - 1
   * - small, Kp 2^-4, Ki 2^-7
     - disabled
     - 10.51
     - 13.34
     - 1
   * - small, Kp 2^-4, Ki 2^-7
     - reopening disabled
     - 10.53
     - 13.34
     - 1
   * - small, Kp 2^-5, Ki 2^-7
     - reset
     - 9.89
     - 10.21
     - 1
   * - small, Kp 2^-5, Ki 2^-7
     - disabled
     - 9.89
     - 10.21
     - 1
   * - small, Kp 2^-5, Ki 2^-7
     - reopening disabled
     - 9.89
     - 10.21
     - 1
   * - large, Kp 2^-6, Ki 2^-8
     - reset
     - 9.98
     - 10.13
     - 1
   * - large, Kp 2^-6, Ki 2^-8
     - disabled
     - 9.84
     - 10.13
     - 1
   * - large, Kp 2^-6, Ki 2^-8
     - reopening disabled
     - 9.98
     - 10.13
     - 1

The gate runs with the aid disabled as well, so its changes are counted in
every row, and the no-lock clear still acts on it. One change is the close
after the first lock, so no run reopened at 10 dB. The runs use the capture
sweep's seed and length.

The aid must switch off once after lock and stay off. ``test_aid_transitions``
(``make sim-cpr_aid`` and ``make sim-cpr_aid96``) runs QPSK at 0.05/T and
11.4 dB at the stated gains (Kp = 2^-6, ``ki_shift`` 8 in the large build) and
counts the changes of the lock bit after the first lock, on the unit bit for
bit with the model and then on 120,000 symbols of the model alone.

.. list-table:: Aid gate after lock at 11.4 dB, ``make sim-cpr_aid`` and ``make sim-cpr_aid96``
   :header-rows: 1

   * - build
     - unit, blocks
     - unit, changes after lock
     - model, blocks
     - model, first lock
     - model, changes after lock
   * - small, Kp 2^-4, Ki 2^-7
     - 400
     - 0 and 0
     - 3,750
     - block 62
     - 0
   * - large, Kp 2^-6, Ki 2^-8
     - 160
     - 0 and 0
     - 1,250
     - block 66
     - 0

The unit figures are for the X and Y polarizations, and every unit block
equals the model's.

Pull-in reach and the aid gate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gate closes when the fast average of the aid's detector stays below
``aid_thresh`` for ``aid_count`` blocks, and it reopens only when a slow
average over 2^``reopen_shift`` blocks stays above ``reopen_thresh`` for
``reopen_count`` blocks. We chose the reset values of the reopen rule from
three runs on the bit-true model at the reset gains of each build (V&V and
the estimator off, one polarization, blocks back to back).

``make cpr-reach`` measures the reach of the loop without the aid. The loop
starts locked at zero offset with ``aid_en`` 0, ``reopen_thresh`` 0 and
``nolock_blocks`` 0, so that no clear restarts it, a frequency step of either
sign follows at block 64, and the run lasts 8,192 blocks. A step counts as
pulled in when the mean frequency of the last 1,024 blocks is within 5 % of
it. Each step runs QPSK without noise and at 11.4 dB, seeds 1 and 2, so eight
runs a step. The reach is the largest step below which every run pulled in.

.. list-table:: Reach of the loop without the aid, ``make cpr-reach``
   :header-rows: 1

   * - build
     - reach
     - next step
     - where the lost runs end
   * - P = 32, Kp 2^-5, Ki 2^-10
     - 0.00275/T
     - 0.00300/T, lost in 8 of 8 runs
     - -0.0053/T to +0.0050/T
   * - P = 96, Kp 2^-6, Ki 2^-10
     - 0.0008/T
     - 0.0009/T, lost in 3 of 8 runs
     - -0.00152/T to +0.00156/T

Without noise the large build still pulls in 0.0010/T, so its reach is set
by the noisy runs. A lost run without noise ends near zero frequency, and a
noisy one ends locked about a quarter turn per block (1/(4P)) away from the
step, where the proportional path sees no error.

``make cpr-gate`` captures from +0.1/T and -0.1/T at the SNR of BER 1e-3
(QPSK 11.4 dB, 16QAM 19.4 dB) and then runs 10^6 symbols, with seeds 1 and
2. Two more runs capture from +0.1/T, after which a restart or a pilot-loss
re-arm at block 2,000 starts a second capture. The runs under frequency
jitter take the jitter target's gains and the largest Aj at which that loop
reaches BER 1e-3 in ``make cpr-jitter`` (50 MHz at P = 32, 75 MHz at
P = 96), at the SNR of BER 1e-3 found there for QPSK (13.33 dB and 12.27 dB)
and at 19.4 dB for 16QAM. A lock counts once the frequency is within
0.0002/T of the offset (plus the jitter's peak deviation), so a close on a
false lock and the reopen that ends it are not counted. A run misses when
that lock comes later than 2,000 blocks after the start or the lock bit
changes after it.

.. list-table:: Lock changes after the first true lock in 10^6 symbols, seeds 1 and 2, ``make cpr-gate``
   :header-rows: 1

   * - case
     - P = 32, QPSK
     - P = 32, 16QAM
     - P = 96, QPSK
     - P = 96, 16QAM
   * - capture from +0.1/T
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
   * - capture from -0.1/T
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0
   * - after a restart
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0 (seed 1 locks 2,042 blocks after the restart)
   * - after a pilot-loss re-arm
     - 0, 0
     - 0, 0
     - 0, 0
     - 0, 0 (seed 1 locks 9,743 blocks after the re-arm)
   * - jitter, jitter target's gains
     - 2, 10
     - 14, 12
     - 0, 0
     - 2, 0 (seed 2 locks at block 2,620)
   * - peak slow average after lock, without jitter
     - 351
     - 96
     - 197
     - 89

The peak slow average is in the units of ``reopen_thresh``. ``make cpr-gate``
also lists the same jitter at the reset gains, which the jitter target does
not specify, and does not count it. There the gate reopened 56 and 62 times
at P = 32 with QPSK, none with 16QAM, and 0 to 10 times at P = 96.

``make cpr-step`` locks the loop at zero offset and applies a step of 1.05,
1.25 and 2 times the reach at block 500, QPSK without noise and at 11.4 dB
and 16QAM at 19.4 dB, both signs, seeds 1 and 2. A run must end locked within
5 % of the step.

.. list-table:: Steps beyond the reach after lock, ``make cpr-step``
   :header-rows: 1

   * - build
     - QPSK runs on the step
     - blocks from the step to the reopen (QPSK)
     - 16QAM runs on the step
   * - P = 32
     - 24 of 24
     - 268 to 771, none where the loop pulled the step in alone (3 runs)
     - 9 of 12
   * - P = 96
     - 24 of 24
     - 242 to 384, none where the loop pulled the step in alone (12 runs)
     - 9 of 12

We chose these reset values:

- ``reopen_thresh`` 2048 (0.00195/T) in the small build and 640 (0.00061/T)
  in the large build, about three quarters of the reach. A higher value in
  the large build, such as 1536, lies above its reach.
- ``reopen_shift`` 9. With 8 the large build reopened 10 times per seed
  under the 75 MHz jitter (slow average up to 1068). With 9 and 10 it did
  not. A longer average delays the reopen after a step and the escape from a
  16QAM false lock in the large build (about 570 blocks at 8, 9,743 at 9 in
  the worst run, 7,000 at 10).
- ``reopen_count`` 64, ``aid_thresh`` 1049 and ``aid_count`` 16 unchanged.

The small build misses the no-reopen rule under the jitter of the jitter
target at its stated gains. There the loop slips under the jitter because of
the block recursion pole at -1, the slow average reads up to 3,107 and
3,215 (seeds 1 and 2), above the reach, and no threshold below the reach
avoids the reopen. The BER
is the same with and without the aid (``make cpr-aid``). 16QAM steps beyond
the reach end off the step in a quarter of the runs in both builds, because
the aid's detector under-reads a 16QAM residual (at P = 96 it reads about a
fifth of a residual of a quarter turn per block). Only the pilot-loss re-arm covers those, and the
model runs have no pilots.

The same under-reading shows in the whole chain. In the 16QAM run of
``test_top_ber`` (20 dB, seed 1, chain model alone) the X loop closes at
cycle 1,013 with +0.0016/T left and drifts to +0.0033/T with the gate
closed, while its slow average stays between 0 and 1,400. X never finds pilot
lock, so no pilot lock falls and nothing re-arms the aid, and the test fails.
With ``reopen_thresh`` 512 the run reopens, relocks and passes, and with 1024
it does not. 512 lies only 1.5 times above the QPSK slow-average peak, so the
reset value stays 2048, and the small build's 16QAM bring-up writes 512
(Bring-up in ``doc/interface.rst``). That is 5.3 times the 16QAM peak of 96,
and the BER setting's 16QAM runs use it.

``make sim-cpr_targets`` repeats the capture at -0.1, 0.05 and 0.1/T and the
jitter at 50 and 100 MHz for the stated settings on 60,000 symbols a point.
``test_cpr_targets.test_capture_stated`` passes (10.59, 10.62 and 10.67 dB).
``test_cpr_targets.test_jitter_stated`` fails with 13.29 dB at 50 MHz, a
penalty of 3.29 dB, and no BER 1e-3 at 100 MHz. It is listed as a known
failure.

Timing recovery
---------------

``make timing-sweep`` (small build) and ``make timing-sweep96`` (large build)
close the interpolator, EB and timing loop (``svl_timing_tb``) on the channel
model at 12 dB SNR with the dispersion compensated (the stimulus carries none,
which is what the CD unit leaves). The loop runs at its reset values,
``acq_log2`` 7, ``kp_shift`` 8 and ``ki_shift`` 7 in the small build and
``acq_log2`` 6, ``kp_shift`` 11 and ``ki_shift`` 10 in the large build, with the
acquisition time-out off. The far end runs 100 to 500 ppm below nominal with
sinusoidal timing jitter of 0.05 UI peak at 100 kHz and 0.05 UI x
(100 kHz / fj) above, at fj = 100 kHz, 1 MHz and 3 MHz. Every run covers
200,000 symbols and is also checked bit for bit against the closed-loop model.
Lock is the first EB block after which the RMS error of the symbol centres
against the channel's true timing phase, over a sliding window of 512
symbols, stays below 0.05 UI. No sample may be lost or repeated after lock:
the symbol index of every EB centre after lock must step by one, and the EB
counters must equal the samples written and read.

Small build
~~~~~~~~~~~

The small-build grid runs 100, 200, 300, 400 and 500 ppm on five seeds. It
last ran in full at ``ki_shift`` 6, the reset value of that time:

.. list-table:: Timing recovery at ``ki_shift`` 6, ``make timing-sweep`` (small build, 200,000 symbols a seed)
   :header-rows: 1

   * - ppm below nominal
     - fj
     - jitter (UI peak)
     - seeds
     - worst lock (symbols)
     - worst RMS error after lock
     - samples lost or repeated
   * - 100
     - 100 kHz
     - 0.0500
     - 5
     - 11,520
     - 0.0126 UI
     - 0
   * - 100
     - 1 MHz
     - 0.0050
     - 5
     - 11,424
     - 0.0140 UI
     - 0
   * - 100
     - 3 MHz
     - 0.0017
     - 5
     - 11,584
     - 0.0135 UI
     - 0
   * - 200
     - 100 kHz
     - 0.0500
     - 5
     - 12,512
     - 0.0101 UI
     - 0
   * - 200
     - 1 MHz
     - 0.0050
     - 5
     - 8,159
     - 0.0121 UI
     - 0
   * - 200
     - 3 MHz
     - 0.0017
     - 5
     - 10,399
     - 0.0101 UI
     - 0
   * - 300
     - 100 kHz
     - 0.0500
     - 5
     - 8,799
     - 0.0092 UI
     - 0
   * - 300
     - 1 MHz
     - 0.0050
     - 5
     - 9,023
     - 0.0119 UI
     - 0
   * - 300
     - 3 MHz
     - 0.0017
     - 5
     - 8,863
     - 0.0094 UI
     - 0
   * - 400
     - 100 kHz
     - 0.0500
     - 5
     - 10,910
     - 0.0099 UI
     - 0
   * - 400
     - 1 MHz
     - 0.0050
     - 5
     - 11,710
     - 0.0113 UI
     - 0
   * - 400
     - 3 MHz
     - 0.0017
     - 5
     - 11,486
     - 0.0098 UI
     - 0
   * - 500
     - 100 kHz
     - 0.0500
     - 5
     - 11,870
     - 0.0097 UI
     - 0
   * - 500
     - 1 MHz
     - 0.0050
     - 5
     - 11,998
     - 0.0115 UI
     - 0
   * - 500
     - 3 MHz
     - 0.0017
     - 5
     - 11,870
     - 0.0100 UI
     - 0

At the current reset ``ki_shift`` of 7, seed 1 of every grid point
(``COCOTB_TEST_FILTER='test_grid_.*_seed1$' make timing-sweep``) locked within
8,894 symbols, lost or repeated no sample, and kept the RMS error at or below
1.09% UI. Seeds 2 to 5 then ran at every point
(``COCOTB_TEST_FILTER='test_grid_.*_seed[2-5]$' make timing-sweep``, run in
parts by ppm). The table gives those four seeds.

.. list-table:: Timing recovery at ``ki_shift`` 7, ``make timing-sweep`` (small build, 200,000 symbols a seed)
   :header-rows: 1

   * - ppm below nominal
     - fj
     - jitter (UI peak)
     - seeds
     - worst lock (symbols)
     - worst RMS error after lock
     - samples lost or repeated
   * - 100
     - 100 kHz
     - 0.0500
     - 2 to 5
     - 9,280
     - 0.0100 UI
     - 0
   * - 100
     - 1 MHz
     - 0.0050
     - 2 to 5
     - 9,248
     - 0.0109 UI
     - 0
   * - 100
     - 3 MHz
     - 0.0017
     - 2 to 5
     - 9,216
     - 0.0101 UI
     - 0
   * - 200
     - 100 kHz
     - 0.0500
     - 2 to 5
     - 11,072
     - 0.0081 UI
     - 0
   * - 200
     - 1 MHz
     - 0.0050
     - 2 to 5
     - 7,935
     - 0.0090 UI
     - 0
   * - 200
     - 3 MHz
     - 0.0017
     - 2 to 5
     - 7,871
     - 0.0080 UI
     - 0
   * - 300
     - 100 kHz
     - 0.0500
     - 2 to 5
     - 9,919
     - 0.0073 UI
     - 0
   * - 300
     - 1 MHz
     - 0.0050
     - 2 to 5
     - 10,303
     - 0.0086 UI
     - 0
   * - 300
     - 3 MHz
     - 0.0017
     - 2 to 5
     - 9,951
     - 0.0075 UI
     - 0
   * - 400
     - 100 kHz
     - 0.0500
     - 2 to 5
     - 6,110
     - 0.0095 UI
     - 0
   * - 400
     - 1 MHz
     - 0.0050
     - 2 to 5
     - 6,782
     - 0.0105 UI
     - 0
   * - 400
     - 3 MHz
     - 0.0017
     - 2 to 5
     - 8,062
     - 0.0089 UI
     - 0
   * - 500
     - 100 kHz
     - 0.0500
     - 2 to 5
     - 8,414
     - 0.0081 UI
     - 0
   * - 500
     - 1 MHz
     - 0.0050
     - 2 to 5
     - 10,622
     - 0.0090 UI
     - 0
   * - 500
     - 3 MHz
     - 0.0017
     - 2 to 5
     - 8,382
     - 0.0083 UI
     - 0

Every run at ``ki_shift`` 7 meets the targets. The worst lock took 11,072
symbols and the worst RMS error was 1.09% UI.

The four older points of the same target (``test_sweep_*``) are kept and
were not rerun. One of them, ``test_sweep_300ppm_fast_jitter``, applies
0.05 UI at about 1 MHz, ten times the jitter the requirement asks for at that
rate, and fails as listed in the known failures.

Large build
~~~~~~~~~~~

The large-build grid runs 100, 300 and 500 ppm on three seeds (``make
timing-sweep96``, run as its 100 and 300 ppm half and its 500 ppm half with
``COCOTB_TEST_FILTER``).

.. list-table:: Timing recovery, ``make timing-sweep96`` (large build, 200,000 symbols a seed)
   :header-rows: 1

   * - ppm below nominal
     - fj
     - jitter (UI peak)
     - seeds
     - worst lock (symbols)
     - worst RMS error after lock
     - samples lost or repeated
   * - 100
     - 100 kHz
     - 0.0500
     - 1 to 3
     - 16,319
     - 0.0068 UI
     - 0
   * - 100
     - 1 MHz
     - 0.0050
     - 1 to 3
     - 15,935
     - 0.0080 UI
     - 0
   * - 100
     - 3 MHz
     - 0.0017
     - 1 to 3
     - 16,223
     - 0.0070 UI
     - 0
   * - 300
     - 100 kHz
     - 0.0500
     - 1 to 3
     - 14,301
     - 0.0078 UI
     - 0
   * - 300
     - 1 MHz
     - 0.0050
     - 1 to 3
     - 14,877
     - 0.0082 UI
     - 0
   * - 300
     - 3 MHz
     - 0.0017
     - 1 to 3
     - 12,285
     - 0.0078 UI
     - 0
   * - 500
     - 100 kHz
     - 0.0500
     - 1 to 3
     - 19,003
     - 0.0062 UI
     - 0
   * - 500
     - 1 MHz
     - 0.0050
     - 1 to 3
     - 19,387
     - 0.0075 UI
     - 0
   * - 500
     - 3 MHz
     - 0.0017
     - 1 to 3
     - 19,003
     - 0.0065 UI
     - 0

Every point meets the targets. The worst lock took 19,387 symbols, at
500 ppm, which leaves little of the 20,000-symbol limit, and the worst RMS
error was 0.82% UI.

CI runs one seed of 40,000 symbols at 500 ppm and 100 kHz, at 100 ppm and
1 MHz and at 300 ppm and 3 MHz in each build with the same checks
(``make sim-timing_targets`` and ``make sim-timing_targets96``).

.. list-table:: CI timing points, one seed of 40,000 symbols
   :header-rows: 1

   * - point
     - small build lock (symbols)
     - small build RMS error
     - large build lock (symbols)
     - large build RMS error
   * - 500 ppm, 100 kHz
     - 7,358
     - 0.0093 UI
     - 11,227
     - 0.0055 UI
   * - 100 ppm, 1 MHz
     - 8,320
     - 0.0095 UI
     - 11,039
     - 0.0059 UI
   * - 300 ppm, 3 MHz
     - 8,319
     - 0.0070 UI
     - 11,229
     - 0.0111 UI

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
float twin gives the same figures within 0.03.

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
     - 0.69
     - 0.95
     - 0.70
     - 0.78
   * - 0.25
     - 45 degrees
     - 0.68
     - 0.94
     - 0.72
     - 1.01
   * - 0.5
     - X and Y
     - -0.01
     - 1.03
     - 0.14
     - 1.07
   * - 0.5
     - 45 degrees
     - 0.02
     - 1.03
     - 0.02
     - 1.07
   * - 7.5
     - X and Y
     - 0.01
     - 0.95
     - 0.01
     - 0.90
   * - 7.5
     - 45 degrees
     - 0.00
     - 1.06
     - 0.02
     - 0.98

The determinant form's zero lies within 0.005 symbol of the states' mean
timing in every case. At zero DGD its slope is 0.71 (small) and 0.61 (large)
of the trace form's on this fit, which weighs the whole curve. The
specification's 0.82 and 0.70 are the slope at lock.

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
     - 0.0099 UI
     - 11,323
     - 0.0048 UI
   * - 100 ppm, 1 MHz
     - 45 degrees
     - 7,744
     - 0.0169 UI
     - 11,615
     - 0.0207 UI (miss)
   * - 300 ppm, 3 MHz
     - random
     - 8,447
     - 0.0135 UI
     - 33,597 (miss)
     - 0.0125 UI

No sample was lost or repeated after lock. The trace form on the same kind
of channel (``make sim-timing_dgd_trace`` and ``make sim-timing_dgd_trace96``,
300 ppm, 100 kHz, states at 45 degrees) never locks in either build. Its lock
metric stays between 32,437 and 65,535 (0.49 to 1.0) after the preload, and
the timing error never settles.

Latency
-------

The latency from ADC block to LLR beat, EB residency excluded, is measured
with the configuration epoch as described in the test plan.

.. list-table:: Latency, EB residency excluded
   :header-rows: 1

   * - build
     - measured (cycles)
     - ``LATENCY``
     - measured after
     - make target
   * - small, P = 32
     - 137
     - 137
     - lock, a switch to 16QAM, a commit with bank swap on an EB idle, a reset
       with the dispersion set in use, a loss of signal
     - ``make sim-top_gaps``, ``make sim-top_frontend``
   * - large, P = 96
     - 132
     - 132
     - lock, a relock, a switch to 16QAM, a reset
     - ``make sim-top96``

Every unit's passage equals its budget in both builds (FE 10, CD 40,
interpolator 10, EB 2 plus residency, EQ 10, FOE 8, CPR 37, pilot 14 or 9,
demapper 6). The large build stays below the 200-cycle limit. The relock in
the small build is covered by ``make sim-top_reset``.
