import cocotb

from test_top_offset import OFFSET, run_qpsk


@cocotb.test()
async def test_top_offset_positive_large(dut):
    """P = 96, QPSK at +0.1/T with the estimator off, on a shorter stream."""
    await run_qpsk(dut, OFFSET)


@cocotb.test()
async def test_top_offset_negative_large(dut):
    """P = 96, QPSK at -0.1/T with the estimator off."""
    await run_qpsk(dut, -OFFSET)
