Registers
=========

The register block is an APB4 completer with a 12-bit byte address and 32-bit
data. ``pready_o`` is low while the block is in reset and rises one cycle after
reset ends. An access phase in the first cycle after reset therefore takes one
wait state, and every later transfer completes with none. Bits 1:0 of the
address are ignored. ``pprot_i`` is ignored. A write updates only the bytes
whose ``pstrb_i`` bit is set.

``pslverr_o`` is raised in the access phase, and the access then has no effect,
for:

- an address that is not in the map below,
- a write to a read-only register (RO), including the tap window,
- a write to a register or tap window of the equalizer that the build does
  not have (see Frequency-domain equalizer builds),
- a coefficient write while a bank swap is in flight, or to an index at or
  above N,
- a write of ``CTRL.COMMIT`` while ``STATUS.COMMIT_PENDING`` is set.

Reserved bits read as zero and ignore writes.

Configuration and commit
------------------------

Configuration registers (access RW) are shadow copies. Writing one changes
nothing in the datapath. A write of 1 to ``CTRL.COMMIT`` copies every shadow
register to the active configuration at the end of that access cycle and
toggles the configuration epoch. The epoch enters the chain with the ADC block
of the next cycle and every unit switches to the new values when the first
block of the new epoch reaches it, so no output block mixes two configurations.
``STATUS.COMMIT_PENDING`` stays set until the first block of the new epoch has
reached the demapper. While it is set a further commit is refused with
``pslverr_o``. Shadow registers may be written at any time, including while a
commit is pending. Such writes take effect at the next commit.

With ``CTRL.SWAP`` written as 1 together with ``CTRL.COMMIT``, the commit also
exchanges the two CD coefficient banks. The active bank select changes with the
commit, but the coefficient multiplier keeps the old bank until the first block
of the new epoch reaches it. ``STATUS.SWAP_PENDING`` is set from the commit
until then, and coefficient writes are refused during that time because the
inactive bank is still in use. ``CTRL.SWAP`` without ``CTRL.COMMIT`` has no
effect.

Coefficient window
------------------

Word k of the window (byte address ``0x400 + 4k``, k < N) is coefficient k of
the inactive bank, real part in bits 31:16 and imaginary part in bits 15:0 (the
coefficient format of the svl_cd specification). Reads return the inactive bank. A read of
an index at or above N returns zero without an error, and a write there is
refused with ``pslverr_o``. N is 128
in the small build and 256 in the large build. Both banks are zero after reset.
The CD unit starts in bypass, which needs no coefficients.

Tap window
----------

Word k of the tap window (byte address ``0x200 + 4k``, k < 60) holds tap
``t = k mod 15`` of filter ``f = k div 15`` from the last tap snapshot, with
f = 0 for ``h_xx``, 1 for ``h_xy``, 2 for ``h_yx`` and 3 for ``h_yy``. The real
part is in bits 31:16 and the imaginary part in bits 15:0, in the tap format of
the equalizer. The window reads zero until the first tap snapshot. It is
read-only, and a write is refused with ``pslverr_o``.

A write of 1 to ``CTRL.TAP_SNAPSHOT`` copies all 60 taps in force at the
filters into the window at the end of that access cycle. Every tap of one
snapshot therefore belongs to the same tap update, and a read in the next
transfer already returns the new copy.

Frequency-domain equalizer builds
---------------------------------

A build with ``BUILD.EQ_FD`` set has the frequency-domain equalizer in place
of the 15-tap one. Its settings live in FDEQ_CTRL to FDEQ_CORR and its taps in
a window of their own at 0x800. In either build the registers and the tap
window of the other equalizer read zero without an error, and a write to them
is refused with ``pslverr_o``. These are EQ_CTRL, EQ_CMA_LEN, EQ_CONV,
EQ_RDE_LEN, EQ_CORR and the window at 0x200 in an FD build, and FDEQ_CTRL to
FDEQ_CORR and the window at 0x800 in a 15-tap build.

