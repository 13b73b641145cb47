import cocotb

from tb.scenario import top_p
from test_top_fd import RECORD_CYCLES, fd_settings, recorded_link


@cocotb.test()
async def test_top_fd_large_bittrue(dut):
    """Bring-up from reset at P = 96 without dispersion, every unit boundary against the chain model."""
    p = top_p(dut)

    # Without dispersion the bring-up loads no CD set, which keeps the run short at P = 96
    await recorded_link(dut, fd_settings(p, cd_t2=0.0, blocks=RECORD_CYCLES[p] + 600), RECORD_CYCLES[p])
