Test plan
=========

We verify Serval-DSP against its specifications (the interface, the register
map and the unit documents) with cocotb testbenches. Every expected value
comes from a Python model written from the specification, from numpy, or from
the transmitted data of the channel model. The RTL is never the reference.

Every test in ``TESTS`` runs in CI (``make test``) on the simulator of record.
The tests in ``COV_TESTS`` also run on Verilator in CI for line and branch
coverage, and ``make test-verilator`` runs every test on Verilator. Tests in
``LONG_TESTS`` and the sweeps run only by name. A test is run alone with
``make sim-NAME``, where NAME is its entry in ``TESTS`` or ``LONG_TESTS`` in
``dv/tests/*.mk``. Tests that fail today stay in the suite and are listed in
``dv/known_failures.txt``. An entry that holds for one make test alone carries
that name after ``@`` (``@tlock96`` for ``tlock`` at P = 96).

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
   * - register file macros
     - ``rtl/common/macros/svl_regfile_model.sv``
     - the PDK's macros, whose read data turn unknown at a clock edge
       without a read (inverted in the Verilator runs, which have no X)

The APB master is cocotbext-apb's ``ApbMaster``. The output port is driven by
cocotbext-axi's ``AxiStreamSink``, whose pause input gives the backpressure.
Cover points use cocotb-coverage and are written to ``coverage_<test>.xml``
beside the results file.

Channel model
-------------

The channel model builds both polarizations on a grid of eight points per
symbol in the frequency domain and samples it at the ADC times by cubic
interpolation. It contains:

- DP-QPSK and DP-16QAM with the pilot scheme of the interface specification,
  with optional format changes at given stream indices,
- root-raised-cosine pulses (roll-off 0.2 by default),
- chromatic dispersion as ``exp(j*beta2*L*w^2/2)`` with ``beta2*L`` in symbol
  periods squared,
- DGD between principal states and a fixed or random unitary rotation,
- carrier offset, sinusoidal frequency jitter and Wiener phase noise, with
  bursts in which the Wiener variance is raised for a given number of
  symbols,
- a symbol rate below P times the clock by a given ppm, with sinusoidal timing
  jitter, so that the ADC delivers exactly 2P samples per clock,
- AWGN with SNR = 2/sigma^2 against symbols of energy 2, as in "A Novel
  Low-Latency Parallel Architecture for Digital PLL with Application to
  Ultra-High Speed Carrier Recovery Systems", Section 2.1, optionally at a
  higher SNR for a first stretch of blocks while the loops acquire,
- lane skew, IQ gain and phase imbalance, DC offsets, and an 8-bit ADC with
  clipping,
- Gaussian noise alone at the ADC, at the signal's level by default, up to
  the symbol time at which the far end appears.

The noise is white over the ADC band, so the SNR is Es/N0 behind a matched
filter. 16QAM keeps the mean symbol energy of QPSK (a level step of 229
against the QPSK amplitude of 512). A burst and a noise-only start change
nothing else in the stream, so a stream with one equals the stream without it
up to the burst's first sample.

The model returns the four lanes as 2P-sample blocks, the transmitted bits,
symbols and pilot mask per polarization, and the symbol time of every ADC
sample and of every lane. The CD coefficient set for a dispersion is built in
the format of the CD specification.

Floating-point twin
-------------------

The twin runs the chain's algorithms in double precision and block by block:
DC removal, Gram-Schmidt IQ correction and power normalization, overlap-save
CD compensation with the same coefficient design, a Gardner loop preloaded by
the square-law rate estimate, the 2x2 equalizer with its CMA, RDE and DD-LMS
sequence, the fourth-power frequency estimator, and the parallel DPLL with the
16QAM nearest-point detector. It leaves out:

- fixed-point rounding and saturation,
- fractional deskew and loss of signal,
- the equalizer's convergence and correlation tests with their restarts and
  re-seeds (the twin's phases have fixed lengths), while its gradient windows,
  error-return delay of 56 blocks and steps (2^(1-s) per window for the
  chain's step s) are the chain's,
- the timing loop's pipeline, replaced by a delay of a few blocks, and the
  lock detector (the equalizer starts 512 blocks after the timing loop),
- Viterbi-and-Viterbi, configuration epochs and the pilot search (the pilot
  grid comes from the transmitted stream, the quadrant from the received
  pilots).

Top-level set-up
----------------

All top-level tests run on ``svl_top`` at P = 32 with these settings unless a
test says otherwise: DP-QPSK, ``beta2*L`` = 1.5 T^2 with coefficients loaded
through APB, 300 ppm, a fixed 30 degree rotation, an offset of 0.001/T with
the estimator on, a combined linewidth of 2e-5/T, 16 dB SNR and S = 64. The
register reset values hold otherwise, except that both CMA phases are cut to
32 updates. The commit of the CD set is followed by a relock, because the
timing acquisition needs the dispersion compensated. A test waits for timing
lock, pilot lock on both polarizations and the equalizer in DD-LMS, read
through snapshots every 128 cycles, and then lets 128 cycles pass before it
compares. Hard decisions are taken as the signs of the LLRs and compared with
the transmitted bits of the same polarization after one alignment for the
whole window, so a lost or repeated symbol also fails.

Latency is measured with the configuration epoch. A commit toggles the epoch
that enters with the ADC block of the next cycle. The probe records the cycle
in which the epoch changes at the front-end input and at every unit boundary,
and the cycle in which the first beat of the new epoch is on the output port.
Each unit's passage must equal its budget (the EB's at least its two cycles),
and the sum less the EB residency must equal ``LATENCY``.

The slip tests turn the queued ADC samples of both polarizations by a quarter
turn from a chosen sample on, which equals a carrier phase step, at least 16
symbols from a pilot. Backpressure stays within the 8-beat FIFO in the data
comparisons, because the chain never stalls and sustained backpressure must
drop beats. The drop path is tested in ``test_top_gaps``.

The BER setting is that of the whole-chain target: ``beta2*L`` = 4.0 T^2 (60
of the 64 overlap samples) with the band-limited coefficient set of the CD
specification, 300 ppm, a random rotation and random principal states, a DGD
of T/4, an offset of 0.001/T with the estimator on, and Wiener phase noise of
2e-5/T (QPSK) or 5e-6/T (16QAM). Errors are counted on data symbols of both
polarizations only.

The offset-edge tests check the last point of the ``SNAP_FOE`` accuracy row
(Interface, Monitor accuracy) on the decisions as well. Every register keeps
its reset value, so the estimator runs with ``FOE_CTRL`` at reset and the
pilots are 64 symbols apart. The channel is DP-QPSK with pilots, RRC 0.2 at
two samples per symbol, no dispersion, a random rotation, Wiener phase noise
of 2e-6/T and 32 codes RMS per lane. The far end is 100 to 500 ppm slow and
the carrier starts at a random phase, both drawn from the seed. Each output
polarization is aligned on its pilots, which repeat every 511 pilots, and the
data then pick the candidate whose quadrant turns are constant or advance by
a quarter turn per symbol. The alignment therefore holds when the estimate
sits on its quarter-turn alias, which leaves every pilot right and three data
symbols in four wrong.

The symbol error ratio bound is that of ideal coherent QPSK at 9 dB
(``2Q - Q^2`` with ``Q = Q(sqrt(Es/N0))``), 4.8e-3 against 1.6e-3 at 10 dB.
The 1 dB allowance is about twice the chain's penalty at BER 1e-3 (10.36 dB
against 9.8 dB, ``make ber-sweep``), and the alias gives 0.75. The
progression share is the largest share of data symbols whose quadrant turn
equals a constant plus or minus the symbol index, modulo 4. Right data give
about 0.25, the alias 1.0, and the bound is 0.5.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - make target
     - test
     - checks
   * - ``sim-top``
     - ``test_top_qpsk``
     - After lock, a window under short stalls: hard decisions equal to the
       transmitted bits, every LLR in slots 0 and 1 non-zero and slots 2 and
       3 zero, pilot flags exactly on the transmitted pilots. EB written minus
       read equals the fill, and every valid EB block gives one beat. The
       latency of two commits equals ``LATENCY``, and a final commit to 16QAM
       switches the beat format exactly at the first beat of the new epoch.
   * - ``sim-top_reset``
     - ``test_top_relock_and_reset``
     - Without dispersion, the CD in bypass. ``CTRL.RELOCK`` in mid-traffic
       with a read in the first cycle after the restart pulse, then a reset in
       mid-traffic with the ADC running: ``m_axis_tvalid_o`` and ``pready_o``
       low in reset, a read of ``ID`` in the first cycle after it, the
       configuration back at its reset values. Lock, data equality and the
       same latency after each.
   * - ``sim-top_rinit``
     - ``test_top_random_start``
     - Every state element starts from a random value. Outputs known after
       reset, lock, data equality and latency.
   * - ``sim-top_bittrue``
     - ``test_chain_bittrue``
     - A CD commit with a bank swap, a relock and a second epoch under output
       stalls. The whole chain against the chain model at every unit boundary
       and on every beat.
   * - ``sim-top_gaps``
     - ``test_top_gaps``
     - At 500 ppm without noise. The latency after lock, after a switch to
       16QAM and after a commit with a CD bank swap whose first new-epoch block
       leaves the EB right behind an idle (retried on a miss). Stall bursts of
       1 and 2 cycles across an EB idle. A 20-cycle stall: the accepted beats
       equal the FIFO model of the demapper specification cycle by cycle, the
       drop counter equals the model's drops, the stream has exactly one gap
       and the DROP interrupt is set. A reset in mid-traffic with an access in
       the first cycle after it, both banks read back zero, the set loaded
       again, lock, data equality and the same latency.
   * - ``sim-top96``
     - ``test_top_large``
     - P = 96 on fewer symbols. QPSK with dispersion, hard decisions equal to
       the transmitted bits, and the latency of the first commit, after lock,
       a relock, a switch to 16QAM and a reset, equal to ``LATENCY`` and at
       most 200 cycles.
   * - ``sim-top_qam``
     - ``test_top_16qam``
     - DP-16QAM at 30 dB with ``beta2*L`` = 2.5 T^2, random rotation and
       principal states, a DGD of T/4 and a linewidth of 5e-6/T. Fixed-length
       X-only CMA (``EQ_CONV`` 0), 128 CMA updates per phase, 64 RDE updates,
       estimator window 2^6 with average 2^-5. After lock every beat is 16QAM
       with all four slots non-zero, the pilot lock bits are set, and all four
       hard decisions equal the transmitted bits.
   * - ``sim-top_qam``
     - ``test_top_mode_switch``
     - QPSK, then 16QAM from stream index 60,000 and QPSK again from 90,000,
       each met by a commit of ``MODE`` on the ADC block that carries it. The
       latency stays at ``LATENCY``, no beat mixes formats, the first beat of
       each epoch carries the new format, and outside 12 beats either side of
       each change the decisions equal the transmitted bits.
   * - ``sim-top_qam96`` (long)
     - ``test_top_16qam_large``, ``test_top_mode_switch_large``
     - As above at P = 96 with a 200-cycle window at the large build's reset
       steps, the format changes at stream indices 180,000 and 270,000.
   * - ``sim-top_qam96_short``
     - ``test_top_16qam_short``
     - The 16QAM scenario of ``sim-top_qam96`` on a stream of 3,600 clocks,
       with lock within 2,400 cycles of the commit.
   * - ``sim-top_qam_bittrue96`` (long)
     - ``test_qam_start_bittrue``
     - The 16QAM scenario at P = 96 from the commit through both CMA phases,
       RDE and into DD-LMS with pilot lock, against the chain model at every
       unit boundary and on every beat.
   * - ``sim-top_qam_seeds`` (long)
     - ``test_qam_start_seed1`` to ``_seed5``
     - 16QAM start-up at 30 dB with the bring-up writes of the interface
       specification, five seeds on the RTL.
   * - ``sim-top_ber``
     - ``test_ber_setting_bittrue``
     - The RTL at the BER setting, through acquisition at 16 dB and into
       11.5 dB, against the chain model at every unit boundary and on every
       beat, the pilot lock bits of tuser excepted.
   * - ``sim-top_ber``
     - ``test_ber_penalty_qpsk``, ``test_ber_penalty_16qam``
     - On the bit-true chain model at the BER setting with a first stretch at
       16 dB (QPSK) or 24 dB (16QAM): the BER at the twin's SNR plus the
       allowed penalty (0.5 dB QPSK at 10.5 dB, 1.0 dB 16QAM at 17.5 dB) must
       not exceed the twin's BER.
   * - ``sim-top_startup``
     - ``test_top_45_degrees``
     - Exactly 45 degree equal-power mixing, no dispersion, the reset CMA
       lengths. After lock each output carries its own polarization. Then
       ``FREEZE`` under traffic: two tap snapshots 400 cycles apart are equal,
       the update count holds, the data stay right, and the centroid computed
       from the tap window equals the one in ``SNAP_EQ_START``. After the
       release the taps and the count move again.
   * - ``sim-top_startup``
     - ``test_top_cma_timeout``
     - 4 dB SNR for the first 2,600 clocks, then 16 dB, with an X-only
       time-out of 96 updates and ``TL_ACQ.TIMEOUT`` 0. Before the channel
       clears the sequence is still in X-only CMA with at least two X restarts
       counted. A relock after the clear brings lock and right data.
   * - ``sim-top_startup``
     - ``test_top_reseed``
     - The Y transmitter is off for the first 2,200 clocks. At least one Y
       re-seed is counted, and once Y is on both outputs carry their own
       polarization.
   * - ``sim-top_startup``
     - ``test_top_slip``
     - Carrier steps of +90 and -90 degrees after lock. The slip count of each
       input rises by exactly two, and wrong decisions lie only between a step
       (less two symbols) and the first pilot at or after it.
   * - ``sim-top_polmap``
     - ``test_top_exchanged``, ``test_top_exchanged_y_late``,
       ``test_top_exchanged_y_early``
     - The channel exchanges X and Y, in two runs with the Y lanes also two
       symbols late or early. Transmitted X leaves in the X slots, and both
       outputs align to the same transmitted symbol.
   * - ``sim-top_xy_reach``
     - ``test_top_xy_reach``
     - A start-up in which the equalizer leaves X and Y three symbols apart.
       The case is set in ``dv/tests/cases/xy_reach.json``: DP-QPSK at 20 dB,
       500 ppm, a random rotation, an offset within 0.01/T, a linewidth of
       2e-6/T, RMS 45.5 per lane, DC up to 12 and lane skews of 9, 5, 8 and 6
       samples, with ``EQ_CTRL.MU_CMA_SHIFT`` 10. After reset the test
       writes ``EQ_CTRL``, ``FE_DESKEW`` (every lane delayed to 9 samples)
       and ``CTRL`` 0x5, the commit and the relock in one write, and then
       takes only snapshots.
       After lock the pilot unit's input is aligned against the transmitted
       stream: X and Y must enter it at least three and at most seven
       symbols apart, and the offsets of ``SNAP_PILOT`` must differ by that
       distance. Hard decisions equal the transmitted bits, each output
       carries its own polarization, and X and Y align on the same
       transmitted symbol with coinciding pilot flags in every beat.
   * - ``sim-top_xy_pol``, ``sim-top_xy_pol96`` (long)
     - ``test_top_xy_pol``
     - A start-up in which both outputs can settle on one polarization. The
       case is set in ``dv/tests/cases/xy_pol.json``. ``rst_ni`` is held low
       for four cycles, every register keeps its reset value but
       ``EQ_CTRL``, written with ``MU_CMA_SHIFT`` two below reset
       (0x0D0C0A02 small, 0x0E0D0B02 large), and ``CTRL`` 0x5 follows.
       ``STATUS`` is polled until ``COMMIT_PENDING`` clears. The channel is
       DP-QPSK with pilots, RRC 0.2 at two samples per symbol, no
       dispersion, 500 ppm slow, a random rotation and an offset within
       0.01/T drawn from the seed, a linewidth of 2e-6/T, 32 codes RMS per
       lane and 20 dB. The channel is drawn for 12,000 cycles, and the CI
       case runs the first 8,000 of them. Each output is cut into windows of
       four beats (two in the large build). The products of each symbol's
       hard decision with the conjugate of the one before, which no carrier
       phase or offset changes, are correlated with those of both
       transmitted streams, pilots excluded, at every lag within eight
       blocks of the latency. An output carries a tributary when the
       correlation, normalized to the window, is at least 0.9. In every
       window of the last 1,000 cycles X must carry transmitted X and Y
       transmitted Y, with both pilot-lock bits of ``tuser`` set. A stretch
       with both outputs on one tributary and both lock bits set ends only at
       a window where lock is lost or the outputs carry two tributaries, and
       it must not exceed 146 cycles (142 in the large build). The bound
       adds 16 updates of four blocks, because a merge that starts late in a
       guard period is decided by the next full period, a ``LEAD`` of at
       most 72 blocks, two idle cycles and two windows. ``SNAP_EQ``,
       ``SNAP_EQ_START`` and
       ``SNAP_PILOT`` are logged every 256 cycles, with the timing and
       carrier locks.
   * - ``sim-top_diff``
     - ``test_top_differential``
     - A step of +90 degrees with ``DIFF_EN`` 0: wrong decisions only from two
       symbols before the step up to its first pilot, one slip and one pilot
       error per input. The far end then encodes differentially and
       ``DIFF_EN`` is committed on the block of the change. A step of -90
       degrees leaves one or two consecutive wrong data symbols next to the
       step and is still counted as a slip.
   * - ``sim-top_slip_qam``
     - ``test_top_slip_16qam``
     - The 16QAM set-up, then steps of +90 and -90 degrees and a quarter turn
       of transmitted Y alone. All four bits are right except from 12 symbols
       before each step to its first pilot, on the polarizations it turns.
       ``SNAP_PILOT_SLIP`` and ``SNAP_PILOT_ERR`` rise by two on one input and
       three on the other, and pilot lock is held.
   * - ``sim-top_slip_idle``
     - ``test_top_slip_across_idle``
     - S = 256 at 500 ppm. The step is placed so that the two pilots that
       confirm the slip leave on either side of an EB idle (retried at the
       next idle on a miss). Wrong decisions only up to the first pilot, the
       same delay from the EB to the output port for every block, and
       ``LATENCY`` before and after.
   * - ``sim-top_slip_reach``, ``sim-top_slip_reach96``
     - ``test_top_slip_reach``, ``test_top_slip_reach_large``
     - S = 256 and 232 (P = 32) or 256 and 200 (P = 96), each committed as the
       far end changes its spacing. One step per spacing, with wrong decisions
       only between the step and its first pilot.
   * - ``sim-top_centroid``
     - ``test_top_centroid_drift``
     - The DGD ramps from 0 to 0.4 symbol, and the centroid feedback is
       committed after lock with ``CENT_SHIFT`` 5 and ``CENT_DEAD`` 16. Before
       the loop uses the pulses the centroid must grow past four times the
       dead band, and by the end it must be back to half that or less, with
       right data.
   * - ``sim-top_frontend``
     - ``test_top_frontend``
     - Lane skews of 0.3, -0.4, 0.45 and -0.25 samples and IQ imbalance (gain
       1.1 and 0.92, phase 0.12 and -0.08 rad): data equality after lock. The
       monitor readings 1,000 cycles after the link is up meet the QPSK bounds
       of the interface specification. Then 200 blocks of silence:
       ``STATUS.LOS``, ``SNAP_FE.LOS`` and ``IRQ_STATUS.LOS`` set, ``irq_o``
       rising 25 cycles after the first silent block within a few cycles of
       register delay, AGC gains held, LOS cleared when the signal returns,
       lock again with no register access, data equality, one LOS entry in
       ``SNAP_EVENTS`` and the same latency.
   * - ``sim-top_frontend``
     - ``test_top_loss_interrupts``
     - The far end stops sending pilots: both pilot lock bits fall in tuser,
       ``PILOT_LOSS`` and ``CPR_LOSS`` are set with their counts, and
       ``TL_LOSS`` stays clear. Then 120 blocks of silence: ``LOS`` and
       ``TL_LOSS`` set, one timing-lock loss and one LOS entry counted.
   * - ``sim-top_acq_noisy``
     - ``test_top_acq_noisy``
     - No register write after reset and no dispersion. -3 dB SNR for 1.5
       times the reset ``TL_ACQ.TIMEOUT``, then 16 dB. Both pilot locks and
       both carrier locks hold over two polls, a window equals the
       transmitted bits, a snapshot shows at least one acquisition time-out,
       and the whole run is bit-exact with the chain model.
   * - ``sim-top_acq_seeds`` (long)
     - ``test_top_acq_operating_seed1``, ``_seed2``
     - QPSK at 11.4 dB from reset on the BER setting, brought up as the
       interface specification states. 5,000 cycles bit-exact with the chain
       model, then acquisition by the rule of ``make acq-sweep``.
   * - ``sim-top_offset``, ``sim-top_offset96``
     - ``test_top_offset_positive``, ``test_top_offset_negative`` (and
       ``*_large``)
     - QPSK at +0.1/T and -0.1/T with the estimator and V&V off. After lock a
       window (600 clocks at P = 32, 200 at P = 96) equals the transmitted
       bits with pilot flags, every beat carries both pilot lock bits, no
       pilot-lock or carrier-lock loss is counted, ``SNAP_CPR`` holds the
       offset within 0.002/T, and a commit after lock shows ``LATENCY``.
   * - ``sim-top_offset_qam``
     - ``test_top_offset_16qam_positive``, ``_negative``
     - The 16QAM set-up with the estimator and V&V off at plus and minus the
       largest offset that ``sim-top_offset_qam_search`` captures at both
       signs, over 400 clocks, on all four bits.
   * - ``sim-top_offset_qam_search`` (long)
     - ``test_top_offset_16qam_search``
     - The same at 0.02/T to 0.12/T in steps of 0.02/T, each sign its own
       test, with lock within 3,500 cycles of the commit.
   * - ``sim-top_step``
     - ``test_top_step_beyond_reach``, ``test_top_step_reopen``
     - Estimator and V&V off, locked at 0.001/T, then a carrier frequency step
       of 1.25 times the plain loop's reach. Carrier lock falls with
       ``CPR_LOSS`` and its count, through the pilot-loss re-arm or, with
       ``PILOT_CTRL.ERR_LIMIT`` 63, through the reopen rule. Both carrier locks
       return within 1,000 blocks, then 600 beats equal the transmitted data,
       ``SNAP_CPR`` holds the new offset within 0.0005/T, and the latency
       equals ``LATENCY``.
   * - ``sim-top_noise_start``
     - ``test_top_noise_start``
     - Noise alone at the signal's level for 1,500 clocks, then the far end at
       +0.1/T without dispersion. No register is written after the start-up
       commit, which is made while the input is still noise. ``STATUS.LOS``
       stays low, pilot lock appears within 6,000 cycles of the far end, and
       600 clocks then equal the transmitted bits.
   * - ``sim-top_foe_edge``, ``sim-top_foe_edge96`` (long)
     - ``test_top_foe_edge_positive``, ``_negative``
     - QPSK at +(1/8 - 0.002)/T and -(1/8 - 0.002)/T and 10 dB from a reset
       of four cycles, with no register written, on the offset-edge channel
       (Top-level set-up). Lock within 6,000 cycles, then from 1,000 cycles after lock to
       cycle 8,000: ``SNAP_FOE`` within 0.003/T of the offset at every read
       (every 500 cycles), pilot lock in every beat, and on each
       polarization a symbol error ratio of at most 4.8e-3 with no
       quarter-turn progression. The seeds are in
       ``dv/tests/cases/top_foe_edge.json``.
   * - ``sim-top_pn_burst``, ``sim-top_pn_burst96``
     - ``test_top_pn_burst_qpsk``, ``test_top_pn_burst_16qam``,
       ``test_top_pn_burst_qpsk_large``
     - A Wiener linewidth of 0.03/T for 16 symbols in mid pilot period after
       lock, placed so that the burst turns the carrier by 45 to 135 degrees.
       Wrong decisions only from the burst to the next pilot, all of them
       turned by the burst's quarter turn, slip and pilot-error counts up by
       exactly one per input, pilot lock held.
   * - ``sim-top_offset_record96``, ``sim-top_noise_record``,
       ``sim-top_step_record`` (long)
     - ``test_offset_positive_recorded``, ``test_noise_start_recorded``,
       ``test_step_reopen_recorded``
     - The runs of ``test_top_offset_positive_large``,
       ``test_top_noise_start`` and ``test_top_step_reopen`` against the chain
       model bit for bit.
   * - ``sim-regs``
     - ``test_regs_*``
     - Reset value of every register and of the coefficient window, RW masks,
       reserved bits, byte strobes, RO writes and unmapped addresses with
       PSLVERR, coefficient indices at or above N, commit atomicity (the
       active configuration changes once, in one cycle), a commit while one is
       pending, writes during a swap, bank visibility across swaps, relock
       alone and with a pending commit, the interrupts with enable and W1C
       clear, and the monitor on an idle input.
   * - ``sim-regs_strobe``
     - ``test_regs_strobes``
     - All 16 byte-strobe patterns on a full-width register, and a commit
       written with no strobe that must do nothing.
   * - ``sim-regs_header``
     - ``test_regs_header``
     - ``sw/svl_regs.h`` compiled against the register map: offsets, control,
       status and interrupt bits, field macros, and each write field written
       to the RTL and read back.

The offset-edge seeds were found by ``make foe-edge-sweep`` on the RTL with
the 34-bit estimate, before the estimate was held within one turn. Every
failing run shows the quarter-turn alias: ``SNAP_FOE`` 0.25/T from the
offset with the opposite sign, a symbol error ratio of 0.75 on both
polarizations, a progression share of 1.00 and every pilot lock held. Every
passing run stayed within 0.0020/T in ``SNAP_FOE`` and between 2.0e-3 and
3.2e-3 in symbol error ratio.

.. list-table::
   :header-rows: 1

   * - make target
     - offset
     - seeds run
     - failing with the 34-bit estimate
   * - ``sim-top_foe_edge_sweep``
     - +(1/8 - 0.002)/T
     - 1 to 16
     - 4, 10 and 16
   * - ``sim-top_foe_edge_sweep``
     - -(1/8 - 0.002)/T
     - 1 to 16
     - 3, 4 and 5
   * - ``sim-top_foe_edge_sweep96``
     - +(1/8 - 0.002)/T
     - 1 to 6
     - none
   * - ``sim-top_foe_edge_sweep96``
     - -(1/8 - 0.002)/T
     - 1 to 6
     - 3

Seeds 7 and 8 of the large build were not run. ``sim-top_foe_edge`` takes
seed 4 (positive) and seed 5 (negative), and ``sim-top_foe_edge96`` seed 3
at both signs. With the one-turn estimate the results are these. The sweep
was not run again in full.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - CPU time
   * - ``sim-top_foe_edge``
     - 2 of 2 pass. ``SNAP_FOE`` within 0.0011/T, symbol error ratio 2.6e-3
       to 2.9e-3
     - 304 s
   * - ``sim-top_foe_edge96``
     - 2 of 2 pass. ``SNAP_FOE`` within 0.0008/T, symbol error ratio 2.1e-3
       to 2.8e-3
     - 817 s
   * - ``sim-top_foe_edge_sweep`` with ``FOE_EDGE_SEEDS=3,4,5,10,16``
     - 10 of 10 pass, the six runs that failed with the 34-bit estimate
       among them. Symbol error ratio 2.4e-3 to 3.1e-3
     - 1,343 s
   * - ``sim-foe``, ``sim-foe96``
     - 5 of 5 pass in each build. ``test_wrap`` failed in both builds with
       the 34-bit estimate, first at the block of cycle 53 (P = 32)
     - 7 s, 7 s

X/Y realignment reach
---------------------

The 15-tap equalizer seeds its Y filters as the conjugate-reversed X filters,
so an X filter that settles off the centre tap leaves X and Y apart, and no
loop pulls the filter back. We found such start-ups with ``make xy-sweep``
on the RTL from before the reach grew to seven symbols. At the reset
settings the taps stayed within one tap of the centre in every seed we ran.
A faster X-only CMA (``EQ_CTRL.MU_CMA_SHIFT`` 10 in the small build) lets
the taps follow the timing drift at 500 ppm while the timing loop acquires,
and two of eight seeds then left X and Y three symbols apart. The first of
them is the case of ``sim-top_xy_reach``.

.. list-table::
   :header-rows: 1

   * - ``make xy-sweep`` settings
     - seeds
     - outcome on the RTL before the change
   * - P = 32, lane skews 9, 5, 8 and 6, reset values
     - 1 to 3
     - aligned, largest taps at the centre
   * - P = 32, lane skews 31, 0, 24 and 7, reset values
     - 1 to 6
     - aligned in 4 seeds. Seeds 4 and 5 locked one pilot search only
       within 6,000 cycles, with the equalizer in DD-LMS and its largest taps
       at the centre, and seed 4 does the same after the change
   * - P = 32, 500 ppm, ``TL_CTRL.ACQ_LOG2`` 8
     - 1, 2
     - aligned
   * - P = 32, 500 ppm, ``MU_CMA_SHIFT`` 9
     - 1, 2
     - no pilot lock within 6,000 cycles, largest taps 3 and 5 taps off
       the centre
   * - P = 32, 500 ppm, ``MU_CMA_SHIFT`` 10
     - 1 to 8
     - seeds 1 and 6 three symbols apart with the tributaries left
       exchanged, seed 7 two symbols apart and realigned, seed 2 aligned,
       seeds 3, 4, 5 and 8 without pilot lock within 6,000 cycles
   * - P = 32, 500 ppm, ``MU_CMA_SHIFT`` 11
     - 1 to 4
     - aligned
   * - P = 96, lane skews 9, 5, 8 and 6, reset values
     - 1 to 24
     - aligned, largest taps at most one tap off the centre
   * - P = 96, 500 ppm, reset values
     - 1 to 3
     - aligned
   * - P = 96, 500 ppm, ``MU_CMA_SHIFT`` 11
     - 1, 2
     - no lock within 4,000 cycles

The realignment tests gave these results on the simulator of record before
and after the change of reach. The CPU time is that of the make target after
the change, on a shared machine.

.. list-table::
   :header-rows: 1

   * - make target
     - before
     - after
     - CPU time
   * - ``sim-pilot_sync``, ``sim-pilot_sync96``
     - ``test_skew_reach`` fails in both builds: 20 of 28 runs not realigned,
       every distance from 3 to 7 either way, and the exchanged runs left
       on the wrong tributaries
     - 12 of 12 pass in each build
     - 9 s, 9 s
   * - ``sim-pilot_fd``, ``sim-pilot_fd96``
     - ``test_skew_realignment`` fails at -13 symbols in both builds
     - 2 of 2 pass in each build
     - 10 s, 13 s
   * - ``sim-top_xy_reach``
     - fails. X enters the pilot unit three symbols behind Y (largest taps
       xy 7 and yx 1), and output X carries transmitted Y
     - passes. Lock 5,740 cycles after the write, ``SNAP_PILOT`` offsets X
       34 and Y 31, 598 beats with X and Y aligned
     - 138 s
   * - ``sim-top_fd``, ``test_top_fd_skew`` and ``test_top_fd_skew_reach``
       alone
     - ``test_top_fd_skew_reach`` fails with X and Y 15 symbols apart at
       the output
     - both pass. Pilot lock 328 cycles after the tap writes, offsets 1 and
       50 at 15 symbols, 600 beats aligned
     - 78 s for the two

Two outputs on one polarization
-------------------------------

Without the correlation guard the 15-tap equalizer compared its outputs
once, at the end of joint CMA, at lags of up to three symbols. An output that
converged later onto the polarization the other one carried stayed there
with both pilot searches locked and no re-seed. We ran the case of
``sim-top_xy_pol`` with ``make xy-pol-sweep`` (12,000 cycles after the
write per seed) on the RTL with that one test and on the RTL with the guard.
A run passes when both outputs end on their own tributaries with both locks
over the last 1,000 cycles and no locked stretch on one polarization
exceeds the bound.

.. list-table::
   :header-rows: 1

   * - build, seeds
     - one test at the end of joint CMA
     - correlation guard
   * - P = 32, 1 to 16
     - 13 pass. Seeds 5 and 14 end with both outputs on transmitted Y,
       locked from 7,471 and 4,826 cycles after the write to the end, no
       re-seed. Seed 4 stays in X-only CMA (ten restarts)
     - 15 pass, seven of them after one or two re-seeds (seeds 5, 8, 9, 11,
       13, 14 and 16). No locked stretch on one polarization in any seed.
       Seed 4 stays in X-only CMA as before
   * - P = 96, 1 to 12
     - 8 pass. Seeds 4, 5 and 12 end with both outputs on transmitted X
       (locked from 4,625, 3,912 and 4,571 cycles on) and seed 10 on
       transmitted Y (from 5,905 cycles on), no re-seed
     - 12 pass, seeds 4, 5, 10 and 12 after one re-seed. No locked stretch
       on one polarization

``make xy-sweep XY_MU_CMA=10 XY_PPM=500`` (lane skews, DC and the checks of
``sim-top_xy_reach``) passes seeds 1, 2 and 7 on both RTL versions. Seeds
3, 4 and 8 lock neither pilot search within 6,000 cycles on both. Seed 5
locks neither without the guard and passes with it, and seed 6 locks with
output X on transmitted Y without the guard and locks neither search with
it.

The CI case is seed 14 of the small build over 8,000 cycles. Without the
guard both outputs carry transmitted Y with both locks set for the last
3,185 cycles, and with it the test passes after one re-seed. ``make
sim-top_xy_pol`` took 70 s of CPU time and ``make sim-top_xy_pol96`` (seed
5, 12,000 cycles) 346 s.

Unit tests
----------

Most unit tests compare the RTL with its bit-true model in every cycle, with
idle cycles, commits and a reset or restart in mid-traffic, and then check
the outcome against the transmitted data, numpy or the channel's truth. Most
run in both builds, the large one as ``NAME96``.

.. list-table::
   :header-rows: 1

   * - make target
     - test module
     - checks
   * - ``sim-fe``, ``sim-fe96``
     - ``test_fe``
     - Integer and fractional deskew, DC and AGC convergence, IQ correction,
       restart and loops off on an epoch, LOS rising and clearing on time.
   * - ``sim-cd``, ``sim-cd96``
     - ``test_cd``
     - Random, low-level and dispersed input in bypass and through a set, bank
       swaps and bypass toggles under traffic with writes racing the swap,
       invalid blocks, the coefficient port and read-back after reset.
   * - ``sim-cd_sqnr``, ``sim-cd_sqnr96``
     - ``test_cd_sqnr``
     - SQNR against numpy.fft overlap-save with the same coefficients, 35 dB
       or more.
   * - ``sim-cd_wrap``, ``sim-cd_wrap96``
     - ``test_cd_wrap``
     - Out-of-band noise at 4.0 T^2: the band-limited set keeps every output
       position within the limit of the CD specification.
   * - ``sim-cordic_vector``, ``sim-cordic_rotate``, ``sim-cordic_prefolded``
     - ``test_cordic``
     - The three parameter sets of ``svl_cordic`` against the plain
       iteration, with a random enable.
   * - ``sim-farrow``
     - ``test_farrow``
     - Within one LSB of the rounded, clipped cubic Lagrange value, exact at
       mu = 0.
   * - ``sim-timing``, ``sim-timing96``
     - ``test_timing``, ``test_timing96``
     - Interpolator, EB and loop: forced skips and NCO loads at the range
       ends, invalid input, the loop bit-true with gain epochs and restarts,
       lock at 100, 300 and 500 ppm within 20,000 symbols with no sample lost
       or repeated and an RMS error of 2% UI or less, a relock, and status
       after reset.
   * - ``sim-timing_targets``, ``sim-timing_targets96``
     - ``test_timing_targets``
     - The timing targets at 500 ppm with 100 kHz, 100 ppm with 1 MHz and
       300 ppm with 3 MHz of timing jitter.
   * - ``sim-tlock``, ``sim-tlock96``
     - ``test_tlock``
     - Lock and lock metric against the model every cycle. Lock at 100, 300
       and 500 ppm, none on zeros, white or band-shaped noise, lock lost when
       the signal vanishes, empty windows after a restart on zeros, a relock
       at odd EB parity, centroid pulses used only from the 1,025th after
       lock and a bias that leaks away after lock falls. Starts at -3 dB and
       4 dB that clear to 12 dB, and a lock broken by noise with the far end
       back at 500 ppm: the ``acq_restart`` pulses follow the count rule and
       the loop locks again with no restart from outside.
   * - ``sim-tlock_window``, ``sim-tlock_window96``
     - ``test_tlock_window``
     - Faint input, tracking without acquisition: every window before and
       after a restart reads its share.
   * - ``sim-tacq``, ``sim-tacq96``
     - ``test_tacq``
     - On noise the time-out pulses come exactly ``T + 1`` cycles apart, and
       a signal that appears locks for good. A lost lock re-arms the count.
       Invalid CD cycles, a held restart, a restart in the cycle of a pulse
       and a commit that lowers ``T`` below the count.
   * - ``sim-tloop_det``, ``sim-tloop_det96`` (long)
     - ``test_tloop_det``
     - The determinant form against the model in every cycle (NCO controls,
       ``stat_o.freq``, lock, lock metric and ``acq_restart``), started from a
       random state. A preload moved by half a symbol at zero DGD must lock at
       the other EB parity with no sample lost or repeated. ``rst_ni`` held
       low for 20 cycles with the streams running, and for 3 cycles after lock,
       in each form: every output at its reset value while it is low, the
       first cycle after the release carrying valid blocks on both streams,
       and the run from the release equal to fresh models and meeting the
       timing checks (the determinant form at DGD 0.5 with the states at 45
       degrees). A change to the determinant form and back by commit, each
       after lock: one ``acq_restart`` pulse in the cycle after the first CD
       block of each new epoch, then lock and the timing checks in the new
       form. Centroid pulses with ``centroid_joint_i`` low and then high: no
       bias before it rises, the rounded X/Y mean after it.
   * - ``sim-tloop_scurve``, ``sim-tloop_scurve96`` (long)
     - ``test_tloop_scurve``
     - S-curves of both forms at DGD 0, 0.25, 0.5 and 7.5 symbols, the
       principal states on X and Y and at 45 degrees, with the NCO forced
       through 16 offsets a symbol on a repeated stretch of a noise-free
       channel, the RTL equal to the model in every cycle and the model's
       detector equal to the float twin's zero within 0.03 symbol. The
       determinant form has a restoring zero within 0.03 symbol at every DGD
       and at DGD 0.5 at least half its zero-DGD slope. The trace form falls
       below 0.15 of its zero-DGD slope at DGD 0.5. The channel model up to a
       DGD of 10 symbols: undoing each state's half of the DGD gives the sent
       symbols back within 0.2 dB of the SNR at zero DGD.
   * - ``sim-timing_dgd``, ``sim-timing_dgd96``
     - ``test_timing_dgd``
     - The timing targets at DGD 0.5 on one seed of 40,000 symbols in the
       determinant form: 500 ppm and 100 kHz (states on X and Y), 100 ppm and
       1 MHz (45 degrees) and 300 ppm and 3 MHz (random states).
   * - ``sim-timing_dgd_trace``, ``sim-timing_dgd_trace96`` (long)
     - ``test_timing_dgd_trace``
     - The trace form on the same kind of channel (300 ppm, 100 kHz, states
       at 45 degrees), bit for bit against the model, with its lock, lock
       metric and timing figures logged before the targets are checked.
   * - ``sim-eq``, ``sim-eq96``
     - ``test_eq``
     - Filter, gradient, updates and the start-up rules with scripted errors:
       the dispersion test both ways, X time-out restarts, correlation
       re-seeds, RDE, DD-LMS, freeze, tap snapshots with a read every cycle
       and the centroid port. A closed loop through a random rotation, idle
       invariance and a reset in mid-traffic. The correlation guard with the
       Y input a copy of X or X delayed by 4 to 8 symbols: re-seeds exactly
       every eight unfrozen windows in joint CMA, in DD-LMS and in RDE with
       the phase kept, none with ``corr_thresh`` 0, lags of up to 7 symbols
       caught and 8 not.
   * - ``sim-eq_cma``, ``sim-eq_cma96``
     - ``test_eq_cma``
     - Closed loop with CMA and DD errors formed as the carrier recovery
       forms them: each output correlates 0.95 or more with one transmitted
       polarization and 0.2 or less with the other, dispersion 0.05 or less,
       decision SNR 18 dB or more, DD-LMS reached.
   * - ``sim-eq45``
     - ``test_eq45``
     - Exactly 45 degree equal-power mixing on 20 seeds, three on the RTL
       bit-true with the model and 17 on the model. Every seed puts each
       output on a different polarization with a correlation of 0.95 or more.
   * - ``sim-eq45_sweep`` (long)
     - ``test_eq45_sweep``
     - All 20 seeds of ``sim-eq45`` on the RTL.
   * - ``sim-eq96_seeds`` (long)
     - ``test_eq_seeds``
     - Large-build convergence on five seeds, bit-true, with the start-up
       supervision on and with every field at its reset value.
   * - ``sim-foe``, ``sim-foe96``
     - ``test_foe``
     - States, windows, manual step, restart and commits against the model,
       offsets across +/-1/(8T) with frequency jitter, idle invariance and a
       reset while tracking. ``test_wrap`` swings the offset by +/-0.002/T
       around +0.1245/T and -0.1245/T, so the window angles cross +/-pi and
       the estimate must follow them across and back within one turn. The
       test first shows on the model alone that a 34-bit estimate without
       the wrap gives a different ``dw`` in at least 10 blocks at each sign.
   * - ``sim-foe_offset``, ``sim-foe_offset96``
     - ``test_foe_offset``
     - The estimate at +/-(1/8 - 0.002)/T, 0.05/T and 0 at 12 dB with jitter,
       on the right side of zero and within 0.002/T.
   * - ``sim-cpr``, ``sim-cpr96``
     - ``test_cpr``
     - V&V and DPLL at l = 1 and 2 with idles, commits and a restart, idle
       invariance, a reset in mid-traffic, 16QAM ring selection, detector and
       every error mode, ring and slicer edges, and capture of 0.1/T with the
       estimator and V&V off.
   * - ``sim-cpr_aid``, ``sim-cpr_aid96``
     - ``test_cpr_aid``
     - The integral impulse l blocks later, the aid impulse five blocks later,
       one aid switch-off at the SNR of BER 1e-3, relock and commit during
       acquisition, the no-lock clear and its cancellation, and the frequency
       held near +/-1/(8T).
   * - ``sim-cpr_gate``, ``sim-cpr_gate96``
     - ``test_cpr_gate``
     - Random errors at ``ki_shift`` 0 and 31 and ``aid_shift`` 0 and 15 at
       both l, the integral impulse against the float loop within 0.02 rad,
       the clamp with a restart, clear and re-arm on one block, no reopen
       after capture and restart at 11.4 dB, reopen after a step beyond the
       reach, and the pilot-loss re-arm.
   * - ``sim-cpr_qam``, ``sim-cpr_qam96``
     - ``test_cpr_qam``
     - 16QAM DPLL and V&V bit for bit, the output on the 16QAM grid after lock
       and every equalizer error of the size its definition gives.
   * - ``sim-cpr_float``, ``sim-cpr_float96``
     - ``test_cpr_float``
     - The phase the unit applies against the float loops of
       ``dv/model/dpll_float.py``, 0.006 rad RMS and 0.03 rad peak.
   * - ``sim-cpr_targets``, ``sim-cpr_targets96``
     - ``test_cpr_targets``, ``test_cpr_targets96``
     - The unit equal to the bit-true model on the sweep stimulus, then on the
       model at the stated gains: capture up to 0.1/T with the frequency aid,
       capture of +0.1/T with ``CPR_AID.AID_EN`` 0, and the jitter penalty
       against the serial loop.
   * - ``sim-pilot``, ``sim-pilot96``
     - ``test_pilot``
     - Search from random offsets at S = 32, 64 and 256 with every rotation,
       swapped and not, no lock on pilot-free data, a slip corrected without
       losing lock, and the slip reach at S = 256 and 200.
   * - ``sim-pilot_sync``, ``sim-pilot_sync96``
     - ``test_pilot_sync``
     - The unit against the transmitted stream, as the pilot specification
       lists under Testbenches. Y late and early by every distance from 1 to
       7 symbols at S = 32 and 64, the tributaries exchanged in every other
       run, leaves both outputs' pilots on the same lanes and each output on
       its own tributary (``test_skew_reach``). At 8 symbols either way the
       outputs stay that far apart, each on its own tributary, and the
       offsets in ``stat_o`` differ by the skew (``test_skew_beyond_reach``).
   * - ``sim-demap``, ``sim-demap96``
     - ``test_demap``
     - Beats, latency, epoch and noise status against the model, random and
       long stalls with drops exactly as the FIFO rule predicts, a reset with
       beats waiting, and ``out_epoch_o`` before the first block.
   * - ``sim-demap_scale``, ``sim-demap_scale96``
     - ``test_demap_scale``
     - LLR scale at about 12.7 dB and 8.2 dB SNR against the float value.
   * - ``sim-fe_gate``, ``sim-foe_gate``, ``sim-timing_gate``,
       ``sim-pilot_gate``, ``sim-demap_gate`` (long)
     - ``test_fe``, ``test_foe``, ``test_timing``, ``test_pilot``,
       ``test_demap``
     - The synthesized netlist of the unit against its model, on one test
       case for the first three and on every case for the last two.

Sweeps and long runs
--------------------

These run outside CI, on the bit-true model unless stated.

.. list-table::
   :header-rows: 1

   * - make target
     - runs
   * - ``timing-sweep``, ``timing-sweep96``
     - ``sim-timing_sweep`` and ``sim-timing_sweep96``: the timing loop on
       the RTL over 200,000 symbols per point, 100 to 500 ppm, with and
       without timing jitter, including the 75-point target grid of the
       small build. ``DGD=0.5 FORM=det`` runs the grid at that DGD in the
       determinant form, the seeds' principal states turning from 45 degrees
       to random and to X and Y
   * - ``cpr-capture``, ``cpr-jitter``, ``cpr-aid``
     - DPLL capture, jitter penalty against the serial model and aid sweeps.
       ``cpr-capture AID_EN=0`` runs the capture with the aid off
   * - ``cpr-reach``, ``cpr-gate``, ``cpr-step``
     - the plain loop's reach, the aid gate over 10^6 symbols, and steps
       beyond the reach, both builds
   * - ``cpr-gate-qam``, ``cpr-step-qam``
     - the same for 16QAM at the small build's bring-up values
   * - ``cpr-replay``
     - bit-true and float loops on recorded 16QAM CPR input
   * - ``cpr-event``
     - the wrong symbols of the recorded runs with the loop state around each
   * - ``ber-sweep``, ``ber-sweep-16qam``
     - the whole-chain penalty against the twin at BER 1e-3 on the BER
       setting, each point acquiring from reset at its own SNR
       (``ACQ_SNR`` adds an acquisition at that SNR, ``DGD`` and ``FORM`` set
       the DGD and the timing detector form of both chains, ``BER_SEEDS`` the
       seeds a point)
   * - ``acq-sweep``, ``acq-sweep-16qam``
     - acquisition from reset at the SNR of BER 1e-3, five seeds per format
   * - ``float-chain``
     - decision SNR of the twin and the bit-true chain on the same streams
   * - ``startup-16qam``, ``startup-16qam96``, ``startup-ber``
     - start-up from reset on the BER channel at one SNR throughout
   * - ``startup-16qam-short``
     - seed 5 of ``startup-16qam``, which ``make test`` also runs
   * - ``monitor-accuracy``
     - the monitor readings against the channel and their bounds
   * - ``pn-burst-pick``
     - burst positions with the carrier turn of each
   * - ``xy-sweep``
     - the checks of ``sim-top_xy_reach`` on the RTL for each seed of
       ``XY_SEEDS``, each in a build folder of its own, with the lane skews
       ``XY_SKEW`` in the build ``XY_P``. ``XY_PPM``, ``XY_ACQ_LOG2`` and
       ``XY_MU_CMA`` fix the rate, ``TL_CTRL.ACQ_LOG2`` and
       ``EQ_CTRL.MU_CMA_SHIFT``, which otherwise keep the seed's draw and
       their reset values. One line per seed gives the distance at which X
       and Y enter the pilot unit and the result
   * - ``xy-pol-sweep``
     - the checks of ``sim-top_xy_pol`` on the RTL for each seed of
       ``XY_POL_SEEDS`` in the build ``XY_POL_P``, each in a build folder of
       its own, over ``XY_POL_CYCLES`` cycles (12,000 unless set). One line
       per seed gives the tributaries of both outputs at the end, the longest
       locked stretch on one polarization and the last snapshot
   * - ``foe-edge-sweep``
     - ``sim-top_foe_edge_sweep`` on seeds 1 to 16 and
       ``sim-top_foe_edge_sweep96`` on seeds 1 to 8, on the RTL, each seed and
       sign a test of its own with the checks of ``sim-top_foe_edge``.
       ``FOE_EDGE_SEEDS`` picks other seeds (``3,5`` or ``9-16``), and every
       run adds a line to ``foe_edge_runs.jsonl`` beside its results file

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
       one cycle later, then a start load after two writes of a fifth set
       whose other writes and flip follow. Every valid output block,
       ``side_o``, ``sel_o`` and the spectra and exponents at the bin
       products equal the model.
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
     - Marked blocks every 9 blocks and a pair four cycles apart, every
       error mode, QPSK and 16QAM, through commits. In the four cycles after
       a marked block the errors of all P lanes, ``err_phase_o`` and
       ``err_side_o`` equal the model, and ``err_side_o.valid`` is low in
       every other cycle. Single idles, 12 or more cycles apart, are placed
       in the first, second and third error cycle of chosen marked blocks,
       and the same blocks without idles return identical errors. The unit
       only requires that no two idles come in a row, so the idles are
       denser than the EB gives them.
   * - ``sim-pilot_fd``, ``sim-pilot_fd96``
     - Y late or early by every distance from 1 to 15 symbols at S = 32, 48
       and 64, with 14 and 15 either way at S = 32 and tributaries exchanged
       in a third of the runs: every output equals the model at
       ``lat_pilot(P) + 1``, both pilot grids coincide after lock and each
       output carries its own tributary. A skew of 16 symbols either way
       stays unaligned.
   * - ``sim-regs_fd``, ``sim-regs_fd96``
     - ``svl_regs`` with ``EQ_FD = 1``: ``BUILD`` and ``LATENCY``, FDEQ reset
       values, fields and the U_LOG2 limits, ``pslverr_o`` on writes to the
       15-tap registers and tap window (which read zero) and on the gap up to
       FDEQ_CTRL, reads of the FD tap window from the snapshot, tap writes on
       the tap port once each with the strobes merged, and the FDEQ settings
       in ``cfg_o`` after a commit only.
   * - ``sim-regs_other``
     - ``svl_regs`` with ``EQ_FD = 0``: the FDEQ registers and the FD tap
       window read zero and refuse writes, and no write reaches the tap port.

These targets gave the following results on the simulator of record. The
CPU time is that of the whole make target, elaboration included, on a shared
machine.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - CPU time
   * - ``sim-fdeq_filt``
     - 7 of 7 pass. 115 blocks with 35 idles, five flips and a start load
       bit-exact with spectra and select. SQNR 61.6 to 62.9 dB at RMS 128 (random filter on
       Gaussian input and on QPSK with DGD, DGD filter on QPSK) and 50.0 dB
       at RMS 32. Start-transform output equal to the delayed input (0 LSB
       off)
     - 20 s
   * - ``sim-fdeq_filt96``
     - 7 of 7 pass. 86 blocks with 34 idles bit-exact. SQNR 61.5 to 62.8 dB
       at RMS 128 and 50.2 dB at RMS 32. Start-transform output 0 LSB off
     - 49 s
   * - ``sim-cpr_fd``
     - 2 of 2 pass. 33 marked blocks bit-exact, idles in error cycles 1, 2
       and 3, and 7 of 22 marked blocks with an idle behind them return the
       same errors without it
     - 12 s
   * - ``sim-cpr_fd96``
     - 2 of 2 pass. 13 marked blocks bit-exact, idles in error cycles 1, 2
       and 3, and 4 of 11 the same without it
     - 12 s
   * - ``sim-pilot_fd``, ``sim-pilot_fd96``
     - 2 of 2 pass in each build. Every skew from 1 to 15 symbols realigned
       (15 and 14 either way), +16 and -16 left apart. Before the reach
       went from 12 to 15 symbols the RTL failed at -13
     - 10 s, 13 s
   * - ``sim-regs_fd``, ``sim-regs_fd96``, ``sim-regs_other``
     - 4 of 4, 4 of 4 and 1 of 1 pass
     - 4 s to 5 s each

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
       equal to the start transform word for word, pass three against
       numpy's DFT, and the correlation's lag sums against the complex sum of
       the quadrant pairs, for N = 128 and 256. Then on the RTL, from a random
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

       The correlation guard: all 260 taps written so that Y carries the X
       output 17 symbols later and, after the re-seed, 32 symbols earlier in
       DD-LMS; 24 symbols later in joint CMA before its end and 20 earlier in
       RDE (16QAM). Each copy is re-seeded within 64 updates, ``reseeds`` on
       ``stat_o`` goes up by one, and the phase of the re-seed stays in force
       on ``stat_o`` until two more updates have come into force. In the
       16QAM scenario RDE then holds to the end. A tap write
       in the cycle of the 20th decision after a copy restarts the count, one
       in the cycle of the closing decision still lets it re-seed, and a new
       modulation 16 decisions after a second copy restarts the count again.
       A guard closes with ``corr_thresh`` 0 on correlated outputs without a
       re-seed, counts on through a frozen stretch in which no update comes
       into force, and re-seeds once the limit is back. Of two closes
       of separated outputs, the first lies exactly at the limit (no
       re-seed) and the second one above it (re-seed). Each guard scenario must also give other outputs on
       copies of the model with a wrong rule: lags of at most 16, no earlier
       block, a guard of 31 or 33 updates, a guard kept over a tap write or a
       new modulation, a tap write that clears the guard ahead of its
       decision, frozen updates counted, no guard while ``corr_thresh`` is 0,
       a statistic at the limit re-seeding, J = P, and a re-seed in RDE or
       DD-LMS that goes back to joint CMA.
   * - ``sim-fdeq96``
     - The start-up sequence at P = 96 on 700 cycles, and Y written onto the
       X output 17 symbols earlier and then 32 later in DD-LMS, each re-seeded
       by the guard (the copies with lags of at most 16 and with a
       re-seed back to joint CMA must differ).
   * - ``sim-fdeq_epoch``
     - Short epochs at U = 32 and U = 256 with idles: freeze, steps, the
       X-only test, and the guard limit set for the epoch of exactly the
       block whose update closes the guard. A model that loads its copies
       late must give other outputs.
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
     - 14 of 14 pass, no assertion fired
     - 388 s
   * - ``sim-fdeq96``
     - 2 of 2 pass
     - 113 s
   * - ``sim-fdeq_epoch``
     - 2 of 2 pass
     - 38 s
   * - ``sim-fdeq_converge``
     - 2 of 2 pass. At DGD 2.5 X and Y correlate 0.9995 with their own
       polarization at 29.6 dB. At DGD 7.5 they correlate 0.9994 and 0.9995
       at 29.6 and 29.7 dB, and the two outputs leave 8 symbols apart.
     - 97 s

Frequency-domain builds at the top
----------------------------------

The chain model takes ``eq_fd``. It then runs the cycle model of
``dv/model/fdeq_adapt.py`` in place of the 15-tap equalizer, returns the P
errors of every marked block from the CPR model over the four cycles that
follow it at P/4 lanes a cycle, and runs the pilot model with its reach of
15 symbols at ``lat_pilot(P) + 1``. With ``eq_fd`` clear it gives the same
beats as before, bit for bit.

The top-level FD tests set ``TL_CTRL.TED_DET`` with the determinant form's
lock thresholds (``TL_LOCK`` 24576 and 28672) and the blind phases
``FDEQ_CMA_LEN`` 64 X-only and 16 joint updates. The channel is that of the
top-level set-up with a DGD of 2.5 symbols at a random state of
polarization. The equalizer steps keep their reset values unless a test
names others.

.. list-table::
   :header-rows: 1

   * - make target
     - test
     - checks
   * - ``sim-top_fd``
     - ``test_top_fd_qpsk``
     - From reset: ``BUILD.EQ_FD``, the latency of the first commit and of a
       commit after lock equal to ``LATENCY`` and every unit at its budget
       (the equalizer at 40 cycles, the pilot unit at ``lat_pilot(P) + 1``),
       hard decisions equal to the transmitted bits, and X and Y aligned on
       the same transmitted symbol with coinciding pilot flags in every beat.
   * - ``sim-top_fd``
     - ``test_top_fd_bittrue``
     - The same bring-up recorded from reset to 1,500 cycles after the
       relock, through the first marked blocks and bank flips, the CD commit
       with a bank swap and the relock, and a further commit. ``BUILD.EQ_FD``
       and the latency of both commits equal to ``LATENCY`` with every unit
       at its budget. The whole chain against the chain model at every unit
       boundary (the equalizer's mark bit included) and on every beat.
   * - ``sim-top_fd``
     - ``test_top_fd_skew``
     - No DGD or rotation, 25 dB, ``FDEQ_CTRL.FREEZE`` set. After the relock
       the Y filter's spike is moved from tap 32 to tap 8 through the FD tap
       window, so Y leaves the equalizer 12 symbols ahead of X. Timing and
       pilot lock, hard decisions equal to the transmitted bits, and X and Y
       aligned in every beat, with the pilot grids of the two inputs found
       12 symbols apart.
   * - ``sim-top_fd``
     - ``test_top_fd_skew_reach``
     - The same with the spike at tap 2, so Y leaves 15 symbols ahead of X,
       the reach of the realignment in the FD builds.
   * - ``sim-top_fd96``
     - ``test_top_fd_large_bittrue``
     - ``test_top_fd_bittrue`` at P = 96 without dispersion (no CD set to
       load), to 400 cycles after the relock.
   * - ``sim-top_fd_long``, ``sim-top_fd_long96`` (long)
     - ``test_fd_steps_bittrue``
     - ``test_top_fd_qpsk`` at ``MU_CMA_SHIFT`` and ``MU_DD_SHIFT`` 11
       (12 at P = 96) with ``MU_RDE_SHIFT`` one finer, recorded from reset to
       the end of the compared window and then against the chain model.
   * - ``sim-top_fd_long``, ``sim-top_fd_long96`` (long)
     - ``test_fd_dgd_2_5_qpsk``, ``test_fd_dgd_7_5_qpsk``,
       ``test_fd_dgd_10_qpsk``, ``test_fd_dgd_7_5_16qam``,
       ``test_fd_dgd_10_16qam``
     - The whole-chain impairments (2.5 T^2 of dispersion, random rotation
       and states, 0.002/T offset, linewidth 2e-5/T, 300 ppm) at DGD 7.5 and
       10 symbols, QPSK at 16 dB and 16QAM at 30 dB with the 16QAM bring-up
       writes, at the finer steps. Data equality and X/Y alignment. The DGD
       2.5 run repeats ``test_top_fd_qpsk`` at the reset steps for P = 96.
   * - ``sim-top_fd_long``, ``sim-top_fd_long96`` (long)
     - ``test_fd_latency_swap_los``
     - Latency after lock, a relock, a switch to 16QAM, a CD bank swap whose
       first new-epoch block leaves the EB right behind an idle, a loss of
       signal of 200 blocks with recovery, and a reset in mid-traffic, each
       followed by data equality and X/Y alignment.
   * - ``fd-steps`` (long, chain model only)
     -
     - The FD start-up on the channel of ``sim-top_fd`` at step shifts 9 to
       12: X-only dispersion, X restarts, the update at which DD-LMS starts
       and the first cycle with both pilots locked.



These runs gave the following results on the simulator of record, on a
shared machine. Of the long targets only ``test_fd_steps_bittrue`` was run,
at P = 32.

.. list-table::
   :header-rows: 1

   * - make target
     - result
     - run time
   * - ``sim-top_fd``
     - 3 of 4 pass and ``test_top_fd_qpsk`` fails as listed (no lock within
       2,500 cycles of the commit, X-only CMA throughout). 2,133 cycles and
       1,964 beats equal to the chain model, latency 168 cycles for both
       commits, equal to ``LATENCY``. With the 12-symbol skew both pilots
       lock 328 cycles after the tap writes at offsets 1 and 53, and 19,200
       symbols per polarization equal the transmitted ones.
     - 268 s of CPU
   * - ``sim-top_fd96``
     - 1 of 1 passes. 755 cycles and 591 beats equal to the chain model,
       latency 163 cycles for both commits, equal to ``LATENCY``.
     - 161 s of CPU
   * - ``sim-top_fd_long``, ``test_fd_steps_bittrue`` only
     - Fails as listed: timing lock, but X-only CMA throughout the 6,000
       cycles after the commit at step shift 11.
     - 300 s of CPU
   * - ``fd-steps`` (``FD_STEPS="9 11"``)
     - Step shift 9: X-only dispersion about 10,100 on average over 139
       updates, two X restarts, no DD-LMS. Step shift 11: DD-LMS from update
       95, both pilots locked at cycle 3,084.
     - two runs of 5,000 cycles, not timed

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
