Known issues
============

Each entry is a failing test, a missed or unmeasured target, a weakness or a
feature not yet built, with its reason. Tests that fail today are also named in
``dv/known_failures.txt``, so they run without failing CI.

Failing tests
-------------

- ``test_cpr.test_capture`` (``make sim-cpr``),
  ``test_cpr_targets.test_capture_stated`` and
  ``test_cpr_targets.test_jitter_stated`` (``make sim-cpr_targets``). The
  small build at the stated DPLL settings captures 0.025/T and no more, and
  its jitter penalty exceeds 0.3 dB at every point. The block-recursion pole
  at -1 described below is the cause. Figures are in ``doc/targets.rst``.
- ``test_tlock.test_relock_odd_parity`` at P = 96 (``make sim-tlock96``).
  The relock at odd EB parity locks again after 17,563 symbols, but the RMS
  timing error after it is 0.0205 UI against the 2% UI target, and the
  bit-true closed-loop model gives the same figure. The preload leaves about
  0.045 UI of phase error and a small frequency error, the loop rings once,
  and the measurement after lock covers only 289 blocks. In the model,
  ``kp_shift`` 11 with ``ki_shift`` 11 gives 0.0194 UI, but these are the
  reset gains of every large-build test, so they were not changed. The P = 32
  run passes.
- ``test_timing_sweep.test_sweep_300ppm_fast_jitter`` (``make timing-sweep``,
  long). With 0.05 UI of timing jitter at 1 MHz, ten times the requirement's
  mask at that frequency, the RMS error after lock is about 5.8% UI. The
  22-cycle loop delay amplifies jitter near 1 MHz. Every point of the
  requirement's jitter mask passes (``doc/targets.rst``).
- Mutants M17, M23, M31, M37, M38 and M40 survive (``make mutants``). Each
  changes a reset, restart or clear value that looks unobservable or shifts a
  sum by one LSB, and none is proved (eqy did not prove M38 or M40). They are
  listed as ``mutant:`` entries.

Targets and conflicts
---------------------

- Small-build DPLL at the stated gains. At P = 32 and Kp = 2^-4 the
  block-start phase moves by P*Kp = 2 times the block's mean error, so the
  proportional block recursion is e(b+1) = -e(b), a pole at -1 that the weak
  integral path barely damps. No change inside the required structure
  (block-start phase plus Kp times one prefix sum, closed in one clock) moves
  that pole. Measured on the bit-true model (``make cpr-capture``,
  ``make cpr-jitter``): capture only to +/-0.025/T against the 0.1/T target,
  and a jitter penalty of 0.58 dB at Aj = 0 and 1.13 dB at 50 MHz against the
  0.3 dB limit, with slips from 75 MHz on. At Kp = 2^-5 the penalty stays
  within 0.1 dB up to 50 MHz and reaches 2.2 dB at 100 MHz. The reset value of
  ``CPR_CTRL.KP_SHIFT`` is 5 in the small build for this reason.
- The serial reference loop at Kp = 0.12, Ki = 0.001 itself captures only up
  to 0.075/T within 16 dB, so the 0.1/T capture target is beyond the reference
  as well.
- Large build at the small build's bandwidth (Kp = 2^-6, ``ki_shift`` 8):
  penalty at most 0.23 dB up to 75 MHz of jitter, slips at 100 MHz, and
  capture below 0.025/T.
- The timing sweep (``make timing-sweep``) ran its five seeds per point with
  ``TL_CTRL.KI_SHIFT`` 6. The reset value is now 7, at which one seed per
  point was run.

Timing closure
--------------

Slow-corner synthesis of each unit alone (figures and targets in
``doc/timing.rst``) meets 3.125 ns in the report slack in every unit but one.

- svl_cpr misses by 65 ps at P = 32 and by 95 ps at P = 96 as a whole unit
  (``make synth-unit UNIT=svl_cpr P=32``, ``P=96``), down from -159 ps and
  -172 ps. At P = 32 the paths left are the product ``(m+1)*f`` of the lane
  base (-65 ps), the integral sum through the compares and the weighted lane
  terms (-50 ps) and the ramp frequency copies (-10 ps). At P = 96 they are
  the lane ramp (-95 ps), the next block-start phase from the ramp
  correction (-63 ps), the lane phase and its table values (-62 ps) and the
  integral sum (-54 ps). Four rewrites of these paths were run, and the one
  that closed the lane ramp and the ramp correction lost more on the integral
  sum (-192 ps at P = 96, -289 ps at P = 32), so it was withdrawn. Synthesis
  builds the same long adds as ripple chains in some runs and as fast adders
  in others, which makes further small rewrites unreliable. The one-clock
  proportional loop at P = 96 is not among the paths that miss.
- The whole design has not been synthesized as one run. Every unit plus the
  top glue (``make synth-glue``) adds up to about 7.5 million cells and 74
  macros at P = 32. At P = 96 only svl_cpr, svl_pilot, svl_demap, svl_fe and
  svl_interp were synthesized, and all but svl_cpr meet.
