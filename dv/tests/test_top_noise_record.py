import cocotb

import test_top_noise_start as noise_start
from test_top_offset_record import recorded


@cocotb.test()
async def test_noise_start_recorded(dut):
    """The noise start of test_top_noise_start against the chain model."""
    await recorded(dut, noise_start.test_top_noise_start.func)
