import dataclasses

import cocotb
import numpy as np

from chan import channel
from model import eq
from tb import check, regs
from tb.scenario import (TopSettings, bring_up, channel_config, check_qpsk_stream, locked_snapshot,
                         output_streams, program, top_p)
from tb.top_env import TopEnv

RESET_CMA = 256  # reset length of both CMA phases


# STATUS FIELDS
def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def eq_start(snap):
    word = snap[regs.SNAP_EQ_START]
    return {"restarts": word & 0xFF, "reseeds": (word >> 8) & 0xFF, "centroid": to_signed(word >> 16, 16)}


async def status(env):
    """A snapshot with the start-up word, which the environment's snapshot does not read."""
    snap = await env.snapshot()
    snap[regs.SNAP_EQ_START] = await env.read(regs.SNAP_EQ_START)
    return snap


def slips(snap):
    word = snap[regs.SNAP_PILOT_SLIP]
    return word & 0xFFFF, word >> 16


async def wait_lock(env, s, log, limit):
    start = env.cycle
    while True:
        await env.clocks(s.poll)
        snap = await status(env)
        if locked_snapshot(snap):
            log.info("locked %d cycles after cycle %d, %s", env.cycle - start, start, eq_start(snap))
            return snap
        assert env.cycle < start + limit, f"no lock within {limit} cycles: {eq_start(snap)}"


async def window(env, cycles):
    first = len(env.collect())
    await env.clocks(cycles)
    return env.collect()[first:]


# TAPS
def tap_set(words):
    """Tap words of the window as {filter: (re, im)} in the equalizer's tap format."""
    taps = {}
    for f, name in enumerate(eq.FILTERS):
        chunk = words[15 * f:15 * (f + 1)]
        taps[name] = [np.array([to_signed(w >> 16, 16) for w in chunk], dtype=np.int64),
                      np.array([to_signed(w & 0xFFFF, 16) for w in chunk], dtype=np.int64)]
    return taps


async def read_taps(env):
    await env.write(regs.CTRL, regs.TAP_SNAPSHOT)
    return [await env.read(regs.TAP_BASE + 4 * k) for k in range(regs.TAP_WORDS)]


