Test plan
=========

We verify Serval-DSP against its specifications (the interface, register map
and unit documents) with cocotb testbenches that run on the simulator of
record and on Verilator, which also measures line and branch coverage. Every
expected value comes from a Python model written from the specification, from
numpy, or from the transmitted data of the channel model. The RTL is never the
reference.

Every test in ``TESTS`` runs in CI (``make test``) on the simulator of
record. The tests in ``COV_TESTS`` also run on Verilator in CI for line and
branch coverage (``doc/coverage.rst``), and ``make test-verilator`` runs every
test on Verilator. Tests in ``LONG_TESTS`` run only by name. A known failure in
``dv/known_failures.txt`` that holds for one make test alone carries that
name after ``@`` (``@tlock96`` for ``tlock`` at P = 96).

Testbench
---------

.. list-table::
   :header-rows: 1

   * - part
     - location
     - role
   * - channel model
     - ``dv/chan/channel.py``
     - transmitter, fibre, laser and ADC; ADC blocks per clock plus the truth
   * - floating-point twin
     - ``dv/model/float_chain.py``
     - the chain's algorithms in double precision, for error bounds
   * - bit-true unit models
     - ``dv/model/<unit>.py``
     - one transaction model per unit, written from its specification
   * - top-level environment
     - ``dv/tb/top_env.py``
     - clock, reset, ADC lane driver, APB master, AXI4-Stream sink, epoch probe
   * - scenarios and checks
     - ``dv/tb/scenario.py``, ``dv/tb/check.py``
     - bring-up to lock, beat decoding, alignment, stream comparison
   * - register map
     - ``dv/tb/regs.py``
     - addresses, field layout and reset values as the register document
       gives them

The APB master is cocotbext-apb's ``ApbMaster``. The output port is driven by
cocotbext-axi's ``AxiStreamSink``, whose pause input gives the backpressure.
Cover points use cocotb-coverage and are written to
``coverage_<test>.xml`` beside the results file.

Channel model
-------------

The channel model builds both polarizations on a grid of eight points per
symbol in the frequency domain and samples it at the ADC times. It contains:

- DP-QPSK and DP-16QAM with the pilot scheme of the interface specification
  (a 16QAM pilot is its QPSK pilot on the outer corner), with optional format
  changes at given stream indices,
- root-raised-cosine pulses (roll-off 0.2 by default),
- chromatic dispersion as ``exp(j*beta2*L*w^2/2)`` with ``beta2*L`` in symbol
  periods squared, and a conversion from ps/nm,
- DGD between principal states and a fixed or random unitary rotation,
- carrier offset, sinusoidal frequency jitter and Wiener phase noise, with
  bursts in which the Wiener variance is raised for a given number of
  symbols,
- a symbol rate below P times the clock by a given ppm, with sinusoidal timing
  jitter, so that the ADC delivers exactly 2P samples per clock,
- AWGN with SNR = 2/sigma^2, where sigma^2 is the complex noise power against
  symbols of energy 2, as defined in Section 2.1 of "A Novel Low-Latency
  Parallel Architecture for Digital PLL with Application to Ultra-High Speed
  Carrier Recovery Systems", optionally at a higher SNR for a first stretch
  of blocks while the loops acquire,
- lane skew, IQ gain and phase imbalance, DC offsets, and an 8-bit ADC with
  clipping,
- Gaussian noise alone at the ADC, at the signal's level by default, up to
  the symbol time at which the far end appears.

A burst scales the same random increments that the phase noise uses outside
it, and the noise-only start is drawn after everything else. A stream with
neither is therefore unchanged, and where the stream has phase noise outside
its burst, it equals the stream without the burst up to the burst's first
sample.

It returns the four lanes as 2P-sample blocks, the transmitted bits, symbols
and pilot mask per polarization, and the symbol time of every ADC sample and
of every lane. Symbol k of the stream has its centre at symbol time k. The
CD coefficient set for a dispersion is built in the format of the CD
specification, with the 32-sample bulk delay and 14 fraction bits.

The noise is white over the ADC band, so behind an ideal matched filter the
channel's SNR is Es/N0, which we checked numerically to within 0.1 dB. The
symbol-rate test streams of ``dv/model/chain.py`` add complex noise of power
1/SNR to unit-power symbols, which is the same definition. 16QAM keeps it at
the same mean symbol energy, so a 16QAM SNR is also Es/N0 (levels of +/-1 and
+/-3 steps, a step being sqrt(1/5) of the QPSK amplitude, 229 against 512).
A per-dimension reading of sigma^2 would move every figure by 3 dB but no
penalty between two chains.

The resampling uses cubic interpolation of the eight-point grid. Its error,
estimated from the interpolator's response at the band edge, is about -54 dB,
below the ADC's quantization at the default level of 32 codes RMS per lane.

Floating-point twin
-------------------

The twin runs the chain's algorithms in double precision: DC removal,
Gram-Schmidt IQ correction and power normalization, overlap-save CD
compensation with the same coefficient design, a Gardner loop preloaded by
the square-law rate estimate over 128 blocks with the loop gains of the RTL's
reset values, the 2x2 equalizer with its CMA, RDE (16QAM) and DD-LMS sequence
and tap 7 on the symbol centre, the fourth-power frequency estimator with its
unwrapped average, and the parallel DPLL with the integral path on the block
mean and the 16QAM nearest-point detector. Equalizer, estimator and DPLL run
block by block, and the DD error is formed after the carrier rotation and
rotated back, as in the chain. It leaves out:

- fixed-point rounding and saturation,
- fractional deskew and loss of signal,
- the equalizer's convergence and correlation tests with their restarts and
  re-seeds (the twin's phases have fixed lengths), while its gradient windows,
  symbol sampling, error-return delay of 56 blocks and steps (2^(1-s) per
  window for the chain's step s) are the chain's,
- the timing loop's pipeline, replaced by a delay of a few blocks, and the
  lock detector (the equalizer starts 512 blocks after the timing loop),
- Viterbi-and-Viterbi, configuration epochs and the pilot search (the pilot
  grid comes from the transmitted stream, the quadrant from the received
  pilots, and each output is matched to the transmitted polarization it
  carries).

``make float-chain`` compares the decision SNR of the twin and of the
bit-true chain model on the same channel streams, and ``make ber-sweep`` and
``make ber-sweep-16qam`` compare their BER (see Whole-chain BER below).

Top-level tests
---------------

All top-level tests run on ``svl_top`` at P = 32 with these settings unless a
test says otherwise: DP-QPSK, ``beta2*L`` = 1.5 T^2 with coefficients loaded
through APB, 300 ppm, a fixed 30 degree rotation, an offset of 0.001/T with
the estimator on, a combined linewidth of 2e-5/T, 16 dB SNR and S = 64. The
register reset values hold otherwise, except that both CMA phases are cut to
32 updates to keep the runs short. The commit of the CD set is followed by a
relock, because the timing acquisition needs the dispersion compensated. A
test waits for timing lock, pilot lock on both polarizations and the
equalizer in DD-LMS, read through snapshots every 128 cycles, and then lets
128 cycles pass before it compares.

The slip tests turn the queued ADC samples of both polarizations by a
quarter turn from a chosen sample on, which equals a carrier phase step in the
channel. The testbench places each step at least 16 symbols from a pilot and
checks the output against the transmitted bits with one alignment for the
whole window, so a lost or repeated symbol also fails.

.. list-table::
   :header-rows: 1

   * - make target
     - test
     - checks
   * - ``sim-top``
     - ``test_top_qpsk``
     - After lock, a window of output under short stalls: hard decisions,
       taken as the signs of the LLRs, equal the transmitted bits of the same
       polarization after one alignment, every LLR in slots 0 and 1 non-zero,
       slots 2 and 3 zero, pilot flags exactly on the transmitted pilots, beat
       format QPSK. EB written minus read equals the fill, the read counter
       equals 2P per valid EB block, and every valid EB block gives one beat.
       The ADC-to-LLR latency of two commits, EB residency excluded, equals
       ``LATENCY``. A final commit to 16QAM must switch the beat format
       exactly at the first beat of the new epoch.
   * - ``sim-top_reset``
     - ``test_top_relock_and_reset``
     - Runs without dispersion, with the CD in bypass, so that no coefficient
       load follows the reset. ``CTRL.RELOCK`` in mid-traffic, a read in the
       first cycle after the restart pulse, configuration untouched, lock and
       data equality again.
       Then a reset in mid-traffic with the ADC running: ``m_axis_tvalid_o``
       and ``pready_o`` low in reset, a read of ``ID`` with its setup phase in
       the first cycle after reset, configuration back at reset values, lock
       and data equality again. The latency is identical before and after
       each.
   * - ``sim-top_rinit``
     - ``test_top_random_start``
     - Every state element starts from a random value. Outputs known after
       reset, lock, data equality and latency.
   * - ``sim-top_qam``
     - ``test_top_16qam``
     - DP-16QAM at 30 dB with ``beta2*L`` = 2.5 T^2, 300 ppm, random rotation
       and principal states, a DGD of T/4, 0.001/T offset and a linewidth of
       5e-6/T. X-only CMA of fixed length (``EQ_CONV`` = 0), 128 CMA updates
       per phase, 64 RDE updates, estimator window 2^6 with average 2^-5.
       After lock every beat is 16QAM with all four slots non-zero, the pilot
       lock bits are set, and all four hard decisions of every symbol equal
       the transmitted bits.
   * - ``sim-top_qam``
     - ``test_top_mode_switch``
     - The far end sends QPSK, then 16QAM from stream index 60,000 and QPSK
       again from 90,000. Each change is met by a commit of ``MODE`` (and the
       estimator setting) on the ADC block that carries it. Both commits keep
       the latency at ``LATENCY``, no beat mixes formats, the first beat of
       each epoch carries the new format in tuser and the one before it the
       old one, and outside 12 beats either side of each change the decisions
       equal the transmitted bits.
   * - ``sim-top_ber``
     - ``test_ber_setting_bittrue``
     - The RTL at the BER setting below, through acquisition at 16 dB and
       into 11.5 dB, against the chain model at every unit boundary and on
       every beat, the pilot lock bits of tuser excepted.
   * - ``sim-top_ber``
     - ``test_ber_penalty_qpsk``, ``test_ber_penalty_16qam``
     - On the bit-true chain model: the BER at the twin's SNR plus the allowed
       penalty (0.5 dB QPSK, 1.0 dB 16QAM) must not exceed the twin's BER,
       near the twin's BER 1e-3.
   * - ``sim-top_qam96`` (long)
     - ``test_top_16qam_large`` and ``test_top_mode_switch_large``
     - As above at P = 96 with a 200-cycle comparison window, at the
       large build's reset steps (``MU_CMA_SHIFT`` 13, ``MU_DD_SHIFT`` 13,
       ``MU_RDE_SHIFT`` 14). The format changes lie at
       stream indices 180,000 and 270,000, three times those of P = 32, so
       that they follow lock.
   * - ``sim-top_qam96_short``
     - ``test_top_16qam_short``
     - The 16QAM scenario of ``sim-top_qam96`` on a stream of 3,600 clocks,
       with lock required within 2,400 cycles of the commit.
   * - ``sim-top_qam_bittrue96`` (long)
     - ``test_qam_start_bittrue``
     - The 16QAM scenario at P = 96 from the commit through both CMA phases,
       RDE and into DD-LMS with pilot lock (1,900 cycles after the relock),
       against the chain model at every unit boundary and on every beat.
   * - ``sim-top_startup``
     - ``test_top_45_degrees``
     - Exactly 45 degree equal-power mixing with a differential phase, no
       dispersion, and the reset CMA lengths of 256 updates. After lock each
       output carries its own transmitted polarization. Then ``FREEZE`` is
       committed under traffic: two tap snapshots read through the tap window
       400 cycles apart are equal, the update count holds, the data stay
       right, and the centroid computed from the window by the equalizer's
       formula equals the one in ``SNAP_EQ_START``. After the release the taps
       and the count move again.
   * - ``sim-top_startup``
     - ``test_top_cma_timeout``
     - The channel runs at 4 dB SNR for the first 2,600 clocks, where a
       separated output still misses the dispersion threshold, and at 16 dB
       after that. The X-only time-out is 96 updates. Shortly before the
       channel clears the sequence is still in X-only CMA with at least two X
       restarts counted. The timing acquisition also fails on such a start.
       Its time-out would restart the equalizer and clear the X restart
       count, so the test sets ``TL_ACQ.TIMEOUT`` to 0 and relocks once the
       channel clears, then requires lock and right data.
   * - ``sim-top_startup``
     - ``test_top_reseed``
     - The Y transmitter is off for the first 2,200 clocks, so joint CMA pulls
       Y onto X. At least one Y re-seed is counted, and once Y is on both
       outputs carry their own polarization.
   * - ``sim-top_startup``
     - ``test_top_slip``
     - Carrier phase steps of +90 and -90 degrees after lock. The slip count
       of each input rises by exactly two, and wrong hard decisions lie only
       between a step (less two symbols) and the first pilot at or after it.
   * - ``sim-top_polmap``
     - ``test_top_exchanged*``
     - The channel exchanges X and Y (90 degree rotation), in two runs with the
       Y lanes also two symbols late or early. Transmitted X leaves in the X
       slots, and both outputs align to the same transmitted symbol.
   * - ``sim-top_diff``
     - ``test_top_differential``
     - A carrier step of +90 degrees after lock with ``DIFF_EN`` 0: wrong
       decisions only from two symbols before the step up to its first pilot,
       every one of those wrong, and one slip and one pilot error counted per
       input. The far end then encodes its data symbols differentially from a
       fixed stream index, and ``DIFF_EN`` is committed on the ADC block that
       carries the change (12 beats either side are not compared). A step of
       -90 degrees must leave one or two consecutive wrong data symbols next
       to the step and nothing else wrong, pilots included, and is still
       counted as a slip.
   * - ``sim-top_slip_qam``
     - ``test_top_slip_16qam``
     - The 16QAM set-up of ``test_top_16qam``, then carrier steps of +90 and
       -90 degrees and a quarter turn of transmitted Y alone. All four bits
       are right except between each step and its first pilot, on the
       polarizations it turns. Because the steps are made at the receiver,
       the dispersion compensation spreads them, so 12 symbols before a
       step may be wrong as well. ``SNAP_PILOT_SLIP`` rises by two on one
       input and three on the other (which input carries transmitted Y
       depends on the equalizer), ``SNAP_PILOT_ERR`` by the same, and pilot
       lock is held.
   * - ``sim-top_slip_idle``
     - ``test_top_slip_across_idle``
     - S = 256 at 500 ppm. The next EB idle is predicted from the EB fill of a
       snapshot and the interpolator's skip blocks, and the step is placed so
       that the two pilots that confirm the slip leave on either side of the
       idle (checked on the beat cycles, with one more try at the next idle).
       Wrong decisions only up to the first pilot, the same delay from the EB
       output to the output port for every block, and ``LATENCY`` measured
       before and after.
   * - ``sim-top_slip_reach``, ``sim-top_slip_reach96``
     - ``test_top_slip_reach``, ``test_top_slip_reach_large``
     - One bring-up per build, then S = 256 and S = 232 (P = 32) or S = 256
       and S = 200 (P = 96) in turn. The far end changes its spacing at run
       time and the new ``SPACING`` is committed with it. One step per
       spacing, with wrong decisions allowed only between the step and its
       first pilot.
   * - ``sim-top_centroid``
     - ``test_top_centroid_drift``
     - The DGD between the transmitted polarizations ramps from 0 to 0.4
       symbol (at half a symbol the Gardner detector summed over both
       polarizations has no slope). The centroid feedback is committed on
       after lock with ``CENT_SHIFT`` 5 and ``CENT_DEAD`` 16. Until the loop
       uses the pulses (1,024 after lock) the centroid must grow past four
       times the dead band (it reached -186 at a DGD of 0.28), and by the
       end of the run it must be back to half that value or less, with right
       data.
   * - ``sim-regs``
     - ``test_regs_*``
     - Reset value of every register and of the coefficient window, RW masks,
       reserved bits, byte strobes, RO writes and unmapped addresses with
       PSLVERR, coefficient indices at or above N, commit atomicity (the
       active configuration changes once, in one cycle, to the shadows), a
       commit while one is pending, shadow writes while pending, coefficient
       writes during a swap, bank visibility across swaps, relock alone and
       with a pending commit, the drop interrupt, its enable and W1C clear.
   * - ``sim-regs_header``
     - ``test_regs_header``
     - ``sw/svl_regs.h`` compiled against the register map: offsets, control,
       status and interrupt bits, write and read field macros, and each write
       field written to the RTL and read back.

   * - ``sim-top_gaps``
     - ``test_top_gaps``
     - At 500 ppm without noise. Latency after lock, after a switch to 16QAM
       and after a commit whose first new-epoch block leaves the EB right
       behind an idle. That commit also swaps the CD banks (both hold the same
       set). The testbench follows the interpolator's skip blocks after each
       idle and times the commit so that the new epoch starts with the skip
       block that causes the next idle, then checks where it landed and
       retries on a miss. Data equality across the swap. Stall bursts of 1
       and 2 cycles in a window of 2,500 cycles that holds an EB idle, with
       data equality. A 20-cycle stall: the accepted beats equal those of the
       FIFO model of the demapper specification, cycle by cycle, on the
       recorded demapper input and ``tready``, the drop counter equals the
       model's drops, the output stream has exactly one gap of that many
       blocks, and the DROP interrupt status is set. Finally a reset in
       mid-traffic with the dispersion set in use, an access in the first
       cycle after it, both banks read back zero, the set loaded again, lock,
       data equality and the same latency.
   * - ``sim-top96``
     - ``test_top_large``
     - P = 96 on fewer symbols. QPSK end to end through every unit with
       dispersion compensation, hard decisions equal to the transmitted bits,
       the latency of the first commit, after lock, after a relock, after a
       switch to 16QAM and after a reset, equal to ``LATENCY`` and at most
       200 cycles.
   * - ``sim-top_frontend``
     - ``test_top_frontend``
     - Lane skews of 0.3, -0.4, 0.45 and -0.25 samples and IQ imbalance (gain
       1.1 and 0.92, phase 0.12 and -0.08 rad) in the channel, removed by the
       fractional deskew taps and the IQ stage: data equality after lock.
       ``SNAP_SNR`` follows ``SNAP_SIGNAL`` and ``SNAP_NOISE`` by the rule of
       the register document. 1,000 cycles after the link is up the readings
       must meet the QPSK bounds of the interface specification's monitor
       accuracy table: ``SNAP_SNR`` from 2.5 dB below to 0.75 dB above the
       channel's 16 dB and within 0.75 dB of the decision-point SNR R fitted
       on the last 64 pilot-unit blocks before the snapshot (from
       ``10 log10(R)`` down and ``10 log10(1 + R)`` up), ``SNAP_FOE`` within
       0.003/T of the offset and
       ``SNAP_TL_FREQ`` within 10 ppm of the rate. Then 200 blocks of
       silence in mid-traffic:
       ``STATUS.LOS``, ``SNAP_FE.LOS`` and ``IRQ_STATUS.LOS`` set, ``irq_o``
       rising 25 cycles after the first silent block (hold of 16) within a
       few cycles of register delay, AGC gains held, LOS cleared after the
       signal returns, lock again without any register access, data
       equality, one LOS entry in ``SNAP_EVENTS`` and the same latency.
   * - ``sim-top_frontend``
     - ``test_top_loss_interrupts``
     - After lock without dispersion, the far end stops sending pilots. Both
       pilot lock bits fall in ``tuser``, ``IRQ_STATUS.PILOT_LOSS`` and
       ``CPR_LOSS`` are set, ``SNAP_EVENTS`` counts two pilot-lock losses and
       ``SNAP_CPR_LOCK`` at least two carrier-lock losses, and ``TL_LOSS``
       stays clear. Then 120 blocks of silence: ``IRQ_STATUS.LOS`` and
       ``TL_LOSS`` set, one timing-lock loss and one LOS entry counted.
   * - ``sim-top_acq_noisy``
     - ``test_top_acq_noisy``
     - No register write after reset, so the CD stays in bypass and the
       channel has no dispersion. The channel is at -3 dB SNR for 1.5 times
       the reset ``TL_ACQ.TIMEOUT`` (at least 1,500 clocks) and at 16 dB after
       that. The test only reads: both pilot locks in ``tuser`` and
       ``STATUS.CPR_LOCK_X`` and ``CPR_LOCK_Y`` must hold over two polls of
       128 cycles, then a window of output must equal the transmitted bits.
       A snapshot after that check must show timing lock, both pilot locks,
       DD-LMS and at least one acquisition time-out in ``SNAP_EVENTS``.
       Finally the whole run, time-outs included, is compared with the chain
       model bit for bit as in ``sim-top_bittrue``.
   * - ``sim-top_acq_seeds`` (long)
     - ``test_top_acq_operating_seed1``, ``_seed2``
     - QPSK at 11.4 dB from reset, with no higher-SNR phase, on the channel
       of the BER setting, brought up as the interface specification states
       (CD set, commit with swap, relock, every other field at reset). 5,000
       cycles are recorded and the whole chain is compared with the chain
       model bit for bit, every unit boundary and every beat. The output must
       then acquire by the rule of the acquisition sweep below.
   * - ``sim-regs_strobe``
     - ``test_regs_strobes``
     - All 16 byte-strobe patterns on a full-width register, and a commit
       written with no strobe that must do nothing.
   * - ``sim-top_offset``, ``sim-top_offset96``
     - ``test_top_offset_positive``, ``test_top_offset_negative`` (and
       ``*_large``)
     - QPSK at +0.1/T and -0.1/T with the estimator off (``FOE_CTRL.EN`` 0,
       ``FOE_DW`` 0), V&V off and the DPLL and aid at their reset settings.
       After lock, a window of output (600 clocks at P = 32, 200 at P = 96)
       equals the transmitted bits with pilot flags on the pilots, every beat
       carries both pilot lock bits, ``SNAP_PILOT`` shows lock at the end with
       no pilot-lock loss counted, both carrier lock bits are set in
       ``STATUS`` and ``SNAP_CPR_LOCK`` with no carrier-lock loss counted, and
       ``SNAP_CPR`` holds the offset within 0.002/T on both polarizations (the
       testbench's own bound). The latency of a commit after lock equals
       ``LATENCY``.
   * - ``sim-top_step``
     - ``test_top_step_beyond_reach``, ``test_top_step_reopen``
     - QPSK at 16 dB, P = 32, estimator and V&V off, locked at 0.001/T, then
       a phase-continuous carrier step of 1.25 times the plain loop's reach
       (0.00275/T). Carrier lock must fall and ``IRQ_STATUS.CPR_LOSS`` and
       the loss count must follow, through the pilot-loss re-arm (default
       settings) or through the reopen rule, no earlier than the reopen count
       (``PILOT_CTRL.ERR_LIMIT`` 63, so that pilot lock holds). Both carrier
       locks must return within 1,000 blocks of the step, and from the first
       pilot after relock 600 beats must equal the transmitted data with
       pilot flags, ``SNAP_CPR`` must hold the new offset within 0.0005/T
       and the latency must equal ``LATENCY``.
   * - ``sim-top_offset_qam``
     - ``test_top_offset_16qam_positive``, ``test_top_offset_16qam_negative``
     - The 16QAM set-up of ``test_top_16qam`` with the estimator and V&V off,
       at plus and minus the largest offset that ``sim-top_offset_qam_search``
       found captured in both directions. The same checks as the QPSK runs,
       on all four bits of every symbol, over 400 clocks.
   * - ``sim-top_offset_qam_search`` (long)
     - ``test_top_offset_16qam_search``
     - The 16QAM run above at 0.02/T to 0.12/T in steps of 0.02/T, each sign
       as its own test. An offset counts as captured when the test passes,
       with lock within 3,500 cycles of the commit. The largest offset
       captured at both signs, with every smaller one captured too, is the
       one that ``sim-top_offset_qam`` runs.
   * - ``sim-top_noise_start``
     - ``test_top_noise_start``
     - Gaussian noise alone for the first 1,500 clocks, at 32 codes RMS per
       lane (the signal's level, far above the LOS threshold), then the far
       end at +0.1/T without dispersion. The estimator is switched off and the
       CMA phases shortened before the first commit, while the input is still
       noise. From then on the testbench writes no register, which a monitor
       of the APB port checks. ``STATUS.LOS`` must stay low throughout, pilot
       lock must appear in tuser within 6,000 cycles of the far end's arrival,
       and a window of 600 clocks must then equal the transmitted bits with
       pilot lock in every beat. ``IRQ_STATUS.LOS`` is low at the end and no
       LOS entry is counted.
   * - ``sim-top_pn_burst``, ``sim-top_pn_burst96``
     - ``test_top_pn_burst_qpsk``, ``test_top_pn_burst_16qam``,
       ``test_top_pn_burst_qpsk_large``
     - After lock, the Wiener linewidth is raised to 0.03/T for 16 symbols in
       the middle of a pilot period. Seed and burst position are chosen so
       that the walk within the burst turns the carrier by 45 to 135 degrees,
       which the test checks on the channel's phase (-103, +91 and -94
       degrees). Wrong decisions may lie only from the burst's first symbol
       (less the edge of the slip tests) to the first pilot after it, every
       decision from the burst's end to that pilot must be wrong and turned by
       the burst's own quarter turn, ``SNAP_PILOT_SLIP`` and
       ``SNAP_PILOT_ERR`` rise by exactly one on each input between a
       snapshot before the burst reaches the ADC and one after, and pilot lock
       is held in every beat and in ``SNAP_EVENTS``. QPSK runs the
       ``test_top_slip`` set-up, 16QAM the ``test_top_16qam`` set-up, which
       switches to the burst's run of the same seed after lock.

Latency is measured with the configuration epoch. A commit toggles the epoch
that enters with the ADC block of the next cycle. The probe records the cycle
in which the epoch changes at the front-end input and at every unit boundary
of ``svl_top``, and the cycle in which the first beat of the new epoch is on
the output port. Each unit's passage must equal its budget (the EB's at least
its two cycles), and the sum less the EB residency must equal ``LATENCY``.

Backpressure stays within the 8-beat FIFO in the data comparisons, because
the chain never stalls and sustained backpressure must drop beats. The drop
path is tested in the register tests and, for which beats are lost, in
``test_top_gaps``.

Whole-chain BER
---------------

The BER setting is that of the whole-chain target: ``beta2*L`` = 4.0 T^2
(a spread of 60 of the 64 overlap samples over the signal band), 300 ppm, a
random rotation and random principal states, a DGD of T/4, an offset of
0.001/T with the estimator on, and Wiener phase noise of 2e-5/T (QPSK) or
5e-6/T (16QAM). Each point starts from reset at its own SNR and is brought up
as for the acquisition sweep above, so the blind phases run at their reset
lengths and 16QAM takes the bring-up's fixed-length X-only phase and its
estimator window of 2^6 blocks with an average of 2^-5. Errors are counted on
data symbols only, on both polarizations, from 300 clocks after both pilot
locks are held to the end of the run (6,000 clocks for QPSK, 7,000 for
16QAM), and not before clock 1,500 (QPSK) or 2,500 (16QAM). The twin has no
acquisition and counts from the same clock as before. ``make ber-sweep
ACQ_SNR=16`` gives the second column, where the loops first acquire at 16 dB
for 1,500 or 2,500 clocks and errors are counted from 300 clocks later with
both pilot locks held throughout.

The test ``test_top_ber`` keeps the earlier setting (acquisition at 16 dB or
24 dB, 32 CMA updates per phase for QPSK, and 128 per phase with 64 RDE
updates for 16QAM).

The sweep runs on the bit-true chain model, whose bit-exactness with the RTL
at this setting ``test_ber_setting_bittrue`` checks, and on the float twin
from the same channel streams. The SNR at BER 1e-3 is interpolated in log BER
between the two sweep points around it.

.. list-table::
   :header-rows: 1

   * - format
     - twin at 1e-3
     - bit-true chain at 1e-3
     - penalty
     - target
     - make target
   * - QPSK (3 seeds, about 1,500,000 bits per twin point)
     - 10.82 dB
     - 10.63 dB
     - -0.19 dB
     - 0.5 dB
     - ``ber-sweep``
   * - 16QAM (2 seeds, 1,250,000 to 2,100,000 bits per point)
     - 19.00 dB
     - 19.21 dB
     - 0.21 dB
     - 1.0 dB
     - ``ber-sweep-16qam``

The QPSK points are 10.0, 10.5 and 11.0 dB for the twin (2.6e-3, 1.4e-3 and
8.3e-4) and 10.5, 11.0 and 11.5 dB for the chain (1.1e-3, 7.2e-4 and
4.2e-4). At 10.5 dB seed 1 of the chain never holds pilot lock, so that point
counts the two other seeds alone (887 errors in 788,000 bits), and
``make ber-sweep`` fails for the lost seed. The chain's crossing rests on
that point and carries its uncertainty. As in the earlier sweep with a 16 dB
acquisition, the chain crosses below the twin.

The 16QAM points are 18.5, 19.0 and 19.5 dB for the twin (1.5e-3, 1.0e-3 and
6.5e-4) and 19.0, 19.5 and 20.0 dB for the chain (1.1e-3, 8.3e-4 and
4.9e-4). At 19.0 dB seed 1 of the chain never holds pilot lock, so that point
counts the other seed alone, and ``make ber-sweep-16qam`` fails for it. The
runs use the small build's 16QAM bring-up with the reopen threshold at 512.
The sweeps with a 16 dB or
24 dB acquisition (``ACQ_SNR``) were not run again at this setting. Before
the carrier recovery's integral pair and two-rule gate they gave -0.29 dB
(QPSK) and 0.05 dB (16QAM), and before the bring-up lengths, the time-out and
the CPR aid -0.23 dB and 0.40 dB.

The 16QAM and BER tests gave these results on the simulator of record (test
time as the simulator reports it, on a loaded machine). The latencies of
``sim-top_qam`` (139) and ``sim-top_qam96`` (130) were measured on earlier
sources with other carrier recovery and pilot delays. Each test checks it
against the latency of the register model, now 137 and 132 cycles.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - test time
   * - ``sim-top_qam``
     - 2 of 2 pass (19,200 16QAM symbols per polarization equal, lock 1,786
       cycles after the commit; both mode changes at latency 139)
     - 118 s
   * - ``sim-top_ber``
     - 3 of 3 pass (1,873 beats bit-exact with the acquisition time-out and
       the CPR aid at their reset values; twin 1.1e-3 at 11.0 dB against
       6.8e-4 at 11.5 dB, twin 9.4e-4 at 19.0 dB against 5.5e-4 at 20.0 dB)
     - 585 s
   * - ``sim-top_qam96``
     - 2 of 2 pass (19,200 16QAM symbols per polarization equal, lock 1,776
       cycles after the commit; both mode changes at latency 130)
     - 175 s, 189 s
   * - ``sim-top_qam96_short``
     - 1 of 1 pass (19,008 symbols per polarization equal)
     - 306 s
   * - ``sim-top_qam_bittrue96``
     - 1 of 1 pass (2,567 cycles recorded, 2,435 beats bit-exact, DD-LMS and
       pilot lock reached)
     - 643 s
   * - ``sim-cpr``, ``sim-cpr96``
     - 8 of 8 pass each
     - 137 s, 95 s
   * - ``sim-cpr_aid``, ``sim-cpr_aid96``
     - 7 of 7 pass each (impulse, aid gate, rail, relock, no-lock clear and
       commit during acquisition)
     - 91 s, 109 s
   * - ``sim-cpr_qam``, ``sim-cpr_qam96``
     - 2 of 2 pass each, bit for bit with the model
     - 21 s, 23 s
   * - ``sim-cpr_gate``, ``sim-cpr_gate96``
     - 6 of 6 pass each (random errors at the shift limits, integral impulse,
       clamp with restart and clear, no reopen after capture and restart,
       reopen after a step, pilot-loss re-arm)
     - 38 s, 40 s
   * - ``sim-demap``, ``sim-demap96``
     - 4 of 4 pass each
     - 1 s, 5 s

Findings of these runs:

- At 10.5 dB (QPSK, seed 1) the measured part is not pilot locked
  throughout, and at 11 dB without the acquisition phase the timing loop of
  one seed does not acquire, so the QPSK sweep starts at 11 dB after an
  acquisition at 16 dB.
- With the dispersion of this setting, the compensation response over the
  whole ADC band (about 100 samples) does not fit the 64-sample overlap.
  Noise outside the signal band wraps around and raises the error at the
  block ends (``make sim-cd_wrap``). The BER setting therefore loads the
  band-limited set of ``doc/units/svl_cd.rst``, in the chain and the twin
  alike. ``test_top_16qam`` runs at ``beta2*L`` = 2.5 T^2 with the
  whole-band set.
- The 16QAM start-up is not reliable at this setting: with seed 5 (4,000
  clocks at 30 dB, no acquisition phase) the bit-true chain never reaches a
  usable equalizer (decision SNR 11.8 dB). The sweep's seeds 1 and 2 start.
- At P = 96 an update sums the errors of three times as many symbols as at
  P = 32, so at the small build's steps it moves the taps three times as far.
  16QAM then never converges, in the chain model as in the RTL. In the model the
  equalizer output falls from an RMS of about 725 to 430 and its ring SNR
  stays near 10 dB. One shift finer, which is now the large build's reset, the chain model of the ``sim-top_qam96`` scenario
  locks the pilots within 800 cycles of the commit on each of the seeds 1
  to 8. On five of them the lock drops again after it is first found. With
  seed 5 it drops during joint CMA and returns in RDE, in the model and in
  ``sim-top_qam_bittrue96`` alike.

``make float-chain`` measures the decision SNR of both chains on the same
streams, the error bound of the bit-true chain against the twin:

.. list-table::
   :header-rows: 1

   * - format and channel SNR
     - twin
     - bit-true chain (two seeds)
     - shortfall
   * - QPSK, 12 dB
     - 11.21 dB
     - 10.96 and 11.18 dB
     - 0.25 dB at most
   * - QPSK, 16 dB
     - 14.56 and 14.53 dB
     - 14.14 and 14.39 dB
     - 0.42 dB at most
   * - 16QAM, 24 dB
     - 20.72 and 20.67 dB
     - 20.12 and 20.10 dB
     - 0.61 dB at most
   * - 16QAM, 30 dB
     - 23.42 and 23.36 dB
     - 22.35 and 22.37 dB
     - 1.07 dB at most

The shortfall grows with the SNR, as the fixed-point noise floor of the chain
shows once the channel noise falls below it.

Acquisition at the operating SNR
--------------------------------

``make acq-sweep`` and ``make acq-sweep-16qam`` start the bit-true chain model
from reset at the SNR of BER 1e-3 alone, with no higher-SNR phase, on five
seeds per format. The channel is that of the BER setting below. The register
block gives the writes of the interface specification's bring-up (CD set,
commit with swap, relock, and for 16QAM the three format registers), so the
blind phases run at their reset lengths (256 X-only and 256 joint CMA
updates, 256 RDE updates) and the acquisition time-out and the CPR aid are
at their reset values. A run lasts 5,000 (QPSK) or 6,000 (16QAM) clocks. It
acquires when both pilot searches hold lock from some cycle to the end, and
in the part from 300 clocks after that cycle (at least 1,000 clocks) both
outputs align with their own transmitted polarization at a BER below 1e-2.

