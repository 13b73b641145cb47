import dataclasses
from dataclasses import dataclass

import numpy as np

import cocotb

from chan import channel
from tb.scenario import TopSettings, bring_up, channel_config, top_p
from tb.slip import (SLIP_EDGE, LaneStream, Sent, beat_origin, compare, count_problems, decode, first_pilot,
                     output_until, pilot_counts)
import test_top_qam

WINDOW = 256  # symbols compared after the pilot that corrects the slip
LEAD = 16  # ADC blocks that must lie between lock and the burst


@dataclass
class Burst:
    seed: int
    start: int  # stream index of the first symbol of the burst
    length: float = 16.0  # symbols
    linewidth_t: float = 0.03

    def entry(self):
        return (float(self.start), self.length, self.linewidth_t)


# Each burst was placed with make pn-burst-pick so that its Wiener walk, taken alone, turns the carrier by 45 to
# 135 degrees within 16 symbols. That is far faster than the DPLL follows, so the loop settles a quarter turn away.
QPSK_BURST = Burst(seed=47, start=51920)
QPSK_BURST_LARGE = Burst(seed=59, start=105872)
QAM_BURST = Burst(seed=5, start=94224)
QAM_BLOCKS = 3400


# STIMULUS
def burst_turn(chan_out, cfg, burst):
    """Quarter turns of the carrier over the burst, offset and normal phase noise aside; the expected slip."""
    tau, phase = chan_out.tau, chan_out.phase
    first, last = np.searchsorted(tau, burst.start), np.searchsorted(tau, burst.start + burst.length)
    walk = phase[last] - phase[first] - 2 * np.pi * cfg.freq_offset * (tau[last] - tau[first])
    return walk, int(np.round(walk / (np.pi / 2)))


def sign_quadrant(bits):
    """Quadrant of each symbol from its two sign bits, which QPSK and 16QAM map alike."""
    return channel.quadrants((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1]))


# CHECKS
def check_burst(log, env, beats, sent, results, burst, spacing, slots, turn, edge):
    """Wrong decisions only from the burst to the first pilot after it, and every one from the end of the
    burst to that pilot turned by the burst's own quarter turns."""
    problems = []
    end = int(np.ceil(burst.start + burst.length))
    pilot = first_pilot(end, spacing)
    hard, _, _ = decode(env, beats, slots)
    for pol, (origin, wrong, bad_flags) in enumerate(results):
        if bad_flags.size:
            problems.append(f"polarization {pol}: pilot flags wrong at stream index {bad_flags[:4].tolist()}")
        outside = wrong[(wrong < burst.start - edge) | (wrong >= pilot)]
        if outside.size:
            problems.append(f"polarization {pol}: {outside.size} wrong symbols outside the burst and its slip, "
                            f"first at stream index {outside[:4].tolist()}")
        slipped = np.arange(end + edge, pilot)
        missed = np.setdiff1d(slipped, wrong)
        if missed.size:
            problems.append(f"polarization {pol}: right decisions between the burst and the next pilot at "
                            f"{missed[:4].tolist()}, so no slip lasted to the pilot")
        turns = (sign_quadrant(hard[slipped - origin, pol]) - sign_quadrant(sent.bits[pol, slipped])) % 4
        if not (turns == turn % 4).all():
            problems.append(f"polarization {pol}: decisions after the burst turned by {np.unique(turns).tolist()} "
                            f"quarter turns, the burst turned the carrier by {turn}")
        log.info("polarization %d: %d wrong symbols from stream index %s, the slip corrected at the pilot %d",
                 pol, wrong.size, wrong[:1].tolist(), pilot)
    return problems


async def burst_after_lock(log, env, lanes, chan_out, cfg, burst, spacing, slots, edge):
    p = env.p
    walk, turn = burst_turn(chan_out, cfg, burst)
    log.info("burst of %.0f symbols at stream index %d, linewidth %.3f/T: the carrier walks %.1f degrees",
             burst.length, burst.start, burst.linewidth_t, np.degrees(walk))
    assert abs(turn) == 1, f"the burst walks {np.degrees(walk):.1f} degrees, not about one quarter turn"
    end = int(np.ceil(burst.start + burst.length))
    assert first_pilot(burst.start - edge, spacing) >= end + edge, "a pilot falls inside the burst"

    block = int(np.searchsorted(chan_out.tau[::2 * p], burst.start - edge)) - 1
    assert env.block_index + LEAD < block, f"locked in cycle {env.cycle}, too late for the burst at block {block}"
    if lanes is not None:
        lanes.switch(block, chan_out)

    sent = Sent(chan_out)
    start = len(env.collect())
    origin = await beat_origin(env, start, sent, slots)
    before = await pilot_counts(env)
    assert env.block_index < block, "the burst reached the ADC before the slip count was read"
    pilot = first_pilot(end, spacing)
    await output_until(env, pilot + WINDOW, origin)
    beats = env.collect()[start:]
    results = compare(env, beats, sent, slots)
    after = await pilot_counts(env)
    log.info("slip counts %s before the burst, %s after", before["slip"], after["slip"])
    problems = check_burst(log, env, beats, sent, results, burst, spacing, slots, turn, edge)
    problems += count_problems(before, after, 1)
    assert not problems, "; ".join(problems)


# QPSK
def qpsk_settings(p):
    if p == 32:
        return TopSettings(seed=QPSK_BURST.seed, blocks=2000, cd_t2=0.0), QPSK_BURST
    return TopSettings(seed=QPSK_BURST_LARGE.seed, blocks=1600, cd_t2=0.0), QPSK_BURST_LARGE


async def run_qpsk(dut):
    log = dut._log
    p = top_p(dut)
    s, burst = qpsk_settings(p)
    cfg = dataclasses.replace(channel_config(p, s), pn_bursts=(burst.entry(),))
    env, chan_out, _, _ = await bring_up(dut, s, log, channel.run(cfg, s.blocks, seed=s.seed))
    await burst_after_lock(log, env, None, chan_out, cfg, burst, s.spacing, 2, SLIP_EDGE)


@cocotb.test()
async def test_top_pn_burst_qpsk(dut):
    """QPSK: a Wiener phase-noise burst after lock slips the carrier recovery by one quarter turn."""
    await run_qpsk(dut)


@cocotb.test()
async def test_top_pn_burst_16qam(dut):
    """16QAM: the same with the set-up of test_top_16qam; the burst enters by switching to a run of the same
    seed that differs only from the burst on."""
    log = dut._log
    p = top_p(dut)
    s = test_top_qam.QamSettings(seed=QAM_BURST.seed, blocks=QAM_BLOCKS)
    cfg = dataclasses.replace(test_top_qam.channel_config(p, s), pn_bursts=(QAM_BURST.entry(),))
    burst_out = channel.run(cfg, s.blocks, seed=s.seed)
    env, chan_out, _ = await test_top_qam.bring_up(dut, s, log)
    assert (chan_out.bits == burst_out.bits).all(), "the burst run sends other bits"

    # The receiver's dispersion compensation spreads the burst over half its response on either side
    edge = SLIP_EDGE + int(np.ceil(channel.cd_spread(s.cd_t2) / 2))
    await burst_after_lock(log, env, LaneStream(env, chan_out), burst_out, cfg, QAM_BURST, s.spacing, 4, edge)