- Only some units are laid out (``make pnr``), and the synthesized netlist of
  the whole design has not been simulated. At P = 32 ``svl_cpr_loop``,
  ``svl_interp``, ``svl_ebuf``, ``svl_regs``, ``svl_mon``, ``svl_pilot``,
  ``svl_demap`` and ``svl_tloop`` are laid out and meet the pass criteria.
  ``svl_foe`` was synthesized for layout but not laid out for lack of time,
  and ``svl_fe``, ``svl_cd``, ``svl_eq`` and ``svl_cpr`` are too large for
  the machine. ``doc/layout.rst`` lists the results and the checks that were
  not run.
- The equivalence check of the routed ``svl_interp`` gave no answer in two
  runs (exit 2, ended once by the memory limit and once by the wall budget of
  1800 s), so that netlist is not proved equal to its RTL
  (``make pnr-equiv UNIT=svl_interp P=32``).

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
- The pilot search can falsely lock on pilot-free data about once per 10,000
  pilot periods at the reset settings (lock count 4, S = 64). The false lock
  ends when the error window passes ERR_LIMIT.
- No recovery from a failed timing acquisition. After a start on a very noisy
  channel (seen at -3 dB and 4 dB) the timing loop never locks, even once the
  channel clears, until software issues a relock.
- A DGD of half a symbol leaves the Gardner detector, summed over both
  polarizations, without slope, so the timing loop cannot lock there. The
  requirement asks for a quarter symbol.
- 16QAM start-up depends on settings that differ from the reset values: a
  fixed-length X-only CMA phase (``EQ_CONV.CONV_COUNT`` 0) and a smoother
  frequency estimate (window 2^6, average 2^-5). One seed at the BER setting
  never reaches a usable equalizer. The reset values suit QPSK. During the
  16QAM start-up at P = 96 the pilot lock is found and lost once on five of
  eight model seeds, which raises the pilot-loss interrupt before the link is
  up (``make sim-top_qam_bittrue96`` shows it on seed 5).
- The tap-centroid feedback needs ``TL_CENT.CENT_SHIFT`` of 5 or more. At 4 a
  slowly moving DGD lost timing lock for about 800 cycles, and at 3 for good.
  The limit is documented, not enforced.
- QPSK at 10.5 dB: one seed does not stay pilot-locked, and timing acquisition
  fails at 11 dB without a higher-SNR acquisition phase. The BER sweeps
  therefore acquire at 16 dB first.
- At a dispersion of 4.0 T^2 the compensation response over the whole ADC band
  is about 100 samples, longer than the 64-sample overlap, and out-of-band
  noise wraps around into lanes 9 to 17. A coefficient set cut off outside the
  signal band avoids it. The 16QAM top test runs at 2.5 T^2.
- Large-build timing margin is thin: about 0.020 UI worst RMS error at 100 ppm
  in model sweeps, and lock detection after 17,472 symbols against the 20,000
  limit.
- The NCO step is at least 1, so a far end at or faster than the nominal rate
  sits on the zero clamp.
- Timing acquisition needs the dispersion compensated. After reset the CD unit
  is in bypass, so on a dispersive link a relock must follow the first
  coefficient commit.
- If the equalizer input stalls longer than the EB ever allows, a waiting tap
  update is forced in early and results then depend on where the idles fall.
- The frequency estimator's precision depends on its window. At WIN_LOG2 2 and
  AVG_SHIFT 3 a run at 12 dB showed a worst error of 0.003/T.

Verification gaps
-----------------

- The 20-seed 45 degree start runs on the model in CI (``make sim-eq45``,
  with three seeds on the RTL bit for bit against it). The 20 RTL seeds run in
  ``make sim-eq45_sweep`` outside CI.
- No test runs V&V enabled at a 0.1/T offset with the estimator off.
- ``make ci`` took 1,390 s on 8 cores, and its longest step is the 20-minute
  compile of the large-build Verilator model. It has not been run on 2 cores,
  where it would likely exceed 30 minutes.
- The top-level slip tests force the slip by an exact quarter-turn step of
  the received carrier, not by a phase-noise burst. In 16QAM the 2.5 T^2
  dispersion compensation spreads the step, so up to 12 symbols before it may
  be wrong (``make sim-top_slip_qam``).
- Differential decoding has one enable (``PILOT_CTRL.DIFF_EN``) for both
  polarizations, not one per polarization.
- The monitor and loss-of-signal bounds of ``test_top_frontend`` (2 dB of SNR,
  0.002/T of offset, 5 ppm, a few cycles of interrupt delay) are the
  testbench's own, because the specifications state none.
- Formal proofs run at P = 4 only. Pilot flags, the stage-one search and the
  X/Y assignment are not proved, the pilot proof relies on the unit's own alive
  mask, and the register proof takes the CD bank in use as an input.
- Verilator counts procedural lines only, so datapath written as continuous
  assignments is barely measured by line coverage, and toggle and expression
  coverage are not measured. Arms that end in a ``return`` are excluded because
  Verilator 5.052 never counts them.
- The mutant draw does not skip continuation lines of multi-line assertions
  (row M10 mutates one).
- The bit-true comparison of the chain model with the RTL covers one QPSK
  scenario (``make sim-top_bittrue``) and the BER setting
  (``make sim-top_ber``) at P = 32, and the 16QAM start-up at P = 96 up to
  pilot lock (``make sim-top_qam_bittrue96``, long, not in CI). It takes the register block's outputs from
  the RTL and does not compare the error return or the NCO ports at their own
  nets.
