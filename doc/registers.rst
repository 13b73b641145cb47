Registers
=========

The register block is an APB4 completer with a 12-bit byte address and 32-bit
data. Every access completes with zero wait states: ``pready_o`` is high in the
access phase of every transfer once reset has ended, and low while the block is
in reset. Bits 1:0 of the address are ignored. ``pprot_i`` is ignored. A write
updates only the bytes whose ``pstrb_i`` bit is set.

``pslverr_o`` is raised in the access phase, and the access then has no effect,
for:

- an address that is not in the map below,
- a write to a read-only register (RO),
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
format of ``doc/units/svl_cd.rst``). Reads return the inactive bank. A read of
an index at or above N returns zero without an error, and a write there is
refused with ``pslverr_o``. N is 128
in the small build and 256 in the large build. Both banks are zero after reset.
The CD unit starts in bypass, which needs no coefficients.

Relock and snapshot
-------------------

A write of 1 to ``CTRL.RELOCK`` restarts every adaptive loop in the next cycle
without touching the configuration, the pipelines or the latency. It may meet a
pending commit. The two are independent and both complete.

A write of 1 to ``CTRL.SNAPSHOT`` captures every status register (0x100 and
above) in the next cycle, so multi-word values read afterwards belong to one
cycle. The EB fill minimum and maximum restart from the current fill at each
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
     - pilot lock of either polarization was lost
   * - 2
     - TL_LOSS
     - the timing loop left lock
   * - 3
     - LOS
     - loss of signal was detected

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
     - P, N
     - P in 7:0, N in 17:8
   * - 0x008
     - LATENCY
     - RO
     - 134 (small), 129 (large)
     - ADC-to-LLR latency in cycles, EB residency excluded
   * - 0x010
     - CTRL
     - WO
     - 0
     - COMMIT 0, SWAP 1, RELOCK 2, SNAPSHOT 3; reads return 0
   * - 0x014
     - STATUS
     - RO
     - 0
     - COMMIT_PENDING 0, SWAP_PENDING 1, ACTIVE_BANK 2, BANK_IN_USE 3, EPOCH 4
   * - 0x018
     - IRQ_STATUS
     - W1C
     - 0
     - sources 3:0
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - enables 3:0 (not a shadow register, takes effect at once)
   * - 0x040
     - MODE
     - RW
     - 0
     - modulation 1:0 (0 QPSK, 1 16QAM)
   * - 0x044
     - FE_DESKEW
     - RW
     - 0
     - integer deskew of XI 4:0, XQ 12:8, YI 20:16, YQ 28:24
   * - 0x048
     - FE_CTRL
     - RW
     - see below
     - DC_EN 0, DC_SHIFT 7:4, AGC_EN 8, AGC_SHIFT 15:12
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
     - ACQ_EN 0, ACQ_LOG2 7:4, KP_SHIFT 12:8, KI_SHIFT 20:16
   * - 0x058
     - EQ_CTRL
     - RW
     - see below
     - FREEZE 0, DD_EN 1, MU_CMA_SHIFT 12:8, MU_DD_SHIFT 20:16
   * - 0x05C
     - EQ_CMA_LEN
     - RW
     - see below
     - X-only CMA updates 15:0, joint CMA updates 31:16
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
   * - 0x400 to 0x7FC
     - CD_COEF
     - RW
     - 0
     - coefficient window, N words

Reset values marked "see below" are given in the table of reset settings. They
select the simple settings of the small build: QPSK, CD bypass, timing
acquisition on, estimator on, V&V off and the DPLL on.

.. list-table:: Reset settings
   :header-rows: 1

   * - field
     - reset value
   * - FE_CTRL
     - DC_EN 1, DC_SHIFT 4, AGC_EN 1, AGC_SHIFT 4
   * - FE_AGC_TARGET
     - 32768
   * - TL_CTRL
     - ACQ_EN 1, ACQ_LOG2 7 (small) or 6 (large), KP_SHIFT 8 (small) or 11 (large), KI_SHIFT 6 (small) or 9
       (large)
   * - EQ_CTRL
     - FREEZE 0, DD_EN 1, MU_CMA_SHIFT 12, MU_DD_SHIFT 12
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

The status registers from 0x100 hold the values captured by the last snapshot
and are zero until the first one.
