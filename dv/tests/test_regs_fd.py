import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from tb import regs
from tb.bus import pkg_structs, unpack_struct
from tb.top_env import APB_OPTIONAL, APB_SIGNALS, CLOCK_PS

STRUCTS = pkg_structs()
EPOCH_DELAY = 20  # cycles from a commit to the new epoch at the demapper


def snapshot_word(k):
    """Content of FD tap snapshot word k as the equalizer would hold it."""
    return (0x9E3779B1 * (k + 1)) & 0xFFFFFFFF


class RegsEnv:
    """svl_regs alone: APB master, a registered tap snapshot and the output epoch behind the commit."""

    def __init__(self, dut):
        self.dut = dut
        self.p = int(dut.P.value)
        self.tap_writes = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i",
                     "coef_rdata_i", "cd_bank_use_i", "tap_rdata_i", "los_i", "cpr_lock_i", "out_epoch_i",
                     "snap_i", "irq_src_i"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start())
        cocotb.start_soon(self._equalizer())
        bus = ApbBus(dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.apb = ApbMaster(bus, dut.clk_i)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def _equalizer(self):
        """Registered snapshot read at tap_addr_o, tap-port monitor and the epoch returning from the chain."""
        dut = self.dut
        epochs = [0] * EPOCH_DELAY
        while True:
            await FallingEdge(dut.clk_i)
            addr = int(dut.tap_addr_o.value)
            if int(dut.rst_ni.value) and int(dut.tap_we_o.value):
                self.tap_writes.append((addr, int(dut.tap_wdata_o.value)))
            epochs.append(int(dut.epoch_o.value))
            await RisingEdge(dut.clk_i)
            dut.tap_rdata_i.value = snapshot_word(addr) if addr < regs.FD_TAP_WORDS else 0
            dut.out_epoch_i.value = epochs.pop(0)

    async def write(self, addr, data, error=False, strobe=0xF):
        await self.apb.write(addr, data, strb=strobe, error_expected=error)

    async def read(self, addr, error=False):
        return int(await self.apb.read(addr, error_expected=error))

    async def fdeq_cfg(self):
        await ReadOnly()
        word = unpack_struct(STRUCTS["cfg_t"], int(self.dut.cfg_o.value))["fdeq"]
        await FallingEdge(self.dut.clk_i)
        return unpack_struct(STRUCTS["cfg_fdeq_t"], word)


async def start(dut):
    env = RegsEnv(dut)
    await env.start()
    return env


def u_log2_stored(value):
    return min(max(value, regs.U_LOG2_MIN), regs.U_LOG2_MAX)


# TESTS
@cocotb.test()
async def test_fd_reset_values(dut):
    """BUILD, LATENCY and the FDEQ registers after reset; the 15-tap registers and window read zero."""
    env = await start(dut)
    rw, ro = regs.reset_values(env.p, eq_fd=True)
    for addr, value in ro.items():
        got = await env.read(addr)
        assert got == value, f"0x{addr:03X} reads 0x{got:08X} after reset, expected 0x{value:08X}"
    for addr, (value, _) in rw.items():
        got = await env.read(addr)
        assert got == value, f"0x{addr:03X} reads 0x{got:08X} after reset, expected 0x{value:08X}"
    for addr in regs.other_equalizer(True):
        assert await env.read(addr) == 0, f"0x{addr:03X} of the 15-tap equalizer reads nonzero"
    dut._log.info("P=%d FD build: BUILD 0x%08X, LATENCY %d", env.p, ro[regs.BUILD], ro[regs.LATENCY])


@cocotb.test()
async def test_fd_access(dut):
    """FDEQ fields and U_LOG2 limits, PSLVERR on the 15-tap registers and window, gaps around the FD window."""
    env = await start(dut)
    rng = np.random.default_rng(401)
    rw, _ = regs.reset_values(env.p, eq_fd=True)

    for addr in regs.FDEQ_REGS:
        reset, mask = rw[addr]
        for pattern in (0xFFFFFFFF, 0, int(rng.integers(1 << 32))):
            await env.write(addr, pattern)
            want = pattern & mask
            if addr == regs.FDEQ_CTRL:
                want = (want & ~0xF0) | u_log2_stored((pattern >> 4) & 0xF) << 4
            got = await env.read(addr)
            assert got == want, f"0x{addr:03X}: wrote 0x{pattern:08X}, read 0x{got:08X}, expected 0x{want:08X}"
        await env.write(addr, reset)
    for value in range(16):
        await env.write(regs.FDEQ_CTRL, value << 4)
        got = (await env.read(regs.FDEQ_CTRL) >> 4) & 0xF
        assert got == u_log2_stored(value), f"U_LOG2 written {value} reads {got}"

    # the 15-tap registers and tap window refuse writes and keep reading zero
    for addr in regs.other_equalizer(True):
        if addr in regs.EQ_REGS or rng.random() < 0.2:
            await env.write(addr, 0xFFFFFFFF, error=True)
            assert await env.read(addr) == 0, f"0x{addr:03X} changed by a refused write"

    # no register between the FD tap window and FDEQ_CTRL
    for addr in range(regs.FD_TAP_BASE + 4 * regs.FD_TAP_WORDS, regs.FDEQ_CTRL, 4):
        await env.write(addr, 0xFFFFFFFF, error=True)
        await env.read(addr, error=True)
    for addr in (regs.FDEQ_CORR + 4, 0xFFC):
        await env.write(addr, 0xFFFFFFFF, error=True)
        await env.read(addr, error=True)
    assert not env.tap_writes, f"tap port written by refused accesses: {env.tap_writes[:3]}"
    for addr, (reset, _) in rw.items():
        assert await env.read(addr) == reset, f"0x{addr:03X} changed by an access elsewhere"


@cocotb.test()
async def test_fd_tap_window(dut):
    """Reads of the FD tap window return the snapshot; writes go out once on the tap port, strobes merged."""
    env = await start(dut)
    rng = np.random.default_rng(402)
    words = [0, 1, 32, 64, 65, 129, 194, 259] + [int(k) for k in rng.choice(regs.FD_TAP_WORDS, 12, replace=False)]
    for k in words:
        got = await env.read(regs.FD_TAP_BASE + 4 * k)
        assert got == snapshot_word(k), f"tap word {k} reads 0x{got:08X}, expected 0x{snapshot_word(k):08X}"

    expected = []
    for k in words:
        strobe = 0xF if k % 3 else int(rng.integers(16))
        data = int(rng.integers(1 << 32))
        lanes = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        expected.append((k, (data & lanes) | (snapshot_word(k) & ~lanes & 0xFFFFFFFF)))
        await env.write(regs.FD_TAP_BASE + 4 * k, data, strobe=strobe)
    await RisingEdge(dut.clk_i)
    assert env.tap_writes == expected, \
        f"tap port writes {[(k, hex(w)) for k, w in env.tap_writes[:4]]}, expected {[(k, hex(w)) for k, w in expected[:4]]}"
    for k in words[:4]:
        assert await env.read(regs.FD_TAP_BASE + 4 * k) == snapshot_word(k), "a tap write changed the window"
    dut._log.info("%d tap writes on the port with merged strobes, window unchanged", len(expected))


@cocotb.test()
async def test_fd_commit(dut):
    """FDEQ settings reach the configuration with the commit and not before."""
    env = await start(dut)
    rng = np.random.default_rng(403)
    before = await env.fdeq_cfg()
    values = {
        regs.FDEQ_CTRL: regs.fields(freeze=(1, 0), dd_en=(0, 1), u_log2=(7, 4), mu_cma=(9, 8), mu_dd=(17, 16),
                                    mu_rde=(21, 24)),
        regs.FDEQ_CMA_LEN: int(rng.integers(1 << 32)),
        regs.FDEQ_CONV: int(rng.integers(1 << 24)),
        regs.FDEQ_RDE_LEN: int(rng.integers(1 << 16)),
        regs.FDEQ_CORR: int(rng.integers(1 << 16)),
    }
    for addr, value in values.items():
        await env.write(addr, value)
    assert await env.fdeq_cfg() == before, "FDEQ shadow writes reached the configuration without a commit"
    await env.write(regs.CTRL, regs.COMMIT)
    got = await env.fdeq_cfg()
    ctrl, cma, conv = values[regs.FDEQ_CTRL], values[regs.FDEQ_CMA_LEN], values[regs.FDEQ_CONV]
    want = {"freeze": 1, "dd_en": 0, "u_log2": 7, "mu_cma_shift": 9, "mu_dd_shift": 17, "mu_rde_shift": 21,
            "cma_x_updates": cma & 0xFFFF, "cma_xy_updates": cma >> 16, "rde_updates": values[regs.FDEQ_RDE_LEN],
            "conv_thresh": conv & 0xFFFF, "conv_count": conv >> 16, "corr_thresh": values[regs.FDEQ_CORR]}
    assert (ctrl >> 4) & 0xF == 7
    assert got == want, f"cfg_o.fdeq after the commit {got}, expected {want}"
