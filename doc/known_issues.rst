Known issues
============

Each entry gives the issue, its figure against the target, the reason and the
make target that shows it. Tests that fail today stay in the suite and are
named in ``dv/known_failures.txt``, so they run without failing CI.

Failing tests
-------------

- DPLL jitter penalty at the stated gains, small build
  (``test_cpr_targets.test_jitter_stated``, ``make sim-cpr_targets``, and
  ``make cpr-jitter``). At P = 32, Kp = 2^-4 and Ki = 2^-7 the penalty against
  the serial loop is 0.54, 0.48 and 3.25 dB at Aj = 0, 25 and 50 MHz on the
  bit-true model, and BER 1e-3 is not reached from 75 MHz on. The CI run
  measures 3.29 dB at 50 MHz. The target is 0.3 dB. At these settings the
  block-start phase moves by P*Kp = 2 times the block's mean error, a pole at
  -1 that the weak integral path barely damps, and no change inside the
  required structure moves it. With the aid disabled the figures agree within
  0.06 dB. At Kp = 2^-5, the small build's reset ``CPR_CTRL.KP_SHIFT``, the
  penalty is -0.11 to 0.41 dB up to 75 MHz and 2.41 dB at 100 MHz.
- DPLL capture without the frequency aid, small build
  (``test_cpr_targets.test_capture_aid_off``, ``make sim-cpr_targets``, and
  ``make cpr-capture AID_EN=0``). At the reference documents' settings
  (QPSK, Kp = 2^-4, Ki = 2^-7, L = 32, estimator off) with
  ``CPR_AID.AID_EN`` 0 the loop reaches BER 1e-3 at 0/T (10.51 dB) but at
  no offset from 0.025/T to 0.125/T of either sign by 16 dB, against the
  0.1/T target. Kp = 2^-5 and the large build do the same. The loop alone
  pulls in far less than 0.025/T (0.00275/T at the small build's reset
  gains, ``make cpr-reach``), which is why the design adds the aid. With the
  aid at its reset settings the capture is met, -0.125/T to +0.1/T at 10.51
  to 10.72 dB (``make cpr-capture``), so 0.1/T is captured only with the
  aid.
- RMS timing error after the odd-parity relock, large build
  (``test_tlock.test_relock_odd_parity``, ``make sim-tlock96``). The loop
  locks again after 17,563 symbols, but the RMS error after it is 0.0205 UI
  against the 2% UI target, and the bit-true model gives the same figure. The
  preload leaves about 0.045 UI of phase error, the loop rings once, and the
  measurement covers only 289 blocks. ``kp_shift`` 11 with ``ki_shift`` 11
  gives 0.0194 UI here but 0.0233 UI in ``test_timing.test_lock_500ppm``
  (``make sim-timing96``), and ``kp_shift`` 10 with ``ki_shift`` 10 leaves
  0.0205 UI. The reset gains stay at 11 and 10. The P = 32 run passes.
- Timing jitter at 1 MHz (``test_timing_sweep.test_sweep_300ppm_fast_jitter``,
  ``make timing-sweep``, long). With 0.05 UI of jitter at 1 MHz, ten times
  the mask at that frequency, the RMS error over 512 symbols stays above the
  0.05 UI lock bound until 212,063 symbols, 288 symbols before the end of
  the run, so the test fails on the lock time against 20,000 symbols and
  never reaches its 2% UI check. The 22-cycle loop delay amplifies jitter
  near 1 MHz. Every point of the mask passes (Measured targets, Timing
  recovery).
- One wrong symbol at +0.1/T (``test_top_offset96.test_top_offset_positive_large``,
  ``make sim-top_offset96``, and ``test_top_noise_start.test_top_noise_start``,
  ``make sim-top_noise_start``). One symbol of the 19,200 compared on X is
  wrong in each run at 16 dB, where the tests expect none. Both runs replay
  on the chain model bit for bit (``make sim-top_offset_record96``,
  ``make sim-top_noise_record``), and ``make cpr-event`` shows that no loop
  moves around the wrong symbols: the gate stays closed, the frequency holds
  0.1000/T within 0.00004/T, and no quarter turn, restart or clear changes.
  The CPR input symbol lies 44 to 55 degrees from the sent point, and the
  floating-point receiver also gets the large-build symbol wrong. The chain's
  decision SNR in the window, shortly after DD-LMS starts, is 13.3 to
  14.0 dB, with a non-Gaussian error tail. The error is channel noise. Over
  375,000 symbols per polarization after settling (P = 96) no error was seen
  at +/-0.1/T.
