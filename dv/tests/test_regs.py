import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb_coverage.coverage import CoverPoint

from tb import regs
from tb.bus import pack_struct, pkg_structs
from tb.scenario import export_coverage, top_p
from tb.top_env import TopEnv

STRUCTS = pkg_structs()
PENDING_LIMIT = 4000
SWAP_REFUSE = 20  # cycles after a swap commit in which coefficient writes must be refused


@CoverPoint("regs.pslverr", bins=["unmapped", "read_only", "coef_range", "coef_swap", "commit_pending"])
def cover_error(kind):
    pass


@CoverPoint("regs.strobe", xf=lambda strobe: strobe, bins=list(range(16)))
def cover_strobe(strobe):
    pass


def holes(p):
    """Word addresses that are in no register."""
    mapped = set(regs.reset_values(p)[0]) | set(regs.reset_values(p)[1]) | {regs.CTRL, regs.IRQ_STATUS}
    return [a for a in range(0, regs.COEF_BASE, 4) if a not in mapped]


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def expected_cfg(shadow, active_bank):
    """cfg_t as the active registers should drive it, from the register fields."""
    fe_ctrl, deskew = shadow[regs.FE_CTRL], shadow[regs.FE_DESKEW]
    lanes = [field(deskew, 8 * k, 5) for k in range(4)]
    tl, eq, cma = shadow[regs.TL_CTRL], shadow[regs.EQ_CTRL], shadow[regs.EQ_CMA_LEN]
    foe, cpr, pilot = shadow[regs.FOE_CTRL], shadow[regs.CPR_CTRL], shadow[regs.PILOT_CTRL]
    los, tl_lock, cent, conv = shadow[regs.FE_LOS], shadow[regs.TL_LOCK], shadow[regs.TL_CENT], shadow[regs.EQ_CONV]
    aid, reopen = shadow[regs.CPR_AID], shadow[regs.CPR_REOPEN]
    frac_words = (regs.FE_FRAC_XI, regs.FE_FRAC_XQ, regs.FE_FRAC_YI, regs.FE_FRAC_YQ)
    frac = sum(shadow[addr] << (32 * lane) for lane, addr in enumerate(frac_words))
    sub = {
        "fe": pack_struct(STRUCTS["cfg_fe_t"], deskew=sum(v << (5 * k) for k, v in enumerate(lanes)),
                          dc_en=field(fe_ctrl, 0, 1), dc_shift=field(fe_ctrl, 4, 4), agc_en=field(fe_ctrl, 8, 1),
                          agc_target=shadow[regs.FE_AGC_TARGET], agc_shift=field(fe_ctrl, 12, 4),
                          frac_en=field(fe_ctrl, 16, 1), frac_coef=frac, iq_en=field(fe_ctrl, 20, 1),
                          iq_shift=field(fe_ctrl, 24, 4), los_low=field(los, 0, 16), los_high=field(los, 16, 16),
                          los_hold=field(shadow[regs.FE_LOS_HOLD], 0, 8)),
        "cd": pack_struct(STRUCTS["cfg_cd_t"], bypass=shadow[regs.CD_CTRL] & 1, bank=active_bank),
        "tl": pack_struct(STRUCTS["cfg_tl_t"], acq_en=field(tl, 0, 1), ted_det=field(tl, 1, 1),
                          acq_log2=field(tl, 4, 4), kp_shift=field(tl, 8, 5), ki_shift=field(tl, 16, 5),
                          lock_win_log2=field(tl, 24, 4),
                          lock_on=field(tl_lock, 0, 16), lock_off=field(tl_lock, 16, 16),
                          cent_en=field(cent, 0, 1), cent_shift=field(cent, 8, 5), cent_dead=field(cent, 16, 8),
                          acq_timeout=field(shadow[regs.TL_ACQ], 0, 16)),
        "eq": pack_struct(STRUCTS["cfg_eq_t"], freeze=field(eq, 0, 1), dd_en=field(eq, 1, 1),
                          mu_cma_shift=field(eq, 8, 5), mu_dd_shift=field(eq, 16, 5),
                          cma_x_updates=field(cma, 0, 16), cma_xy_updates=field(cma, 16, 16),
                          mu_rde_shift=field(eq, 24, 5), rde_updates=field(shadow[regs.EQ_RDE_LEN], 0, 16),
                          conv_thresh=field(conv, 0, 16), conv_count=field(conv, 16, 8),
                          corr_thresh=field(shadow[regs.EQ_CORR], 0, 16)),
        "foe": pack_struct(STRUCTS["cfg_foe_t"], en=field(foe, 0, 1), win_log2=field(foe, 8, 4),
                           avg_shift=field(foe, 16, 4), dw_manual=shadow[regs.FOE_DW]),
        "cpr": pack_struct(STRUCTS["cfg_cpr_t"], vv_en=field(cpr, 0, 1), dpll_en=field(cpr, 1, 1),
                           l2=field(cpr, 2, 1), vv_n=field(cpr, 8, 5), kp_shift=field(cpr, 16, 4),
                           ki_shift=field(cpr, 24, 5), aid_en=field(aid, 0, 1), aid_shift=field(aid, 4, 4),
                           aid_count=field(aid, 8, 8), aid_thresh=field(aid, 16, 16),
                           nolock_blocks=field(shadow[regs.CPR_NOLOCK], 0, 16),
                           reopen_thresh=field(reopen, 0, 16), reopen_shift=field(reopen, 16, 4),
                           reopen_count=field(reopen, 20, 12)),
        "pilot": pack_struct(STRUCTS["cfg_pilot_t"], spacing=field(pilot, 0, 9), lock_count=field(pilot, 12, 4),
                             err_limit=field(pilot, 16, 6), diff_en=field(pilot, 24, 1)),
        "demap": pack_struct(STRUCTS["cfg_demap_t"], noise_shift=field(shadow[regs.DEMAP_CTRL], 0, 4)),
    }
    return pack_struct(STRUCTS["cfg_t"], mod=shadow[regs.MODE] & 3, **sub)


