Interface specification
=======================

This document specifies what is seen at the ports and registers of
``svl_top``. It is written to be verified from: every number a testbench needs
is given here or in the unit specifications.

Ports
-----

All ports are synchronous to ``clk_i`` (320 MHz). ``W = 2P * 8`` is the width
of one ADC lane.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - the only clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, deasserted through a synchronizer
   * - ``adc_xi_i``, ``adc_xq_i``, ``adc_yi_i``, ``adc_yq_i``
     - in
     - W
     - 2P signed 8-bit samples per lane, sample i in bits ``[8i +: 8]``, sample 0
       oldest
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb_i``
     - in
     - 4
     - byte strobes
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``m_axis_tdata_o``
     - out
     - P * 48
     - soft bits, layout below
   * - ``m_axis_tuser_o``
     - out
     - 2P + 4
     - pilot flags, modulation format and pilot lock
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

ADC interface
-------------

The ADC delivers a full block of 2P samples per lane on every cycle. There is
no valid or ready. While the block is in reset the samples are discarded.

Output stream
-------------

Each beat carries P symbols of both polarizations. The LLR of slot s of
polarization p (0 = X, 1 = Y) of symbol k sits at
``tdata[((2k + p) * 4 + s) * 6 +: 6]`` as a signed 6-bit value. A positive LLR
means bit 0 is the more likely value, and an LLR is never zero, so its sign bit
is the hard decision. QPSK fills slots 0 (I bit) and 1 (Q bit) and sets slots 2
and 3 to zero. 16QAM fills all four slots (I bits in slots 0 and 2, Q bits in
slots 1 and 3, Gray, slot 0 and 1 the sign bits).

``tuser[2k + p]`` is high when symbol k of polarization p is a pilot.
``tuser[2P +: 2]`` holds the beat's modulation format (``0`` QPSK, ``1``
16QAM). ``tuser[2P + 2 + p]`` is the pilot lock of polarization p for the
beat. It is high only when the pilot search of that polarization was locked
when the block passed the pilot unit, so a beat whose lock bit is low must not
be taken as data of known frame position and quadrant. Pilot flags are only
meaningful in beats whose lock bit is high.

``m_axis_tvalid_o`` is low while in reset. The demapper writes beats into an
8-beat FIFO and never stalls the chain. When the FIFO is full a beat is
dropped, the drop counter increments and the drop interrupt status is set.
Beats that are accepted leave in order and are never duplicated.

Symbol mapping
--------------

QPSK bits (b0, b1) map to ``((1 - 2*b0) + j*(1 - 2*b1)) / sqrt(2)``. The
transmitted data symbols of each polarization are independent bits from the
data source. Differential encoding, when enabled, is specified with the pilot
unit.

Pilot scheme
------------

Each polarization carries one QPSK pilot every S symbols (S = 32 to 256), at
the symbols whose index n within the transmitted stream satisfies
``n mod S = 0``. X and Y pilots occupy the same symbol times.

The pilot bits come from the PRBS ``b[k] = b[k-4] xor b[k-9]``
(polynomial x^9 + x^5 + 1, period 511). Pilot m of a polarization uses the bit
pair ``(b[2m mod 511], b[(2m+1) mod 511])`` and the QPSK mapping above. In a
16QAM payload each pilot takes the outer point of its quadrant,
``((1 - 2*b0) + j*(1 - 2*b1)) * 3/sqrt(10)``. The X
sequence starts from ``b[0..8]`` all ones. The Y sequence is the X sequence
advanced by 256 bits, so it starts from ``b[0..8] = 0, 0, 0, 0, 1, 1, 0, 0, 1``.
With bit k of a 9-bit seed word holding ``b[k]``, the seeds are ``0x1FF`` (X)
and ``0x130`` (Y).

