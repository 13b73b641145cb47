import cocotb
from cocotb.triggers import ReadOnly

from tb.scenario import TopSettings, bring_up, check_qpsk_stream, measure_latency


@cocotb.test()
async def test_top_random_start(dut):
    log = dut._log
    s = TopSettings(seed=21)
    env, chan_out, epochs, _ = await bring_up(dut, s, log)
    await ReadOnly()
    for name in ("m_axis_tvalid_o", "irq_o", "pready_o", "pslverr_o"):
        assert getattr(dut, name).value.is_resolvable, f"{name} unknown after reset from a random state"

    first = len(env.collect())
    await env.clocks(s.check_cycles // 2)
    check_qpsk_stream(env, chan_out, env.collect()[first:], s.spacing, log)
    await measure_latency(env, epochs, log)
