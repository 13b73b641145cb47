import cocotb

from test_top_slip_reach import reach_run


@cocotb.test()
async def test_top_slip_reach_large(dut):
    """S = 256 and S = 200 (not a multiple of P) at P = 96: wrong decisions only between a step and its
    first pilot."""
    await reach_run(dut, (256, 200), seed=59, blocks=3000)
