import cocotb
import numpy as np

from chan import channel
from tb.scenario import top_p
from tb.slip import (SLIP_EDGE, LaneStream, Sent, beat_origin, check_slips, compare, count_problems, mid_period, output_until,
                     pilot_counts)
from test_top_qam import QamSettings, bring_up

WINDOW = 320  # symbols compared after a step's confirming pilot


@cocotb.test()
async def test_top_slip_16qam(dut):
    """16QAM carrier steps of +90 and then -90 degrees after lock: on both polarizations every wrong
    decision lies between a step and its first pilot, and each input counts one slip per step."""
    log = dut._log
    p = top_p(dut)
    s = QamSettings(blocks=3600)
    env, chan_out, _ = await bring_up(dut, s, log)

    # The step is made at the receiver, so the dispersion compensation spreads it over half the
    # dispersion's response on either side.
    edge = SLIP_EDGE + int(np.ceil(channel.cd_spread(s.cd_t2) / 2))
    lanes = LaneStream(env, chan_out)
    sent = Sent(chan_out)
    problems = []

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
    results = compare(env, env.collect()[start:], sent, 4)
    problems += check_slips(log, results, steps, s.spacing, edge=edge)
    problems += count_problems(before, await pilot_counts(env), len(steps))
    assert not problems, "; ".join(problems)