# TESTS
@cocotb.test()
async def test_top_45_degrees(dut):
    """Equal-power 45 degree mixing from reset with the reset CMA lengths, then freeze and tap readback."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=41, blocks=9000, cd_t2=0.0, cma_x=RESET_CMA, cma_xy=RESET_CMA, lock_limit=7000)
    cfg = dataclasses.replace(channel_config(p, s), rotation=channel.rotation_matrix(np.pi / 4, 1.1))
    env, chan_out, _, _ = await bring_up(dut, s, log, channel.run(cfg, s.blocks, seed=s.seed))
    check_qpsk_stream(env, chan_out, await window(env, s.check_cycles // 2), s.spacing, log)
    snap = await status(env)
    log.info("45 degrees, reset CMA lengths: %s", eq_start(snap))

    # Freeze: taps, update count and centroid hold while the data stays right
    await env.write(regs.EQ_CTRL, await env.read(regs.EQ_CTRL) | 1)
    await env.commit()
    await env.clocks(200)
    frozen = await status(env)
    first = await read_taps(env)
    beats = await window(env, 400)
    second = await read_taps(env)
    later = await status(env)
    check_qpsk_stream(env, chan_out, beats, s.spacing, log)
    assert first == second, "taps changed while frozen"
    assert frozen[regs.SNAP_EQ] >> 16 == later[regs.SNAP_EQ] >> 16, "tap updates counted while frozen"
    assert any(first), "tap window reads zero after a snapshot"

    # The centroid of the frozen X filters, computed from the window, is the one in the status
    centroid = eq.centroid(tap_set(first))
    log.info("frozen taps: centroid %d from the window, %d in the status", centroid, eq_start(later)["centroid"])
    assert centroid == eq_start(later)["centroid"], "status centroid differs from the tap window's"

    # Released, the taps move again
    await env.write(regs.EQ_CTRL, await env.read(regs.EQ_CTRL) & ~1)
    await env.commit()
    await env.clocks(300)
    third = await read_taps(env)
    released = await status(env)
    assert third != second and released[regs.SNAP_EQ] >> 16 != later[regs.SNAP_EQ] >> 16, \
        "taps still held after the freeze was released"
    check_qpsk_stream(env, chan_out, await window(env, 300), s.spacing, log)


@cocotb.test()
async def test_top_cma_timeout(dut):
    """A channel too noisy to pass the dispersion test restarts X; once it clears, a relock brings lock.

    At 4 dB the separated X output still has a dispersion near 0.49, twice the threshold. The timing
    acquisition fails on such a start too. Its time-out would restart the equalizer and clear the X
    restart count, so TL_ACQ.TIMEOUT is 0 here and the test relocks when the channel clears.
    """
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=43, blocks=8000, cd_t2=0.0, cma_x=96, cma_xy=64, lock_limit=5000)
    clear = channel_config(p, s)
    noisy = dataclasses.replace(clear, snr_db=4.0)
    released_at = 2600
    chan_out = channel.splice([channel.run(noisy, s.blocks, seed=s.seed), channel.run(clear, s.blocks, seed=s.seed)],
                              [0, released_at])
    env = TopEnv(dut, p, seed=s.seed)
    await env.start()
    env.load(chan_out)
    await env.write(regs.TL_ACQ, 0)
    await program(env, s)

    # Noisy: X times out and restarts, the sequence never leaves X-only CMA
    await env.clocks(released_at - 200 - env.cycle)
    snap = await status(env)
    log.info("cycle %d on the noisy channel: EQ state %d, %s", env.cycle, snap[regs.SNAP_EQ] & 7, eq_start(snap))
    assert snap[regs.SNAP_EQ] & 7 == eq.PHASE_X, "X-only CMA ended on a channel it cannot converge on"
    assert eq_start(snap)["restarts"] >= 2, "the noisy channel did not restart X"

    # Cleared: relock, lock and right data
    while env.cycle < released_at:
        await env.clocks(8)
    await env.write(regs.CTRL, regs.RELOCK)
    await wait_lock(env, s, log, s.lock_limit)
    await env.clocks(s.settle)
    check_qpsk_stream(env, chan_out, await window(env, s.check_cycles), s.spacing, log)


@cocotb.test()
async def test_top_reseed(dut):
    """Y transmitter off at the start puts both outputs on X; Y is seeded again and separates once it is on."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=45, blocks=9000, cd_t2=0.0, cma_x=32, cma_xy=48, lock_limit=8000)
    both = channel_config(p, s)
    one = dataclasses.replace(both, pol_gain=(1.0, 0.0))
    on_at = 2200
    chan_out = channel.splice([channel.run(one, s.blocks, seed=s.seed), channel.run(both, s.blocks, seed=s.seed)],
                              [0, on_at])
    env, chan_out, _, _ = await bring_up(dut, s, log, chan_out)
    snap = await status(env)
    log.info("locked in cycle %d, Y on from cycle %d: %s", env.cycle, on_at, eq_start(snap))
    assert eq_start(snap)["reseeds"] >= 1, "Y was never seeded again"
    check_qpsk_stream(env, chan_out, await window(env, s.check_cycles), s.spacing, log)


@cocotb.test()
async def test_top_slip(dut):
    """Carrier phase steps of +90 and -90 degrees after lock: each slip is corrected at its first pilot."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=47, blocks=3200, cd_t2=0.0)
    steps = ((1400 * p * (1 - s.ppm * 1e-6), np.pi / 2), (2000 * p * (1 - s.ppm * 1e-6), -np.pi / 2))
    cfg = channel_config(p, s)
    lead = channel.lead_in(cfg)
    cfg = dataclasses.replace(cfg, phase_steps=tuple((lead + at, jump) for at, jump in steps))
    env, chan_out, _, _ = await bring_up(dut, s, log, channel.run(cfg, s.blocks, seed=s.seed))
    assert env.cycle < 1300, "locked too late for the first phase step"
    before = slips(await status(env))
    beats = await window(env, 2500 - env.cycle)
    after = slips(await status(env))
    log.info("slip counts %s before the steps, %s after", before, after)
    assert [b - a for a, b in zip(before, after)] == [len(steps)] * 2, "slip count is not one per step and input"

    llr, flags, _ = output_streams(env, beats)
    hard = check.hard_bits(llr[:, :, :2])
    for pol in range(2):
        tx = chan_out.bits[pol][:, :2]
        offset = check.find_alignment(check.symbol_codes(hard[:, pol]), check.symbol_codes(tx))
        assert len(offset) == 1, f"polarization {pol}: no unique alignment before the steps"
        errors, span = check.compare(hard[:, pol], tx, offset[0])
        index = offset[0] + errors
        allowed = np.zeros(len(tx), dtype=bool)
        for at, _ in steps:
            first = int(np.ceil(lead + at))
            stop = first + (-first) % s.spacing
            allowed[first - 2:stop] = True
        outside = index[~allowed[index]]
        log.info("polarization %d: %d wrong symbols, at %s", pol, len(index), index.tolist()[:8])
        assert outside.size == 0, f"polarization {pol}: wrong symbols outside the slip windows, first {outside[:4]}"
        assert len(index) > 0, f"polarization {pol}: the steps caused no wrong symbol at all"
