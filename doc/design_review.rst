Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second pass over the plan added the cases from R13
on, a review of the CPR's frequency-aided pull-in added R19 to R21, and a
review of its integral path and aid gate added R22 to R25, and a review of the
frequency-domain equalizer and the determinant form of the timing detector
added R26 to R30. Two faults found in the laid-out design added R31 and
R32. Each
row gives the failing case, its severity, the fix and the test or run that
covers it. A case marked open has no passing test today and is listed in the
known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - An EB idle cycle between two blocks. History and lookahead registers that
       load every cycle take in the idle bus, so results depend on where idles
       fall, and a V&V error can leave a permanent quadrant slip. Holding a
       block for its lookahead instead shifts its latency and misaligns the
       equalizer error with its stored input.
     - high
     - History registers load on valid only. Lookahead stages wait one fixed
       extra cycle and take the next valid block from whichever of the next two
       cycles is valid. The EB never emits two idles in a row and idles are at
       least 2P cycles apart.
     - EB assertions and ``make sim-timing`` (idle spacing);
       ``test_idle_invariance`` in ``make sim-eq``, ``make sim-foe``
       and ``make sim-cpr``
   * - R2
     - 500 ppm with a 20 to 30 cycle timing loop delay. The offset is 6 to 9
       times the loop's lock-in range, so pull-in by slipping takes several
       hundred thousand symbols and every slip loses or repeats a symbol.
     - high
     - Frequency-aided acquisition. A feedforward spectral-line estimator on
       the CD output preloads the loop integrator and the NCO phase, then the
       Gardner loop tracks.
     - ``test_lock_100ppm``, ``test_lock_300ppm``, ``test_lock_500ppm`` in
       ``make sim-timing`` and ``make sim-tlock``; the 75-point grid of
       ``make timing-sweep`` (long)
   * - R3
     - The integral path built from the reference paper's per-lane errors needs
       prefix, wrap, sum, accumulate and per-lane ramp in one cycle for l = 1.
     - high
     - The integral error sum is a constant-weight tree of the loop's own
       registered lane errors, and the integral phase enters the loop subtract
       as carry-save operands.
     - ``test_bit_true_l1``, ``test_bit_true_l2`` in ``make sim-cpr``
   * - R4
     - Small build at Kp = 2^-4 and P = 32. The block recursion is
       e(b+1) = (1 - P*Kp) e(b) = -e(b), a pole at -1, and at BER 1e-3 the
       block-start phase error reaches about 0.47 rad RMS with quadrant slips.
     - high
     - None inside the required structure. Listed in the known issues, measured
       at the stated settings and at Kp = 2^-5. The large build uses Kp = 2^-6
       with Ki rescaled.
     - open: ``test_jitter_stated`` in ``make sim-cpr_targets`` fails as
       predicted (listed). ``test_capture`` in ``make sim-cpr`` and
       ``test_capture_stated`` in ``make sim-cpr_targets`` pass only because
       the frequency aid is on. With ``CPR_AID.AID_EN`` 0 the loop captures
       no offset from 0.025/T on, and ``test_capture_aid_off`` in
       ``make sim-cpr_targets`` fails (listed). The sweeps
       ``make cpr-capture``, ``make cpr-capture AID_EN=0`` and
       ``make cpr-jitter`` report the stated settings and Kp = 2^-5
   * - R5
     - The single-cycle proportional loop at P = 96 built lane by lane takes
       about 2.65 ns plus register overhead.
     - medium
     - Compare-and-count form, A - P*psi' + 2^W*B, with A a cycle ahead and B a
       popcount of narrow compares.
     - synthesis of the loop alone at P = 96 (Synthesis and timing)
   * - R6
     - An equalizer window of x[2j-14 .. 2j] puts tap 7 on a midpoint, so X
       converges on tap 6 or 8, Y lands on the other, and the outputs end one
       symbol apart while the summed centroid cancels.
     - high
     - Window x[2j-13 .. 2j+1] with tap 7 on the symbol centre, tap parity in
       the specification, centroid from the X filters, X/Y realignment in the
       pilot delay line.
     - ``make sim-eq_cma`` and ``make sim-top`` (both outputs
       aligned with their tributaries); ``make sim-top_polmap`` (X and Y
       exchanged, Y skewed by -2, 0 and +2 symbols)
   * - R7
     - CMA starting at exactly 45 degree equal-power mixing sits on a saddle,
       so a fixed X-only phase can end with X still mixed and both outputs
       locked to one polarization.
     - high
     - X-only phase ends on a dispersion convergence test with a timeout and a
       perturbed restart. An X/Y correlation guard in every phase after the
       Y seed re-seeds Y.
     - ``test_cma_45`` in ``make sim-eq45`` (20 seeds on the model, three
       of them bit for bit on the RTL); ``test_top_45_degrees`` and
       ``test_top_reseed`` in ``make sim-top_startup``; 20 RTL seeds in
       ``make sim-eq45_sweep`` (long)
   * - R8
     - A frequency offset of 0.124/T. A quarter of the window angles wrap to
       the opposite sign at 12 dB, and a leaky average of angles settles near
       0.06/T.
     - high
     - The smoothed estimate is an unwrapped accumulator of 4*dw updated by the
       wrapped difference.
     - ``make sim-foe`` and ``make sim-foe_offset`` at
       +/-(1/8 - 0.002)/T with frequency jitter
   * - R9
     - CD bypass without bulk delay against a dispersion set with about 32
       samples of delay. Toggling bypass or swapping sets repeats or drops 32
       samples and moves the pilot grid.
     - medium
     - Every coefficient set and bypass carry the same 32-sample bulk delay.
     - ``make sim-cd`` (bypass and bank swaps in traffic, stream
       continuity); ``make sim-top_bittrue`` (swap at the top);
       ``make sim-top_gaps`` (a swap commit landing on an EB idle cycle)
   * - R10
     - A one-cycle commit switches units at different pipeline depths, so
       blocks recovered under one format get LLRs of the other.
     - medium
     - Configuration epoch travelling with the data, units switching on the
       first block of the new epoch, format in tuser, a new commit refused
       until the previous epoch drains.
     - ``make sim-regs`` (commit atomicity, commit while pending);
       ``make sim-top`` (format switch exactly at the epoch);
       ``test_top_mode_switch`` in ``make sim-top_qam`` (QPSK to 16QAM and
       back under traffic)
   * - R11
     - V&V at 0.1/T offset with the estimator off. The fourth power turns 2.51
       rad per symbol, the window sum drops 34.5 dB and flips sign, and V&V
       adds a pi/4 error.
     - medium
     - V&V must be disabled whenever the estimator is off. N = 0 is not a
       bypass. The DPLL targets run with V&V disabled.
     - open: ``test_capture`` in ``make sim-cpr`` runs with V&V off, and no
       test runs V&V enabled at 0.1/T
   * - R12
     - A pilot delay of ceil(256/P) + 3 leaves no cycle for an idle between
       pilots, and the latency table disagreed with the formula by one.
     - medium
     - Delay ceil(256/P) + 6, so that an idle fits and a slip reaches back a
       full pilot period at every spacing. Latency 137 cycles small and 132
       large.
     - ``make sim-top`` (latency per unit and in all against the
       LATENCY register); ``make sim-top96`` and ``make sim-top_gaps``
       (latency across relock, mode change and reset);
       ``make sim-top_slip_idle`` (a slip at S = 256 confirmed across an EB
       idle, corrected up to its first pilot, latency unchanged);
       ``make sim-top_slip_reach`` and ``make sim-top_slip_reach96`` (S = 256
       and a spacing not a multiple of P)
   * - R13
     - The frequency estimator can settle 1/(4T) off. One noisy window that
       wraps to the opposite sign drives the unwrapped estimate to the
       neighbouring alias, V&V and the DPLL see nothing modulo 90 degrees, and
       pilots at S = 32 still lock.
     - high
     - The estimator waits until the equalizer output is usable, acquires the
       offset as the angle of complex window averages, loads the estimate once
       and only then tracks it unwrapped.
     - ``make sim-foe_offset`` at +/-(1/8 - 0.002)/T with jitter
   * - R14
     - Exchanged X and Y polarizations go undetected. CMA has no preference
       between tributaries, and both pilot seeds are phases of one PRBS, so
       the FEC receives Y data in the X slots.
     - high
     - The Y pilot sequence is the X sequence advanced by 256 bits, so the
       pilot search can tell each output's tributary and exchange them in the
       pilot delay line. See the pilot specification.
     - ``make sim-pilot`` and ``make sim-pilot_sync`` (searches
       with X and Y exchanged)
   * - R15
     - A coefficient write soon after a swap commit lands in the bank that the
       multiplier still uses, or in the new bank after its switch.
     - high
     - Coefficient writes are refused with PSLVERR from the swap commit until
       the multiplier has switched banks, shown in STATUS.SWAP_PENDING.
     - ``make sim-regs`` (coefficient writes during a swap);
       ``make sim-cd`` (writes racing the swap at the unit)
   * - R16
     - With l = 1 the integral term of block b+1 needs block b's errors in the
       cycle in which they are first summed, and A for block b+1 is formed a
       cycle earlier.
     - high
     - Each block's lane errors use the integral frequency of three blocks
       earlier, corrected linearly to the previous block's, so the loop cycle
       never waits for the newest error sum. The CPR specification states which
       block's errors each block uses.
     - ``test_bit_true_l1`` in ``make sim-cpr``; the loop met timing
       alone at P = 96 in synthesis
   * - R17
     - At two samples per symbol the square-law timing line is real, so it
       gives no phasor and no rate estimate.
     - high
     - A quadrature arm, the block sum of (-1)^k Re(x_k conj(x_{k+1})), forms
       the imaginary part.
     - ``test_lock_500ppm`` in ``make sim-timing``
   * - R18
     - The timing preload ignores the EB write parity, so after an odd number
       of skips the loop can start half a symbol off, at Gardner's unstable
       null.
     - high
     - The EB write parity adds half a symbol to the preloaded phase when odd.
     - ``test_loop_bittrue`` and ``test_restart_relock`` in
       ``make sim-timing``; ``test_relock_odd_parity`` in ``make sim-tlock``
       (at P = 96 it misses the RMS target by 0.05% UI, listed)
   * - R19
     - Registering the integral sum and forming the lane ramp a stage ahead,
       read literally, delays block b's integral sum to block b+2 or b+3, so
       L = 32 at P = 32 becomes 64 or 96. With the reference scaling the loop
       at l = 2 then has a root pair at about 1.21 and diverges.
     - high
     - l = 1 is kept in the small build. The newest integral step enters the
       next block's phase and lane sums as carry-save operands with no
       carry-propagate add between, and only older frequency terms are formed
       a stage ahead. The CPR specification gives the integral path cycle by
       cycle.
     - ``test_integral_impulse`` in ``make sim-cpr_aid`` and
       ``make sim-cpr_aid96`` (an error impulse in block b first moves the
       lane phases in block b+1 at l = 1 and b+2 at l = 2, bit for bit with
       the model, at both builds); ``test_bit_true_l1`` and
       ``test_bit_true_l2`` in ``make sim-cpr`` and ``make sim-cpr96``
   * - R20
     - A lock measure on the block mean of the squared wrapped error reads
       about 0.16 rad^2 when locked at the stated gains and about 0.21 when
       sweeping, so any threshold either never turns the aid off or toggles
       it every few tens of blocks.
     - high
     - The aid is gated by its own block-averaged output, the measured
       residual frequency, below a threshold for a count of blocks, with
       hysteresis.
     - ``test_aid_transitions`` in ``make sim-cpr_aid`` and
       ``make sim-cpr_aid96`` (QPSK at 11.4 dB, gate changes after lock
       counted on the unit and on 120,000 symbols of the model, none
       allowed); ``make cpr-capture`` at the stated gains, at Kp = 2^-5 and
       in the large build; ``make cpr-aid`` (gate changes at 10 dB, where the
       gate still opens again after lock in the small build)
   * - R21
     - Noise above the LOS threshold without a signal for about 1 ms. The aid
       random-walks the frequency over the whole range. A wrapped frequency
       can settle at a quarter turn per symbol, where lock is reported and
       pilots still agree while the data is wrong. A saturated one can stick
       on the rail.
     - high
     - The DPLL frequency saturates at +/-1/(8T) and never wraps. The
       frequency and the aid are cleared and the aid re-armed on every
       restart (relock, loss of signal, timing acquisition restart) and after
       a programmable count of blocks without CPR lock.
     - ``test_frequency_rail``, ``test_relock_during_acquisition``,
       ``test_nolock_timeout`` and ``test_epoch_during_acquisition`` in
       ``make sim-cpr_aid`` and ``make sim-cpr_aid96``. The top-level case
       (noise alone, then the far end at +0.1/T with the estimator off) is
       ``make sim-top_noise_start``, a known failure with one wrong symbol
       after lock, and its noise lasts 1,500 clocks rather than 1 ms.
   * - R22
     - If the lane terms that form the integral sum carry the fraction bits of
       the newest integral step, the sum's LSB moves down by the Ki shift
       every block and no register width keeps the alignment exact.
       Truncating the two halves of a carry-save pair separately then differs
       from truncating their sum by one LSB in about half the blocks, so the
       model cannot be bit-true. A mean over 96 lanes is no shift at all.
     - high
     - The integral sum is formed from the compare-and-count lane terms at the
       lane-phase LSB, before the newest step reaches the lane phases, so the
       pair always has 16 fraction bits. The frequency carries those bits plus
       the largest Ki shift and M, so each half is shifted without loss. The
       block sum is scaled by 2^-M in both builds.
     - ``test_random_errors_shift_limits`` in ``make sim-cpr_gate`` and
       ``make sim-cpr_gate96`` (uniform random lane errors, ``ki_shift`` 0 and
       31, ``aid_shift`` 0 and 15, l = 1 and 2 on both builds, bit for bit
       with the model); ``test_bit_true_l1`` and ``test_bit_true_l2`` in
       ``make sim-cpr`` and ``make sim-cpr96``
   * - R23
     - A frequency step after lock beyond the plain loop's reach but below the
       reopen threshold (large build, 150 MHz, 0.0049/T against a 0.005/T
       threshold) makes the loop slip without end while CPR lock stays set,
       so the no-lock clear never starts and the output stays wrong until
       software relocks.
     - high
     - The reopen threshold is set below the plain loop's measured pull-in
       reach in each build, and a loss of pilot lock also re-arms the aid.
     - ``make cpr-reach`` (reach per build) and ``make cpr-step`` (steps of
       1.05, 1.25 and 2 times the reach after lock reopen the gate and the
       loop relocks, bit-true model); ``test_step_beyond_reach_reopens`` and
       ``test_pilot_loss_rearm`` in ``make sim-cpr_gate`` and
       ``make sim-cpr_gate96``; at the top ``make sim-top_step`` (P = 32,
       QPSK, 16 dB, a step of 1.25 times the reach after lock):
       ``test_top_step_beyond_reach`` relocks through the pilot-loss re-arm
       with the data right from the first pilot after relock, and
       ``test_top_step_reopen`` (``ERR_LIMIT`` 63) relocks through the reopen
       rule but has one wrong symbol after relock (known issues).
   * - R24
     - The lane ramp of block b+2 is formed a stage later from the registered
       frequency, so it turns with F(b) while its start phase already holds
       P*Ki*E(b), and the phase jumps at every block end.
     - medium
     - The integral pair has four consumers in the cycle after the loop
       cycle, all with the same frequency: the next block's lane sums, the
       start-phase sum, the frequency update and the lane ramp stage.
     - ``test_impulse_start_and_ramp`` in ``make sim-cpr_gate`` and
       ``make sim-cpr_gate96`` (an integral impulse in block b turns every
       lane m of block b+1 by m*du and moves the start phase of block b+2 by
       exactly P*du, at l = 1 and l = 2; the unit's output phases follow the
       floating-point loop within 0.02 rad)
   * - R25
     - The slow average of the reopen rule keeps the pull-in's residual when
       the gate closes (about 0.0087/T after a pull-in from 0.1/T with 2^8
       blocks), so it stays above a 0.004/T reopen threshold for about 200
       blocks and reopens the gate at zero residual. A relock or restart does
       the same.
     - medium
     - The slow average runs only while the gate is closed, and it and the
       reopen count are preset to zero whenever the gate closes or the aid is
       re-armed.
     - ``test_capture_relock_no_reopen`` in ``make sim-cpr_gate`` and
       ``make sim-cpr_gate96`` (capture from +/-0.1/T at 11.4 dB, a restart
       and a second capture, no reopen, bit for bit with the model);
       ``make cpr-gate`` (10^6 symbols after the capture with no reopen,
       QPSK and 16QAM, both builds, also after a restart, a pilot-loss re-arm
       and under frequency jitter)
   * - R26
     - DGD of 7.5 symbols with the principal states on X and Y. X-only CMA
       keeps one state on tap 32 and the conjugate-reversed seed mirrors Y
       about tap 32, so Y carries the other state 7 or 8 symbols later. A
       realignment of +/-2 symbols pairs X symbol k with Y symbol k+7 or k+8
       in every beat. The skew can reach the whole DGD plus one symbol.
     - high
     - In the FD builds ``svl_pilot`` realigns X and Y by up to +/-15
       symbols, the largest reach unambiguous for S >= 32, with one more
       cycle of pilot delay. The 15-tap builds realign by up to +/-7.
     - ``test_skew_realignment`` and ``test_skew_beyond_reach`` in
       ``make sim-pilot_fd`` and ``make sim-pilot_fd96`` (every skew from 1
       to 15 symbols, late and early in turn, realigned, and +/-16 left
       apart); the top-level FD tests (Test plan)
   * - R27
     - After reset the taps are start spikes but unreset coefficient banks
       hold power-up contents until the first new bank, and updates marked
       in that window carry that filter's errors into the start taps. After
       a relock the X-only phase filters with the old converged Y filters.
     - high
     - Reset and every start of the taps load both banks in the same cycle
       with the start transform (cross filters zero). Any other tap write
       starts a new update epoch and holds marking until a third pass has
       put the new taps in the active bank.
     - ``test_start_spike``, ``test_reset_alone`` and
       ``test_reset_mid_traffic`` in ``make sim-fdeq_filt``; ``test_reset``,
       ``test_relock`` (restart after convergence gives the spike's outputs)
       and ``test_tap_access_during_update`` in ``make sim-fdeq``. A netlist
       run from an unknown state is open (known issues).
   * - R28
     - The X-only tap centroid fights the determinant detector. At DGD 0.5
       with the states on X and Y it leaves a standing centroid of half a
       sample, and at DGD 7.5 rotated 45 degrees one of 7.5 samples, which
       walks the timing by whole samples at any useful centroid gain.
     - high
     - In the determinant form the centroid input is zero during X-only CMA
       and afterwards the mean of the X-output and Y-output centroids, which
       the seed makes equal and opposite. The determinant form accepts either
       parity.
     - ``make sim-tloop_det`` (centroid before and after the joint flag, a
       start half a symbol off locks at the other parity);
       ``make sim-timing_dgd`` and ``make sim-timing_dgd96`` (targets at
       DGD 0.5); the targets at DGD 7.5 on the FD builds are open (known
       issues)
   * - R29
     - The adaptation engine counts its rounds in cycles. An EB idle slides
       the marked blocks against the round grid, so an update waits a whole
       round more, the same input gives different outputs by where the idles
       fell, and the loop delay is not fixed.
     - medium
     - The round counter and the engine pipeline advance on the valid of the
       block at the bin products. An update starts in the first round at
       least D_E counted blocks after its marked block, and the bank flips on
       a fixed slot, so the loop delay is a fixed 167 steps.
     - ``test_idle_patterns`` in ``make sim-fdeq`` (outputs bit-identical
       with and without idles, the loop delay measured at the ports), and
       ``test_start_up_bit_true`` in ``make sim-fdeq96``
   * - R30
     - An update interval below 32 breaks the round schedule. A pass needs
       about 25 steps of issue, products, transform and accumulation, so at
       16 the accumulation lands inside the round whose third pass reads it,
       and at 8 the ten transforms do not fit.
     - medium
     - U is at least 32 in both builds (``FDEQ_CTRL.U_LOG2`` is held to 5
       to 8), and the spec gives each pass's budget within its round of 32.
     - ``test_idle_patterns`` in ``make sim-fdeq`` (back-to-back updates at
       U = 32, every bank the transform of its own update, bit-exact with
       the model) and the engine's assertion that no two passes issue in one
       step; the U_LOG2 limit in ``make sim-regs_fd``
   * - R31
     - Carrier offset of +(1/8 - 0.002)/T at 12 dB. The fourth-power angle is
       0.492 turn, and the acquisition window can read it just past +pi. The
       smoothed estimate then follows the later windows from the far side and
       settles at -0.508 turn, since it was never brought back into one turn,
       so dw is -0.127/T. The derotation leaves a quarter turn per symbol,
       which the fourth power, the DPLL and pilots spaced by a multiple of 4
       cannot see, and three data symbols of four are wrong with every lock
       and status set.
     - high
     - The estimate is 32 bits and wraps within one turn with every add, so
       dw stays within +/-1/(8T), where every offset of the range maps to
       itself.
     - ``test_wrap`` in ``make sim-foe`` and ``make sim-foe96`` (window
       angles across +/-pi, bit-exact); ``make sim-top_foe_edge`` (seeds that
       failed before, both signs, 10 dB, decisions and ``SNAP_FOE``);
       ``make sim-top_foe_edge96`` and ``make foe-edge-sweep`` (long)
   * - R32
     - A 15-tap X filter that settles off its centre tap, for example after a
       relock on blocks that still carry the old deskew. The
       conjugate-reversed Y seed mirrors it, so the outputs leave up to 7
       symbols apart, and ``svl_pilot`` realigned only 1 or 2. The pilots of
       one time then leave on different lanes, and a swapped pair is never
       exchanged. The centroid feedback moves the phase by at most half a
       symbol, so nothing holds the filter at the centre.
     - high
     - The realignment reaches 7 symbols in the 15-tap builds, every distance
       the filters can give, and 15 in the FD builds, the most the pilot
       grids can tell at S = 32. Distances beyond 15 in the FD builds are
       open (known issues).
     - ``test_skew_reach`` and ``test_skew_beyond_reach`` in
       ``make sim-pilot_sync`` and ``make sim-pilot_sync96``;
       ``make sim-pilot_fd`` and ``make sim-pilot_fd96`` (1 to 15
       realigned, 16 left apart); ``make sim-top_xy_reach`` (a start-up
       that leaves X and Y three symbols apart); ``test_top_fd_skew_reach``
       in ``make sim-top_fd``; ``make xy-sweep`` (long)
   * - R33
     - A start-up at a faster CMA step (``EQ_CTRL.MU_CMA_SHIFT`` two below
       reset) at 500 ppm. X passes the dispersion test before it has
       separated, joint CMA ends with the outputs still apart, and in
       DD-LMS one output converges onto the polarization the other carries.
       The one correlation test at the end of joint CMA has passed by then,
       so both outputs deliver one tributary with every lock set.
     - high
     - A correlation guard in both equalizers sums the X/Y decision
       correlation over eight windows (``svl_eq``) or 32 updates
       (``svl_fdeq``) in every phase after the Y seed, at every lag the
       filters can leave between the outputs (7 and 32 symbols), and
       re-seeds Y in the phase it is in when it exceeds ``corr_thresh``. The
       limit at the reset threshold lies 16 or more standard deviations
       above two independent outputs.
     - ``test_guard_joint``, ``test_guard_lags`` and ``test_guard_dd_rde``
       in ``make sim-eq`` and ``make sim-eq96``; the guard tests of
       ``make sim-fdeq`` and ``make sim-fdeq96``; ``make sim-top_xy_pol``
       (seeds that ended on one polarization before); ``make
       sim-top_xy_pol96`` and ``make xy-pol-sweep`` (long)
