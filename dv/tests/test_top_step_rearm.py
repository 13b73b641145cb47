import dataclasses

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from chan import channel
from tb import check, regs
from tb.top_env import CLOCK_PS, LAT_DEMAP
from tb.scenario import TopSettings, bring_up, channel_config, measure_latency, top_p
from tb.slip import LaneStream, Sent, beat_origin, decode, first_pilot
from test_top_frontend import IrqProbe
from test_top_offset import FREQ_ONE, estimator_off, lock_snapshot, signed16

OFFSET = 0.001  # cycles per symbol before the step
REACH = 0.00275  # plain loop's pull-in reach at P = 32, cycles per symbol
STEP = 1.25 * REACH
FREQ_TOLERANCE = 0.0005  # cycles per symbol, a seventh of the step

# Relock bound. The reopen rule fired at most 800 blocks after such a step in the unit runs, and a capture
# from 0.1/T closed the gate by block 78. We allow 1000 blocks from the step's arrival at the carrier
# recovery, which lies 80 cycles behind the ADC, and one poll with its read on top.
CPR_AHEAD = 10 + 40 + 10 + 2 + 10 + 8
RELOCK_BLOCKS = 1000
POLL = 8  # cycles between STATUS reads, below the close count of 16 blocks so no low spell is missed
READ_CYCLES = 6  # an APB read from its start to the cycle after it

# Pilot lock returns L + 5 + max(L, 6) = 15 pilots after the carrier is clean at LOCK_COUNT 4. We allow
# 100 pilots (200 blocks) from carrier lock, because the loop phase still settles after the gate closes.
PILOT_RELOCK_CYCLES = 200

# A pilot lock lost with carrier lock set drops carrier lock 35 cycles after the pilot search leaves lock
# (36 after an idle), which is 4 cycles after its block entered the search. That block leaves as a beat
# lat_pilot + 6 cycles after it entered. irq_o follows carrier lock two cycles later, and the window of
# irq_o adds two cycles either side for the sampling of beats and irq_o.
PILOT_TO_CPR = (4 + 35 - regs.lat_pilot(32) - LAT_DEMAP, 4 + 36 - regs.lat_pilot(32) - LAT_DEMAP)
IRQ_AFTER_BEAT = (PILOT_TO_CPR[0], PILOT_TO_CPR[1] + 4)
STEP_LEAD = 24  # ADC blocks between the decision and the step
CHECK_CYCLES = 600
LOCK_WAIT = 2000  # cycles from the link lock to carrier lock before the step
CPR_LOCK = (regs.CPR_LOCK_X, regs.CPR_LOCK_Y)
IRQ_CLEAR = 0x1F
ERR_LIMIT = 0x3F << 16
REOPEN_COUNT = 64


def frequencies(snap):
    word = snap[regs.SNAP_CPR]
    return [signed16(word & 0xFFFF) / FREQ_ONE, signed16(word >> 16) / FREQ_ONE]


def cpr_losses(snap):
    return (snap[regs.SNAP_CPR_LOCK] >> 8) & 0xFF


def pilot_losses(snap):
    return (snap[regs.SNAP_EVENTS] >> 16) & 0xFF


async def wait_cpr_lock(env, limit):
    start = env.cycle
    while env.cycle < start + limit:
        if (await env.read(regs.STATUS) & (regs.CPR_LOCK_X | regs.CPR_LOCK_Y)) == regs.CPR_LOCK_X | regs.CPR_LOCK_Y:
            return
        await env.clocks(POLL)
    raise AssertionError(f"no carrier lock within {limit} cycles of the link lock")