- One wrong symbol after a reopen relock (``test_top_step_rearm.test_top_step_reopen``,
  ``make sim-top_step``). After a step of 1.25 times the plain loop's reach
  at 16 dB with ``PILOT_CTRL.ERR_LIMIT`` 63, the reopen rule drops carrier
  lock 536 and 546 cycles after the step and the loop relocks 30 to 40 cycles
  later. One decision of 19,181 on X is then wrong where the test expects
  none. The run replays bit for bit (``make sim-top_step_record``), and
  ``make cpr-event`` shows the carrier loop settled but the equalizer, which
  adapted on wrong decisions while the loop slipped, 0.4 dB below a run with
  the new frequency from the start. The chain and the floating-point receiver
  decide the symbol right on that run. With the default error limit the same
  step relocks through the pilot-loss re-arm with no wrong symbol
  (``test_top_step_beyond_reach``).
- Aid gate under jitter in 16QAM at the bring-up values (``make cpr-gate-qam``,
  long, bit-true model). At P = 32, ``AID_SHIFT`` 4 and ``REOPEN_THRESH`` 512
  the gate changes state 88 and 94 times in 10^6 symbols under the jitter
  target at the stated gains, where the target is none. The slow average
  peaks at 946 to 1,203, above 512, because the loop slips under that jitter.
  At the reset threshold of 2048 it changes 12 and 14 times.
- Lock at 200 ppm in the determinant form at DGD 0.5
  (``timing_targets.test_grid_200ppm_3000khz_seed1_dgd0p5_det``,
  ``make timing-sweep DGD=0.5 FORM=det``, long). On seed 1 (states at 45
  degrees, 0.0017 UI of jitter at 3 MHz) the small build locks after 22,080
  symbols against 20,000, then holds 0.0129 UI with none lost. The 1 MHz
  point of the same seed locks after 15,872 symbols, every other point by
  14,718.
- Seeds 2 to 5 of the small build's grid and 2 and 3 of the large build's at
  DGD 0.5 were not run, and the whole-chain penalty at DGD 0.5 (+0.09 dB)
  rests on one seed run with the 8-block lag of the rate estimate that the
  16-block lag replaced (``make ber-sweep DGD=0.5 FORM=det BER_SEEDS=1``).
- ``test_tloop_det.test_reset_mid_traffic_trace`` at P = 96
  (``make sim-tloop_det96``, long). After a reset of 3 cycles in mid-traffic
  the trace form locks again with an RMS error of 0.0210 UI (mean -0.018 UI),
  the large build's thin margin at the reset gains described above.
- FD builds at the reset equalizer steps (``test_top_fd.test_top_fd_qpsk``,
  ``make sim-top_fd``). At P = 32, DGD 2.5 symbols at a random state of
  polarization, 16 dB and the determinant form, the timing loop locks about
  500 cycles after the relock, but the equalizer never leaves X-only CMA, so
  DD-LMS and pilot lock are not reached. The RTL equals the chain model bit
  for bit on the same bring-up (``test_top_fd.test_top_fd_bittrue``). On the
  chain model with the same channel, ``MU_CMA_SHIFT`` 9 keeps the X-only
  dispersion at a mean of about 10,100 over 139 updates (lowest 5,854),
  against ``CONV_THRESH`` 4096, with two X restarts and no DD-LMS. At step
  shift 11 the dispersion falls to a mean of 4,249 over the last 16 X-only
  updates, DD-LMS starts at update 95 and both pilots lock at cycle 3,084
  (``make fd-steps FD_STEPS="9 11"``, 5,000 cycles each). That margin is
  thin. The RTL run at step shift 11 with the bring-up's relock was still in
  X-only CMA 6,000 cycles after the commit
  (``test_top_fd_long.test_fd_steps_bittrue``, ``make sim-top_fd_long``,
  long). The reset steps and the dispersion test of the FD builds are a
  setting to revisit, not a fault of the RTL. The large build was not run to
  lock, and the other long FD runs (DGD 7.5 and 10, 16QAM, latency across
  reset, relock and mode change, the CD swap on an EB idle and the loss of
  signal) were not run.