.. list-table::
   :header-rows: 1

   * - format and SNR
     - seeds acquired
     - pilot lock held from (clock)
     - time-outs
     - BER after lock
     - make target
   * - QPSK, 10.9 dB
     - 5 of 5
     - 1,810 to 3,661
     - 0 or 1
     - 8.3e-4 to 1.3e-3
     - ``acq-sweep``
   * - QPSK, 11.4 dB
     - 5 of 5
     - 1,258 to 3,047
     - 0 or 1
     - 4.8e-4 to 7.0e-4
     - ``acq-sweep``
   * - 16QAM, 19.4 dB
     - 3 of 5 (seeds 1 and 5 fail)
     - 1,994 to 3,220
     - 0
     - 9.6e-4 to 1.0e-3
     - ``acq-sweep-16qam``
   * - 16QAM, 21.0 dB
     - 5 of 5
     - 1,644 to 3,354
     - 0
     - 2.7e-4 to 3.1e-4
     - ``acq-sweep-16qam``

Every QPSK seed acquires at 10.9 dB and at 11.4 dB, and lower SNRs were not
run. Three QPSK seeds needed one acquisition time-out at each SNR. At 16QAM
two seeds fail at 19.4 dB (see ``doc/known_issues.rst``) and all five acquire
at 21.0 dB, and no SNR between was run.