async def watch_relock(env, step_cycle, log):
    """Cycles in which each polarization's carrier lock was first seen low and then set again."""
    deadline = step_cycle + CPR_AHEAD + RELOCK_BLOCKS + POLL + READ_CYCLES
    fell = [None, None]
    back = [None, None]
    while env.cycle < deadline:
        await env.clocks(POLL)
        status = await env.read(regs.STATUS)
        for pol, bit in enumerate(CPR_LOCK):
            if fell[pol] is None and not status & bit:
                fell[pol] = env.cycle
            elif fell[pol] is not None and back[pol] is None and status & bit:
                back[pol] = env.cycle
        if all(back):
            log.info("carrier lock low from cycle %s, set again at cycle %s (step at %d)", fell, back, step_cycle)
            return fell, back
    raise AssertionError(f"carrier lock after the step: low from cycle {fell}, set again at cycle {back}, "
                         f"{deadline - step_cycle} cycles allowed from the step at the ADC")


async def wait_pilot_lock(env, base, relock_beat, limit):
    """First beat from `relock_beat` on of a pilot lock run that has held for 64 cycles."""
    since = env.cycle
    while env.cycle < since + limit + 64:
        await env.clocks(16)
        beats = env.collect()
        lock = np.array([(b.tuser >> (2 * env.p + 2)) & 3 for b in beats])
        low = np.flatnonzero(lock != 3)
        first = max(int(low[-1]) + 1 if low.size else 0, relock_beat)
        if first < len(beats) and env.cycle - (beats[first].cycle - base) >= 64:
            return first
    raise AssertionError(f"pilot lock not held within {limit} cycles of carrier lock")


async def beat_base(env):
    """Beats carry the simulation time of their cycle, which runs on from earlier tests, and env.cycle
    restarts with each test. Returns the beat cycle of env.cycle 0."""
    await ReadOnly()
    base = round(get_sim_time("ps") / CLOCK_PS) - env.cycle
    await RisingEdge(env.dut.clk_i)
    return base


def pilot_falls(env, base, beats, start):
    """Cycle of the first beat from `start` on whose pilot lock bit is low, per output polarization."""
    result = []
    for pol in range(2):
        low = [b.cycle - base for b in beats[start:] if not (b.tuser >> (2 * env.p + 2 + pol)) & 1]
        result.append(low[0] if low else None)
    return result


def tolerant_pilots(limit):
    async def setup(env, chan_out):
        await estimator_off(env, chan_out)
        await env.write(regs.PILOT_CTRL, (await env.read(regs.PILOT_CTRL) & ~ERR_LIMIT) | limit << 16)
    return setup