- ``test_timing_dgd_trace.test_dgd_trace_300ppm_100khz``
  (``make sim-timing_dgd_trace`` and ``make sim-timing_dgd_trace96``, long).
  The trace form at DGD 0.5 never locks in either build, as expected of the
  release detector there: the two principal states cancel in the Gardner sum
  and in the spectral line, and the lock metric stays between 0.49 and 1.0.
- Surviving mutant M48 (``make mutants``). In ``svl_fdeq_stat`` the FIFO's
  empty flag reaches only the engine's underflow assertion, so no test can
  observe the fault. A miter of the module cannot hide that output, a proof
  at the level of ``svl_fdeq`` would need the whole unit synthesized, and
  both waivers are taken.

Frequency-domain builds and the determinant form
------------------------------------------------

- The targets of the FD builds are not measured: the whole-chain penalties
  at DGD 0.25 to 10 symbols, the timing targets at DGD 7.5, the 45 degree
  start over 20 seeds at DGD 0 and 7.5, the start-up time and the fastest
  rotation tracked. ``svl_fdeq`` alone converges at DGD 2.5 and 7.5 on the
  small build (``make sim-fdeq_converge``, long), and the chain does not yet
  lock at the reset steps (above).
- ``svl_fdeq`` has no synthesis as a whole unit and no layout. Its filter
  path at P = 96 has not been synthesized (7 GB at P = 32). The engine
  misses the clock by 66.3 ps at P = 32 and 87.2 ps at P = 96 on the operand
  select into a gradient product, in a run of the engine alone with the
  constraints of a sub-module (``make synth-unit UNIT=svl_fdeq_engine
  SYNTH_SDC=syn/svl_part.sdc``), and meets the layout estimate by 3 to
  10 ps. The filter path misses by 163 ps on paths
  from its coefficient port under the unit constraints and meets with the
  constraints of a sub-module (+61.8 ps). No FD netlist has been run from an
  unknown state.
- The spectrum FIFO of ``svl_fdeq`` (eight entries of 2N x 32 + 10 bits) maps
  to 179 register file macros at P = 32 and 357 at P = 96.
- The 15-tap equalizer (``svl_eq_adapt``) loads its working configuration
  when the error of a new epoch's first block returns, about 44 cycles after
  that block entered ``svl_cpr``. At P = 96 the commit-pending status clears
  about 48 cycles after it, so a commit written at once reaches ``cfg_i``
  only 4 cycles and one register access after the load. The order holds, but
  with that margin. The monitor decides the equalizer's last phase, which
  arms the pilot-loss interrupt, from the active format and ``DD_EN`` rather
  than from the equalizer's own copy, so for a few cycles after a commit the
  arming can follow the new values early.
- A 65-tap X filter can settle up to 32 taps from its centre tap, which
  leaves X and Y up to 32 symbols apart, and ``svl_pilot`` realigns at most
  15 in the FD builds. The pilot grids alone tell a distance only below S/2,
  and S can be 32, so a wider reach needs the PRBS windows of the two
  outputs to decide which pilot is the earlier one. Outputs more than 15
  symbols apart leave with their pilots on different lanes. No test places
  an FD filter that far off its centre from the channel.
- The error buffer of ``svl_fdeq`` holds one marked block. Twenty-seven or
  more idle cycles between steps k + 32 and k + 72 of a mark overwrite it,
  which an assertion reports. The EB never stalls that long.
- The determinant form makes ``svl_tloop`` 1,288,879 cells at P = 96 and
  460,942 at P = 32, because its tone-matrix products are built in every
  build (``make synth-unit UNIT=svl_tloop``). Both meet the clock.
- The FD unit tests drive the filter with X and Y exponents at most 8 apart
  of the 12 the spec allows, and no CPR FD test places a restart or a commit
  inside the four error cycles of a marked block, a case the spec leaves
  open. ``stat_o.updates`` of ``svl_fdeq`` is checked only in
  ``make sim-fdeq_epoch`` and, through ``SNAP_EQ``, in
  ``make sim-top_fd_epoch``.