``sim-top_acq_seeds`` runs QPSK seeds 1 and 2 on the RTL. Both pass: 5,271
and 5,272 beats bit-exact with the chain model, pilot lock held from clock
2,662 and 1,610, then 4.3e-4 and 5.5e-4 BER (1,610 s for both seeds on a
loaded machine). Their bring-up over APB ends about 410 clocks after reset,
against 168 in the model sweep's register outputs, so their clocks are not
those of the table.

``sim-top_acq_noisy`` passes: with two acquisition time-outs counted, pilot
and CPR lock confirmed over two polls 1,454 clocks after the channel cleared,
19,200 symbols per polarization equal, and 3,495 beats bit-exact with the
chain model (523 s).

``sim-top_frontend`` passes with the monitor bounds of the interface
specification: ``SNAP_SNR`` 14.25 dB on both polarizations against R of
14.20 and 14.28 dB, ``SNAP_FOE`` 0.00085/T against 0.001/T, and
``SNAP_TL_FREQ`` 300.8 ppm against 300 ppm.

Run time
--------

In ``make sim-top`` the simulator of record ran ``svl_top`` at P = 32
at about 17 cycles per second under traffic, including the testbench's own
work (2,068 cycles in 121 s on a loaded machine). Verilator
(``make sim-verilator-top``) ran the same test at about 61 cycles per second
(34 s), after a build of the top that took 7 to 15 minutes depending on the
load. The build is shared by every test of
``svl_top`` at the same P. The 128 coefficient writes of a bring-up take about
450 cycles, and a test allows 6,000 cycles from the commit to lock.

