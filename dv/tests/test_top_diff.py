import dataclasses

import cocotb
import numpy as np

from chan import channel
from tb import regs
from tb.scenario import TopSettings, bring_up, channel_config, top_p
from tb.slip import (PILOT_DIFF_EN, SLIP_EDGE, LaneStream, Sent, beat_origin, check_slips, compare, count_problems,
                     mid_period, output_until, pilot_counts)

LOCKED_BY = 1150  # cycle by which the bring-up must have locked, ahead of the far end's switch
SWITCH_CYCLE = 1500  # ADC clock at which the far end starts differential encoding
SKIP_BEATS = 12  # beats either side of the switch left out of the comparison
WINDOW = 320  # symbols compared beyond the confirming pilot


def differential_burst(wrong, pilot, step):
    """Problems unless the wrong symbols are one or two consecutive data symbols next to the step.

    With differential decoding a slip between two data symbols corrupts the one after it. A symbol on the
    step that is decided in a third quadrant corrupts itself and its successor, so two at most.
    """
    data = np.flatnonzero(~pilot[:step + 64])
    near = data[(data >= step - SLIP_EDGE) & (data <= step + SLIP_EDGE)]
    position = np.searchsorted(data, wrong)
    if wrong.size == 0:
        return ["the step caused no wrong symbol"]
    if pilot[wrong].any():
        return [f"pilots decided wrong at {wrong[pilot[wrong]].tolist()}"]
    if wrong.size > 2 or np.ptp(position) != wrong.size - 1 or not np.isin(wrong, near).all():
        return [f"wrong symbols {wrong[:8].tolist()} are not a burst of one or two next to the step at {step}"]
    return []


@cocotb.test()
async def test_top_differential(dut):
    """A carrier step of +90 degrees with differential decoding off, corrected at the confirming pilot, then
    the far end encodes differentially, DIFF_EN is committed, and a step of -90 degrees costs a burst of one
    or two data symbols while pilots keep their own rotation."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=53, blocks=2300, cd_t2=0.0)
    switch = int(SWITCH_CYCLE * p * (1 - s.ppm * 1e-6))
    cfg = dataclasses.replace(channel_config(p, s), differential_from=switch)
    env, chan_out, epochs, _ = await bring_up(dut, s, log, channel.run(cfg, s.blocks, seed=s.seed))
    assert env.cycle < LOCKED_BY, f"locked in cycle {env.cycle}, too late for the far end's switch"
    lanes = LaneStream(env, chan_out)
    sent = Sent(chan_out)
    problems = []

    # Off: the slip logic corrects the step at the confirming pilot
    start = len(env.collect())
    before = await pilot_counts(env)
    step = mid_period(lanes.symbol_now(8), s.spacing, margin=16)
    lanes.step_at(step, 1)
    origin = await beat_origin(env, start, sent, 2)
    await output_until(env, step + 2 * s.spacing + WINDOW, origin)
    results = compare(env, env.collect()[start:], sent, 2)
    problems += check_slips(log, results, [step], s.spacing, "off, ")
    problems += count_problems(before, await pilot_counts(env), 1, "off, ")

    # The commit of DIFF_EN lands with the far end's switch
    target = lanes.block_of(switch)
    assert env.block_index < target - 2, "the stream passed the far end's switch before the commit"
    while env.block_index < target - 2:
        await env.clocks(1)
    await env.write(regs.PILOT_CTRL, await env.read(regs.PILOT_CTRL) | PILOT_DIFF_EN)
    await env.commit()
    new_epoch = epochs.new_epoch_block[-1] - 1
    log.info("far end encodes from stream index %d, first beat of the new epoch %d", switch, new_epoch)

    # On: one step, a burst of one or two wrong data symbols, everything else right
    before = await pilot_counts(env)
    start = new_epoch + SKIP_BEATS
    origin = await beat_origin(env, start, sent, 2)
    step = mid_period(max(lanes.symbol_now(8), origin + (start + 4) * p), s.spacing, margin=16)
    lanes.step_at(step, -1)
    await output_until(env, step + 2 * s.spacing + WINDOW, origin)
    results = compare(env, env.collect()[start:], sent, 2)
    for pol, (_, wrong, bad_flags) in enumerate(results):
        log.info("on, polarization %d: wrong symbols %s around the step at %d", pol, wrong[:8].tolist(), step)
        problems += [f"on, polarization {pol}: {text}" for text in differential_burst(wrong, sent.pilot, step)]
        if bad_flags.size:
            problems.append(f"on, polarization {pol}: pilot flags wrong at {bad_flags[:4].tolist()}")
    problems += count_problems(before, await pilot_counts(env), 1, "on, ")
    assert not problems, "; ".join(problems)