The FDEQ fields mean what the EQ fields of the same name mean, applied to the
65-tap filters, and take effect through the commit like every configuration
register. ``FDEQ_CTRL.U_LOG2`` sets the update interval: the equalizer takes
the errors of one valid block in U = 2^U_LOG2 and updates its taps from them.
A write stores U_LOG2 limited to 5 .. 8 (U from 32 to 256), so a read returns
the value in use.

Word k of the FD tap window (byte address ``0x800 + 4k``, k < 260) holds tap
``t = k mod 65`` of filter ``f = k div 65``, with the filters numbered as in
the 15-tap window and the same word format. Tap 32 is the centre tap. Reads
return the last tap snapshot, which ``CTRL.TAP_SNAPSHOT`` takes of all 260
taps at once, and zero until the first one.

A write to word k sets that tap of the taps in use. The register block passes
it to the equalizer in the access cycle on its tap port:

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``tap_we_o``
     - 1
     - high in the access cycle of an accepted write to the FD tap window
   * - ``tap_addr_o``
     - 9
     - k, valid from the setup phase of every transfer to the window. The
       15-tap build drives the word index of its own window on the low six
       bits.
   * - ``tap_wdata_o``
     - 32
     - the written word. Bytes whose ``pstrb_i`` bit is low come from the
       snapshot word at k.
   * - ``tap_rdata_i``
     - 32
     - snapshot word at ``tap_addr_o``, registered by the equalizer

A tap write does not change the window. A read returns the written value only
after the next tap snapshot. ``doc/interface.rst`` gives the outcome of a tap
write or a snapshot that meets an update of the equalizer.

Relock and snapshot
-------------------

A write of 1 to ``CTRL.RELOCK`` restarts every adaptive loop in the next cycle
without touching the configuration, the pipelines or the latency. It may meet a
pending commit. The two are independent and both complete.

A write of 1 to ``CTRL.SNAPSHOT`` captures every status register (0x100 to
0x160) at the end of that access cycle, so multi-word values read afterwards
belong to one cycle and a read in the next transfer returns them. The snapshot
takes each unit's status as it stands during the access cycle. An event that
updates a unit counter at the end of that cycle is not in the snapshot but is
in the next one, because no counter is cleared by a snapshot.

The EB fill minimum and maximum cover the cycles from the previous snapshot to
this one, both included. They restart from the current fill after reset, at
every snapshot and at every relock.

Monitor
-------

The monitor derives three kinds of values from the unit status.

- ``SNAP_SNR`` holds the SNR of each polarization in steps of 0.25 dB,
  computed from the demapper's signal and noise estimates without a divide.
- ``SNAP_EVENTS`` counts LOS entries, timing-lock losses, pilot-lock losses
  and timing acquisition time-outs since reset, and ``SNAP_CPR_LOCK`` counts
  carrier-lock losses. Losses of both polarizations in one cycle count once.
  Each count saturates at 255 and is cleared only by reset.
- The interrupt events below.

The SNR of one polarization is computed from the signal estimate S and the
noise estimate N (16-bit unsigned, as in ``SNAP_SIGNAL`` and ``SNAP_NOISE``)
as follows, with every step exact in integers:

- For a value v (taken as 1 when it is 0), e is the position of its leading
  one (0 to 15) and m is the five bits below it, ``m = ((v << 5) >> e) & 31``.
- ``L(v) = 256 * e + T[m]`` with ``T[m] = floor(256 * log2(1 + m/32) + 0.5)``.
- ``d = L(S) - L(N)`` and ``SNR = floor((3082 * d + 32768) / 65536)``, limited
  to 0 ... 255.