Start-up, timing lock and slip tests
------------------------------------

These unit tests compare the RTL with its model bit for bit and then check the
outcome against the transmitted data or the channel's true timing.

.. list-table::
   :header-rows: 1

   * - make target
     - checks
   * - ``sim-eq``, ``sim-eq96`` (``test_start_up_rules``)
     - Scripted errors and commits drive the dispersion test both ways, X
       time-out restarts, correlation re-seeds, RDE, DD-LMS, freeze, a
       restart, tap snapshots with a read address every cycle (words 60 to 63
       included) and the centroid port, every cycle against the model.
   * - ``sim-eq45``
     - Exactly 45 degree equal-power mixing on 20 seeds: three closed loops on
       the RTL, bit-true against the model, and the other 17 on the model.
       Every seed must put each output on a different polarization with a
       correlation of 0.95 or more. ``sim-eq45_sweep`` (long) runs all 20 on
       the RTL.
   * - ``sim-eq96_seeds`` (long)
     - Large-build closed-loop convergence on five seeds, bit-true.
   * - ``sim-tlock``, ``sim-tlock96``
     - Lock and lock metric against the model in every cycle. Lock at 100,
       300 and 500 ppm within 20,000 symbols and held, no lock on zeros,
       white or band-shaped noise, lock lost after the signal vanishes, empty
       windows (65535) after a restart on zeros, a relock whose preload sees odd EB parity, centroid pulses that act
       only from the 1,025th after lock, and a centroid bias that leaks away
       once lock has fallen on a vanished signal. A 300 ppm channel that
       starts at -3 dB or 4 dB and clears to 12 dB, with the reset
       acquisition time-out: the ``acq_restart`` pulses fall exactly where the
       count rule of the specification puts them for the recorded lock, at
       -3 dB at least one falls before the clear, and the loop locks after its
       last restart, holds lock and meets the timing checks. A 100 ppm lock
       broken by 300 cycles of noise at the signal's power, after which the
       channel returns at 500 ppm: lock falls during the noise, the time-out
       acquires again with no restart from outside, lock returns within ``T``
       blocks plus 20,000 symbols of the return, and the pulses follow the
       count rule.
   * - ``sim-tacq``, ``sim-tacq96``
     - The acquisition time-out, with ``acq_restart`` and lock against the
       model in every cycle beside the checks of ``sim-tlock``. On noise the
       pulses come exactly ``T + 1`` cycles apart, and once a 300 ppm signal
       appears the loop locks within 20,000 symbols of the last restart and
       no pulse follows. A lock lost on a vanished signal re-arms the count,
       so the first pulse ends exactly ``T`` counted blocks after the fall and
       the next follows ``T + 1`` cycles later.
       Invalid CD cycles, a restart held for 40 cycles, a restart in the
       cycle of a pulse and a commit that lowers ``T`` below the count: each
       pulse must follow exactly ``T`` counted blocks, and the lowered ``T``
       times out on the next block.
   * - ``sim-pilot_sync``, ``sim-pilot_sync96``
     - Slips of +1 and -1 quadrant on each input with S = 80 (not a multiple
       of P): wrong decisions exactly from each slip to its first pilot, one
       slip and one pilot error counted per slip. The same with differential
       encoding, where exactly one symbol per slip is wrong. Y one or two
       symbols late or early, exchanged or not: both outputs carry their own
       tributary, aligned.