class CfgMonitor:
    """Every change of the active configuration, with its cycle."""

    def __init__(self, env):
        self.env = env
        self.changes = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        last = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            value = int(dut.cfg.value)
            if last is not None and value != last:
                self.changes.append((self.env.cycle, value))
            last = value


async def start(dut, seed=1):
    env = TopEnv(dut, top_p(dut), seed=seed)
    await env.start()
    return env


async def wait_idle_status(env):
    for _ in range(PENDING_LIMIT // 8):
        if not await env.read(regs.STATUS) & (regs.COMMIT_PENDING | regs.SWAP_PENDING):
            return
        await env.clocks(8)
    raise AssertionError("commit or swap still pending")


@cocotb.test()
async def test_regs_reset_values(dut):
    env = await start(dut)
    rw, ro = regs.reset_values(env.p)
    for addr, value in ro.items():
        got = await env.read(addr) & ~regs.LIVE.get(addr, 0)
        assert got == value, f"0x{addr:03X} reads 0x{got:08X} after reset, expected 0x{value:08X}"
    for addr, (value, _) in rw.items():
        got = await env.read(addr)
        assert got == value, f"0x{addr:03X} reads 0x{got:08X} after reset, expected 0x{value:08X}"
    for addr in (regs.CTRL, regs.IRQ_STATUS):
        got = await env.read(addr) & ~regs.LIVE.get(addr, 0)
        assert got == 0, f"0x{addr:03X} not zero after reset"
    for k in range(regs.frame_len(env.p)):
        got = await env.read(regs.COEF_BASE + 4 * k)
        assert got == 0, f"coefficient {k} reads 0x{got:08X} after reset"
    assert await env.sample(dut.irq_o) == 0

    # The ADC has been idle since reset, far longer than FE_LOS_HOLD blocks
    assert await env.read(regs.STATUS) & regs.LOS, "STATUS.LOS low with the ADC idle"
    assert await env.read(regs.IRQ_STATUS) == regs.IRQ_LOS, "IRQ_STATUS is not LOS alone with the ADC idle"


@cocotb.test()
async def test_regs_access(dut):
    env = await start(dut, seed=2)
    rng = np.random.default_rng(2)
    rw, ro = regs.reset_values(env.p)

    # Read-write fields, reserved bits and byte strobes
    for addr, (reset, mask) in rw.items():
        if addr == regs.MODE:
            continue
        for pattern in (0xFFFFFFFF, 0, int(rng.integers(1 << 32))):
            await env.write(addr, pattern)
            got = await env.read(addr)
            assert got == pattern & mask, f"0x{addr:03X}: wrote 0x{pattern:08X}, read 0x{got:08X}"
        before = await env.read(addr)
        strobe = int(rng.integers(16))
        data = int(rng.integers(1 << 32))
        await env.apb.write(addr, data, strb=strobe)
        cover_strobe(strobe)
        bytes_mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        want = ((before & ~bytes_mask) | (data & bytes_mask)) & mask
        got = await env.read(addr)
        assert got == want, f"0x{addr:03X}: strobe {strobe:04b} data 0x{data:08X} read 0x{got:08X}, want 0x{want:08X}"
        await env.write(addr, reset)
    for mode in (1, 0):
        await env.write(regs.MODE, mode)
        assert await env.read(regs.MODE) == mode

    # Address bits 1:0 are ignored
    await env.write(regs.FOE_DW + 3, 0x1234)
    assert await env.read(regs.FOE_DW + 1) == 0x1234
    await env.write(regs.FOE_DW, 0)

    # Read-only registers refuse writes and keep their value
    for addr, value in ro.items():
        await env.write(addr, ~value & 0xFFFFFFFF, error=True)
        cover_error("read_only")
        got = await env.read(addr) & ~regs.LIVE.get(addr, 0)
        assert got == value, f"0x{addr:03X} changed by a refused write"

    # Unmapped addresses
    for addr in holes(env.p):
        await env.write(addr, 0xFFFFFFFF, error=True)
        await env.read(addr, error=True)
        cover_error("unmapped")
    for addr, (reset, _) in rw.items():
        assert await env.read(addr) == reset, f"0x{addr:03X} changed by an access elsewhere"

    # Coefficient window: in-range words are RW, indices at or above N refuse writes and read zero
    n = regs.frame_len(env.p)
    for k in rng.choice(n, 8, replace=False):
        data = int(rng.integers(1 << 32))
        await env.write(regs.COEF_BASE + 4 * int(k), data)
        assert await env.read(regs.COEF_BASE + 4 * int(k)) == data, f"coefficient {k} read back wrong"
    for k in (n, n + 1, 255):
        await env.write(regs.COEF_BASE + 4 * k, 0x12345678, error=True)
        cover_error("coef_range")
        assert await env.read(regs.COEF_BASE + 4 * k) == 0

    # CTRL is write-only
    await env.write(regs.CTRL, regs.SNAPSHOT)
    assert await env.read(regs.CTRL) == 0
    export_coverage("regs_access")


@cocotb.test()
async def test_regs_commit(dut):
    env = await start(dut, seed=3)
    rng = np.random.default_rng(3)
    rw, _ = regs.reset_values(env.p)
    cfgmon = CfgMonitor(env)
    shadow = {addr: value for addr, (value, _) in rw.items() if addr != regs.IRQ_ENABLE}
    await env.clocks(4)
    assert await env.sample(dut.cfg) == expected_cfg(shadow, 0), "active configuration after reset differs from the map"

    # Shadow writes change nothing until the commit, which switches every field at once
    new = {
        regs.MODE: 0,
        regs.FE_DESKEW: 0x03020100 | int(rng.integers(32)),
        regs.FE_CTRL: 0x4071,
        regs.FE_AGC_TARGET: 20000,
        regs.TL_CTRL: rw[regs.TL_CTRL][0] ^ 0x100,
        regs.EQ_CTRL: rw[regs.EQ_CTRL][0] ^ 0x10000,
        regs.EQ_CMA_LEN: 0x01800100,
        regs.FOE_CTRL: rw[regs.FOE_CTRL][0] ^ 0x100,
        regs.FOE_DW: 0x0123,
        regs.CPR_CTRL: rw[regs.CPR_CTRL][0] ^ 0x01000000,
        regs.PILOT_CTRL: rw[regs.PILOT_CTRL][0] ^ 0x2000,
        regs.DEMAP_CTRL: 5,
        regs.CPR_REOPEN: 0x0403A5C3,
    }
    for addr, value in new.items():
        await env.write(addr, value)
        shadow[addr] = value & rw[addr][1]
    await env.clocks(4)
    assert not cfgmon.changes, "a shadow write reached the active configuration"

    epoch = (await env.read(regs.STATUS) >> 4) & 1
    await env.write(regs.CTRL, regs.COMMIT)
    status = await env.read(regs.STATUS)
    assert status & regs.COMMIT_PENDING, "COMMIT_PENDING not set after a commit"
    assert (status >> 4) & 1 != epoch, "EPOCH did not toggle on commit"
    assert len(cfgmon.changes) == 1, f"active configuration changed {len(cfgmon.changes)} times"
    assert cfgmon.changes[0][1] == expected_cfg(shadow, 0), "committed configuration differs from the shadows"
    assert await env.sample(dut.epoch) != epoch

    # A second commit while pending is refused, a shadow write is taken
    await env.write(regs.CTRL, regs.COMMIT, error=True)
    cover_error("commit_pending")
    await env.write(regs.DEMAP_CTRL, 9)
    shadow[regs.DEMAP_CTRL] = 9
    assert (await env.read(regs.STATUS) >> 4) & 1 != epoch, "a refused commit toggled the epoch"
    assert len(cfgmon.changes) == 1 and await env.read(regs.DEMAP_CTRL) == 9
    await wait_idle_status(env)
    await env.write(regs.CTRL, regs.COMMIT)
    await env.clocks(2)
    assert cfgmon.changes[-1][1] == expected_cfg(shadow, 0), "second commit lost the pending shadow write"
    await wait_idle_status(env)

    # SWAP alone does nothing
    await env.write(regs.CTRL, regs.SWAP)
    await env.clocks(2)
    assert not await env.read(regs.STATUS) & (regs.SWAP_PENDING | regs.ACTIVE_BANK | regs.COMMIT_PENDING)
    export_coverage("regs_commit")


@cocotb.test()
async def test_regs_swap(dut):
    env = await start(dut, seed=4)
    rng = np.random.default_rng(4)
    n = regs.frame_len(env.p)
    inactive = [int(v) for v in rng.integers(1 << 32, size=n)]
    for k, word in enumerate(inactive):
        await env.write(regs.COEF_BASE + 4 * k, word)

    # Swap: the window then shows the bank used before. Writes are refused until the new epoch
    # reaches the coefficient multiplier, about 30 cycles after the commit, so only the first
    # SWAP_REFUSE cycles are probed to stay clear of that edge.
    await env.write(regs.CTRL, regs.COMMIT | regs.SWAP)
    commit_cycle = env.cycle
    status = await env.read(regs.STATUS)
    assert status & regs.SWAP_PENDING and status & regs.ACTIVE_BANK, f"STATUS 0x{status:02X} after a swap"
    assert not status & regs.BANK_IN_USE, "bank in use switched before the epoch reached the CD unit"
    while env.cycle < commit_cycle + SWAP_REFUSE:
        k = int(rng.integers(n))
        await env.write(regs.COEF_BASE + 4 * k, 0xDEADBEEF, error=True)
        cover_error("coef_swap")
    await wait_idle_status(env)
    status = await env.read(regs.STATUS)
    assert status & regs.BANK_IN_USE and status & regs.ACTIVE_BANK, f"STATUS 0x{status:02X} after the swap"
    for k in rng.choice(n, 16, replace=False):
        assert await env.read(regs.COEF_BASE + 4 * int(k)) == 0, "old bank not visible after the swap"
    await wait_idle_status(env)

    # Swap back: the first set is visible again
    await env.write(regs.CTRL, regs.COMMIT | regs.SWAP)
    await wait_idle_status(env)
    status = await env.read(regs.STATUS)
    assert not status & (regs.ACTIVE_BANK | regs.BANK_IN_USE)
    for k in rng.choice(n, 16, replace=False):
        assert await env.read(regs.COEF_BASE + 4 * int(k)) == inactive[k], f"coefficient {k} lost across swaps"
    export_coverage("regs_swap")


@cocotb.test()
async def test_regs_relock_and_irq(dut):
    env = await start(dut, seed=5)
    cfgmon = CfgMonitor(env)
    pulses = []

    async def watch_restart():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.restart.value):
                pulses.append(env.cycle)

    cocotb.start_soon(watch_restart())

    # Relock alone: one pulse, configuration untouched
    await env.write(regs.CTRL, regs.RELOCK)
    relock_cycle = env.cycle
    await env.clocks(4)
    assert pulses and pulses[0] - relock_cycle <= 3, "no restart pulse after relock"
    assert len(pulses) == 1, f"relock gave {len(pulses)} restart pulses"
    assert not cfgmon.changes, "relock changed the configuration"

    # Relock with a pending commit: both complete
    epoch = (await env.read(regs.STATUS) >> 4) & 1
    await env.write(regs.CTRL, regs.COMMIT)
    await env.write(regs.CTRL, regs.RELOCK)
    await env.clocks(4)
    assert len(pulses) == 2, "relock during a pending commit gave no restart"
    await wait_idle_status(env)
    assert (await env.read(regs.STATUS) >> 4) & 1 != epoch, "commit lost when a relock met it"

    # Drop interrupt: stall the stream until the FIFO overflows
    await env.write(regs.IRQ_ENABLE, 1 << 0)
    env.sink.pause = True
    await env.clocks(200)
    status = await env.read(regs.IRQ_STATUS)
    assert status & 1, f"IRQ_STATUS 0x{status:X} after a long stall"
    assert await env.sample(dut.irq_o) == 1, "irq_o low with DROP set and enabled"
    env.sink.pause = False
    await env.write(regs.IRQ_ENABLE, 0)
    await env.clocks(2)
    assert await env.sample(dut.irq_o) == 0, "irq_o high with every source disabled"
    snap = await env.snapshot()
    assert snap[regs.SNAP_DROP] > 0, "drop counter zero after a long stall"
    await env.write(regs.IRQ_STATUS, 1)
    assert await env.read(regs.IRQ_STATUS) & 1 == 0, "DROP not cleared by writing 1"
    export_coverage("regs_relock_irq")