The receiver finds the pilot positions without a frame marker. Quadrant
differences of successive pilots are invariant to a common rotation of the
constellation, and their parity follows the same recurrence, which makes the
first search stage rotation invariant. The recurrence has three terms, so a
rotation by 90, 180 or 270 degrees turns a valid pilot sequence into one that
fails the recurrence on the bits themselves. The search is specified in the
svl_pilot specification.

Reset and relock
----------------

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer, so the block leaves reset on the second rising edge after the
release. While in reset, ``pready_o`` and ``m_axis_tvalid_o`` are low, ADC data
is discarded, every register returns to its reset value (both CD coefficient
banks to zero) and the output FIFO is emptied. ``pready_o`` rises one cycle
after reset ends, so an access phase in the first cycle after reset takes one
wait state and every later transfer none. An access phase that starts in reset
completes in that same second cycle. There is one reset domain.

A relock (``CTRL.RELOCK``) restarts every adaptive loop and the pilot search
without touching the configuration, the coefficient banks, the pipelines or the
output FIFO, so the latency is the same before and after. Data keeps flowing
and is wrong until the loops have locked again. Loss of signal holds the same
restart for as long as it lasts, as described below. A timing loop that has
gone ``TL_ACQ.TIMEOUT`` blocks without timing lock restarts itself and every
loop behind the EB in the same way, with no register access (svl_tloop
specification, Acquisition time-out). This holds during acquisition and after a lock
that was lost without LOS, so software need not relock on the loss of timing
lock. A shorter loss of lock only raises the interrupt. The AGC and DC loops of
the front end are not restarted by it.

Bring-up
--------

Every field comes out of reset at a value that suits QPSK, with the CD unit
in bypass. Software brings the link up with these writes, in this order:

#. The band-limited CD coefficient set of the svl_cd specification
   (Coefficients) into the coefficient window (the inactive bank), then
   ``CD_CTRL`` 0 to leave bypass. On a link without dispersion both can be
   left out.
#. ``PILOT_CTRL.SPACING`` when the link's pilot spacing is not 64.
#. For 16QAM only, three registers, and two more in the small build:

   - ``MODE`` 1,
   - ``EQ_CONV`` 0x00001000 (``FDEQ_CONV`` in an FD build), ``CONV_COUNT`` 0
     with ``CONV_THRESH`` at its reset value 4096,
   - ``FOE_CTRL`` 0x00050601 (``EN`` 1, ``WIN_LOG2`` 6, ``AVG_SHIFT`` 5),
   - in the small build, ``CPR_REOPEN`` 0x04090200 (``REOPEN_THRESH`` 512,
     the other fields at their reset values),
   - in the small build, ``CPR_AID`` 0x04191041 (``AID_SHIFT`` 4, the other
     fields at their reset values).

#. ``CTRL`` 0x3 (``COMMIT`` with ``SWAP``), or 0x1 when no coefficient set was
   loaded.
#. ``CTRL`` 0x4 (``RELOCK``) in a later transfer, so that timing acquisition
   starts on the compensated signal.

Every other field keeps its reset value. In particular the blind phases keep
their reset lengths (``EQ_CMA_LEN`` 256 X-only and 256 joint updates,
``EQ_RDE_LEN`` 256). The link is up when a snapshot shows ``SNAP_TL.LOCK``,
both locks of ``SNAP_PILOT`` and DD-LMS (state 2) in ``SNAP_EQ``. For 16QAM
the equalizer reaches DD-LMS about 3,300 cycles after the relock at P = 32,
and pilot lock is usually found earlier, in joint CMA.

We keep the 16QAM values for these reasons:

- The X-only phase runs its fixed length, because at the SNR of the BER
  setting the dispersion of a separated 16QAM output does not lie reliably
  below that of the saddle.
- The fourth-power offset estimate is noisier on 16QAM than on QPSK, so it
  takes the longer window and the slower average.
