Known issues
============

Each entry is a failing test, a missed or unmeasured target, a weakness or a
feature not yet built, with its reason. Tests that fail today are also named in
``dv/known_failures.txt``, so they run without failing CI.

Failing tests
-------------

- ``test_cpr_targets.test_jitter_stated`` (``make sim-cpr_targets``, P = 32).
  At the stated DPLL settings the loop needs 13.29 dB at 50 MHz of frequency
  jitter, a penalty of 3.29 dB against the 0.3 dB limit, and does not reach
  BER 1e-3 at 100 MHz. The block-recursion pole at -1 described below is the
  cause. Figures are in ``doc/targets.rst``.
- ``test_tlock.test_relock_odd_parity`` at P = 96 (``make sim-tlock96``).
  The relock at odd EB parity locks again after 17,563 symbols, but the RMS
  timing error after it is 0.0205 UI against the 2% UI target, and the
  bit-true closed-loop model gives the same figure. The preload leaves about
  0.045 UI of phase error and a small frequency error, the loop rings once,
  and the measurement after lock covers only 289 blocks. Two other
  large-build reset gains were run on the RTL and neither passes every
  large-build timing test:

  - ``kp_shift`` 11 with ``ki_shift`` 11 brings this case to 0.0194 UI, but
    ``test_timing.test_lock_500ppm`` (``make sim-timing96``) then ends at
    0.0233 UI with a mean error of 0.021 UI, because the weaker integrator
    corrects the preload's frequency error too slowly.
  - ``kp_shift`` 10 with ``ki_shift`` 10 leaves this case at 0.0205 UI and
    takes ``test_tlock.test_lock_100ppm`` to 0.0198 UI and a lock after
    19,103 symbols.

  The reset gains therefore stay at 11 and 10. The P = 32 run passes.
- ``test_timing_sweep.test_sweep_300ppm_fast_jitter`` (``make timing-sweep``,
  long). With 0.05 UI of timing jitter at 1 MHz, ten times the requirement's
  mask at that frequency, the RMS error after lock is about 5.8% UI. The
  22-cycle loop delay amplifies jitter near 1 MHz. Every point of the
  requirement's jitter mask passes (``doc/targets.rst``).
