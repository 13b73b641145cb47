Known issues
============

Each entry is a failing test, a missed or unmeasured target, a weakness or a
feature not yet built, with its reason. Tests that fail today are also named in
``dv/known_failures.txt``, so they run in CI without failing it.

Failing tests
-------------

- ``test_cpr.test_capture`` (``make sim-cpr``). A frequency offset of
  0.1/T is not captured at P = 32 with Kp = 2^-4, Ki = 2^-7, L = 32 and the
  estimator and V&V off. The block-recursion pole at -1 (below) and the limited
  pull-in of the integral path (about 0.02 to 0.03 cycles per symbol in the
  float model) both stand in the way. The same test passes at P = 96.
- ``test_eq45.test_cma_45`` (``make sim-eq45``). At exactly 45 degree
  equal-power mixing no seed recovers both polarizations, and some put both
  outputs on one polarization. The CMA convergence test with timeout and
  perturbed restart and the X/Y correlation re-seed are not built yet.

- Coverage (``make coverage-report``): the cover points ``top.stall_burst``
  (bursts of 1 and 2 cycles), ``top.eb_idle_in_window``, ``top.pol_map``
  (exchanged polarizations) and ``regs.strobe`` (8 of 16 patterns) have unhit
  bins. They are listed in ``dv/known_failures.txt`` as ``cover:`` entries.
- Mutants (``make mutants``): M17 and M23 survive and look equivalent by
  inspection but are not proved, and M30 needs a test whose CD product reaches
  (-32768) x (-32768). They are listed as ``mutant:`` entries.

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

Timing closure
--------------

Slow-corner synthesis of each unit alone (``make synth-unit``, figures in
``doc/timing.rst``) misses 3.125 ns in the pre-layout report on these paths,
although every unit but svl_cpr meets it by the synthesis tool's layout
estimate. The fixes belong in the RTL and are not yet made.

- svl_cpr (-348 ps report, -5 ps estimate): the V&V vectoring CORDIC does three
  iterations per stage, and the DPLL lane phase path.
- svl_cpr_loop alone at P = 96 (-196 ps report, +10 ps estimate) and
  svl_cpr_dpll at P = 96 (-325 ps report): measured with the configuration tags
  as input ports, so the loop's slack inside svl_cpr is not yet known.
- svl_eq (-426 ps): pre-adder, product and rounding in one stage behind a
  window register with a fan-out of 21.
- svl_foe (-390 ps) and svl_tloop (-186 ps): two dependent CORDIC iterations
  per stage.
- svl_cd (-244 ps): the coefficient bank select feeds the complex product in
  the same cycle.
- svl_pilot (-94 ps): the 256-candidate longest-run tree in one cycle.
- svl_demap (-8 ps): round, shift and saturate in one stage.
- svl_interp: the Farrow multiply-accumulate, the Gardner product and the
  estimator product stages show -0.36 to -0.52 ns in the report when
  synthesized inside their units. Splitting them pushes the interpolator past
  its 10-cycle budget.
- The whole design has not been synthesized (about 6.6 million cells from the
  unit runs), nor any unit at P = 96 except the DPLL loop. Hold, the fast
  corner, layout and equivalence have not been run.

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
  1.0% near 300 kHz (model and RTL agree). The sweep point
  ``test_timing_sweep.test_sweep_300ppm_fast_jitter`` (``make timing-sweep``,
  not in CI) fails for this reason. The cause is the 22-cycle loop delay, and
  the requirements name no jitter tolerance point.
- The timing loop's ``stat_o.lock`` is a time-out (256 tracked blocks), not a
  lock detector.
- The NCO step is at least 1, so a far end at or faster than the nominal rate
  sits on the zero clamp.
- Timing acquisition needs the dispersion compensated. After reset the CD unit
  is in bypass, so on a dispersive link a relock must follow the first
  coefficient commit.
- If the equalizer input stalls longer than the EB ever allows, a waiting tap
  update is forced in early and results then depend on where the idles fall.
- The frequency estimator's precision depends on its window. At WIN_LOG2 2 and
  AVG_SHIFT 3 a run at 12 dB showed a worst error of 0.003/T.
- The equalizer is large (about 2.4 million cells at P = 32 in synthesis), so
  layout will need reduced sizes or a unit-by-unit flow.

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

- ``make ci`` takes about 17 minutes on 8 cores from a clean clone (lint, elab
  and test about 12 of them), above the ten-minute aim, mostly Verilator builds
  of the large units. A two-core machine will take longer.
- No test makes a commit and a CD bank swap land exactly on an EB idle cycle.

- The top-level tests shorten both CMA phases to 32 updates. The reset value of
  256 is not exercised at the top.
- The top-level data comparison stays within the FIFO depth of backpressure.
  The drop path is checked for its count and interrupt, not for which beats are
  lost.
- ``top_reset`` runs with the CD unit in bypass, so a reset with a coefficient
  set in use is not covered.
- There is no large-build top-level test.
- The float twin of the chain has no make target and no measured error bound.
- Verilator counts procedural lines only, so datapath written as continuous
  assignments is barely measured by line coverage, and toggle and expression
  coverage are not measured. Arms that end in a ``return`` are excluded because
  Verilator 5.052 never counts them, which also hides the saturation arms of a
  few rounding functions.
- Formal proofs run at P = 4 only. Pilot flags, the stage-one search and the
  X/Y assignment are not proved, the pilot proof relies on the unit's own alive
  mask, and the register proof takes the CD bank in use as an input.
- The mutant draw does not skip continuation lines of multi-line assertions
  (row M10 mutates one).
- The equalizer's convergence at P = 96 runs on one seed.
- The bit-true comparison of the chain model with the RTL
  (``make sim-top_bittrue``) covers one seed and one scenario at P = 32.
  It takes the register block's outputs from the RTL, and it does not compare
  the error return, the NCO ports or the status outputs at their own nets.
- The idle spacing rule is exercised by forced skip patterns in the small build
  only. The lock runs see no idle, the large-build forced test one.
- The timing-group tests run without dispersion, with the FE and CD units
  bypassed. Acquisition with dispersion is covered only at the top level.
- A relock forced at odd EB write parity is not a directed test. The parity
  rule is checked through the bit-true timing-loop model.
- ``dv/model/chain.py`` defines its test-stream SNR as 2/sigma^2 of
  unit-power symbols, 3 dB away from the channel model's SNR = 2/sigma^2 of
  +/-1 +/- j symbols. The bit-true comparison does not depend on it.
