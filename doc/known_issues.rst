Known issues
============

Each entry is a failing test, a missed or unmeasured target, a weakness or a
feature not yet built, with its reason. Tests that fail today are also named in
``dv/known_failures.txt``, so they run in CI without failing it.

Failing tests
-------------

- ``test_cpr.test_capture`` (``make sim-poppy-cpr``). A frequency offset of
  0.1/T is not captured at P = 32 with Kp = 2^-4, Ki = 2^-7, L = 32 and the
  estimator and V&V off. The block-recursion pole at -1 (below) and the limited
  pull-in of the integral path (about 0.02 to 0.03 cycles per symbol in the
  float model) both stand in the way. The same test passes at P = 96.
- ``test_eq45.test_cma_45`` (``make sim-poppy-eq45``). At exactly 45 degree
  equal-power mixing no seed recovers both polarizations, and some put both
  outputs on one polarization. The CMA convergence test with timeout and
  perturbed restart and the X/Y correlation re-seed are not built yet.

Targets and conflicts
---------------------

- Small-build DPLL at the stated gains. At P = 32 and Kp = 2^-4 the block-start
  phase moves by P*Kp = 2 times the block's mean error, so the proportional
  block recursion is e(b+1) = -e(b), a pole at -1 that the weak integral path
  barely damps. At BER 1e-3 the block-start phase error reaches about 0.47 rad
  RMS and quadrant slips follow. No change inside the required structure
  (block-start phase plus Kp times one prefix sum, closed in one clock) moves
  that pole, so the small-build capture and jitter targets at the stated
  settings are expected to fail. The float model shows about 16 dB of peaking
  there (``make dpll-float``). The reset value of KP_SHIFT is 5 in the small
  build for this reason.
- The capture and jitter sweeps of the DPLL, the whole-chain BER comparison
  against the float twin, the timing-loop lock time, slip count and RMS error
  over 200,000 symbols, and the large-build latency have no measured figure in
  the CI set yet. Their test benches exist in part (``make timing-sweep``,
  ``make dpll-float``) and are not run by CI.

Design limits
-------------

- The CPR integral path uses the frequency of three blocks earlier, corrected
  linearly to the previous block. In the float model this costs 0.23 dB of
  extra peaking at P = 32 and Kp = 2^-5.
- The CPR quarter-turn count reaches the integral sum 9 blocks late, beyond the
  l of at most 2 of the integral path. It only aids pull-in.
- Changing l between epochs uses one integral sum twice or skips one.
- The DC and AGC loops of the front end can oscillate for ``dc_shift`` or
  ``agc_shift`` below 2 because of their loop delays of 5 and 8 blocks. The
  limit is documented, not enforced.
- At P = 96 the demapper's noise estimate uses lanes 0 to 31 only.
- The pilot search can falsely lock on pilot-free data about once per 10,000
  pilot periods at the reset settings (lock count 4, S = 64). The false lock
  ends when the error window passes ERR_LIMIT.
- The X/Y exchange is decided only when both polarizations lock at the same
  pilot offset. Different offsets need the X/Y realignment, which is not built.
- Timing-loop jitter peaking: at 300 ppm and 12 dB with 0.05 UI of sinusoidal
  timing jitter near 1 MHz the RMS timing error after lock is 5.8% UI against
  1.0% near 300 kHz (model and RTL agree).

Not built yet
-------------

- Front end: fractional deskew FIR, Gram-Schmidt IQ correction, loss of signal
  (``SNAP_FE.LOS`` reads 0).
- Equalizer: RDE, 16QAM DD-LMS, the CMA convergence test with timeout and
  perturbed restart, the X/Y correlation re-seed, the tap centroid to the timing
  loop, freeze and tap readback.
- Timing loop: lock detector and tap-centroid input.
- CPR: QPSK partitioning of V&V for 16QAM, the 16QAM nearest-point detector and
  the RDE error (``ERR_RDE`` returns zero).
- Pilot: slip correction through the delay line, X/Y realignment of up to
  +/-2 symbols, differential decoding (``SNAP_PILOT_SLIP`` reads 0).
- Demapper: 16QAM LLRs. In 16QAM mode the QPSK LLRs fill slots 0 and 1.
- Monitor: SNR, offset and timing-loop frequency reports beyond the raw status,
  loss-of-lock interrupt from the timing loop (its lock detector is not built).
- The RAM wrapper does not yet map arrays over 4,096 bits to the PDK's regfile
  macros, so synthesis refuses the demapper FIFO and the equalizer delay line
  with the behavioural model.

Verification gaps
-----------------

- The top-level tests shorten both CMA phases to 32 updates. The reset value of
  256 is not exercised at the top.
- The top-level data comparison stays within the FIFO depth of backpressure.
  The drop path is checked for its count and interrupt, not for which beats are
  lost.
- ``top_reset`` runs with the CD unit in bypass, so a reset with a coefficient
  set in use is not covered.
- There is no large-build top-level test.
- The float twin of the chain has no make target and no measured error bound.
- The equalizer's convergence at P = 96 runs on one seed.
