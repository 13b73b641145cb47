ID_VALUE = 0x53564C01

# ADDRESSES
ID = 0x000
BUILD = 0x004
LATENCY = 0x008
CTRL = 0x010
STATUS = 0x014
IRQ_STATUS = 0x018
IRQ_ENABLE = 0x01C
MODE = 0x040
FE_DESKEW = 0x044
FE_CTRL = 0x048
FE_AGC_TARGET = 0x04C
CD_CTRL = 0x050
TL_CTRL = 0x054
EQ_CTRL = 0x058
EQ_CMA_LEN = 0x05C
FOE_CTRL = 0x060
FOE_DW = 0x064
CPR_CTRL = 0x068
PILOT_CTRL = 0x06C
DEMAP_CTRL = 0x070
FE_FRAC_XI = 0x074
FE_FRAC_XQ = 0x078
FE_FRAC_YI = 0x07C
FE_FRAC_YQ = 0x080
FE_LOS = 0x084
FE_LOS_HOLD = 0x088
TL_LOCK = 0x08C
TL_CENT = 0x090
EQ_CONV = 0x094
EQ_RDE_LEN = 0x098
EQ_CORR = 0x09C
CPR_AID = 0x0A0
CPR_NOLOCK = 0x0A4
TL_ACQ = 0x0A8
CPR_REOPEN = 0x0AC
SNAP_FE_AGC = 0x100
SNAP_FE = 0x104
SNAP_TL = 0x108
SNAP_TL_FREQ = 0x10C
SNAP_EB_FILL = 0x110
SNAP_EB_WR_LO = 0x114
SNAP_EB_WR_HI = 0x118
SNAP_EB_RD_LO = 0x11C
SNAP_EB_RD_HI = 0x120
SNAP_EQ = 0x124
SNAP_FOE = 0x128
SNAP_CPR = 0x12C
SNAP_PILOT = 0x130
SNAP_PILOT_ERR = 0x134
SNAP_PILOT_SLIP = 0x138
SNAP_DROP = 0x13C
SNAP_NOISE = 0x140
SNAP_FE_POWER = 0x144
SNAP_FE_IQ = 0x148
SNAP_TL_METRIC = 0x14C
SNAP_EQ_START = 0x150
SNAP_SIGNAL = 0x154
SNAP_SNR = 0x158
SNAP_EVENTS = 0x15C
SNAP_CPR_LOCK = 0x160
SNAP_LAST = SNAP_CPR_LOCK
TAP_BASE = 0x200
TAP_WORDS = 60
COEF_BASE = 0x400
FD_TAP_BASE = 0x800
FD_TAP_WORDS = 260
FDEQ_CTRL = 0xC40
FDEQ_CMA_LEN = 0xC44
FDEQ_CONV = 0xC48
FDEQ_RDE_LEN = 0xC4C
FDEQ_CORR = 0xC50
EQ_REGS = (EQ_CTRL, EQ_CMA_LEN, EQ_CONV, EQ_RDE_LEN, EQ_CORR)
FDEQ_REGS = (FDEQ_CTRL, FDEQ_CMA_LEN, FDEQ_CONV, FDEQ_RDE_LEN, FDEQ_CORR)
BUILD_EQ_FD = 1 << 24
U_LOG2_MIN = 5  # FDEQ_CTRL.U_LOG2 is stored within 5 .. 8
U_LOG2_MAX = 8
LAT_FDEQ = 40
DET_LOCK_ON, DET_LOCK_OFF = 24576, 28672  # TL_LOCK thresholds of the determinant form

# CTRL AND STATUS BITS
COMMIT = 1 << 0
SWAP = 1 << 1
RELOCK = 1 << 2
SNAPSHOT = 1 << 3
TAP_SNAPSHOT = 1 << 4
COMMIT_PENDING = 1 << 0
SWAP_PENDING = 1 << 1
ACTIVE_BANK = 1 << 2
BANK_IN_USE = 1 << 3
EPOCH = 1 << 4
LOS = 1 << 5
CPR_LOCK_X = 1 << 6
CPR_LOCK_Y = 1 << 7
TED_DET = 1 << 1
IRQ_DROP = 1 << 0
IRQ_LOS = 1 << 3
IRQ_CPR_LOSS = 1 << 4

# Status bits that follow the input: with the ADC idle, loss of signal rises
# FE_LOS_HOLD blocks after reset.
LIVE = {STATUS: LOS, IRQ_STATUS: IRQ_LOS}


def fields(**values):
    """Pack named fields of one register: name=(value, lsb)."""
    word = 0
    for value, lsb in values.values():
        word |= int(value) << lsb
    return word