3082 / 65536 is 40 log10(2) / 256 rounded, so ``SNR / 4`` approximates
``10 log10(S / N)`` in dB. The demapper's signal estimate includes the noise
power, so for a true signal-to-noise ratio R the register shows about
``40 log10(1 + R)``. The SNR is computed in a pipeline, and the
snapshot takes the signal and noise estimates that entered it, so
``SNAP_SNR`` always follows from ``SNAP_SIGNAL`` and ``SNAP_NOISE`` of the same
snapshot. These three words are four cycles older than the rest of the
snapshot.

Interrupts
----------

Interrupt sources set bits of ``IRQ_STATUS``, which stay set until a 1 is
written to them. When a source event and a clearing write meet in the same
cycle the bit stays set. ``irq_o`` is high while any bit set in ``IRQ_STATUS``
is also set in ``IRQ_ENABLE``, one cycle after the status bit.

.. list-table:: Interrupt sources
   :header-rows: 1

   * - bit
     - name
     - event
   * - 0
     - DROP
     - an output beat was dropped because the FIFO was full
   * - 1
     - PILOT_LOSS
     - pilot lock of either polarization was lost after the link came up. The
       source is armed per polarization by a lock held once the equalizer has
       been in the last phase of its sequence for 255 cycles, and disarmed by
       every start (svl_pilot specification, Loss of lock seen by software)
   * - 2
     - TL_LOSS
     - the timing loop left lock
   * - 3
     - LOS
     - loss of signal was detected (``STATUS.LOS`` rose)
   * - 4
     - CPR_LOSS
     - carrier lock of either polarization was lost (``STATUS.CPR_LOCK_X`` or
       ``CPR_LOCK_Y`` fell)

A relock and a loss of signal both restart the timing loop, the carrier
recovery and the pilot search, so either can also set TL_LOSS and CPR_LOSS
when the loops were locked. A timing acquisition time-out restarts the carrier
recovery in the same way. PILOT_LOSS is never set by a start (reset, relock,
LOS or a timing acquisition time-out), nor by a pilot lock lost before the
first lock of that start in the equalizer's last phase. The pilot-lock loss count of
``SNAP_EVENTS`` counts the same events. A pilot lock lost while carrier lock
is set switches the carrier recovery's frequency aid on again, so it also
sets CPR_LOSS, during start-up as well.