- The 16QAM phase detector reads a residual frequency near a quarter turn
  per block at a fraction of its size, so a false carrier lock can keep the
  slow average of the aid gate below the QPSK reopen threshold of 2048. At
  P = 32 a false lock of the BER setting (19 and 20 dB, seed 1) then held
  until the end of the run, and at 512 the gate reopened and the loop locked
  at the offset (``make sim-top_ber``). After a true 16QAM lock at 19.4 dB the
  slow average peaked at 96 (``make cpr-gate``).
- At 19.4 dB a single noisy lane difference that wraps moves the 16QAM aid
  measure by a quarter turn, and at ``AID_SHIFT`` 3 that moves the frequency
  by 0.001/T five blocks later. The jump raises the lane errors of the
  following blocks, so more of them wrap, and the gate then rarely sees 16
  quiet blocks in a row. With ``AID_SHIFT`` 4 every seed of
  ``make startup-ber-16qam`` and ``make acq-sweep-16qam`` acquires, where 3
  left three and two of five seeds without carrier lock. Capture of +/-0.1/T
  at 19.4 dB then takes 313 to 476 blocks instead of 140 to 358
  (``make cpr-gate-qam``).
- Shorter blind phases (128 X-only and joint CMA updates and 64 RDE updates)
  left seed 5 of ``make startup-16qam`` with an unusable equalizer.
  ``make startup-16qam-short`` runs that seed in CI.

We check the bring-up from reset with the channel at one SNR from the first
block, with no acquisition phase at a higher SNR. The model runs take the BER
scenario's channel (4.0 T^2 of dispersion) and the RTL runs the ``sim-top_qam``
scenario (2.5 T^2), both with 300 ppm, a quarter symbol of DGD, random
rotation and PSP, an offset of 0.001/T and Wiener phase noise. The model
runs load the band-limited set of the bring-up. The RTL runs load the inverse
over the whole ADC band, which fits the overlap at 2.5 T^2. A seed is
usable when both pilot locks hold through the last 1,000 cycles of the run
and those cycles reach a decision SNR of at least 20 dB with a BER of at most
1e-4 at 30 dB. At the SNR of BER 1e-3 the marks are 9.5 dB (QPSK) or 16 dB
(16QAM) and a BER of at most 3e-3.
The RTL test asks for lock within 8,000 cycles of the commit and then for
600 cycles of hard decisions equal to the transmitted bits.

.. list-table::
   :header-rows: 1

   * - make target
     - build
     - SNR
     - seeds
     - result
   * - ``startup-16qam``
     - P = 32, chain model
     - 30 dB
     - 1 to 20
     - 20 of 20 usable with the bring-up writes above (decision SNR 24.03
       to 24.48 dB, no bit error, first lock by cycle 1,870)
   * - ``sim-top_qam_seeds``
     - P = 32, RTL
     - 30 dB
     - 1 to 5
     - 5 of 5 pass with the bring-up writes above, each locked 3,590 cycles
       after the commit (the fixed blind phases set the time)
   * - ``startup-16qam96``
     - P = 96, chain model
     - 30 dB
     - 1 to 5
     - 5 of 5 usable (decision SNR 24.81 to 25.11 dB, no bit error,
       DD-LMS from cycle 3,558)
   * - ``startup-ber-qpsk``
     - P = 32, chain model
     - 11.4 dB
     - 1 to 5
     - 5 of 5 usable (decision SNR 11.32 to 11.39 dB, BER 1.5e-4 to
       2.9e-4, first lock by cycle 1,846)
   * - ``startup-ber-16qam``
     - P = 32, chain model
     - 19.4 dB
     - 1 to 5
     - 5 of 5 usable with the bring-up writes above (decision SNR 18.28 to
       18.41 dB, BER 1.1e-4 to 1.9e-4, first lock by cycle 1,962)

Every run includes the CPR frequency aid and the timing acquisition time-out.
The small build's 16QAM runs take the bring-up values of ``CPR_REOPEN`` and
``CPR_AID``, and the other runs the reset values.

