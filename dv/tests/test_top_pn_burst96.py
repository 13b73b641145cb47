import cocotb

from test_top_pn_burst import run_qpsk


@cocotb.test()
async def test_top_pn_burst_qpsk_large(dut):
    """P = 96, QPSK: a Wiener phase-noise burst after lock slips the carrier recovery by one quarter turn."""
    await run_qpsk(dut)
