import dataclasses

import cocotb
import numpy as np

from chan import channel
from tb.scenario import top_p
from tb.slip import (SLIP_EDGE, LaneStream, Sent, beat_origin, check_slips, compare, count_problems, mid_period,
                     output_until, pilot_counts)
from test_top_qam import QamSettings, bring_up, channel_config

WINDOW = 320  # symbols compared after a step's confirming pilot
TRIBUTARY_CYCLE = 2700  # ADC clock of the turn of transmitted Y alone, after both carrier steps
SWITCH_LEAD = 4  # pilot periods between the switch to the turned run and the turn


@cocotb.test()
async def test_top_slip_16qam(dut):
    """16QAM carrier steps of +90 and then -90 degrees after lock, and then a quarter turn of transmitted Y
    alone: every wrong decision lies between a step and its first pilot, and the inputs count two and three
    slips."""
    log = dut._log
    p = top_p(dut)
    s = QamSettings(blocks=3600)
    turn_at = mid_period(int(TRIBUTARY_CYCLE * p * (1 - s.ppm * 1e-6)), s.spacing, margin=16)
    turned = channel.run(dataclasses.replace(channel_config(p, s), tributary_turns=((turn_at, 1, 1),)), s.blocks,
                         seed=s.seed)
    env, chan_out, _ = await bring_up(dut, s, log)
    lanes = LaneStream(env, chan_out)
    sent = Sent(chan_out)

    # The step is made at the receiver, so the dispersion compensation spreads it over half the
    # dispersion's response on either side.
    edge = SLIP_EDGE + int(np.ceil(channel.cd_spread(s.cd_t2) / 2))

    # Carrier steps, on both polarizations
    start = len(env.collect())
    origin = await beat_origin(env, start, sent, 4)
    before = await pilot_counts(env)
    steps = []
    for turns in (1, -1):
        step = mid_period(lanes.symbol_now(8), s.spacing, margin=16)
        lanes.step_at(step, turns)
        steps.append(step)
        log.info("carrier step of %+d quarter turns at stream index %d", turns, step)
        await output_until(env, step + 2 * s.spacing + WINDOW, origin)

    # Transmitted Y alone, from a run of the same seed that differs only from the turn on
    switch = lanes.block_of(turn_at - SWITCH_LEAD * s.spacing)
    assert env.block_index < switch, "the stream passed the turn of transmitted Y before the switch"
    lanes.switch(switch, turned)
    steps.append((turn_at, (1,)))
    log.info("transmitted Y turned by a quarter from stream index %d", turn_at)
    await output_until(env, turn_at + 2 * s.spacing + WINDOW, origin)

    results = compare(env, env.collect()[start:], sent, 4)
    problems = check_slips(log, results, steps, s.spacing, edge=edge)
    after = await pilot_counts(env)
    rise = tuple(b - a for a, b in zip(before["slip"], after["slip"]))
    log.info("slip counts rose by %s", rise)

    # Inputs count slips, and which input carries transmitted Y depends on how the equalizer converged
    if sorted(rise) != [2, 3]:
        problems.append(f"slip counts rose by {rise}, expected two on one input and three on the other")
    problems += count_problems(before, after, rise)
    assert not problems, "; ".join(problems)