The chain model reaches BER 1e-3 at 10.36 dB (QPSK, ``make ber-sweep``) and
17.72 dB (16QAM, ``make ber-sweep-16qam``), so the runs at 11.4 dB and
19.4 dB lie 1.0 dB and 1.7 dB above it.

Loss of signal
--------------

The front end raises loss of signal (LOS) when the block power has stayed
below ``FE_LOS.LOS_LOW`` for ``FE_LOS_HOLD`` blocks, and clears it once the
power rises above ``FE_LOS.LOS_HIGH``. The power scale and the exact rule are
given in the svl_fe specification.

While LOS is set the timing loop, the equalizer, the frequency offset
estimator, the carrier recovery, the pilot search and the demapper noise
estimate are held in restart, from the cycle after ``STATUS.LOS`` rises to the
cycle in which it falls, exactly as if ``CTRL.RELOCK`` acted in each of those
cycles. The front end keeps running so that it can see the signal return. When
LOS clears, the loops acquire again from their restart state with no reset and
no register access. Configuration, coefficient banks, pipelines and the output
FIFO are untouched.

Seen at the ports:

- Beats keep their cadence through LOS and its end, one beat per valid block,
  and the latency from ADC block to beat does not change.
- The pilot lock bits ``tuser[2P + 2 +: 2]`` are low in every beat whose block
  reaches the pilot unit while LOS is set, and stay low until the pilot search
  has locked again. The LLRs of those beats carry no information.
- ``STATUS.LOS`` follows LOS. ``IRQ_STATUS.LOS`` is set when LOS rises and
  stays set until it is cleared by software.
- ``SNAP_EVENTS`` counts LOS entries.

Note that LOS is raised only after ``FE_LOS_HOLD`` blocks of low power. A
block reaches the pilot unit at least 107 cycles after it leaves the front end
(the sum of the CD, interpolator, EB, equalizer, estimator and carrier recovery
latencies), so with a hold of up to 100 blocks (the reset value is 16) every
beat made from a block of low power has its lock bits low. With a longer hold some of those
beats can still carry a set lock bit. The pilot search also drops lock on its
own after ``PILOT_CTRL.ERR_LIMIT`` pilot errors.

Carrier lock and pilot loss
---------------------------

The carrier recovery of each polarization pulls in a residual frequency with
a frequency aid and reports carrier lock (``STATUS.CPR_LOCK_X`` and
``CPR_LOCK_Y``) while the aid is off. The aid switches off once its measure of
the residual has stayed below ``CPR_AID.THRESH`` for ``CPR_AID.COUNT``
blocks. It switches on again, and carrier lock falls, in three cases:

- a slow average of the same measure stays at or above
  ``CPR_REOPEN.REOPEN_THRESH`` for ``CPR_REOPEN.REOPEN_COUNT`` blocks,
- the pilot search of the same polarization loses lock,
- a start (relock, LOS or a timing acquisition time-out) or the no-lock
  clear after ``CPR_NOLOCK`` blocks without carrier lock.

The pilot search is the fast detector of a slipping carrier loop, so
``PILOT_CTRL.ERR_LIMIT`` must stay well below the pilots of its window. At
the reset limit of 8 a carrier step beyond the plain loop's reach drops pilot
lock and re-arms the aid, and the loop relocks on the step
(``make sim-top_step``). At 63 the slip stays pilot-locked and only the
reopen rule ends it, 270 to 800 blocks later, while the output is wrong with
every lock bit set (``make cpr-event``).

A start and the no-lock clear also clear the carrier frequency. A loss of
pilot lock keeps it, because the loop that lost the pilots is usually off by
a frequency step only, which the aid then pulls in from where it stands.
The svl_cpr specification gives the rules and Registers the reset values.

Seen at the ports, when the pilot lock of a polarization (``SNAP_PILOT``)
falls while its carrier lock is set:

- ``STATUS.CPR_LOCK`` of that polarization falls 35 cycles after the pilot
  search left lock, or 36 when an idle cycle comes first, and
  ``IRQ_STATUS.CPR_LOSS`` is set one cycle later. ``SNAP_CPR_LOCK`` counts the
  loss.
- ``SNAP_CPR`` keeps the frequency. The aid corrects it from the block after
  and carrier lock returns once the residual has settled. The pilot search
  then locks again on its own.
- ``IRQ_STATUS.PILOT_LOSS`` is set only when its source is armed. A pilot
  lock lost during start-up can therefore set ``CPR_LOSS`` alone.

A pilot lock that falls while carrier lock is low changes nothing in the
carrier recovery. Nor does the pilot lock lost at a start when
``CPR_AID.COUNT`` is 5 or more, because the start has switched the aid on and
it cannot switch off again before that loss arrives.

Requests that meet
------------------

Two requests that meet on one register or resource resolve as in the table.
APB4 carries one transfer at a time, so two register accesses never meet each
other. The cycle of a register access is its access phase.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a write to a configuration register while a commit is pending
     - accepted into the shadow register, takes effect at the next commit
   * - a write to a configuration register in the cycle after a commit
     - not part of that commit, because the shadows were copied at the end of
       the commit cycle
   * - a commit while a commit is pending
     - refused with ``pslverr_o``, no effect
   * - a commit with swap while a swap is in flight
     - refused with ``pslverr_o`` (a swap is in flight only while its commit is
       pending)
   * - a coefficient write while a swap is in flight
     - refused with ``pslverr_o``
   * - a commit and a relock in the same write, or a commit while the loops
       restart
     - both take effect; they are independent
   * - a relock, a no-lock clear, a loss of pilot lock and a commit that
       reach the carrier recovery with the same block
     - the relock restarts both polarizations, which includes the clear and
       the re-arm of the aid, and the clear includes the re-arm. The block is
       processed with the configuration of its own epoch, so the order is
       free.
   * - a loss of pilot lock while carrier lock is low
     - no effect on the carrier recovery
   * - a commit while LOS is set
     - taken as usual. The units switch configuration when the new epoch
       reaches them, and the loops acquire with it once LOS clears.
   * - a commit that changes ``TL_CTRL.TED_DET``
     - the timing loop restarts when the new epoch reaches its CD input, as
       after an acquisition time-out, and acquires in the new form. The units
       behind the EB restart with it, and ``SNAP_EVENTS`` counts it with the
       time-outs. A relock or LOS in the same cycle makes it one restart.
   * - a relock while LOS is set
     - no further effect, the loops are already held in restart
   * - a relock whose restart cycle follows the last cycle of LOS
     - the restart of the relock is the last one, and the loops acquire from
       the cycle after it
   * - an interrupt event and a clearing write to the same status bit in one
       cycle
     - the bit stays set
   * - an interrupt event and a write to ``IRQ_ENABLE`` in one cycle
     - the status bit is set. ``irq_o`` follows status and enable one cycle
       later.
   * - a snapshot and a unit counter that increments in the access cycle
     - the snapshot holds the value before the increment. No counter is
       cleared by a snapshot, so the next snapshot includes it.
   * - a snapshot and a new EB fill extreme in the access cycle
     - the fill of the access cycle counts both in the snapshot and in the
       next interval
   * - a snapshot and a relock in the same write
     - the snapshot captures the status of the access cycle, before the
       restart
   * - a tap snapshot and a tap update that is put in force in the same cycle
     - the snapshot holds the taps before the update. All 60 words always come
       from one tap set.
   * - a tap window read and a tap update
     - the read returns the snapshot. Tap updates never change the window.
   * - a tap snapshot while the equalizer restarts
     - the snapshot holds the taps in force in the access cycle, which may be
       the restart taps
   * - FD builds: a tap snapshot while an update is in flight
     - the snapshot holds the 260 tap registers as they stand in the access
       cycle. An update accumulates one filter per cycle, so a snapshot taken
       during its accumulation holds the filters accumulated in earlier cycles
       and not the others. The taps can hold one accumulated update that is
       not yet in force, because the bank takes them one engine pass later.
   * - FD builds: a tap write while an update is in flight
     - the tap takes the written value at the end of the access cycle and
       overrides an accumulation or a seed of the same tap in that cycle. The
       accumulations of the update in flight in earlier cycles and in the
       write's own cycle stand. The rest of that update is dropped (no later
       accumulation, decision, bank write or flip). No block is marked until
       the taps as they stand after the write have been transformed into the
       inactive bank and the bank has been made active, and the written value
       filters the data from then on.
   * - FD builds: a tap write in the cycle in which a restart (relock, LOS or
       timing acquisition time-out) reaches the equalizer
     - the start taps win and the write is lost
   * - FD builds: a commit that changes ``MODE`` while an update is in flight
     - every update marked before the new format reaches the equalizer's
       update logic does nothing more, except the one that loads the new
       format, and marking is held until a bank of the taps after the change
       is in force (``doc/units/svl_fdeq.rst``, Update epoch)
   * - FD builds: a commit that changes ``FDEQ_CTRL.U_LOG2`` or another
       FDEQ field while an update is in flight
     - the updates in flight continue. A new U takes effect at the first
       engine round that starts with or after the first block of the new
       epoch, and the other fields with the first update whose marked block
       belongs to the new epoch, however short the epoch. Marks keep the numbering of blocks from reset, which a restart
       does not change (``doc/units/svl_fdeq.rst``, Marking).
   * - FD builds: a relock while a coefficient bank is being written
     - the restart loads both banks with the transform of the start taps in
       one cycle and discards the update in flight together with its bank
       write. Every block is filtered by one complete bank, either the one in
       force before the restart or the start taps.
   * - LOS rising and a clearing write to ``IRQ_STATUS.LOS`` in one cycle
     - the bit stays set

