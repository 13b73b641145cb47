import cocotb

from tb.scenario import top_p
from test_top_qam import MOD_16QAM, QamSettings, bring_up, check_bits, check_formats, decode


async def start_seed(dut, seed):
    """16QAM start with the bring-up writes of the interface specification and every other field at reset:
    lock within the limit, then hard decisions equal to the transmitted bits."""
    log = dut._log
    s = QamSettings(seed=seed, cma_x=256, cma_xy=256, rde=256)
    env, chan_out, _ = await bring_up(dut, s, log)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    check_formats(env, beats)
    _, _, fmt, _ = decode(env, beats)
    assert (fmt == MOD_16QAM).all(), "beat format is not 16QAM"
    check_bits(env, chan_out, beats, s.spacing, log)
    log.info("seed %d usable at P = %d", seed, top_p(dut))


@cocotb.test()
async def test_qam_start_seed1(dut):
    await start_seed(dut, 1)


@cocotb.test()
async def test_qam_start_seed2(dut):
    await start_seed(dut, 2)


@cocotb.test()
async def test_qam_start_seed3(dut):
    await start_seed(dut, 3)


@cocotb.test()
async def test_qam_start_seed4(dut):
    await start_seed(dut, 4)


@cocotb.test()
async def test_qam_start_seed5(dut):
    await start_seed(dut, 5)