- ``make cpr-gate-qam`` (long, bit-true model, 16QAM, P = 32 at the small
  build's bring-up values ``AID_SHIFT`` 4 and ``REOPEN_THRESH`` 512). Under
  the jitter target at the stated gains the gate changes state 88 and 94
  times in 10^6 symbols (94 and 98 at ``AID_SHIFT`` 3, 12 and 14 at the reset
  threshold 2048), because the slow average peaks at 946 to 1,203, above 512.
- ``test_top_step_rearm.test_top_step_reopen`` (``make sim-top_step``).
  After a carrier step of 1.25 times the plain loop's reach at P = 32 and
  16 dB, with ``PILOT_CTRL.ERR_LIMIT`` 63 so that pilot lock holds, the reopen
  rule drops carrier lock 536 and 546 cycles after the step and the loop
  relocks on the step 30 to 40 cycles later. One decision of the 19,181
  compared per polarization from the first pilot after relock is then wrong
  (X, 2,714 symbols into the window, LLRs -1 and 22). The run replays on the
  chain model bit for bit (``make sim-top_step_record``), and
  ``make cpr-event`` traces it. The carrier loop had settled: its gate closed
  94 blocks earlier, its local phase error at the symbol is -0.3 degrees, and
  the floating-point DPLL on the same CPR input decides the same way. The
  equalizer had not. While the loop slipped (beats 1,441 to 1,866 on X),
  DD-LMS adapted on wrong decisions, and from the first pilot after relock
  the decision SNR with the loop's phase removed is 0.6 to 0.7 dB below that
  of a run with the new frequency from the start for 1,600 symbols and
  0.4 dB at the wrong symbol. On that steady run, with the same ADC codes
  from the step on, the chain and the floating-point receiver both decide
  the symbol right. The error is channel noise on a margin the equalizer had
  not yet recovered, and the test allows no time for that recovery. The same
  step with the default error limit relocks through the pilot-loss re-arm
  with no wrong symbol (``test_top_step_beyond_reach``).
- ``test_top_offset96.test_top_offset_positive_large``
  (``make sim-top_offset96``) and ``test_top_noise_start.test_top_noise_start``
  (``make sim-top_noise_start``). One symbol of the 19,200 compared on X is
  wrong in each run, at 16 dB and +0.1/T. Both runs were replayed on the chain
  model bit for bit (``make sim-top_offset_record96``,
  ``make sim-top_noise_record``), and ``make cpr-event`` traces every loop
  around the wrong symbols. No loop moves there. The aid gate stays closed,
  the integral frequency holds 0.1000/T within 0.00004/T, and no quarter
  turn, pilot rotation, restart or DPLL clear changes. The CPR input symbol
  itself lies 44 to 55 degrees from the sent point, and the floating-point
  receiver on the same channel also gets the large-build symbol wrong. In the
  compared window, shortly after DD-LMS starts, the chain's decision SNR is
  13.3 to 14.0 dB (14.7 to 15.0 dB in the floating-point receiver), and its
  error tail beyond 4.5 standard deviations is several times the Gaussian
  one. The error is channel noise, which the tests' expectation of no error
  does not allow for. No unit rule is broken. Over 375,000 symbols per
  polarization after settling (P = 96) no error was seen at +/-0.1/T. The
  large-build replay also shows two wrong Y symbols 53 and 106 beats after
  pilot lock appears in ``tuser``, before the equalizer reaches DD-LMS, with
  ``STATUS.CPR_LOCK_Y`` set. They lie 440 to 500 beats before the compared
  window, and the floating-point receiver decides both right. In this run the
  chain's decision SNR is 1.0 dB below the floating-point receiver's (13.8
  against 14.8 dB), where ``make float-chain`` gives at most 0.42 dB at
  P = 32 and 0.001/T.

- ``test_tloop_det.test_reset_alone_det`` (``make sim-tloop_det``, P = 32).
  From the release of a reset held with the streams running, the determinant
  form at DGD 0.5 with the states at 45 degrees (300 ppm, 12 dB, seed 9302)
  locks after 10,591 symbols with an RMS error of 0.0208 UI against the 2% UI
  target. The RTL equals the model in every cycle. One step stronger or
  weaker gains were no better on four seeds, so the reset gains stay.
- Determinant form in the large build. ``make sim-timing_dgd96`` misses at
  100 ppm and 1 MHz with the states at 45 degrees (RMS 0.0207 UI, mean
  +0.012 UI) and at 300 ppm and 3 MHz with random states (lock after 33,597
  symbols). ``make sim-tloop_det96`` (long) locks after 27,262 symbols from a
  preload half a symbol off and after 24,582 symbols after a change of form
  by commit, against 20,000. The detector's zero lies within 0.005 symbol of
  the states' mean timing (``make sim-tloop_scurve96``), so the misses come
  from the loop and its preload at the reset gains, not from the detector.
- ``test_tloop_det.test_reset_mid_traffic_trace`` at P = 96
  (``make sim-tloop_det96``, long). After a reset of 3 cycles in mid-traffic
  the trace form locks again with an RMS error of 0.0210 UI (mean -0.018 UI),
  the large build's thin margin at the reset gains described above.
- ``test_timing_dgd_trace.test_dgd_trace_300ppm_100khz``
  (``make sim-timing_dgd_trace`` and ``make sim-timing_dgd_trace96``, long).
  The trace form at DGD 0.5 never locks in either build, as expected of the
  release detector there: the two principal states cancel in the Gardner sum
  and in the spectral line, and the lock metric stays between 0.49 and 1.0.

Targets and conflicts
---------------------

- Small-build DPLL at the stated gains. At P = 32 and Kp = 2^-4 the
  block-start phase moves by P*Kp = 2 times the block's mean error, so the
  proportional block recursion is e(b+1) = -e(b), a pole at -1 that the weak
  integral path barely damps. No change inside the required structure
  (block-start phase plus Kp times one prefix sum, closed in one clock) moves
  that pole. With the frequency aid the 0.1/T capture target is met
  (-0.125/T to +0.1/T at 10.51 to 10.72 dB, ``make cpr-capture``), but the
  jitter target is not. Measured on the bit-true model (``make cpr-jitter``),
  the penalty against the serial loop is 0.54, 0.48 and 3.25 dB at Aj = 0, 25
  and 50 MHz against the 0.3 dB limit, and BER 1e-3 is not reached from
  75 MHz on. With the aid disabled the figures agree within 0.06 dB. At
  Kp = 2^-5 the penalty is -0.11 to 0.41 dB up to 75 MHz and 2.41 dB at
  100 MHz. The reset value of ``CPR_CTRL.KP_SHIFT`` is 5 in the small build
  for this reason. Under the jitter at the stated gains the loop slips, and
  the aid gate reopens 2 to 14 times in 10^6 symbols (``make cpr-gate``),
  because the slow average then reads above the loop's reach.
- The frequency aid costs a little sensitivity in two jitter points, 0.07 dB
  at Kp = 2^-5 and 25 MHz and 0.14 dB in the large build at Aj = 0
  (``make cpr-jitter``). Both come from acquisitions near 9.5 dB, where the
  gate closes late or the pull-in leaves a quadrant slip in the measured
  window, not from the reopen rule. After a true lock at the SNR of BER 1e-3
  the gate did not reopen in 10^6 symbols in either format or build
  (``make cpr-gate``).
- The 16QAM phase detector reads a residual of about a quarter turn per
  block at a fraction of its size (about a fifth at P = 96). The aid gate can
  therefore close on a 16QAM false lock, and the slow average of the reopen
  rule stays low. In the large build one such lock lasted 9,743 blocks after a
  re-arm (``make cpr-gate``), and 16QAM steps beyond the plain loop's reach
  end off the step in 3 to 5 of 12 runs per build (``make cpr-step``, no
  pilots, so the pilot-loss re-arm does not act there). The small build's
  16QAM bring-up lowers the reopen threshold to 512 for this reason.
- The plain loop's pull-in reach is 0.00275/T in the small build and
  0.0008/T in the large build (``make cpr-reach``). The close threshold
  ``CPR_AID.THRESH`` 1049 (about 0.001/T) lies above the large build's reach.
- The serial reference loop at Kp = 0.12, Ki = 0.001 reaches BER 1e-3 at
  about 10.0 dB up to +/-0.075/T, but at +/-0.1/T it pulls in more slowly
  than the sweep's 20,000-symbol acquisition, so the jitter penalty is
  measured against a reference that itself misses the capture target.
- Large build at the small build's bandwidth (Kp = 2^-6, ``ki_shift`` 8):
  capture of +/-0.1/T at 9.78 to 9.99 dB, a jitter penalty of -0.02, -0.06,
  0.18 and 2.36 dB at Aj = 0, 25, 50 and 75 MHz, and no BER 1e-3 at
  100 MHz (``make cpr-capture``, ``make cpr-jitter``).

- The reset ``CPR_AID.AID_SHIFT`` of 3 suits QPSK. In 16QAM one noisy wrapped
  lane difference moves the aid's block sum by 2^14 and the frequency by
  0.001/T five blocks later, so the small build's 16QAM bring-up halves the
  gain (``AID_SHIFT`` 4). With the whole-band CD set, ``make acq-sweep-16qam``
  lost seeds 2 and 3 at 19.4 dB at the reset gain. The bit-true and
  floating-point loops lock equally often on recorded start-up input (191 and
  192 of 200 rotated copies, ``make cpr-replay``).
- svl_cpr meets the clock at P = 32 only when synthesis aims at a period of
  2,750 ps: the report at 3,125 ps then gives +152 ps for the whole unit
  (``make synth-unit UNIT=svl_cpr P=32 SYNTH_PERIOD=2750``). Aimed at the
  clock itself, synthesis leaves adds with its own estimated spare time as
  long ripple chains, and the report misses by 317 ps, on a carry chain of
  about 50 full adders from the frequency into the phase register
  (``make synth-unit UNIT=svl_cpr P=32``). Two RTL rewrites of the loop were
  tried at the plain target (-78 to -164 ps for the loop alone). The
  bottom-up ``make synth`` takes each row's build period from
  ``syn/hierarchy.tsv``, and the svl_cpr rows of both builds are built for
  2,750 ps. The routed DPLL of one polarization meets
  timing at WC and BC (``doc/layout.rst``).
- svl_cpr at P = 96 has not been synthesized as one unit, because the run
  ran out of memory. The bottom-up build times it by its V&V (+132 ps), DPLL
  (+138 ps) and rotation (+528 ps), and the unit with them boxed (+399 ps),
  all aimed at 2,750 ps (``make synth P=96``).
- The whole design has not been synthesized as one run. Every unit plus the
  top glue (``make synth-glue``) adds up to about 8.0 million cells and 74
  macros at P = 32. At P = 96 the bottom-up build (``make synth P=96``) runs
  to the end and every row meets the clock by the report slack, with
  22,065,851 cells and 208 macros. Sixteen of its rows were run before the
  last change to ``svl_pkg`` (the carrier recovery's configuration, which no
  other unit reads) and were not run again, and the svl_tloop row predates
  the acquisition time-out change (+58.2 ps on the new RTL by
  ``make synth-unit UNIT=svl_tloop P=96``). svl_eq at P = 96 is judged by its
  sub-module runs and the unit with them boxed, since the whole unit would
  need about 30 GB. The tightest rows are svl_demap (+26 ps, and +2 ps at
  P = 32) and the equalizer's filter lane group (+29 ps)
  (``doc/timing.rst``).
- ``svl_fe``, ``svl_cd``, ``svl_eq`` and ``svl_cpr`` are laid out by their
  sub-modules (``make pnr``, ``doc/layout.rst``). Their RTL accepts no
  smaller P that would fit one layout, and the logic between their
  sub-modules (side pipes, the CD widening and reordering, the EQ delay line,
  the CPR polar CORDICs) has no passing layout. Laid out over its
  sub-modules as hard blocks (two attempts, ``make pnr-unit
  RUN=svl_fe_P32``), ``svl_fe`` routes with no DRC violation and no unrouted
  net and meets setup (+95.9 and +1422.1 ps) and hold (+53.1 and +27.1 ps) at
  WC and BC, but 0 of the 26 supply pins of its 13 blocks touch the grid. The
  blocks' supply straps are on M6 under M7, which the blocks use for
  signals, so no via from the top can reach them. Laying the blocks out with
  M6 as their top routing layer, or with openings in the abstract's M6
  blockage at the strap ends, would allow it. Its routed top was not checked
  for equivalence, and the flow's IR drop analysis is skipped for a unit over
  hard blocks. ``svl_cpr`` over its blocks (``RUN=svl_cpr_P32``) stopped in
  global placement after about an hour at an estimated -2,382 ps.
  ``svl_cd`` and ``svl_eq`` were not laid out over hard blocks, and
  ``svl_eq_fir`` at its 16 symbols has no layout.
  ``svl_eq_fir`` (``SYMS`` 4) is laid out with fewer identical symbols than
  the small build has. ``svl_cd_cmul`` and ``svl_cd_coef`` are laid out at
  their small-build size as well (N = 128, four copies).
- The second hold pass of the shared layout settings came after the first
  layouts, and the blocks laid out before it were not laid out again.
- The routed ``svl_cpr_dpll`` of the current RTL is not proved equal to its
  RTL (no answer in 3000 s, ``make pnr-equiv RUN=svl_cpr_dpll_P32``). Its
  layout before the two-rule aid gate was proved.
- The routed ``svl_cpr_vv`` at P = 32 is not proved equal to its RTL. The
  direct check gave no answer in 1800 s. In two steps the routed netlist is
  proved against the synthesized one, but the synthesized netlist against
  the RTL gave no answer (1800 s at 3 GB, and 330 s at 10 GB). The second
  steps of ``svl_interp``, ``svl_eq_fir`` and ``svl_cpr_rotate`` were not
  run on a planted fault (``doc/layout.rst``).
- No top-level test runs on a netlist of the whole design. It cannot be
  synthesized as one run on this machine, and simulating it would need 130
  to 145 GB (17 to 19 kB a cell, measured by ``make sim-timing_gate
  GATE_NETLIST=synth`` and ``make sim-foe_gate P=8``). Unit tests of
  ``svl_cd``, ``svl_eq`` and ``svl_cpr`` are not run on netlists (1.0 to
  2.5 million cells, 17 to 48 GB). Their reset checks rest on the
  sub-modules that drive their status (``svl_cpr_dpll``, ``svl_eq_adapt``,
  ``svl_eq_centroid``, ``svl_cd_coef``), and their sideband pipelines are
  not checked on a netlist.

Design limits
-------------

- The CPR integral path uses the frequency of three blocks earlier, corrected
  linearly to the previous block. In the float model this costs 0.23 dB of
  extra peaking at P = 32 and Kp = 2^-5.
- The CPR frequency aid reaches the frequency five blocks after the block it
  measures, and its gain on the block sum is scaled by 2^-7 in the large
  build, 0.75 times the nominal gain there.
- In the float model at P = 96 the 16QAM pull-in at 19.4 dB can settle with
  the gate off about a quarter turn per block (0.0029 cycles per symbol) away
  from the offset, and the gate can switch on and off again during that
  pull-in (``make dpll-float``, reset aid settings). The middle-ring lanes
  make the lane differences ambiguous at that residual. QPSK and the small
  build were not seen to do this.
- The CPR frequency enters every update clamped to +/-1/(8T), decided from
  the stored value's own top bits. It can pass the limit by one integral
  step plus one aid increment, and the next update then starts from the
  limit.
- Changing l between epochs uses one integral sum twice or skips one.
- 16QAM with the estimator off captures +/-0.08/T
  (``make sim-top_offset_qam_search``, run with the earlier no-lock clear of
  4,096 blocks). At -0.1/T the Y frequency runs to the +1/(8T) limit, where
  the aid's residual aliases to +0.025/T, and stays there for the 3,500
  cycles of the test. The no-lock clear now resets to 1,536 blocks, and the
  search has not been run again at that value.
- The DC and AGC loops of the front end can oscillate for ``dc_shift`` or
  ``agc_shift`` below 2 because of their loop delays of 5 and 8 blocks. The
  limit is documented, not enforced.
- The pilot search can falsely lock on pilot-free data about once per 10,000
  pilot periods at the reset settings (lock count 4, S = 64). The false lock
  ends when the error window passes ERR_LIMIT.
- The timing acquisition time-out also counts after a lock was lost. A loss
  of timing lock without LOS that lasts ``TL_ACQ.TIMEOUT`` blocks (1,024 in
  the small build and 384 in the large build at reset) restarts timing and
  every loop behind the EB, as a relock does, and a shorter loss only raises
  the interrupt. After a start on a channel too noisy to acquire, or after
  such a loss, lock can take up to ``TL_ACQ.TIMEOUT`` blocks plus one
  acquisition from the moment the channel clears (42,419 and 50,673 symbols
  in the -3 dB runs of ``make sim-tlock`` and ``make sim-tlock96``, and
  27,346 and 26,675 symbols in their loss-and-return runs at a time-out of
  640 and 320 blocks).
- A DGD of half a symbol leaves the Gardner detector, summed over both
  polarizations, without slope, so the timing loop cannot lock there. The
  requirement asks for a quarter symbol.
- An error limit that a slipping loop does not reach (``PILOT_CTRL.ERR_LIMIT``
  63) leaves the reopen rule alone to take carrier lock down after a step
  beyond the plain loop's reach. Until it acts, 270 to 800 blocks after the
  step, the output is wrong while pilot lock in ``tuser`` and
  ``STATUS.CPR_LOCK`` stay set (9,626 X and 9,714 Y symbols,
  ``make cpr-event``). At the reset limit of 8 the pilot search drops
  lock first and the aid is re-armed.
- 16QAM needs three writes beyond the reset values (``MODE``, ``EQ_CONV`` and
  ``FOE_CTRL``), and a fourth in the small build (``CPR_REOPEN``
  0x04090200). Bring-up in ``doc/interface.rst`` lists them. The reset
  values suit QPSK. Shorter blind phases than the reset lengths leave seed 5
  of the BER setting with an unusable equalizer, so the bring-up keeps them
  and DD-LMS starts only some 3,300 cycles after the relock (Bring-up in
  ``doc/interface.rst``).
- During a 16QAM start-up the pilot lock can be found and lost again in the
  blind phases (five of eight large-build model seeds). The ``tuser`` lock
  bits show it. The pilot-loss interrupt and count are armed only once the
  equalizer has reached the last phase of its sequence, so they no longer
  report it.
- The tap-centroid feedback needs ``TL_CENT.CENT_SHIFT`` of 5 or more. At 4 a
  slowly moving DGD lost timing lock for about 800 cycles, and at 3 for good.
  The limit is documented, not enforced. A loss of lock longer than
  ``TL_ACQ.TIMEOUT`` blocks at such a setting now restarts the chain (384
  blocks in the large build at reset), which has not been run.
- With the whole-band CD set, the timing preload of QPSK seeds 1 and 3 at
  11.4 dB from reset missed (about 416 ppm for a 300 ppm channel), and they
  reached pilot lock only after the acquisition time-out. With the
  band-limited set no seed of ``make acq-sweep`` restarts timing.
- The inverse of the fibre response over the whole ADC band fits the
  64-sample overlap only up to 2.5 T^2. Above that, out-of-band noise wraps
  into output positions 0 to 12 and the last 13 of every CD block
  (``make sim-cd_wrap``, ``make sim-cd_wrap96``), so the specification's set
  is band-limited. It serves up to 4.07 T^2 (P = 32) and 4.02 T^2 (P = 96).
  The top-level scenarios at 1.5 and 2.5 T^2 still load the whole-band set.
- The band-limited CD set passes 0.005/T beyond the signal band. A larger
  carrier offset moves the signal's band edge into the taper, and this has
  not been measured. The BER setting runs at 0.001/T, while the estimator's
  range is 1/(8T).
- With the band-limited set the block ends still carry about -22 dB of error
  at 4.0 T^2 (``make sim-cd_wrap``), because the edge of the signal band
  spreads in time.
- Large-build timing margin is thin. In ``make timing-sweep96`` lock took up
  to 19,387 symbols at 500 ppm against the 20,000-symbol limit, and the lock
  detector reports lock after about 17,470 symbols.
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
- Ten of the twenty rows of Requests that meet in ``doc/interface.rst`` have
  no test: an interrupt event meeting a clearing write or an ``IRQ_ENABLE``
  write, a snapshot meeting a counter increment, an EB fill extreme or a
  relock, a tap snapshot meeting a tap update or an equalizer restart, LOS
  rising with a clearing write, a commit while LOS is set, and a relock right
  after LOS.
- The ``PILOT_LOSS`` arming edge and the rule that a start never sets
  ``PILOT_LOSS`` have no test. The EB fill minimum and maximum,
  ``SNAP_FE_IQ`` and ``SNAP_TL_METRIC`` are not checked at the top.
- The ``tuser`` pilot lock bits and ``STATUS.CPR_LOCK`` can be set while the
  equalizer is still in a blind phase. Only ``SNAP_EQ`` showing DD-LMS tells
  that the link is fully up.
- The 16QAM chain model is shown bit-exact with the RTL only at P = 96 up to
  pilot lock (``make sim-top_qam_bittrue96``), and the 16QAM penalty of
  ``make ber-sweep-16qam`` rests on that model.
- CI runs every test on the simulator of record but only the coverage set
  ``COV_TESTS`` on Verilator, so a fault that only Verilator would expose in
  the other tests is found only by ``make test-verilator``, outside CI. The
  large-build runs add no coverage data.
- The top-level slip tests force the slip by an exact quarter-turn step of
  the received carrier. In 16QAM the 2.5 T^2 dispersion compensation spreads
  the step, so up to 12 symbols before it may be wrong
  (``make sim-top_slip_qam``).
- The phase-noise burst tests (``make sim-top_pn_burst``,
  ``make sim-top_pn_burst96``) run one burst each, placed with
  ``make pn-burst-pick`` so that the walk within it turns the carrier by
  about a quarter. The CPR model of that scan and the RTL agree on these
  three, but no sweep of burst length or linewidth against the slip rate was
  run.
- The noise-only start lasts 1,500 clocks (48,000 symbols at P = 32), far
  shorter than a real outage. In that time the aid walked the X frequency
  to -0.12/T, near the limit, but the run does not reach the no-lock
  clear (4,096 blocks when it was run, 1,536 at reset now).
- Differential decoding has one enable (``PILOT_CTRL.DIFF_EN``) for both
  polarizations, not one per polarization.
- ``test_top_frontend`` checks the monitor against the interface
  specification's QPSK bounds, but on its own channel (1.5 T^2, a fixed
  rotation, lane skew and IQ imbalance, no DGD) at 16 dB only, not on the BER
  scenario for which the bounds are stated. Its loss-of-signal bound (a few
  cycles of interrupt delay) is the testbench's own.
