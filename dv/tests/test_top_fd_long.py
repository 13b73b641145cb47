import numpy as np

import cocotb

from chan import channel
from tb import regs
from tb.ber import MOD_16QAM
from tb.scenario import bring_up, check_qpsk_stream, locked_snapshot, measure_latency, top_p
from tb.top_env import LANES, pack_lane_blocks
from test_top_fd import check_aligned, fd_link, fd_settings, recorded_link, step_shift
from test_top_gaps import CycleProbe, commit_on_idle, reset_and_restart
from test_top_qam import QAM16_FOE, check_bits, decode
from test_top_reset import relock_to_data

WHOLE_CHAIN = dict(cd_t2=2.5, linewidth_t=2e-5, freq_offset=2e-3)  # dispersion filling the overlap
LOS_BLOCKS = 200


def long_settings(p, **changes):
    """The step shift of test_top_fd_steps_bittrue, a longer channel and lock limit."""
    values = dict(blocks=20000, lock_limit=14000, check_cycles=1200 if p == 32 else 400, fd_step=step_shift(p))
    values.update(changes)
    return fd_settings(p, **values)


# LONG DGD
@cocotb.test()
async def test_fd_steps_bittrue(dut):
    """DGD 2.5 symbols from reset at the finer FD steps: lock, data, latency, and the chain model bit for bit."""
    p = top_p(dut)
    await recorded_link(dut, fd_settings(p, fd_step=step_shift(p), lock_limit=6000))


@cocotb.test()
async def test_fd_dgd_2_5_qpsk(dut):
    """DGD 2.5 symbols from reset at the reset steps, QPSK (the large build's run of top_fd)."""
    log = dut._log
    s = long_settings(top_p(dut), fd_step=None)
    env, chan_out = await fd_link(dut, s)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    check_aligned(env, beats, check_qpsk_stream(env, chan_out, beats, s.spacing, log), log)


async def dgd_qpsk(dut, dgd, seed):
    log = dut._log
    p = top_p(dut)
    s = long_settings(p, seed=seed, dgd=dgd, **WHOLE_CHAIN)
    env, chan_out = await fd_link(dut, s)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    offsets = check_qpsk_stream(env, chan_out, beats, s.spacing, log)
    check_aligned(env, beats, offsets, log)


@cocotb.test()
async def test_fd_dgd_7_5_qpsk(dut):
    """DGD 7.5 symbols with the whole-chain impairments, QPSK."""
    await dgd_qpsk(dut, 7.5, seed=21)


@cocotb.test()
async def test_fd_dgd_10_qpsk(dut):
    """DGD 10 symbols with the whole-chain impairments, QPSK."""
    await dgd_qpsk(dut, 10.0, seed=22)


async def dgd_qam(dut, dgd, seed):
    """16QAM at 30 dB with the interface specification's 16QAM writes and the FD blind phases."""
    log = dut._log
    p = top_p(dut)
    s = long_settings(p, seed=seed, dgd=dgd, snr_db=30.0, cma_x=64, cma_xy=64, **WHOLE_CHAIN)
    chan_cfg = channel.ChannelConfig(p=p, mod="16qam", spacing=s.spacing, cd_t2=s.cd_t2, ppm=s.ppm,
                                     rotation="random", psp="random", dgd=dgd, freq_offset=s.freq_offset,
                                     linewidth_t=s.linewidth_t, snr_db=s.snr_db)
    chan_out = channel.run(chan_cfg, s.blocks, seed=s.seed)

    async def setup(env, chan_out):
        await env.write(regs.MODE, MOD_16QAM)
        await env.write(regs.FDEQ_CONV, 0)
        await env.write(regs.FOE_CTRL, QAM16_FOE)
        if p == 32:
            reopen = (await env.read(regs.CPR_REOPEN) & ~0xFFFF) | 512
            aid = (await env.read(regs.CPR_AID) & ~0xF0) | (4 << 4)
            await env.write(regs.CPR_REOPEN, reopen)
            await env.write(regs.CPR_AID, aid)

    env, chan_out, _, _ = await bring_up(dut, s, log, chan_out=chan_out, setup=setup)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    check_bits(env, chan_out, beats, s.spacing, log)
    _, flags, _, _ = decode(env, beats)
    apart = np.nonzero(flags[:, 0] != flags[:, 1])[0]
    assert len(apart) == 0, f"X and Y pilot flags differ at output symbol {apart[0]}"


@cocotb.test()
async def test_fd_dgd_7_5_16qam(dut):
    """DGD 7.5 symbols with the whole-chain impairments, 16QAM."""
    await dgd_qam(dut, 7.5, seed=23)


@cocotb.test()
async def test_fd_dgd_10_16qam(dut):
    """DGD 10 symbols with the whole-chain impairments, 16QAM."""
    await dgd_qam(dut, 10.0, seed=24)


# LATENCY, CD SWAP AND LOSS OF SIGNAL
@cocotb.test()
async def test_fd_latency_swap_los(dut):
    """Latency across relock, mode change and reset, a CD swap on an EB idle, and loss of signal."""
    log = dut._log
    p = top_p(dut)
    s = long_settings(p, seed=25, blocks=30000)
    env, chan_out = await fd_link(dut, s)
    epochs = env.epochs
    probe = CycleProbe(env)
    locked_latency = await measure_latency(env, epochs, log)

    await env.write(regs.CTRL, regs.RELOCK)
    await relock_to_data(env, chan_out, s, log)
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed across the relock"

    await env.write(regs.MODE, 1)
    await env.commit()
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed with the mode"
    await env.write(regs.MODE, 0)
    await env.commit()

    # the same coefficient set into the other bank, swapped so that its first block follows an EB idle
    await env.load_coefficients(channel.full_band_cd_coefficients(s.cd_t2, p, ppm=s.ppm))
    tries = await commit_on_idle(env, probe, epochs, log)
    log.info("swap landed on an EB idle after %d tries", tries + 1)
    await env.clocks(s.settle)
    snap = await env.snapshot()
    assert locked_snapshot(snap), "lock lost across the swap"
    first = len(env.collect())
    await env.clocks(s.check_cycles // 2)
    beats = env.collect()[first:]
    check_aligned(env, beats, check_qpsk_stream(env, chan_out, beats, s.spacing, log), log)
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed across the swap"

    # loss of signal: quiet ADC blocks from here, then the signal again
    gone = env.block_index + 64
    quiet = pack_lane_blocks(np.random.default_rng(5).integers(-1, 2, (LOS_BLOCKS, 2 * p)))
    for k in range(LOS_BLOCKS):
        env.blocks[gone + k] = tuple(quiet[k] for _ in LANES)
    await env.clocks(64 + 60)
    assert await env.read(regs.STATUS) & regs.LOS, "STATUS.LOS low during the loss of signal"
    await env.clocks(LOS_BLOCKS)
    assert not await env.read(regs.STATUS) & regs.LOS, "STATUS.LOS still high after the signal returned"
    await relock_to_data(env, chan_out, s, log)
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed across the loss of signal"

    await reset_and_restart(env, chan_out, s, log)
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed across the reset"
