import numpy as np

import cocotb

from tb import regs
from test_regs_fd import start


@cocotb.test()
async def test_other_equalizer(dut):
    """The registers and tap window of the equalizer the build lacks read zero and refuse writes."""
    env = await start(dut)
    eq_fd = bool(int(dut.EQ_FD.value))
    rng = np.random.default_rng(404)
    _, ro = regs.reset_values(env.p, eq_fd)
    assert await env.read(regs.BUILD) == ro[regs.BUILD], "BUILD"
    assert await env.read(regs.LATENCY) == ro[regs.LATENCY], "LATENCY"
    others = regs.other_equalizer(eq_fd)
    for addr in others:
        assert await env.read(addr) == 0, f"0x{addr:03X} reads nonzero"
    picked = [a for a in others if a < regs.TAP_BASE or a >= regs.FDEQ_CTRL or rng.random() < 0.1]
    for addr in picked:
        await env.write(addr, int(rng.integers(1, 1 << 32)), error=True)
        assert await env.read(addr) == 0, f"0x{addr:03X} changed by a refused write"
    assert not env.tap_writes, "a refused write reached the tap port"
    dut._log.info("EQ_FD=%d: %d words of the other equalizer read zero, %d refused writes", eq_fd, len(others),
                  len(picked))