Monitor accuracy
----------------

The readings of ``SNAP_SNR``, ``SNAP_FOE`` and ``SNAP_TL_FREQ`` estimate the
decision-point SNR, the carrier offset and the far-end symbol rate. The bounds
below hold on an established link: timing and both pilot searches locked, the
equalizer in DD-LMS, and 1,000 cycles or more since the last of these was
reached. They assume the reset values of ``DEMAP_CTRL``, ``TL_CTRL`` and
``FOE_CTRL`` for QPSK, the bring-up values for 16QAM, and the impairments of
the BER setting (Test plan, Top-level set-up): 4.0 T^2 of dispersion, a quarter
symbol of DGD with random rotation and PSP, and a linewidth of 2e-5/T (QPSK)
or 5e-6/T (16QAM).

.. list-table::
   :header-rows: 1

   * - reading
     - estimates
     - range
     - bound
   * - ``SNAP_SNR / 4`` (each polarization)
     - R, the decision-point SNR in dB
     - R from 8 to 20 dB (QPSK), 15 to 24 dB (16QAM)
     - ``10 log10(R) - 0.75`` to ``10 log10(1 + R) + 0.75`` dB
   * - ``SNAP_SNR / 4`` (each polarization)
     - the channel SNR ``Es/N0``
     - 10 to 16 dB (QPSK), 18 to 24 dB (16QAM)
     - ``Es/N0 - 2.5`` to ``Es/N0 + 0.75`` dB (QPSK), ``Es/N0 - 5.0`` to
       ``Es/N0 + 0.75`` dB (16QAM)
   * - ``signed(SNAP_FOE[15:0]) / 2^16``
     - the carrier offset in cycles per symbol
     - offsets up to 1/(8T) - 0.002/T, at 10 dB or more (QPSK) and 18 dB or
       more (16QAM)
     - 0.003/T (QPSK), 0.002/T (16QAM)
   * - ``SNAP_TL_FREQ * 10^6 / 2^32``
     - how far the far-end symbol rate lies below P symbols per clock, in ppm
     - 0 to 500 ppm, at 10 dB or more
     - 10 ppm