- ``make monitor-accuracy`` with the aid at its reset values meets the bounds
  at 6 of 7 points. At the QPSK 10.0 dB point the SNR reading is off by
  -1.23 to +1.02 dB, outside the bounds.
- The QPSK acquisition sweep runs at 10.9 and 11.4 dB only, so the lowest
  SNR at which every seed acquires is known only to be 10.9 dB or less.
- ``TloopConfig.recommended()`` keeps ``acq_timeout`` at 0, so the timing
  tests other than ``sim-tacq``, the two noisy starts and the loss-and-return
  case of ``sim-tlock`` run without the acquisition time-out. The top-level tests run with its
  reset value, except ``test_top_cma_timeout`` (``make sim-top_startup``),
  which sets ``TL_ACQ.TIMEOUT`` to 0 because a time-out on its noisy start
  would restart the equalizer and clear the X restart count it checks.
- Formal proofs run at P = 4 only. Pilot flags, the stage-one search and the
  X/Y assignment are not proved, the pilot proof relies on the unit's own alive
  mask, and the register proof takes the CD bank in use as an input.
- Verilator counts procedural lines only, so datapath written as continuous
  assignments is barely measured by line coverage, and toggle and expression
  coverage are not measured. Arms that end in a ``return`` are excluded because
  Verilator 5.052 never counts them.
- The top-level step test runs at P = 32, QPSK and one seed only. The chain
  model's re-arm timing has not been compared with the RTL.
- The mutant proofs of M31 and M38 hold at P = 32, the smallest size their
  modules accept, and M40 at P = 4. The M40 proof takes 266 s of CPU time in
  ``make mutants-equiv``.
- Row M10 mutates a continuation line of a multi-line assertion, from a draw
  made before such lines were skipped. It stays in the table, as rows are only
  ever added.
- The bit-true comparison of the chain model with the RTL covers one QPSK
  scenario (``make sim-top_bittrue``) and the BER setting
  (``make sim-top_ber``) at P = 32, and the 16QAM start-up at P = 96 up to
  pilot lock (``make sim-top_qam_bittrue96``, long, not in CI). It takes the register block's outputs from
  the RTL and does not compare the error return or the NCO ports at their own
  nets.
