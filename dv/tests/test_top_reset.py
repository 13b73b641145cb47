import cocotb

from tb import regs
from tb.scenario import TopSettings, bring_up, check_qpsk_stream, locked_snapshot, measure_latency, program, top_p

RESET_CYCLES = 5


async def relock_to_data(env, chan_out, s, log):
    """Wait for lock again and compare a window of output with the transmitted bits."""
    start = env.cycle
    while True:
        await env.clocks(s.poll)
        snap = await env.snapshot()
        if locked_snapshot(snap):
            break
        assert env.cycle < start + s.lock_limit, "no lock after the restart"
    log.info("locked again %d cycles after the restart", env.cycle - start)
    await env.clocks(s.settle)
    first = len(env.collect())
    await env.clocks(s.check_cycles // 2)
    check_qpsk_stream(env, chan_out, env.collect()[first:], s.spacing, log)


@cocotb.test()
async def test_top_relock_and_reset(dut):
    log = dut._log
    # Without dispersion the CD stays in bypass, which saves the coefficient load after the reset
    s = TopSettings(seed=11, blocks=9000, cd_t2=0.0)
    env, chan_out, epochs, _ = await bring_up(dut, s, log)
    locked_latency = await measure_latency(env, epochs, log)

    # Relock in mid-traffic, then an access in the cycle after the restart pulse
    await env.write(regs.CTRL, regs.RELOCK)
    await env.falling_until(lambda: int(dut.restart.value) == 1)
    await env.falling_until(lambda: True)
    await env.first_access(regs.LATENCY, regs.latency(top_p(dut)))
    assert await env.read(regs.EQ_CMA_LEN) == s.cma_x | s.cma_xy << 16, "relock touched the configuration"
    await relock_to_data(env, chan_out, s, log)
    after = await measure_latency(env, epochs, log)
    assert after == locked_latency, f"latency {locked_latency} before the relock, {after} after"

    # Reset in mid-traffic: no handshake and no transfer inside it
    await env.reset_in_traffic(RESET_CYCLES + 2)

    # First cycle out of reset carries an APB access
    await env.falling_until(lambda: int(dut.rst_n.value) == 1)
    await env.first_access(regs.ID, regs.ID_VALUE)
    reset_cma = regs.reset_values(env.p)[0][regs.EQ_CMA_LEN][0]
    assert await env.read(regs.EQ_CMA_LEN) == reset_cma, "configuration survived the reset"
    await program(env, s)
    await relock_to_data(env, chan_out, s, log)
    after = await measure_latency(env, epochs, log)
    assert after == locked_latency, f"latency {locked_latency} before the reset, {after} after"