R is the ratio of the transmitted symbol power to the power of the remaining
error at the pilot unit's output, with one complex gain per polarization
fitted over the interval (the least-squares gain against the transmitted
symbols). The bounds on R follow from the definitions:

- The monitor arithmetic (Registers, Monitor) is within 0.27 dB of
  ``10 log10(S/N)``. The five-bit mantissa of each logarithm costs up to
  0.14 dB and the final rounding to 0.25 dB steps 0.125 dB.
- The noise estimate takes the error against the decision at nominal
  amplitude. DD-LMS settles between the unbiased gain and the MMSE gain, so
  ``S/N`` lies between R and ``1 + R``. The gap is 0.4 dB at 10 dB and less
  than 0.1 dB above 16 dB.
- Decision errors lower the noise estimate by less than 0.1 dB for QPSK above
  8 dB and 0.15 dB for 16QAM above 15 dB, computed for Gaussian noise.
- With ``NOISE_SHIFT`` 6 the estimates average about 64 blocks, and readings
  taken every 50 cycles spread by about +/-0.3 dB at P = 32.

The bounds against ``Es/N0`` add the chain's implementation penalty, which is
measured, not derived. It grows with the SNR as the fixed-point noise floor
shows (``make float-chain``), so the lower bound is wider for 16QAM. The
offset reading is the estimate in use (``dw``), whose spread comes from the
window and average of ``FOE_CTRL``. The residual that it leaves is removed by
the carrier recovery and does not appear in ``SNAP_FOE``. ``SNAP_TL_FREQ``
is the timing loop's integrator, which carries the rate once the loop is
locked, and its noise comes from the proportional-integral loop at the reset
gains. The integrator is clamped to 0 to 2^24, so rates faster than nominal
read 0 and the reading ends at about 3,900 ppm.

``make monitor-accuracy`` checks these bounds on the bit-true chain model at
the points below and fails on any reading outside them. The loops acquire at
16 dB (QPSK) or 24 dB (16QAM) for the first half of each run, and the last
1,500 cycles are read, every 50 cycles for the SNR and every cycle for the
other two. With the frequency aid at its reset values the readings meet the
bounds at six of the seven points. At the QPSK point of 10.0 dB the SNR
reading lies -1.23 to +1.02 dB from R, outside the bounds.

.. list-table::
   :header-rows: 1

   * - format, P
     - Es/N0
     - rate, offset
   * - QPSK, 32
     - 10.0 dB
     - 100 ppm, -0.02/T
   * - QPSK, 32
     - 11.4 dB
     - 300 ppm, 0.001/T
   * - QPSK, 32
     - 14.0 dB
     - 500 ppm, 0.1/T
   * - QPSK, 32
     - 16.0 dB
     - 300 ppm, 0.001/T
   * - 16QAM, 32
     - 19.4 dB
     - 300 ppm, 0.001/T
   * - 16QAM, 32
     - 24.0 dB
     - 500 ppm, 0.01/T
   * - QPSK, 96
     - 13.0 dB
     - 500 ppm, 0.05/T

Interface timing
----------------

APB4 completes every transfer in the first cycle of its access phase, except
an access phase in the first cycle after reset, which takes one wait state
(Reset and relock). A read returns the register as it stood in the cycle
before the transfer completes (its setup phase when there is no wait state).
The AXI4-Stream port follows the AXI4-Stream rules: ``tdata`` and ``tuser``
are stable while ``tvalid`` is high and ``tready`` is low, and ``tvalid`` never
falls without a transfer.

Register map
------------

The register map is specified in Registers.