- Line and branch coverage of the new RTL comes only from the Verilator runs
  of the coverage set (Coverage). ``cpr_fd`` and ``tloop_det`` are not in it.

Carrier recovery
----------------

- The 16QAM phase detector reads a residual of about a quarter turn per
  block at a fraction of its size (about a fifth at P = 96), so the aid gate
  can close on a 16QAM false lock while the slow average stays low. In the
  large build one such lock lasted 9,743 blocks after a re-arm
  (``make cpr-gate``), 16QAM steps beyond the plain loop's reach end off the
  step in 3 to 5 of 12 runs per build (``make cpr-step``, no pilots), and the
  float model's pull-in at 19.4 dB can settle 0.0029 cycles per symbol off
  (``python3 dv/model/dpll_float.py``). The small build's 16QAM bring-up lowers the reopen
  threshold to 512 for this reason.
- The reset ``CPR_AID.AID_SHIFT`` of 3 suits QPSK only. In 16QAM a noisy
  wrapped lane difference moves the frequency by 0.001/T five blocks later,
  so the small build's 16QAM bring-up sets ``AID_SHIFT`` 4
  (``make cpr-replay``, ``make acq-sweep-16qam``).
- The plain loop's pull-in reach is 0.00275/T in the small build and
  0.0008/T in the large build (``make cpr-reach``). The close threshold
  ``CPR_AID.THRESH`` 1049 (about 0.001/T) lies above the large build's reach.
- The aid costs 0.07 dB at Kp = 2^-5 and 25 MHz and 0.14 dB in the large
  build at Aj = 0 (``make cpr-jitter``), from acquisitions near 9.5 dB where
  the gate closes late or the pull-in leaves a slip in the measured window.
- The serial reference loop at Kp = 0.12, Ki = 0.001 pulls in +/-0.1/T more
  slowly than the sweep's 20,000-symbol acquisition, so the jitter penalty is
  measured against a reference that itself misses the capture target
  (``make cpr-capture``).
- Large build at the small build's bandwidth (Kp = 2^-6, ``ki_shift`` 8):
  capture of +/-0.1/T at 9.78 to 9.99 dB and a jitter penalty of -0.02,
  -0.06, 0.18 and 2.36 dB at Aj = 0, 25, 50 and 75 MHz, with no BER 1e-3 at
  100 MHz, against 0.3 dB (``make cpr-capture``, ``make cpr-jitter``).
- 16QAM with the estimator off captures +/-0.08/T
  (``make sim-top_offset_qam_search``). At -0.1/T the Y frequency runs to the
  +1/(8T) limit, where the aid's residual aliases to +0.025/T. The search ran
  with ``NOLOCK_BLOCKS`` at 4,096 and has not been run at its reset value of
  1,536.
- With ``PILOT_CTRL.ERR_LIMIT`` 63 the reopen rule alone takes carrier lock
  down after a step beyond the reach. Until it acts, 270 to 800 blocks after
  the step, the output is wrong while pilot lock and ``STATUS.CPR_LOCK`` stay
  set (``make cpr-event``). At the reset limit of 8 the pilot search drops
  lock first and the aid is re-armed.
- The integral path ramps with the frequency of three blocks earlier, which
  costs 0.23 dB of extra peaking at P = 32 and Kp = 2^-5 in the float model
  (``python3 dv/model/dpll_float.py``). The aid reaches the frequency five blocks after the
  block it measures, at 0.75 times its nominal gain in the large build.
  Changing l between epochs uses one integral sum twice or skips one. The
  frequency can pass the +/-1/(8T) clamp by one integral step plus one aid
  increment, and the next update then starts from the limit.

Timing recovery
---------------

- Large-build timing margin is thin. In ``make timing-sweep96`` lock took up
  to 19,387 symbols at 500 ppm against the 20,000-symbol limit, and the lock
  detector reports lock after about 17,470 symbols.
- The acquisition time-out also counts after a loss of lock. A loss without
  LOS that lasts ``TL_ACQ.TIMEOUT`` blocks (1,024 small, 384 large at reset)
  restarts every loop behind the EB, and lock can then take up to that time
  plus one acquisition (42,419 and 50,673 symbols after the clear in the
  -3 dB runs of ``make sim-tlock`` and ``make sim-tlock96``).
