import cocotb

import test_top_step_rearm as step_rearm
from test_top_offset_record import recorded


@cocotb.test()
async def test_step_reopen_recorded(dut):
    """The reopen case of test_top_step_rearm against the chain model."""
    await recorded(dut, step_rearm.test_top_step_reopen.func)