def lat_pilot(p, eq_fd=False):
    return -(-256 // p) + 6 + int(bool(eq_fd))


def latency(p, eq_fd=False):
    return 10 + 40 + 10 + 2 + (LAT_FDEQ if eq_fd else 10) + 8 + 37 + lat_pilot(p, eq_fd) + 6


def frame_len(p):
    return 2 * p + 64


def reset_values(p, eq_fd=False):
    """Reset value and writable mask of every register but the coefficient window.

    In a frequency-domain build the FDEQ registers replace the EQ registers, which
    then read zero and refuse writes.
    """
    n = frame_len(p)
    small = p == 32
    rw = {
        MODE: (0, 0x3),
        FE_DESKEW: (0, 0x1F1F1F1F),
        FE_CTRL: (fields(dc_en=(1, 0), dc_shift=(4, 4), agc_en=(1, 8), agc_shift=(4, 12), frac_en=(0, 16),
                         iq_en=(0, 20), iq_shift=(6, 24)), 0xF11F1F1),
        FE_AGC_TARGET: (32768, 0xFFFF),
        CD_CTRL: (1, 0x1),
        TL_CTRL: (fields(acq_en=(1, 0), acq_log2=(7 if small else 6, 4), kp=(8 if small else 11, 8),
                         ki=(7 if small else 10, 16), lock_win=(7 if small else 5, 24)), 0xF1F1FF3),
        EQ_CTRL: (fields(freeze=(0, 0), dd_en=(1, 1), mu_cma=(12 if small else 13, 8), mu_dd=(12 if small else 13, 16),
                         mu_rde=(13 if small else 14, 24)), 0x1F1F1F03),
        EQ_CMA_LEN: (fields(x_only=(256, 0), joint=(256, 16)), 0xFFFFFFFF),
        FOE_CTRL: (fields(en=(1, 0), win=(4, 8), avg=(3, 16)), 0xF0F01),
        FOE_DW: (0, 0xFFFF),
        CPR_CTRL: (fields(vv_en=(0, 0), dpll_en=(1, 1), l2=(0, 2), vv_n=(8, 8), kp=(5 if small else 6, 16), ki=(10, 24)),
                   0x1F0F1F07),
        PILOT_CTRL: (fields(spacing=(64, 0), lock=(4, 12), err=(8, 16), diff=(0, 24)), 0x13FF1FF),
        DEMAP_CTRL: (6, 0xF),
        FE_FRAC_XI: (64 << 8, 0xFFFFFFFF),
        FE_FRAC_XQ: (64 << 8, 0xFFFFFFFF),
        FE_FRAC_YI: (64 << 8, 0xFFFFFFFF),
        FE_FRAC_YQ: (64 << 8, 0xFFFFFFFF),
        FE_LOS: (fields(low=(64, 0), high=(128, 16)), 0xFFFFFFFF),
        FE_LOS_HOLD: (16, 0xFF),
        TL_LOCK: (fields(on=(31457, 0), off=(32113, 16)), 0xFFFFFFFF),
        TL_CENT: (fields(en=(0, 0), shift=(5, 8), dead=(128, 16)), 0xFF1F01),
        EQ_CONV: (fields(thresh=(4096, 0), count=(8, 16)), 0xFFFFFF),
        EQ_RDE_LEN: (256, 0xFFFF),
        EQ_CORR: (32768, 0xFFFF),
        CPR_AID: (fields(en=(1, 0), shift=(3, 4), count=(16, 8), thresh=(1049, 16)), 0xFFFFFFF1),
        CPR_NOLOCK: (1536, 0xFFFF),
        TL_ACQ: (1024 if small else 384, 0xFFFF),
        CPR_REOPEN: (fields(thresh=(2048 if small else 640, 0), shift=(9, 16), count=(64, 20)), 0xFFFFFFFF),
        IRQ_ENABLE: (0, 0x1F),
    }
    ro = {
        ID: ID_VALUE,
        BUILD: p | (n << 8) | (BUILD_EQ_FD if eq_fd else 0),
        LATENCY: latency(p, eq_fd),
        STATUS: 0,
    }
    for addr in range(SNAP_FE_AGC, SNAP_LAST + 4, 4):
        ro[addr] = 0
    for k in range(TAP_WORDS):
        ro[TAP_BASE + 4 * k] = 0
    if eq_fd:
        for addr in EQ_REGS:
            ro[addr] = 0
            del rw[addr]
        rw.update(fd_reset_values(p))
    return rw, ro


def other_equalizer(eq_fd):
    """Registers and tap-window words of the equalizer that the build does not have."""
    if eq_fd:
        return list(EQ_REGS) + [TAP_BASE + 4 * k for k in range(TAP_WORDS)]
    return list(FDEQ_REGS) + [FD_TAP_BASE + 4 * k for k in range(FD_TAP_WORDS)]


def fd_reset_values(p):
    """Reset value and writable mask of the frequency-domain equalizer registers of an FD build."""
    small = p == 32
    return {
        FDEQ_CTRL: (fields(freeze=(0, 0), dd_en=(1, 1), u_log2=(5, 4), mu_cma=(9 if small else 10, 8),
                           mu_dd=(9 if small else 10, 16), mu_rde=(10 if small else 11, 24)), 0x1F1F1FF3),
        FDEQ_CMA_LEN: (fields(x_only=(64, 0), joint=(64, 16)), 0xFFFFFFFF),
        FDEQ_CONV: (fields(thresh=(4096, 0), count=(4, 16)), 0xFFFFFF),
        FDEQ_RDE_LEN: (64, 0xFFFF),
        FDEQ_CORR: (32768, 0xFFFF),
    }
