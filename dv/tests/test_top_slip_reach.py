import dataclasses

import cocotb

from chan import channel
from tb import regs
from tb.scenario import TopSettings, bring_up, channel_config, top_p
from tb.slip import (PILOT_SPACING, LaneStream, Sent, beat_origin, check_slips, compare, count_problems, mid_period,
                     output_until, pilot_counts)

WINDOW = 256  # symbols compared after a step's confirming pilot
SWITCH_AHEAD = 6  # ADC blocks between the decision and the far end's new spacing
RELOCK_LIMIT = 1500  # cycles from the spacing commit to pilot lock


async def pilot_relock(env, log, limit):
    start = env.cycle
    while env.cycle < start + limit:
        await env.clocks(64)
        counts = await pilot_counts(env)
        if all(counts["lock"]):
            log.info("pilot lock %d cycles after the spacing commit", env.cycle - start)
            return counts
    raise AssertionError(f"no pilot lock within {limit} cycles of the spacing commit")


async def reach_run(dut, spacings, seed, blocks):
    """One bring-up, then for each pilot spacing in turn a carrier step of a quarter turn.

    The far end changes its spacing at run time, the testbench switching to a channel run of the same
    seed that differs only in its pilots, and the new spacing is committed with it. Problems of all
    spacings are collected so that one failing spacing does not hide the others.
    """
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=seed, blocks=blocks, cd_t2=0.0, spacing=spacings[0])
    runs = [channel.run(dataclasses.replace(channel_config(p, s), spacing=spacing), blocks, seed=seed)
            for spacing in spacings]
    env, _, _, _ = await bring_up(dut, s, log, runs[0])
    lanes = LaneStream(env, runs[0])
    sent = Sent(runs[0])
    problems = []

    for index, spacing in enumerate(spacings):
        if index:
            block = env.block_index + SWITCH_AHEAD
            lanes.switch(block, runs[index])
            sent.join(int(lanes.tau[2 * p * block]) - 64, runs[index])
            await env.write(regs.PILOT_CTRL, (await env.read(regs.PILOT_CTRL) & ~PILOT_SPACING) | spacing)
            await env.commit()
            await pilot_relock(env, log, RELOCK_LIMIT)
            await env.clocks(2 * spacing // p + 16)

        name = f"S = {spacing}, "
        start = len(env.collect())
        origin = await beat_origin(env, start, sent, 2)
        before = await pilot_counts(env)
        step = mid_period(lanes.symbol_now(8), spacing, margin=16)
        lanes.step_at(step, 1 if index % 2 == 0 else -1)
        confirming = step + (-step) % spacing + spacing
        log.info("%scarrier step at stream index %d, the confirming pilot in lane %d", name, step,
                 (confirming - origin) % p)
        await output_until(env, step + 2 * spacing + WINDOW, origin)
        results = compare(env, env.collect()[start:], sent, 2)
        problems += check_slips(log, results, [step], spacing, name)
        problems += count_problems(before, await pilot_counts(env), 1, name)
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_top_slip_reach(dut):
    """S = 256 and S = 232 (not a multiple of P) at P = 32: a carrier step of a quarter turn leaves wrong
    decisions only between the step and its first pilot."""
    await reach_run(dut, (256, 232), seed=57, blocks=2600)