Register map
------------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x53564C01
     - block identifier
   * - 0x004
     - BUILD
     - RO
     - P, N, EQ_FD
     - P in 7:0, N in 17:8, EQ_FD 24
   * - 0x008
     - LATENCY
     - RO
     - 137 (small), 132 (large), 168 (small FD), 163 (large FD)
     - ADC-to-LLR latency in cycles, EB residency excluded
   * - 0x010
     - CTRL
     - WO
     - 0
     - COMMIT 0, SWAP 1, RELOCK 2, SNAPSHOT 3, TAP_SNAPSHOT 4, reads return 0
   * - 0x014
     - STATUS
     - RO
     - 0
     - COMMIT_PENDING 0, SWAP_PENDING 1, ACTIVE_BANK 2, BANK_IN_USE 3, EPOCH 4,
       LOS 5, CPR_LOCK_X 6, CPR_LOCK_Y 7
   * - 0x018
     - IRQ_STATUS
     - W1C
     - 0
     - sources 4:0
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - enables 4:0 (not a shadow register, takes effect at once)
   * - 0x040
     - MODE
     - RW
     - 0
     - modulation 0 (0 QPSK, 1 16QAM)
   * - 0x044
     - FE_DESKEW
     - RW
     - 0
     - integer deskew of XI 4:0, XQ 12:8, YI 20:16, YQ 28:24
   * - 0x048
     - FE_CTRL
     - RW
     - see below
     - DC_EN 0, DC_SHIFT 7:4, AGC_EN 8, AGC_SHIFT 15:12, FRAC_EN 16, IQ_EN 20,
       IQ_SHIFT 27:24
   * - 0x04C
     - FE_AGC_TARGET
     - RW
     - see below
     - AGC target 15:0
   * - 0x050
     - CD_CTRL
     - RW
     - 1
     - BYPASS 0
   * - 0x054
     - TL_CTRL
     - RW
     - see below
     - ACQ_EN 0, TED_DET 1, ACQ_LOG2 7:4, KP_SHIFT 12:8, KI_SHIFT 20:16, LOCK_WIN_LOG2 27:24
   * - 0x058
     - EQ_CTRL
     - RW
     - see below
     - FREEZE 0, DD_EN 1, MU_CMA_SHIFT 12:8, MU_DD_SHIFT 20:16, MU_RDE_SHIFT 28:24
   * - 0x05C
     - EQ_CMA_LEN
     - RW
     - see below
     - X-only CMA time-out in updates 15:0, joint CMA updates 31:16
   * - 0x060
     - FOE_CTRL
     - RW
     - see below
     - EN 0, WIN_LOG2 11:8, AVG_SHIFT 19:16
   * - 0x064
     - FOE_DW
     - RW
     - 0
     - per-symbol phase step 15:0 used while the estimator is disabled
   * - 0x068
     - CPR_CTRL
     - RW
     - see below
     - VV_EN 0, DPLL_EN 1, L2 2, VV_N 12:8, KP_SHIFT 19:16, KI_SHIFT 28:24
   * - 0x06C
     - PILOT_CTRL
     - RW
     - see below
     - SPACING 8:0, LOCK_COUNT 15:12, ERR_LIMIT 21:16, DIFF_EN 24
   * - 0x070
     - DEMAP_CTRL
     - RW
     - see below
     - NOISE_SHIFT 3:0
   * - 0x074
     - FE_FRAC_XI
     - RW
     - see below
     - fractional deskew taps of lane XI, tap k in bits 8k+7:8k
   * - 0x078
     - FE_FRAC_XQ
     - RW
     - see below
     - the same for lane XQ
   * - 0x07C
     - FE_FRAC_YI
     - RW
     - see below
     - the same for lane YI
   * - 0x080
     - FE_FRAC_YQ
     - RW
     - see below
     - the same for lane YQ
   * - 0x084
     - FE_LOS
     - RW
     - see below
     - LOS_LOW 15:0, LOS_HIGH 31:16
   * - 0x088
     - FE_LOS_HOLD
     - RW
     - see below
     - LOS_HOLD 7:0
   * - 0x08C
     - TL_LOCK
     - RW
     - see below
     - LOCK_ON 15:0, LOCK_OFF 31:16
   * - 0x090
     - TL_CENT
     - RW
     - see below
     - CENT_EN 0, CENT_SHIFT 12:8, CENT_DEAD 23:16
   * - 0x094
     - EQ_CONV
     - RW
     - see below
     - CONV_THRESH 15:0, CONV_COUNT 23:16
   * - 0x098
     - EQ_RDE_LEN
     - RW
     - see below
     - RDE updates 15:0
   * - 0x09C
     - EQ_CORR
     - RW
     - see below
     - CORR_THRESH 15:0
   * - 0x0A0
     - CPR_AID
     - RW
     - see below
     - AID_EN 0, AID_SHIFT 7:4, AID_COUNT 15:8, AID_THRESH 31:16
   * - 0x0A4
     - CPR_NOLOCK
     - RW
     - see below
     - NOLOCK_BLOCKS 15:0
   * - 0x0A8
     - TL_ACQ
     - RW
     - see below
     - TIMEOUT 15:0
   * - 0x0AC
     - CPR_REOPEN
     - RW
     - see below
     - REOPEN_THRESH 15:0, REOPEN_SHIFT 19:16, REOPEN_COUNT 31:20
   * - 0x100
     - SNAP_FE_AGC
     - RO
     - 0
     - AGC gain X 15:0, Y 31:16
   * - 0x104
     - SNAP_FE
     - RO
     - 0
     - LOS 0
   * - 0x108
     - SNAP_TL
     - RO
     - 0
     - ACQ_DONE 0, LOCK 1
   * - 0x10C
     - SNAP_TL_FREQ
     - RO
     - 0
     - timing loop integrator 31:0
   * - 0x110
     - SNAP_EB_FILL
     - RO
     - 0
     - fill 9:0, minimum 19:10, maximum 29:20
   * - 0x114
     - SNAP_EB_WR_LO
     - RO
     - 0
     - samples written 31:0
   * - 0x118
     - SNAP_EB_WR_HI
     - RO
     - 0
     - samples written 47:32 in 15:0
   * - 0x11C
     - SNAP_EB_RD_LO
     - RO
     - 0
     - samples read 31:0
   * - 0x120
     - SNAP_EB_RD_HI
     - RO
     - 0
     - samples read 47:32 in 15:0
   * - 0x124
     - SNAP_EQ
     - RO
     - 0
     - sequence state 2:0, tap updates 31:16
   * - 0x128
     - SNAP_FOE
     - RO
     - 0
     - per-symbol phase step 15:0
   * - 0x12C
     - SNAP_CPR
     - RO
     - 0
     - integral path X 15:0, Y 31:16
   * - 0x130
     - SNAP_PILOT
     - RO
     - 0
     - LOCK X 0, LOCK Y 1, offset X 15:8, offset Y 23:16
   * - 0x134
     - SNAP_PILOT_ERR
     - RO
     - 0
     - pilot errors X 15:0, Y 31:16
   * - 0x138
     - SNAP_PILOT_SLIP
     - RO
     - 0
     - slips X 15:0, Y 31:16
   * - 0x13C
     - SNAP_DROP
     - RO
     - 0
     - dropped beats 31:0
   * - 0x140
     - SNAP_NOISE
     - RO
     - 0
     - noise estimate X 15:0, Y 31:16
   * - 0x144
     - SNAP_FE_POWER
     - RO
     - 0
     - block power X 15:0, Y 31:16
   * - 0x148
     - SNAP_FE_IQ
     - RO
     - 0
     - IQ correlation estimate X 15:0, Y 31:16
   * - 0x14C
     - SNAP_TL_METRIC
     - RO
     - 0
     - lock detector metric 15:0
   * - 0x150
     - SNAP_EQ_START
     - RO
     - 0
     - X-only CMA restarts 7:0, Y re-seeds 15:8, tap centroid 31:16 (signed)
   * - 0x154
     - SNAP_SIGNAL
     - RO
     - 0
     - signal estimate X 15:0, Y 31:16
   * - 0x158
     - SNAP_SNR
     - RO
     - 0
     - SNR X 7:0, Y 15:8, in 0.25 dB
   * - 0x15C
     - SNAP_EVENTS
     - RO
     - 0
     - LOS entries 7:0, timing-lock losses 15:8, pilot-lock losses 23:16,
       timing acquisition time-outs 31:24
   * - 0x160
     - SNAP_CPR_LOCK
     - RO
     - 0
     - LOCK X 0, LOCK Y 1, carrier-lock losses 15:8
   * - 0x200 to 0x2EC
     - EQ_TAP
     - RO
     - 0
     - tap window, 60 words
   * - 0x400 to 0x7FC
     - CD_COEF
     - RW
     - 0
     - coefficient window, N words
   * - 0x800 to 0xC0C
     - FDEQ_TAP
     - RW
     - 0
     - FD tap window, 260 words, FD builds only
   * - 0xC40
     - FDEQ_CTRL
     - RW
     - see below
     - FREEZE 0, DD_EN 1, U_LOG2 7:4, MU_CMA_SHIFT 12:8, MU_DD_SHIFT 20:16,
       MU_RDE_SHIFT 28:24, FD builds only
   * - 0xC44
     - FDEQ_CMA_LEN
     - RW
     - see below
     - X-only CMA updates 15:0, joint CMA updates 31:16, FD builds only
   * - 0xC48
     - FDEQ_CONV
     - RW
     - see below
     - CONV_THRESH 15:0, CONV_COUNT 23:16, FD builds only
   * - 0xC4C
     - FDEQ_RDE_LEN
     - RW
     - 64
     - RDE updates 15:0, FD builds only
   * - 0xC50
     - FDEQ_CORR
     - RW
     - 32768
     - CORR_THRESH 15:0, FD builds only

