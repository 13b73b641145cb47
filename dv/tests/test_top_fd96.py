import cocotb

from tb.scenario import top_p
from test_top_fd import RECORD_CYCLES, fd_settings, recorded_link


@cocotb.test()
async def test_top_fd_large_bittrue(dut):
    """Bring-up from reset at P = 96, every unit boundary against the chain model."""
    p = top_p(dut)
    await recorded_link(dut, fd_settings(p, blocks=RECORD_CYCLES[p] + 1500), RECORD_CYCLES[p])