LOG_TABLE = [int(np.floor(256 * np.log2(1 + m / 32) + 0.5)) for m in range(32)]


def snr_qdb(signal, noise):
    """SNAP_SNR of one polarization from its signal and noise words, by the formula of the register map."""

    def log_q8(value):
        value = max(value, 1)
        exponent = value.bit_length() - 1
        return 256 * exponent + LOG_TABLE[((value << 5) >> exponent) & 31]

    return min(255, max(0, (3082 * (log_q8(signal) - log_q8(noise)) + 32768) >> 16))


@cocotb.test()
async def test_regs_monitor(dut):
    """Idle input: loss of signal, its event count, the SNR words and the tap window of the held equalizer."""
    env = await start(dut, seed=6)
    await env.clocks(200)

    # Nothing captured before the first snapshot; the next transfer already reads it
    assert await env.read(regs.SNAP_EVENTS) == 0
    for k in range(regs.TAP_WORDS):
        assert await env.read(regs.TAP_BASE + 4 * k) == 0, f"tap word {k} not zero before a tap snapshot"
    await env.write(regs.CTRL, regs.SNAPSHOT)
    events = await env.read(regs.SNAP_EVENTS)
    assert events & 0xFF == 1, f"SNAP_EVENTS 0x{events:06X}: one LOS entry expected with the ADC idle"
    assert await env.read(regs.SNAP_FE) & 1, "SNAP_FE.LOS low with the ADC idle"
    signal, noise = await env.read(regs.SNAP_SIGNAL), await env.read(regs.SNAP_NOISE)
    snr = await env.read(regs.SNAP_SNR)
    dut._log.info("signal 0x%08X noise 0x%08X SNR 0x%04X", signal, noise, snr)
    for pol in range(2):
        want = snr_qdb((signal >> 16 * pol) & 0xFFFF, (noise >> 16 * pol) & 0xFFFF)
        got = (snr >> 8 * pol) & 0xFF
        assert got == want, f"pol {pol}: SNR {got} from signal 0x{signal:08X} noise 0x{noise:08X}, want {want}"

    # A relock while LOS holds the loops changes no count
    await env.write(regs.CTRL, regs.RELOCK)
    await env.clocks(20)
    await env.write(regs.CTRL, regs.SNAPSHOT)
    assert await env.read(regs.SNAP_EVENTS) == events, "a relock during LOS changed the event counts"

    # The equalizer is held at its restart taps: h_xx[7] = h_yy[7] = 16384, every other tap zero
    await env.write(regs.CTRL, regs.TAP_SNAPSHOT)
    for k in range(regs.TAP_WORDS):
        want = 16384 << 16 if k in (7, 3 * 15 + 7) else 0
        got = await env.read(regs.TAP_BASE + 4 * k)
        assert got == want, f"tap word {k} reads 0x{got:08X}, want 0x{want:08X}"
    await env.write(regs.TAP_BASE, 0, error=True)
    export_coverage("regs_monitor")