Carrier recovery integral path and aid gate
-------------------------------------------

``test_cpr_gate`` runs on ``svl_cpr`` in both builds (``make sim-cpr_gate``
and ``make sim-cpr_gate96``). Every test first compares every output symbol,
every equalizer error and the sequences of ``stat_o.freq`` and
``stat_o.lock`` with the model, then checks the outcome. The long runs that
the requirements ask for use the model alone, which these tests show
bit-exact with the unit on the same settings.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``test_random_errors_shift_limits``
     - Uniform random symbol angles at ``ki_shift`` 0 and 31 and
       ``aid_shift`` 0 and 15, at the build's own l and the other one, with
       commits between the corners, a restart and EB idles. Ki = 1 puts the
       frequency on the clamp, which the test requires to be reached.
   * - ``test_impulse_start_and_ramp``
     - An integral impulse on quiet lanes, two runs that differ only in Ki.
       In the model the start phase and block frequency stay equal until the
       impulse's block frequency u(b+1), and the start phase of block b+2
       then differs by exactly P times that difference. The unit's output
       phases in blocks b+1 and b+2 must follow the floating-point loop of
       ``dv/model/dpll_float.py`` within 0.02 rad, at l = 1 and l = 2.
   * - ``test_clamp_restart_and_clear``
     - X at +0.11/T and Y at -0.11/T with the aid at full gain and the gate
       held open. Both reach their limit, stay below twice it, and the block
       that the no-lock clear marks also takes a restart and a pilot-loss
       re-arm. Both start from zero there and reach the limit again.
   * - ``test_capture_relock_no_reopen``
     - Capture from +0.1/T (X) and -0.1/T (Y) at 11.4 dB with the reset gains
       and the gate's reset values, a restart and a second capture. The lock
       must not change after each first lock.
   * - ``test_step_beyond_reach_reopens``
     - After lock, X takes a step of 1.25 times the build's measured reach
       and Y one of half of it, at 16 dB with ``reopen_shift`` 5 and
       ``reopen_count`` 32. X must reopen and end locked on the step, Y must
       not reopen.
   * - ``test_pilot_loss_rearm``
     - X takes a step beyond the reach with reopening disabled, then
       ``pilot_lock_i[0]`` falls. The gate must open exactly on the block the
       fall marks, keep the frequency and pull in the step. A fall on Y while
       its gate is on changes nothing.

``make cpr-reach``, ``make cpr-gate`` and ``make cpr-step`` are the long runs
on the model (see ``doc/targets.rst``). The register tests cover
``CPR_REOPEN`` through the register model in ``dv/tb/regs.py``: reset value,
read and write with strobes, and ``test_regs_commit`` commits a new value.

Frequency-domain equalizer builds
---------------------------------

The filter path and the coefficient banks of ``svl_fdeq`` are modelled bit
for bit in ``dv/model/fdeq.py``, block by block, with the bank events of every
cycle. The same file holds the floating-point 2x2 overlap-save reference on
``numpy.fft``: frames of N = 2P + 64 samples, the four 65-tap filters
zero-padded to N, and output j taken at the even frame sample 64 + 2j. It
also generates random 65-tap filters (complex Gaussian taps under an
exponential envelope, or a random rotation with a DGD of up to 20 samples)
and EQ input signals in the 10-bit format. A tap given as an output gain of
4.0 is the bank word 16384.

``svl_fdeq_filt_tb`` joins ``svl_fdeq_filt`` and ``svl_fdeq_bank`` as the
unit does, and ``test_fdeq_filt`` runs on it in both builds from a random
start state.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``test_random_bittrue``
     - Gaussian, full-scale, low-level, QPSK and single-tone input, with X
       and Y up to eight exponent steps apart, about 20% idle cycles and four
       bank sets (filters, raw words at full scale and at small scale)
       written in random filter order and flipped with their last write or
       one cycle later. Every valid output block, ``side_o``, ``sel_o`` and
       the spectra and exponents at the bin products equal the model.
   * - ``test_idle_invariance``
     - The same valid blocks without idles and with a quarter of the cycles
       idle give bit-identical outputs, both equal to the model.
   * - ``test_sqnr``
     - SQNR of both outputs against the float reference with the float taps
       of a random filter, at least 35 dB for each class.
   * - ``test_flip_after_writes``
     - Three sets, one written with gaps and a rewrite and flipped 9 cycles
       after its last write. Bit-exact, ``sel_o`` toggles at the end of each
       flip cycle, and every block, the first two after a flip included, lies
       above 35 dB against the set that the flip rule puts in force, so no
       write reaches the filter before its flip and no block mixes sets.
   * - ``test_start_spike``
     - From reset and after ``start_i`` (with a write and a flip in the same
       cycle, which must be ignored, and a later flip to the other bank), the
       output is 4 times the input's even samples 32 samples back, within
       2 LSB.
   * - ``test_reset_alone``
     - After a reset with no traffic, ``sel_o`` is 0 and the first blocks, one
       in the first cycle after reset, equal the model from the start state
       with zero history.
   * - ``test_reset_mid_traffic``
     - A three-cycle reset during blocks, a bank write and a flip. No block
       from before the reset leaves valid, and a block, a write and a flip in
       the first cycle after reset take effect as the model has it.

The CPR, pilot and register tests of the FD builds take ``EQ_FD=1``:

.. list-table::
   :header-rows: 1

   * - make target
     - checks
   * - ``sim-cpr_fd``, ``sim-cpr_fd96``
     - Marked blocks every 9 (or 11) blocks and a pair four cycles apart,
       every error mode, QPSK and 16QAM, through commits. In the four cycles
       after a marked block the errors of all P lanes, ``err_phase_o`` and
       ``err_side_o`` equal the model, and ``err_side_o.valid`` is low in
       every other cycle. Idles are placed in the first, second and third
       error cycle of chosen marked blocks, and the same blocks without idles
       return identical errors.
   * - ``sim-pilot_fd``, ``sim-pilot_fd96``
     - Y late or early by 1 to 12 symbols at S = 32, 48 and 64, tributaries
       exchanged in half of the runs: every output equals the model at
       ``lat_pilot(P) + 1``, both pilot grids coincide after lock and each
       output carries its own tributary. A skew of 13 symbols stays
       unaligned.
   * - ``sim-regs_fd``, ``sim-regs_fd96``
     - ``svl_regs`` with ``EQ_FD = 1``: ``BUILD`` and ``LATENCY``, FDEQ reset
       values, fields and the U_LOG2 limits, ``pslverr_o`` on writes to the
       15-tap registers and tap window (which read zero) and on the gap up to
       FDEQ_CTRL, reads of the FD tap window from the snapshot, tap writes on
       the tap port once each with the strobes merged, and the FDEQ settings
       in ``cfg_o`` after a commit only.

Frequency-domain equalizer unit
-------------------------------

``dv/model/fdeq_adapt.py`` models the adaptation of ``svl_fdeq`` step by
step (marking, spectrum FIFO, error buffer, the three engine passes with the
transform of ``svl_cd``, the update epoch, refresh and hold, restart, the
start-up sequence, centroid and tap access) and joins it with the filter path
of ``dv/model/fdeq.py`` in one cycle model of the unit. The testbench returns
the errors of every marked block as ``svl_cpr`` would with no carrier phase,
from the unit's own outputs, in output cycle + 46 + c for error cycle c. In
every other cycle the error lanes carry random values with the valid low.
Every cycle is compared with the model: ``x_o`` and ``y_o`` of valid blocks,
``side_o`` (valid, epoch, mode, usable, mark), the four centroid ports and
``tap_rdata_o``.