- ``TL_CENT.CENT_SHIFT`` must be 5 or more, or a slowly moving DGD can drop
  timing lock. The limit is documented, not enforced, and a setting below it
  with the time-out active has not been run.
- A DGD of half a symbol leaves the Gardner detector, summed over both
  polarizations, without slope. The requirement asks for a quarter symbol.
- The NCO step is at least 1, so a far end at or faster than the nominal rate
  sits on the zero clamp.
- With the whole-band CD set at 4.0 T^2 the timing preload of QPSK seeds 1
  and 3 at 11.4 dB missed (about 416 ppm for a 300 ppm channel), and they
  locked only after the acquisition time-out. With the band-limited set no
  seed of ``make acq-sweep`` restarts timing.
- Timing acquisition needs the dispersion compensated. After reset the CD
  unit is in bypass, so on a dispersive link a relock must follow the first
  coefficient commit.

Other units
-----------

- Two start-ups of the small build that ``make xy-sweep`` ran did not reach
  both pilot locks within 6,000 cycles, with the equalizer in DD-LMS and its
  taps centred: lane skews of 31, 0, 24 and 7 samples compensated through
  ``FE_DESKEW`` (2 of 6 seeds lock one pilot search only, ``XY_SKEW=31,0,24,7``)
  and ``EQ_CTRL.MU_CMA_SHIFT`` 10 at 500 ppm (seeds 3, 4, 6 and 8 of 8 lock
  neither, ``XY_MU_CMA=10 XY_PPM=500``). Their cause has not been found.
- At ``EQ_CTRL.MU_CMA_SHIFT`` 10 and 500 ppm without skew (the case of
  ``sim-top_xy_pol``), seed 4 of ``make xy-pol-sweep`` stays in X-only CMA
  through 12,000 cycles with ten X restarts, because its X output never
  passes the dispersion test at that step. No lock is shown. The other 15
  small-build seeds and the 12 large-build seeds end with each output on its
  own tributary.
- A correlated update seeds Y from X whatever state X is in. A Y output that
  has separated while X has not is therefore taken off its tributary by the
  re-seed, and the start-up goes on from there. No seed of the sweeps ends
  that way.
- The whole-band inverse of the fibre fits the 64-sample overlap only up to
  2.5 T^2, so the specification's CD set is band-limited. It serves up to
  4.07 T^2 (P = 32) and 4.02 T^2 (P = 96), and at 4.0 T^2 its block ends
  still carry about -22 dB of error, within the -18 dB limit
  (``make sim-cd_wrap``, ``make sim-cd_wrap96``). The set passes 0.005/T
  beyond the signal band, and a larger carrier offset has not been measured
  with it. The top-level scenarios at 1.5 and 2.5 T^2 load the whole-band
  set.
- The DC and AGC loops of the front end can oscillate for ``dc_shift`` or
  ``agc_shift`` below 2. The limit is documented, not enforced.
- The pilot search can falsely lock on pilot-free data about once per 10,000
  pilot periods at the reset settings (lock count 4, S = 64), until the error
  window passes ``ERR_LIMIT``.
- Differential decoding has one enable (``PILOT_CTRL.DIFF_EN``) for both
  polarizations.
- If the equalizer input stalls longer than the EB ever allows, a waiting tap
  update is forced in early and results then depend on where the idles fall.
- The frequency estimator's precision depends on its window. A run at
  ``WIN_LOG2`` 2 and ``AVG_SHIFT`` 3 and 12 dB showed a worst error of
  0.003/T, where ``make sim-foe_offset`` allows 0.002/T at ``WIN_LOG2`` 4 and
  ``AVG_SHIFT`` 4.
- 16QAM needs writes beyond the reset values (Interface specification,
  Bring-up). Shorter blind phases than the reset lengths left seed 5 of the
  BER setting with an unusable equalizer, so the bring-up keeps the reset
  lengths and DD-LMS starts some 3,300 cycles after the relock.
  ``make startup-16qam-short`` runs that seed in CI.
