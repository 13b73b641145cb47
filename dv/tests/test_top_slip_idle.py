import cocotb
import numpy as np

from tb import regs
from tb.scenario import TopSettings, bring_up, measure_latency, top_p
from tb.slip import (LaneStream, Sent, beat_origin, check_slips, compare, count_problems, output_until,
                     pilot_counts)
from test_top_gaps import CycleProbe

SPACING = 256  # the longest spacing, whose slip needs every held record with the idle among them
WINDOW = 256  # symbols compared after the confirming pilot
IDLE_LEAD = (90, 140)  # cycles from the decision to the idle: the step must still be ahead at the ADC
TRIES = 2
SNAP_SLACK = 4  # cycles around a snapshot in which a skip makes the fill ambiguous


async def next_idle(env, probe, ppm):
    """EB output cycle of the next idle, predicted IDLE_LEAD cycles ahead.

    The EB fill falls by one sample with every skip block of the interpolator and an idle follows the skip
    that brings it to 2P - 1, two cycles later at the output. The fill is read from a snapshot taken clear
    of any skip, and the skips that remain are extrapolated at the far end's rate.
    """
    p = env.p
    period = 1.0 / (2 * p * ppm * 1e-6)
    while True:
        snap = await env.snapshot()
        fill = snap[regs.SNAP_EB_FILL] & 0x3FF
        taken = snap["cycle"]
        await env.clocks(SNAP_SLACK)
        skips = skip_cycles(probe)
        if np.any(np.abs(skips - taken) <= SNAP_SLACK):
            continue
        remaining = fill - (2 * p - 1)
        while True:
            seen = skips[skips > taken]
            last = seen[-1] if seen.size else taken
            idle = int(round(last + (remaining - seen.size) * period)) + 2
            if idle - env.cycle <= IDLE_LEAD[1]:
                break
            await env.clocks(8)
            skips = skip_cycles(probe)
        if idle - env.cycle >= IDLE_LEAD[0]:
            return idle
        await env.clocks(idle - env.cycle + 4)


def skip_cycles(probe):
    rows = probe.rows
    valid = np.asarray(rows["ip_valid"], dtype=bool)
    skip = np.asarray(rows["ip_skip"], dtype=bool)
    return np.asarray(rows["cycle"])[valid & skip]


@cocotb.test()
async def test_top_slip_across_idle(dut):
    """A carrier step whose confirming pilots have an EB idle between them, at S = 256 and 500 ppm: wrong
    decisions only between the step and its first pilot, the latency of every block unchanged."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=61, blocks=5200, cd_t2=0.0, ppm=500.0, spacing=SPACING)
    env, chan_out, epochs, valid = await bring_up(dut, s, log)
    probe = CycleProbe(env)
    assert probe.skip is not None, "no interpolator skip net at the top"
    latency = await measure_latency(env, epochs, log)
    lanes = LaneStream(env, chan_out)
    sent = Sent(chan_out)

    start = len(env.collect())
    origin = await beat_origin(env, start, sent, 2)
    before = await pilot_counts(env)
    steps = []
    for attempt in range(TRIES):
        # The pilots on either side of the idle are the two that confirm a step made before the first
        idle = await next_idle(env, probe, s.ppm)
        after = len(valid.cycles) + (idle - 1 - valid.cycles[-1])
        boundary = origin + after * p
        pilot = (boundary - 1) // SPACING * SPACING
        step = pilot - SPACING // 2
        lanes.step_at(step, 1 if attempt % 2 == 0 else -1)
        steps.append(step)
        await output_until(env, pilot + SPACING + WINDOW, origin)

        # Where the idle fell: between the beats of the two pilots, which follow the pilot unit's input
        first, second = ((pilot - origin) // p, (pilot + SPACING - origin) // p)
        cycles = [beat.cycle for beat in env.collect()]
        gap = cycles[second] - cycles[first] - (second - first)
        emitted = set(valid.cycles)
        seen = [c for c in range(idle - 40, idle + 40) if c not in emitted]
        log.info("try %d: idle predicted at the EB output in cycle %d, seen in %s; step at %d, pilots at %d and %d "
                 "in beats %d and %d, %d idle cycles between them", attempt, idle, seen, step, pilot,
                 pilot + SPACING, first, second, gap)
        if gap == 1:
            break
    else:
        raise AssertionError(f"no EB idle fell between the confirming pilots in {TRIES} tries")

    # Every block left the pilot unit and the demapper a fixed number of cycles after the EB
    beats = env.collect()
    count = min(len(beats), len(valid.cycles))
    delay = {beats[n].cycle - valid.cycles[n] for n in range(start, count)}
    log.info("EB to beat delay over the window: %s cycles", sorted(delay))
    assert len(delay) == 1, f"the delay from the EB to the output changed: {sorted(delay)}"

    results = compare(env, beats[start:], sent, 2)
    problems = check_slips(log, results, steps, SPACING)
    problems += count_problems(before, await pilot_counts(env), len(steps))
    assert await measure_latency(env, epochs, log) == latency, "latency changed across the slip"
    assert not problems, "; ".join(problems)