.. list-table::
   :header-rows: 1

   * - make target
     - checks
   * - ``sim-fdeq``
     - The model's own checks against direct computation: the gradient of
       every lag against ``sum_j e(j) conj(x(64 + 2j - m))`` (within 2^-6 of
       the peak and 40 dB, against 0 dB for a wrong exponent, lag or
       conjugate), the step against that sum over 2^(s+2), impulses at lags
       65 to N-1 that leave every tap alone, pass three of the start taps
       equal to the start transform word for word, and pass three against
       numpy's DFT, for N = 128 and 256. Then on the RTL, from a random
       start state: the start-up sequence with X restarts, the Y seed, a
       re-seed, DD-LMS, DD-LMS turned off and on, and a frozen stretch in
       which no update comes into force; the same 900 blocks at U = 32 with
       no idles, one idle in 40, one in 9 with bursts of three, and one idle
       after slots 0, 1, 18, 24 to 27, 30 and 31, with identical outputs,
       every bank flipped by the update whose taps it holds, and a loop delay
       of 167 steps from each marked block to the first step after its
       centroid pulse, counted at the ports; a reset in mid-traffic, after
       which the errors of blocks marked before it still arrive, and a reset
       with the input stopped, with a tap write and a snapshot in the first
       cycle after each reset; a restart after DD-LMS (every block up
       to the next flip equals the start-tap filter of ``dv/model/fdeq.py``)
       and a restart held for 12 cycles; commits of U and of the modulation
       in mid-round (QPSK to 16QAM and back through RDE); snapshots and tap
       writes in slots 3, 8, 15 and 23 and a snapshot in slot 24; a tap write
       in the slot of a Y seed's write, which ends that update so that a
       refresh brings the taps in, and a tap write in a restart cycle, which
       the start taps override.
   * - ``sim-fdeq96``
     - The start-up sequence at P = 96 on 700 cycles.
   * - ``sim-fdeq_converge`` (long)
     - Closed loop from the spike, 8000 cycles at P = 32, DGD of 2.5 and 7.5
       symbols rotated by 0.5 rad, bit-exact with the model, then a relock.
       Each output must correlate 0.95 or more with its own transmitted
       polarization at a decision SNR of 18 dB or more, with the sequence in
       DD-LMS, and the blocks after the relock must equal the start-tap
       filter.

The runs on the simulator of record gave these results on the small build
(and P = 96 for ``sim-fdeq96``), with the RTL of the unit top and engine as
merged into this tree.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - run time
   * - ``sim-fdeq``
     - 8 of 8 pass, no assertion fired
     - 170 to 210 s of CPU
   * - ``sim-fdeq96``
     - 1 of 1 passes
     - 27 to 35 s of CPU
   * - ``sim-fdeq_converge``
     - 2 of 2 pass. At DGD 2.5 X and Y correlate 0.9995 with their own
       polarization at 29.6 dB. At DGD 7.5 they correlate 0.9994 and 0.9995
       at 29.6 and 29.7 dB, and the two outputs leave 8 symbols apart.
     - 390 s

Cover points
------------

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
     - test
   * - ``top.stall_burst``
     - tready low for 1 to 4 cycles
     - ``test_top_qpsk``, ``test_top_gaps``
   * - ``top.eb_idle_in_window``
     - an EB idle inside the compared window, or none
     - ``test_top_qpsk``, ``test_top_gaps``
   * - ``top.pol_map``
     - the channel delivers each transmitted polarization on its own lanes,
       or exchanged
     - ``test_top_qpsk``, ``test_top_exchanged``
   * - ``regs.pslverr``
     - unmapped, read-only, coefficient index, write during swap, commit while
       pending
     - ``test_regs_access``, ``test_regs_commit``, ``test_regs_swap``
   * - ``regs.strobe``
     - every ``pstrb_i`` pattern
     - ``test_regs_access``, ``test_regs_strobes``

Design review findings
----------------------

.. list-table::
   :header-rows: 1

   * - finding
     - covered by
   * - R1 idle cycle between blocks
     - EB idle assertions, and ``test_top_qpsk`` data equality across an EB
       idle when one falls in its window (cover point
       ``top.eb_idle_in_window``); bit-identical comparison with forced idle
       patterns is left to the unit tests
   * - R2 500 ppm pull-in
     - ``test_top_gaps`` and ``test_top_slip_idle`` lock and run at 500 ppm
   * - R3 integral path timing
     - not yet covered at the top level (CPR unit test)
   * - R4 pole at -1 at Kp = 2^-4, P = 32
     - not yet covered (target sweep)
   * - R5 proportional loop timing at P = 96
     - not yet covered (synthesis)
   * - R6 tap 7 on the symbol centre
     - ``test_top_qpsk`` (X and Y pilot flags coincide with the transmitted
       grid), ``test_top_exchanged_y_late`` and ``test_top_exchanged_y_early``
       (two-symbol X/Y skew), ``test_pilot_sync.test_skew_realignment``
   * - R7 CMA at 45 degree mixing
     - ``test_eq45.test_cma_45`` (20 seeds, three on the RTL), the long test
       ``sim-eq45_sweep`` (20 seeds on the RTL), ``test_top_45_degrees``
   * - R8 offset near 1/(8T)
     - not yet covered at the top level
   * - R9 common bulk delay
     - not yet covered at the top level (bypass toggle under traffic)
   * - R10 atomic commit with epochs
     - ``test_regs_commit`` (one-cycle switch of the whole configuration,
       commit while pending), ``test_top_qpsk`` (beat format switches at the
       first beat of the new epoch), ``test_top_mode_switch`` (16QAM data after
       the switch compared)
   * - R11 V&V with the estimator off
     - not yet covered at the top level
   * - R12 pilot delay and latency
     - ``test_top_qpsk`` and ``test_top_relock_and_reset`` (latency against ``LATENCY``),
       ``test_top_slip_across_idle`` (a slip confirmed across an EB idle at
       S = 256, with the latency unchanged)
   * - R13 estimator alias
     - not yet covered at the top level
   * - R14 exchanged polarizations
     - ``test_top_qpsk`` requires output X to carry transmitted X,
       ``test_top_exchanged*`` runs an exchanged channel
   * - R15 coefficient write during a swap
     - ``test_regs_swap``
   * - R16 integral path at l = 1
     - not yet covered at the top level
   * - R17 real square-law line at 2 samples per symbol
     - ``test_top_qpsk`` through lock at 300 ppm, ``test_top_gaps`` and
       ``test_top_slip_idle`` at 500 ppm
   * - R18 preload at odd EB parity
     - ``test_top_relock_and_reset`` relocks at whatever parity the EB has,
       ``test_tlock.test_relock_odd_parity`` places the restart so that the
       preload sees odd parity
   * - R22 to R25 integral pair, reopen below the reach, ramp at the block
       edge, slow average preset
     - not covered at the top level. The unit tests of ``sim-cpr_gate`` and
       the model runs ``cpr-reach``, ``cpr-gate`` and ``cpr-step`` cover them

Results
-------

These runs were made on the small build with ``BUILD=build_v1``, on a machine
shared with other simulations. The test time is the simulator's own figure
and leaves out the build. Figures in the run-time section come from the same
runs. They predate the present carrier recovery and pilot delays, so the
latency they show is 134 cycles where ``LATENCY`` now reads 137.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - test time
   * - ``sim-regs``
     - 5 of 5 pass
     - 52 s
   * - ``sim-verilator-regs``
     - 5 of 5 pass
     - 34 s
   * - ``sim-top``
     - pass (about 19,000 symbols per polarization compared, lock 638 cycles
       after the commit, latency 134)
     - 121 s
   * - ``sim-verilator-top``
     - pass
     - 34 s
   * - ``sim-top_reset``
     - pass (lock about 650 cycles after each restart, latency 134 throughout)
     - 171 s
   * - ``sim-verilator-top_reset``
     - pass
     - 52 s
   * - ``sim-top_rinit``
     - pass
     - 89 s
   * - ``sim-verilator-top_rinit``
     - pass
     - 27 s