- During a 16QAM start-up the pilot lock can be found and lost again in the
  blind phases (five of eight large-build model seeds). The ``tuser`` lock
  bits and ``STATUS.CPR_LOCK`` show it, while the pilot-loss interrupt and
  count are armed only from the last equalizer phase. Only ``SNAP_EQ``
  showing DD-LMS tells that the link is fully up.

Synthesis and layout
--------------------

- svl_cpr at P = 32 meets the clock only when synthesis aims at 2,750 ps
  (+64.9 ps report slack, ``make synth-unit UNIT=svl_cpr P=32
  SYNTH_PERIOD=2750``). Aimed at the clock itself it misses by 317 ps on a
  carry chain of about 50 full adders from the frequency into the phase
  register. ``make synth`` builds both builds' svl_cpr rows for 2,750 ps.
- svl_foe meets the clock only when synthesis aims at 2,750 ps (+119.1 ps
  at P = 32, ``make synth-unit UNIT=svl_foe P=32 SYNTH_PERIOD=2750``, and
  +124.6 ps at P = 96, ``make synth-part P=96 RUN=svl_foe``). Aimed at the
  clock itself it misses by 42.7 ps at P = 32 on the adder of the estimate
  difference and by 93.4 ps at P = 96 on the differential products. ``make
  synth`` builds both builds' svl_foe rows for 2,750 ps.
- ``make boundary-check`` covers every unit of the small build and
  ``svl_regs`` at P = 96, not ``svl_fdeq`` nor the other units at P = 96. It
  finds a path that crosses a unit from an input port to an output port, and
  a reset or tag pin not driven from a register. It does not find an output
  that leaves a register through deep logic into a receiver whose input also
  passes logic before its first register, where the 625 ps budgets of both
  runs still do not add up. No such boundary is known, but none was
  searched for.
- svl_cpr at P = 96 has not been synthesized as one unit, because the run
  ran out of memory. Its parts meet the clock at 2,750 ps (``make synth
  P=96``).
- The whole design has not been synthesized as one run. At P = 96 the
  bottom-up build meets the clock on every row, with 22,082,020
  cells and 208 macros (``make synth P=96``). Most of its rows were synthesized before
  the last logic change to ``svl_pkg``, which only the carrier recovery reads, and
  were not run again. The svl_tloop row predates the acquisition time-out,
  and the new RTL gives +58.2 ps (``make synth-unit UNIT=svl_tloop P=96``).
  svl_eq at P = 96 is judged by its parts (Synthesis and timing).
- ``svl_fe``, ``svl_cd``, ``svl_eq`` and ``svl_cpr`` are laid out by their
  sub-modules, and the logic between the sub-modules has no passing layout
  (``make pnr``). ``svl_eq_fir`` is laid out at 4 symbols, and
  ``svl_cd_cmul`` and ``svl_cd_coef`` at their small-build size.
- Layout over hard blocks was tried and its scripts are removed. svl_fe over
  hard blocks routed with 0 DRC and met setup and hold at WC and BC, but the
  grid reached none of its 26 block supply pins after two attempts. svl_cpr
  over its blocks stopped in global placement. svl_cd and svl_eq were not
  tried.
- The blocks laid out before the second hold pass of the shared layout
  settings were not laid out again.
- The routed ``svl_cpr_dpll`` is not proved equal to its RTL (no answer in
  3000 s, ``make pnr-equiv RUN=svl_cpr_dpll_P32``). The routed
  ``svl_cpr_vv`` at P = 32 is proved against its synthesized netlist, but
  that netlist against the RTL gave no answer in 1800 s. The second steps of
  ``svl_interp``, ``svl_eq_fir`` and ``svl_cpr_rotate`` were not run on a
  planted fault.
- No top-level test runs on a netlist of the whole design, which would need
  130 to 145 GB in simulation (17 to 19 kB a cell, ``make sim-timing_gate
  GATE_NETLIST=synth``). Unit tests of ``svl_cd``, ``svl_eq`` and
  ``svl_cpr`` are not run on netlists (17 to 48 GB). Their reset checks rest
  on the sub-modules that drive their status.

Verification gaps
-----------------