async def step_run(dut, setup, reopen=False):
    """Lock, step, relock and compare. With `reopen` carrier lock must fall by the reopen rule alone."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(freq_offset=OFFSET, blocks=7000, lock_limit=3000)
    cfg = channel_config(p, s)
    env, chan_out, epochs, _ = await bring_up(dut, s, log, chan_cfg=cfg, setup=setup)
    irq = IrqProbe(env)
    base = await beat_base(env)

    # LOCK BEFORE THE STEP
    await wait_cpr_lock(env, LOCK_WAIT)
    await measure_latency(env, epochs, log)
    await env.write(regs.IRQ_STATUS, IRQ_CLEAR)
    await env.write(regs.IRQ_ENABLE, regs.IRQ_CPR_LOSS)
    before = await lock_snapshot(env)
    freq = frequencies(before)
    log.info("before the step: carrier lock %d, pilot lock %s, frequency %s", before[regs.SNAP_CPR_LOCK] & 3,
             before["pilot_lock"], freq)
    assert before[regs.SNAP_CPR_LOCK] & 3 == 3, "carrier lock not set in SNAP_CPR_LOCK before the step"
    assert all(before["pilot_lock"]), f"pilot lock {before['pilot_lock']} before the step"
    assert all(abs(f - OFFSET) <= FREQ_TOLERANCE for f in freq), f"frequency {freq} before the step"

    sent = Sent(chan_out)
    start = len(env.collect())
    origin = await beat_origin(env, start, sent, 2)

    # FREQUENCY STEP
    lanes = LaneStream(env, chan_out)
    step = lanes.symbol_now(STEP_LEAD)
    stepped = channel.run(dataclasses.replace(cfg, freq_steps=((step, STEP),)), s.blocks, seed=s.seed)
    block = lanes.block_of(step) - 1
    for name in channel.LANES:
        assert np.array_equal(stepped.lanes[name][:block], chan_out.lanes[name][:block]), \
            "the stepped channel differs from the running one before the step"
    lanes.switch(block, stepped)
    step_cycle = env.cycle + block - env.block_index
    log.info("step of %.6f/T at stream index %d, ADC block %d in cycle %d", STEP, step, block, step_cycle)

    # LOCK LOST AND FOUND AGAIN
    fell, back = await watch_relock(env, step_cycle, log)
    out_cycle = max(back) + 37 - 33 + regs.lat_pilot(p) + LAT_DEMAP
    while not env.collect() or env.collect()[-1].cycle - base < out_cycle:
        await env.clocks(8)
    relock_beat = next(k for k, b in enumerate(env.collect()) if b.cycle - base >= out_cycle)
    pilot_first = await wait_pilot_lock(env, base, relock_beat, PILOT_RELOCK_CYCLES)
    pilot_cycle = env.collect()[pilot_first].cycle - base
    assert pilot_cycle - out_cycle <= PILOT_RELOCK_CYCLES, \
        f"pilot lock held only from cycle {pilot_cycle}, {pilot_cycle - out_cycle} cycles after carrier lock"
    after = await lock_snapshot(env)
    beats = env.collect()
    pilot_fell = pilot_falls(env, base, beats, start)
    irq_rise = [c for c in irq.rises if c > step_cycle]
    irq_status = await env.read(regs.IRQ_STATUS)
    log.info("pilot lock low from beat cycle %s, held again from cycle %d, irq_o rises %s, carrier-lock losses "
             "%d to %d, pilot-lock losses %d to %d", pilot_fell, pilot_cycle, irq_rise[:4], cpr_losses(before),
             cpr_losses(after), pilot_losses(before), pilot_losses(after))

    problems = []
    if not irq_status & regs.IRQ_CPR_LOSS or not irq_rise:
        problems.append(f"IRQ_STATUS 0x{irq_status:02X} and irq_o rises {irq_rise} after the step")
    if cpr_losses(after) <= cpr_losses(before):
        problems.append(f"SNAP_CPR_LOCK counted no carrier-lock loss ({cpr_losses(before)} to {cpr_losses(after)})")
    if any(pilot_fell) != (pilot_losses(after) > pilot_losses(before)):
        problems.append(f"pilot lock low in beats from {pilot_fell}, SNAP_EVENTS pilot-lock losses "
                        f"{pilot_losses(before)} to {pilot_losses(after)}")

    # A pilot lock lost while carrier lock was still set must take carrier lock down with it
    for pol in range(2):
        if pilot_fell[pol] is None or pilot_fell[pol] + PILOT_TO_CPR[0] >= fell[pol]:
            continue
        latest = pilot_fell[pol] + PILOT_TO_CPR[1] + POLL + READ_CYCLES
        log.info("polarization %d: pilot lock fell first, carrier lock seen low %d cycles after the beat", pol,
                 fell[pol] - pilot_fell[pol])
        if fell[pol] > latest:
            problems.append(f"polarization {pol}: carrier lock still set {fell[pol] - pilot_fell[pol]} cycles "
                            f"after the first beat without pilot lock")
    earliest = min((c for c in pilot_fell if c is not None), default=None)
    if earliest is not None and irq_rise and earliest < irq_rise[0]:
        lag = irq_rise[0] - earliest
        log.info("irq_o rose %d cycles after the first beat without pilot lock", lag)
        if not IRQ_AFTER_BEAT[0] <= lag <= IRQ_AFTER_BEAT[1]:
            problems.append(f"irq_o rose {lag} cycles after the first beat without pilot lock, expected "
                            f"{IRQ_AFTER_BEAT[0]} to {IRQ_AFTER_BEAT[1]}")

    # The reopen rule needs REOPEN_COUNT high blocks of the new residual, and no pilot loss may come first
    if reopen:
        earliest = step_cycle + CPR_AHEAD + REOPEN_COUNT
        for pol in range(2):
            log.info("polarization %d: carrier lock seen low %d cycles after the step", pol, fell[pol] - step_cycle)
            if fell[pol] < earliest:
                problems.append(f"polarization {pol}: carrier lock low at cycle {fell[pol]}, before the reopen "
                                f"count could run out at cycle {earliest}")
            if pilot_fell[pol] is not None and pilot_fell[pol] + PILOT_TO_CPR[0] < fell[pol]:
                problems.append(f"polarization {pol}: pilot lock fell at cycle {pilot_fell[pol]}, before the "
                                f"reopen at {fell[pol]}")
    assert not problems, "; ".join(problems)

    # DATA FROM THE FIRST PILOT AFTER RELOCK
    while len(env.collect()) < pilot_first + CHECK_CYCLES:
        await env.clocks(32)
    window = env.collect()[pilot_first:pilot_first + CHECK_CYCLES]
    hard, flags, lock = decode(env, window, 2)
    llr = check.decode_llr([b.tdata for b in window], p).reshape(-1, 2, 4)[:, :, :2]
    first_symbol = origin + pilot_first * p
    index = first_symbol + np.arange(len(window) * p)
    assert (lock == 3).all(), f"pilot lock bit low in {int((lock != 3).sum())} beats of the compared window"
    keep = index >= first_pilot(first_symbol, s.spacing)
    for pol in range(2):
        out = hard[keep, pol]
        ref = sent.bits[pol][index[keep], :2]
        wrong = index[keep][(out != ref).any(axis=1)]
        bad_flags = index[keep][flags[keep, pol] != sent.pilot[index[keep]]]
        log.info("polarization %d: %d symbols from stream index %d, %d wrong, %d wrong flags", pol, keep.sum(),
                 index[keep][0], wrong.size, bad_flags.size)
        if wrong.size:
            problems.append(f"polarization {pol}: {wrong.size} wrong symbols after relock, first at stream index "
                            f"{wrong[:4]}, {wrong[0] - index[keep][0]} symbols after the first pilot, LLRs "
                            f"{llr[wrong[:4] - first_symbol, pol].tolist()}")
        if bad_flags.size:
            problems.append(f"polarization {pol}: pilot flags wrong at {bad_flags[:4]}")

    # LOCK HELD AND LATENCY UNCHANGED
    end = await lock_snapshot(env)
    freq = frequencies(end)
    log.info("after relock: frequency %s for %.6f/T, carrier-lock losses %d", freq, OFFSET + STEP, cpr_losses(end))
    assert end[regs.SNAP_CPR_LOCK] & 3 == 3, "carrier lock not held through the compared window"
    assert (end["status"] & (regs.CPR_LOCK_X | regs.CPR_LOCK_Y)) == regs.CPR_LOCK_X | regs.CPR_LOCK_Y
    assert cpr_losses(end) == cpr_losses(after), "carrier lock lost again in the compared window"
    assert all(end["pilot_lock"]), f"pilot lock {end['pilot_lock']} at the end"
    assert all(abs(f - OFFSET - STEP) <= FREQ_TOLERANCE for f in freq), \
        f"frequency {freq} after relock, offset {OFFSET + STEP:.6f}"
    await measure_latency(env, epochs, log)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_top_step_beyond_reach(dut):
    """QPSK locked at 0.001/T, then a carrier frequency step of 1.25 times the reach: carrier lock falls by
    the reopen rule or the pilot-loss re-arm, the loop relocks on the new offset within the bound, and from
    the first pilot after relock the data, flags and latency are right."""
    await step_run(dut, estimator_off)


@cocotb.test()
async def test_top_step_reopen(dut):
    """The same step with the pilot search tolerating 63 errors per window, so that the reopen rule alone
    takes carrier lock down, and the same checks after relock."""
    await step_run(dut, tolerant_pilots(63), reopen=True)
