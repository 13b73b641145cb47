import cocotb

from chan import channel
from tb import regs
from tb.scenario import locked_snapshot, measure_latency, program, top_p
from tb.top_env import EpochProbe, TopEnv
from test_top_offset import check_frequency, check_locked_window, estimator_off, lock_snapshot
from test_top_qam import MOD_16QAM, QamSettings, channel_config, check_bits, check_formats, decode, eq_ctrl

QAM_OFFSET = 0.08  # largest offset of the search that 16QAM captured in both directions
SEARCH = (0.02, 0.04, 0.06, 0.08, 0.1, 0.12)  # cycles per symbol, each run at both signs


def qam_settings(offset):
    return QamSettings(freq_offset=offset, blocks=5000, lock_limit=3500, check_cycles=400)


async def run_qam(dut, offset):
    """The 16QAM set-up of test_top_16qam with the estimator off, V&V off and a large offset."""
    log = dut._log
    p = top_p(dut)
    s = qam_settings(offset)
    env = TopEnv(dut, p, seed=s.seed)
    chan_out = channel.run(channel_config(p, s), s.blocks, seed=s.seed)
    epochs = EpochProbe(env)
    await env.start()
    env.load(chan_out)
    await env.write(regs.MODE, MOD_16QAM)
    await env.write(regs.EQ_CTRL, eq_ctrl(p))
    await env.write(regs.EQ_RDE_LEN, s.rde)
    await env.write(regs.EQ_CONV, 0)
    await estimator_off(env)
    commit_cycle = await program(env, s)

    while True:
        await env.clocks(s.poll)
        snap = await env.snapshot()
        log.info("cycle %d: timing lock %d, pilot lock %s, EQ state %d, CPR 0x%08X", env.cycle, snap["tl_lock"],
                 snap["pilot_lock"], snap[regs.SNAP_EQ] & 7, snap[regs.SNAP_CPR])
        if locked_snapshot(snap):
            break
        assert env.cycle < commit_cycle + s.lock_limit, f"no lock within {s.lock_limit} cycles at {offset}/T"
    log.info("locked %d cycles after the commit at %+.3f/T", env.cycle - commit_cycle, offset)
    await env.clocks(s.settle)

    await measure_latency(env, epochs, log)
    before = await lock_snapshot(env)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    check_formats(env, beats)
    assert (decode(env, beats)[2] == MOD_16QAM).all(), "beat format is not 16QAM"
    check_bits(env, chan_out, beats, s.spacing, log)
    check_frequency(await check_locked_window(env, beats, before, log), offset, log)


@cocotb.test()
async def test_top_offset_16qam_positive(dut):
    """16QAM at the largest offset found by the search, positive, with the estimator off."""
    await run_qam(dut, QAM_OFFSET)


@cocotb.test()
async def test_top_offset_16qam_negative(dut):
    """16QAM at the same offset, negative."""
    await run_qam(dut, -QAM_OFFSET)
