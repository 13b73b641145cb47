import cocotb

from test_top_qam import QamSettings, run_16qam

# Lock took 1,776 cycles from the commit in the long run of the same seed.
SHORT = QamSettings(blocks=3600, lock_limit=2400, check_cycles=200)


@cocotb.test()
async def test_top_16qam_short(dut):
    """The large build's 16QAM scenario on a stream cut to what lock and the compared window need."""
    await run_16qam(dut, SHORT)