- At 10 dB from reset the chain locked 1,706 to 6,126 cycles after reset in
  the offset-edge sweep (``make foe-edge-sweep``), and ``sim-top_foe_edge``
  polls for lock up to cycle 6,000. A seed that locks later fails that test
  on its lock time, not on the estimate. No target bounds the lock time of
  the whole chain.
- CI time. The budget is 10,000 s of CPU for the whole ``.ci/run``. The run
  on ``93f6210`` used 6,622 s (20:21 on 8 cores), and the one on
  ``1e51415`` 12,054 s (28:31) with 19 fewer test results. We have not
  found what makes the two differ by more than the tests they run, so the
  margin of the budget is not known.

- The 20-seed 45 degree start runs on the model in CI with three seeds on
  the RTL (``make sim-eq45``). The 20 RTL seeds run in
  ``make sim-eq45_sweep`` outside CI.
- No test runs V&V enabled at a 0.1/T offset with the estimator off.
- Ten of the twenty rows of Interface specification, Requests that meet,
  have no test: an interrupt event meeting a clearing write or an
  ``IRQ_ENABLE`` write, a snapshot meeting a counter increment, an EB fill
  extreme or a relock, a tap snapshot meeting a tap update or an equalizer
  restart, LOS rising with a clearing write, a commit while LOS is set, and a
  relock right after LOS.
- The ``PILOT_LOSS`` arming edge and the rule that a start never sets
  ``PILOT_LOSS`` have no test. The EB fill minimum and maximum,
  ``SNAP_FE_IQ`` and ``SNAP_TL_METRIC`` are not checked at the top.
- The 16QAM chain model is shown bit-exact with the RTL only at P = 96 up to
  pilot lock (``make sim-top_qam_bittrue96``), and the 16QAM penalty of
  ``make ber-sweep-16qam`` rests on that model. The bit-true comparisons take
  the register block's outputs from the RTL and do not compare the error
  return or the NCO ports at their own nets.
- CI runs only ``COV_TESTS`` on Verilator, so a fault that only Verilator
  would expose in the other tests is found only by ``make test-verilator``.
  The large-build runs add no coverage data.
- The slip tests force a slip by an exact quarter-turn step of the received
  carrier. In 16QAM the 2.5 T^2 compensation spreads the step, so up to 12
  symbols before it may be wrong (``make sim-top_slip_qam``).
- The phase-noise burst tests run one burst each, placed with
  ``make pn-burst-pick``. No sweep of burst length or linewidth against the
  slip rate was run.
- The noise-only start lasts 1,500 clocks, far shorter than a real outage,
  and does not reach the no-lock clear (``make sim-top_noise_start``).
- ``test_top_frontend`` checks the monitor against the QPSK bounds on its own
  channel at 16 dB, not on the BER setting for which the bounds are stated,
  and its loss-of-signal bound is the testbench's own. ``make
  monitor-accuracy`` meets the bounds at 6 of 7 points. At the QPSK 10.0 dB
  point the SNR reading is off by -1.23 to +1.02 dB.
- The QPSK acquisition sweep runs at 10.9 and 11.4 dB only
  (``make acq-sweep``).
- ``TloopConfig.recommended()`` keeps ``acq_timeout`` at 0, so the timing unit
  tests other than ``sim-tacq``, the two noisy starts and the loss-and-return
  case of ``sim-tlock`` run without the acquisition time-out.
  ``test_top_cma_timeout`` also sets ``TL_ACQ.TIMEOUT`` to 0, because a
  time-out would clear the X restart count it checks.
- The top-level step test runs at P = 32, QPSK and one seed only, and the
  chain model's re-arm timing has not been compared with the RTL.
- Formal proofs run at P = 4 only. Pilot flags, the stage-one search and the
  X/Y assignment are not proved, the pilot proof relies on the unit's own
  alive mask, and the register proof takes the CD bank in use as an input
  (``make formal``).
- Verilator counts procedural lines only, so datapath written as continuous
  assignments is barely measured by line coverage, and toggle and expression
  coverage are not measured. Arms that end in a ``return`` are excluded
  because Verilator 5.052 never counts them (``make coverage-report``).
- The mutant proofs of M31 and M38 hold at P = 32 and that of M40 at P = 4
  (``make mutants-equiv``). Row M10 mutates a continuation line of a
  multi-line assertion. It stays in the table, as rows are only ever added.