The start-up, lock and slip tests were run on the small build on a loaded
machine, so no test time is given for them.

.. list-table::
   :header-rows: 1

   * - make target
     - result
   * - ``sim-eq45``
     - pass: all 20 seeds put each output on a different polarization with a
       correlation of 0.998 or more, after one or two X restarts; seeds 200,
       208 and 212 bit-exact on the RTL
   * - ``sim-top_startup``
     - 4 of 4 pass. 45 degrees: lock 2,770 cycles after the commit with the
       reset CMA lengths, one X restart, frozen taps equal and their centroid
       equal to the status. Time-out: five X restarts on the noisy channel,
       lock 996 cycles after the relock. Re-seed: eight Y seeds while Y was
       off, lock 590 cycles after Y came on. Slips: two per input counted,
       112 wrong symbols per polarization, all inside the slip windows
   * - ``sim-top_polmap``
     - 3 of 3 pass, X and Y aligned to the same transmitted symbol
   * - ``sim-top_centroid``, ``sim-verilator-top_centroid``
     - pass: the centroid drifts to -171 before the feedback acts and reads
       -30 to -57 over the last 1,200 cycles, with right data
   * - ``sim-tlock``
     - 10 of 10 pass. The detector asserts lock about 10,880 symbols after the
       stream starts at 100, 300 and 500 ppm, RMS timing error 0.86, 1.09 and
       1.12 % UI. The -3 dB and 4 dB starts lock after two and one time-outs
   * - ``sim-tlock96``
     - 9 of 10 pass, the odd-parity relock fails as listed. Lock at 100, 300
       and 500 ppm about 17,470 symbols after the stream starts, RMS 1.49,
       1.29 and 0.88 % UI. The -3 dB start locks after two time-outs, and the
       4 dB start locks on the noisy channel
   * - ``sim-pilot_sync``, ``sim-verilator-pilot_sync``
     - 9 of 9 pass
   * - ``sim-eq``, ``sim-eq96``, ``sim-verilator-eq``
     - 5 of 5 pass, the start-up rules with four X restarts and two or three
       Y re-seeds bit-exact
   * - ``sim-verilator-eq45``, ``sim-verilator-tlock``
     - pass
   * - ``sim-verilator-top_startup``, ``sim-verilator-top_polmap``
     - 4 of 4 and 3 of 3 pass
   * - ``sim-pilot_sync96``
     - 9 of 9 pass
   * - ``sim-eq96_seeds`` (long)
     - 2 of 2 pass, bit-exact with the model: ``test_convergence_seeds``
       (SNR 24.6 dB or more) and ``test_convergence_reset_steps`` at the
       large build's reset steps (SNR 26.8 dB or more)

The counts are those of the runs. The suites have changed since, and
``test_tlock``, ``test_pilot_sync`` and ``test_regs`` hold 11, 10 and 6 tests
today.

The top-level slip tests gave these results on the small build and, for
``sim-top_slip_reach96``, the large build, with the pilot delay of
ceil(256/P) + 6. The test time is the simulator's own figure on a loaded
machine.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - test time, simulator of record
     - test time, Verilator
   * - ``sim-top_diff``
     - pass. Off: 48 wrong symbols per polarization, all between the step
       and its first pilot. On: one wrong data symbol per polarization, the
       one after the step
     - 60 s
     - 27 s
   * - ``sim-top_slip_qam``
     - pass. 92 wrong symbols on X and 119 on Y, all inside the slip windows,
       slip counts up by 2 and 3
     - 66 s
     - 48 s
   * - ``sim-top_slip_idle``
     - pass. The idle came in the predicted cycle, one idle between the
       confirming pilots (8 blocks apart), 128 wrong symbols per
       polarization, latency 137 before and after
     - 65 s
     - 42 s
   * - ``sim-top_slip_reach``
     - pass. 177 (S = 256) and 208 (S = 232) wrong symbols per polarization,
       all between the step and its first pilot, the confirming pilot in
       lane 29
     - 28 s
     - 37 s
   * - ``sim-top_slip_reach96``
     - pass. 240 (S = 256) and 122 (S = 200) wrong symbols per polarization,
       all between the step and its first pilot
     - 143 s
     - 30 s

With the earlier pilot delay of ceil(256/P) + 4 the reach tests failed as
the specification of that delay predicted. At P = 32, 35 symbols after the
first pilot stayed wrong at S = 256 and 11 at S = 232, a rewrite reach of
192 + 29 symbols, and at P = 96, 128 (S = 256) and 88 (S = 200), a reach of
96 + k. At that delay ``sim-top_slip_idle`` passed at S = 192, the longest
spacing it reached.

Carrier capture, noise start and phase-noise bursts
---------------------------------------------------

These runs were made on the simulator of record with the CPR frequency aid
and its settings of the time (``AID_SHIFT`` 3, ``AID_COUNT`` 16, ``AID_THRESH``
1049, ``NOLOCK_BLOCKS`` 4096), on a machine shared with other simulations.
``NOLOCK_BLOCKS`` now resets to 1536, and these runs have not been repeated
at that value.
``sim-top_offset``, ``sim-top_noise_start`` and ``sim-top_pn_burst`` ran with
the timing acquisition time-out at its reset value (1,024 blocks), the others
before it was merged, with the time-out off. Each new test was also run once
in a scratch copy with a wrong expectation (the integral frequency of the
opposite sign, one 16QAM bit of X inverted, two slips per input instead of
one), and each of those failed.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - test time
   * - ``sim-top_offset``
     - 2 of 2 pass. Lock 802 cycles after the commit, 19,200 symbols per
       polarization equal, latency 137, ``SNAP_CPR`` at +0.1000/T and
       -0.1000/T within 0.0001/T, carrier lock set with no loss counted
     - 57 s, 122 s
   * - ``sim-top_offset96``
     - 1 of 2 pass. Lock 792 cycles after the commit, latency 132,
       ``SNAP_CPR`` within 0.0001/T. At +0.1/T one symbol of 19,200 on X is
       wrong (a known failure), at -0.1/T all are equal. A second run of
       +0.1/T with the acquisition time-out again had one wrong symbol on X
     - 395 s, 397 s
   * - ``sim-top_offset_qam_search`` (long)
     - 16QAM captured at +/-0.02/T, +/-0.04/T, +/-0.06/T, +/-0.08/T and
       +0.10/T, each with lock 1,786 cycles after the commit and every
       symbol equal. At -0.10/T the Y frequency runs to the +1/(8T) limit
       and stays there beyond the 3,500 cycles, and +/-0.12/T are not
       captured. The largest offset captured at both signs is 0.08/T
     - 133 s to 226 s per offset
   * - ``sim-top_offset_qam``
     - 2 of 2 pass at +/-0.08/T. Lock 1,786 cycles after the commit, 12,800
       16QAM symbols per polarization equal, latency 137, ``SNAP_CPR`` at
       +/-0.0800/T within 0.0001/T, carrier lock held
     - 126 s, 116 s
   * - ``sim-top_noise_start``
     - fail (a known failure). ``STATUS.LOS`` stays low, no register is
       written after the start, and pilot lock appears 1,056 cycles after the
       far end, shortly after both carrier lock bits. One symbol of 19,200
       on X is wrong. Without the time-out there is no lock within 6,000
       cycles and ``SNAP_TL`` shows acquisition done without timing lock
     - 122 s (314 s without the time-out)
   * - ``sim-top_pn_burst``
     - 2 of 2 pass. QPSK: the carrier walks -103 degrees in the burst, 44
       wrong symbols per polarization from stream index 51,924 up to the
       pilot at 51,968, slip counts 0 to 1 on each input. 16QAM: +91
       degrees, 47 and 41 wrong symbols from 94,223 and 94,225 up to the
       pilot at 94,272, slip counts 0 to 1
     - 104 s, 99 s
   * - ``sim-top_pn_burst96``
     - pass. -94 degrees in the burst, 36 and 37 wrong symbols from stream
       index 105,884 and 105,873 up to the pilot at 105,920, slip counts up
       by one on each input (Y had counted one slip during acquisition)
     - 226 s
