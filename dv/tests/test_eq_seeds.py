import cocotb
import numpy as np

from tb import regs
from test_eq import build_p, converge, loop_settings

# Rotation of each seed in degrees, fixed so that the run length does not change the mix
ROTATIONS = {73: 1.62, 74: 87.98, 75: 55.03, 76: 63.93, 77: 47.13}
BLOCKS = 2000


@cocotb.test()
async def test_convergence_seeds(dut):
    """Closed-loop convergence on five seeds with the start-up supervision on, each bit-true against the model."""
    p = build_p(dut)
    settings = dict(loop_settings(p), cma_x_updates=60, cma_xy_updates=60, conv_thresh=4096, conv_count=8,
                    corr_thresh=32768)
    for seed, degrees in ROTATIONS.items():
        await converge(dut, p, seed, blocks=BLOCKS, settings=settings, theta=np.radians(degrees))


@cocotb.test()
async def test_convergence_reset_steps(dut):
    """The same five seeds with every equalizer field at its register reset value."""
    p = build_p(dut)
    eq_ctrl = regs.reset_values(p)[0][regs.EQ_CTRL][0]
    settings = dict(mu_cma_shift=eq_ctrl >> 8 & 0x1F, mu_dd_shift=eq_ctrl >> 16 & 0x1F, mu_rde_shift=eq_ctrl >> 24 & 0x1F,
                    cma_x_updates=256, cma_xy_updates=256, rde_updates=256, conv_thresh=4096, conv_count=8,
                    corr_thresh=32768)
    for seed, degrees in ROTATIONS.items():
        await converge(dut, p, seed, blocks=2 * BLOCKS, settings=settings, theta=np.radians(degrees))
