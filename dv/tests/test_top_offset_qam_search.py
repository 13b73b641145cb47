import cocotb

from test_top_offset_qam import SEARCH, run_qam


@cocotb.test()
@cocotb.parametrize(offset=[sign * offset for offset in SEARCH for sign in (1, -1)])
async def test_top_offset_16qam_search(dut, offset):
    """16QAM with the estimator off at one offset of the search grid."""
    await run_qam(dut, offset)