Reset values marked "see below" are given in the table of reset settings. They
select the simple settings of the small build: QPSK, CD bypass, fractional
deskew and IQ correction off, timing acquisition on, tap-centroid feedback off,
estimator on, V&V off and the DPLL on.

.. list-table:: Reset settings
   :header-rows: 1

   * - field
     - reset value
   * - FE_CTRL
     - DC_EN 1, DC_SHIFT 4, AGC_EN 1, AGC_SHIFT 4, FRAC_EN 0, IQ_EN 0, IQ_SHIFT 6
   * - FE_AGC_TARGET
     - 32768
   * - TL_CTRL
     - ACQ_EN 1, TED_DET 0, ACQ_LOG2 7 (small) or 6 (large), KP_SHIFT 8 (small) or 11 (large), KI_SHIFT 7 (small) or 10
       (large), LOCK_WIN_LOG2 7 (small) or 5 (large)
   * - EQ_CTRL
     - FREEZE 0, DD_EN 1, MU_CMA_SHIFT 12 (small) or 13 (large), MU_DD_SHIFT 12 (small) or 13 (large),
       MU_RDE_SHIFT 13 (small) or 14 (large)
   * - EQ_CMA_LEN
     - X-only 256, joint 256
   * - FOE_CTRL
     - EN 1, WIN_LOG2 4, AVG_SHIFT 3
   * - CPR_CTRL
     - VV_EN 0, DPLL_EN 1, L2 0, VV_N 8, KP_SHIFT 5 (small) or 6 (large), KI_SHIFT 10
   * - PILOT_CTRL
     - SPACING 64, LOCK_COUNT 4, ERR_LIMIT 8, DIFF_EN 0
   * - DEMAP_CTRL
     - NOISE_SHIFT 6
   * - FE_FRAC_XI to FE_FRAC_YQ
     - tap 1 64, the other taps 0 (0x00004000)
   * - FE_LOS
     - LOS_LOW 64, LOS_HIGH 128
   * - FE_LOS_HOLD
     - 16
   * - TL_LOCK
     - LOCK_ON 31457, LOCK_OFF 32113
   * - TL_CENT
     - CENT_EN 0, CENT_SHIFT 5, CENT_DEAD 128
   * - EQ_CONV
     - CONV_THRESH 4096, CONV_COUNT 8
   * - EQ_RDE_LEN
     - 256
   * - EQ_CORR
     - 32768
   * - CPR_AID
     - AID_EN 1, AID_SHIFT 3, AID_COUNT 16, AID_THRESH 1049
   * - CPR_NOLOCK
     - 1536
   * - CPR_REOPEN
     - REOPEN_THRESH 2048 (small) or 640 (large), REOPEN_SHIFT 9, REOPEN_COUNT 64
   * - TL_ACQ
     - TIMEOUT 1024 (small) or 384 (large)
   * - FDEQ_CTRL
     - FREEZE 0, DD_EN 1, U_LOG2 5, MU_CMA_SHIFT 9 (small) or 10 (large), MU_DD_SHIFT 9 (small) or 10
       (large), MU_RDE_SHIFT 10 (small) or 11 (large)
   * - FDEQ_CMA_LEN
     - X-only 64, joint 64
   * - FDEQ_CONV
     - CONV_THRESH 4096, CONV_COUNT 4

The FDEQ registers take these values in an FD build and read zero in a
15-tap build, where the EQ registers keep the values above. An FD build's EQ
registers read zero.

The meaning and scale of each configuration and status field is given in the
specification of its unit.

The status registers from 0x100 to 0x160 hold the values captured by the last
snapshot and are zero until the first one.
