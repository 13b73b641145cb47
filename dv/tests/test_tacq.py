import cocotb
import numpy as np

from model.tloop import Tloop, TloopConfig
from test_timing import (LOCK_TARGET_SYMBOLS, Stimulus, build_p, channel_stimulus, eb_complex, model_group,
                         random_stream)
from test_tlock import falls, loss_stimulus, rises, run, symbols_at


def timeout_config(p, blocks):
    cfg = TloopConfig.recommended(p)
    cfg.acq_timeout = blocks
    return cfg


def pulses(rec):
    return np.flatnonzero(rec.acq_restart)


def check_pulses(dut, stim, rec):
    """acq_restart and lock against the loop model fed with the recorded EB stream."""
    tloop = Tloop(stim.p)
    bad = []
    for c in range(stim.cycles):
        out = tloop.output()
        got = (bool(rec.acq_restart[c]), bool(rec.lock[c]))
        want = (out["acq_restart"], out["lock"])
        if got != want:
            bad.append(f"cycle {c}: acq_restart/lock {got}, expected {want}")
        tloop.step(stim.x[c], stim.y[c], stim.valid[c], stim.epoch[c], eb_complex(rec.eb_data[c], 0),
                   eb_complex(rec.eb_data[c], 1), rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c],
                   stim.restart[c], stim.cfg[c])
    for line in bad[:6]:
        dut._log.error("time-out: %s", line)
    assert not bad, f"time-out differs from the model in {len(bad)} cycles"


def check_spacing(stim, rec, first_counted=0, skip=()):
    """Each pulse ends exactly T counted blocks after the previous restart, pulse or first counted block.

    A block counts when it is valid and neither restart_i nor the pulse is high in its cycle. Lock
    must stay low over the span, which the callers make sure of.
    """
    events = sorted(set(np.flatnonzero(stim.restart).tolist()) | set(pulses(rec).tolist()))
    for r in pulses(rec):
        if r in skip:
            continue
        before = [e for e in events if e < r]
        start = before[-1] if before else first_counted - 1
        counted = int(stim.valid[start + 1:r].sum())
        blocks = stim.cfg[r - 1].acq_timeout
        assert counted == blocks, f"pulse in cycle {r} after {counted} counted blocks, T = {blocks}"
        assert not rec.acq_restart[r + 1], f"acq_restart high for more than one cycle at {r}"


@cocotb.test()
async def test_timeout_until_signal(dut):
    """Noise alone: acquisition restarts every T + 1 cycles; the signal appears and the loop locks for good."""
    p = build_p(dut)
    blocks, noise, cycles = (500, 1300, 2900) if p == 32 else (250, 650, 1450)
    stim = channel_stimulus(p, cycles, 300, 71, cfg=timeout_config(p, blocks))
    x, y = random_stream(np.random.default_rng(71), p, noise)
    stim.x[:noise] = x.reshape(noise, 2 * p)
    stim.y[:noise] = y.reshape(noise, 2 * p)
    rec = await run(dut, stim)
    check_pulses(dut, stim, rec)

    fired, up = pulses(rec), rises(rec)
    dut._log.info("T = %d: pulses in cycles %s, lock rose in cycles %s", blocks, fired.tolist(), up.tolist())
    assert (fired < noise).sum() >= 2, "fewer than two time-outs on noise alone"
    assert not rec.lock[:noise].any(), "lock asserted on noise"
    assert np.array_equal(np.diff(fired), np.full(fired.size - 1, blocks + 1)), \
        f"pulses not T + 1 = {blocks + 1} cycles apart: {np.diff(fired).tolist()}"
    assert up.size, "lock never asserted after the signal appeared"
    assert not fired[fired > up[0]].size, "a time-out followed lock"
    assert not falls(rec).size, "lock fell on a clean signal"
    symbols = symbols_at(stim, up[0], fired[-1])
    dut._log.info("lock %.0f symbols after the last restart", symbols)
    assert symbols <= LOCK_TARGET_SYMBOLS, f"lock {symbols:.0f} symbols after the last restart"


@cocotb.test()
async def test_timeout_after_lock_loss(dut):
    """A lost lock re-arms the time-out: it fires T blocks after the fall and every T + 1 cycles on noise."""
    p = build_p(dut)
    stim, gone = loss_stimulus(p)
    blocks = 500 if p == 32 else 250
    longer = Stimulus(p, stim.cycles + 2 * blocks + 100, timeout_config(p, blocks))
    longer.x[:stim.cycles], longer.y[:stim.cycles] = stim.x, stim.y
    x, y = random_stream(np.random.default_rng(72), p, longer.cycles - stim.cycles)
    longer.x[stim.cycles:] = x.reshape(-1, 2 * p)
    longer.y[stim.cycles:] = y.reshape(-1, 2 * p)
    rec = await run(dut, longer)
    check_pulses(dut, longer, rec)

    fired, up, down = pulses(rec), rises(rec), falls(rec)
    dut._log.info("lock rose %s, fell %s, signal gone at %d, pulses %s", up.tolist(), down.tolist(), gone,
                  fired.tolist())
    assert up.size and up[0] < gone, "lock never asserted on the signal"
    assert down.size and down[0] > gone, "lock did not fall after the signal vanished"
    assert not fired[fired < down[0]].size, f"a time-out at {fired[0]} while the loop was locked"
    assert fired.size >= 2, f"expected time-outs after the fall, got {fired.tolist()}"
    assert up.size == 1, f"lock rose again on noise at {up[1:].tolist()}"
    check_spacing(longer, rec, first_counted=int(down[0]))


@cocotb.test()
async def test_timeout_restarts_and_gaps(dut):
    """Invalid CD cycles, a held restart, a restart in the cycle of a pulse and a commit that lowers T."""
    p = build_p(dut)
    blocks, cycles = (400, 2200) if p == 32 else (250, 1400)
    stim = Stimulus(p, cycles, timeout_config(p, blocks))
    stim.set_stream(*random_stream(np.random.default_rng(73), p, cycles))
    gaps = np.arange(cycles)
    stim.valid[(gaps % 7 == 3) & (gaps > 100) & (gaps < cycles // 2)] = False
    held = cycles * 3 // 10
    stim.restart[held:held + 40] = True

    # a restart on the cycle of the first pulse after the held restart, found from the model
    first = pulses(model_group(stim))
    meet = int(first[first > held + 40][0])
    stim.restart[meet] = True

    # a commit whose T lies below the count reached, on the next counted block
    lower = meet + blocks // 2 + 5
    small = timeout_config(p, blocks // 4)
    stim.epoch[lower:] = 1
    stim.cfg = stim.cfg[:lower] + [small] * (cycles - lower)

    rec = await run(dut, stim)
    check_pulses(dut, stim, rec)
    fired = pulses(rec)
    dut._log.info("T = %d then %d from cycle %d: pulses %s", blocks, blocks // 4, lower, fired.tolist())
    assert not rec.lock.any(), "lock asserted on noise"
    assert not fired[(fired >= held) & (fired < held + 40)].size, "a pulse while restart_i was held"
    assert meet in fired, f"no pulse in cycle {meet}, where restart_i met it"
    assert lower + 1 in fired, f"the lowered T did not time out on the next block ({lower + 1})"
    check_spacing(stim, rec, first_counted=int(np.argmax(stim.valid)), skip=(lower + 1,))
