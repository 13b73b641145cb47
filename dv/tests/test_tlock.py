import copy

import cocotb
import numpy as np

from model.tloop import Tloop, TloopConfig
from tb import regs
from test_timing import (LOCK_TARGET_SYMBOLS, Stimulus, build_p, channel_stimulus, check_ebuf, check_interp,
                         check_timing, check_tloop, drive, eb_complex, model_group, random_stream, reset)


def check_lock(dut, stim, rec):
    """lock and lock_metric against the loop model fed with the recorded EB stream."""
    tloop = Tloop(stim.p)
    bad = []
    for c in range(stim.cycles):
        out = tloop.output()
        got = (bool(rec.lock[c]), int(rec.metric[c]))
        want = (out["lock"], out["lock_metric"])
        if got != want:
            bad.append(f"cycle {c}: lock/lock_metric {got}, expected {want}")
        tloop.step(stim.x[c], stim.y[c], stim.valid[c], stim.epoch[c], eb_complex(rec.eb_data[c], 0),
                   eb_complex(rec.eb_data[c], 1), rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c],
                   stim.restart[c], stim.cfg[c], int(stim.centroid[c]), bool(stim.centroid_valid[c]))
    for line in bad[:6]:
        dut._log.error("lock: %s", line)
    assert not bad, f"lock detector differs from the model in {len(bad)} cycles"


async def run(dut, stim):
    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    check_lock(dut, stim, rec)
    return rec


def rises(rec):
    return np.flatnonzero(rec.lock[1:] & ~rec.lock[:-1]) + 1


def falls(rec):
    return np.flatnonzero(~rec.lock[1:] & rec.lock[:-1]) + 1


def symbols_at(stim, cycle, start=0):
    """Transmitted symbols that reached the ADC between two cycles."""
    p = stim.p
    return float(stim.tau[cycle * 2 * p] - stim.tau[start * 2 * p])


async def lock_within_limit(dut, ppm, seed):
    p = build_p(dut)
    stim = channel_stimulus(p, 900 if p == 32 else 500, ppm, seed)
    rec = await run(dut, stim)
    up, down = rises(rec), falls(rec)
    assert up.size, f"{ppm} ppm: lock never asserted"
    symbols = symbols_at(stim, up[0])
    dut._log.info("%d ppm: lock asserted in cycle %d, %.0f symbols after the stream started, metric %d",
                  ppm, up[0], symbols, rec.metric[up[0]])
    assert symbols <= LOCK_TARGET_SYMBOLS, f"{ppm} ppm: lock after {symbols:.0f} symbols"
    assert down.size == 0, f"{ppm} ppm: lock fell in cycle {down[0]}"
    check_timing(dut, stim, rec, f"{ppm} ppm")


@cocotb.test()
async def test_lock_100ppm(dut):
    await lock_within_limit(dut, 100, 31)


@cocotb.test()
async def test_lock_300ppm(dut):
    await lock_within_limit(dut, 300, 32)


@cocotb.test()
async def test_lock_500ppm(dut):
    await lock_within_limit(dut, 500, 33)


def quiet_stimulus(p):
    """No input, then white noise, then noise shaped like the signal band."""
    rng = np.random.default_rng(34)
    cycles = 1300 if p == 32 else 700
    stim = Stimulus(p, cycles)
    x, y = random_stream(rng, p, cycles)
    quiet = cycles // 6 * 2 * p
    x[:quiet] = 0
    y[:quiet] = 0
    half = (cycles // 6 + cycles * 5 // 12) * 2 * p
    for z in (x, y):
        shaped = np.convolve(z[half:], np.ones(3) / 2, mode="same")
        z[half:] = np.clip(np.round(shaped.real), -512, 511) + 1j * np.clip(np.round(shaped.imag), -512, 511)
    stim.set_stream(x, y)
    return stim


def loss_stimulus(p):
    """A 300 ppm signal that vanishes: zeros, then noise alone."""
    cycles = 1100 if p == 32 else 650
    stim = channel_stimulus(p, cycles, 300, 35)
    gone, noise = cycles * 6 // 11, cycles * 8 // 11
    stim.x[gone:] = 0
    stim.y[gone:] = 0
    nx, ny = random_stream(np.random.default_rng(35), p, cycles - noise)
    stim.x[noise:] = nx.reshape(cycles - noise, 2 * p)
    stim.y[noise:] = ny.reshape(cycles - noise, 2 * p)
    return stim, gone


@cocotb.test()
async def test_no_lock_without_signal(dut):
    """No input, then white noise, then noise shaped like the signal band: lock never asserts."""
    rec = await run(dut, quiet_stimulus(build_p(dut)))
    windows = np.flatnonzero(np.diff(rec.metric) != 0) + 1
    dut._log.info("window metrics %s", rec.metric[windows].tolist())
    assert windows.size >= 5, "too few lock windows ended"
    assert not rec.lock.any(), f"lock asserted in cycle {int(np.argmax(rec.lock))} without a signal"


@cocotb.test()
async def test_lock_drops_on_loss(dut):
    """Lock on a 300 ppm signal, then the signal vanishes: lock falls and stays low on noise."""
    stim, gone = loss_stimulus(build_p(dut))
    rec = await run(dut, stim)
    up, down = rises(rec), falls(rec)
    assert up.size and up[0] < gone, "lock never asserted on the signal"
    assert down.size and down[0] > gone, "lock did not fall after the signal vanished"
    window = (1 << stim.cfg[0].lock_win_log2) + 40
    dut._log.info("lock rose in cycle %d, the signal vanished in cycle %d, lock fell in cycle %d", up[0], gone,
                  down[0])
    assert down[0] <= gone + 2 * window, f"lock fell {down[0] - gone} cycles after the signal vanished"
    assert not rec.lock[down[0]:].any(), "lock asserted again without a signal"


@cocotb.test()
async def test_restart_in_silence(dut):
    """A restart on an input of zeros: every later window is empty, so the metric reads 65535.

    Short windows make several of them end after the restart, each summed from empty
    accumulators, and the detector checks that the midpoint sum never exceeds the total.
    """
    p = build_p(dut)
    cycles = 200 if p == 32 else 150
    cfg = TloopConfig.recommended(p)
    cfg.lock_win_log2 = 3
    stim = Stimulus(p, cycles, cfg)
    restart = cycles // 3
    stim.restart[restart] = True
    rec = await run(dut, stim)
    assert not rec.lock.any(), f"lock asserted in cycle {int(np.argmax(rec.lock))} on an input of zeros"
    assert (rec.metric[restart:] == 65535).all(), \
        f"metric after the restart {sorted(set(rec.metric[restart:].tolist()))}, expected 65535"


def odd_parity_restart(p, ppm, seed, cycles, earliest):
    """A restart cycle, from the closed-loop model, whose preload sees odd EB write parity."""
    for restart in range(earliest, earliest + 120):
        stim = channel_stimulus(p, cycles, ppm, seed)
        stim.restart[restart] = True
        rec = model_group(stim)
        pulses = np.flatnonzero(rec.load)
        if pulses.size == 2 and rec.parity[pulses[1] - 1] == 1:
            return stim, restart
    raise AssertionError("no restart found that meets odd parity")


@cocotb.test()
async def test_relock_odd_parity(dut):
    """A relock whose preload sees odd EB parity: half a symbol is added and the loop locks again."""
    p = build_p(dut)
    earliest = 560 if p == 32 else 330
    stim, restart = odd_parity_restart(p, 300, 36, earliest + (760 if p == 32 else 420), earliest)
    rec = await run(dut, stim)
    pulses = np.flatnonzero(rec.load)
    assert pulses.size == 2, f"expected two preloads, saw {pulses.tolist()}"
    # The half-symbol step of the odd parity rule may wrap the position below 2^24, so the phase
    # itself is left to the bit-true check of the loop
    assert rec.parity[pulses[1] - 1] == 1, "the preload did not see odd parity"
    up = rises(rec)
    again = up[up > restart]
    assert again.size, "lock did not assert again after the relock"
    symbols = symbols_at(stim, again[0], restart)
    dut._log.info("restart in cycle %d, preload in cycle %d at odd parity, lock again %.0f symbols later",
                  restart, pulses[1], symbols)
    assert symbols <= LOCK_TARGET_SYMBOLS, f"relock after {symbols:.0f} symbols"
    check_timing(dut, stim, rec, "after the odd-parity relock", start_cycle=restart)


@cocotb.test()
async def test_centroid_bias(dut):
    """Centroid pulses every cycle: skipped until 1,024 after lock, then integrated outside the dead band."""
    p = build_p(dut)
    cycles = 1700 if p == 32 else 1500
    cfg = TloopConfig.recommended(p)
    cfg.cent_en, cfg.cent_shift, cfg.cent_dead = 1, 8, 128
    stim = channel_stimulus(p, cycles, 300, 37, cfg=cfg)
    rng = np.random.default_rng(37)
    stim.centroid_valid[:] = rng.random(cycles) < 0.9
    stim.centroid[:] = rng.integers(-400, 401, cycles) + np.where(np.arange(cycles) < cycles * 3 // 4, 300, -300)
    rec = await run(dut, stim)
    up = rises(rec)
    assert up.size, "lock never asserted"
    moved = np.flatnonzero(rec.freq != model_without_centroid(stim).freq)
    dut._log.info("lock in cycle %d, the bias first moves the integrator in cycle %s", up[0], moved[:1].tolist())
    assert moved.size, "the centroid never reached the loop"
    assert moved[0] > up[0] + 1024, f"the centroid acted {moved[0] - up[0]} cycles after lock, before 1,024 pulses"


@cocotb.test()
async def test_centroid_leak(dut):
    """After the signal vanishes and lock falls, the centroid bias leaks away instead of holding."""
    p = build_p(dut)
    cycles, gone = (2000, 1600) if p == 32 else (1600, 1350)
    cfg = TloopConfig.recommended(p)
    cfg.cent_en, cfg.cent_shift, cfg.cent_dead = 1, 8, 128
    stim = channel_stimulus(p, cycles, 300, 38, cfg=cfg)
    stim.x[gone:] = 0
    stim.y[gone:] = 0
    rng = np.random.default_rng(38)
    stim.centroid_valid[:] = True
    stim.centroid[:] = rng.integers(200, 601, cycles)
    rec = await run(dut, stim)
    up, down = rises(rec), falls(rec)
    assert up.size and up[0] + 1024 < gone, "lock did not rise early enough for the centroid to act"
    assert down.size and down[-1] > gone, "lock did not fall after the signal vanished"

    # With a zero input the detector sums to zero, so each used block moves the integrator by the
    # bias alone, and a bias that leaks makes those steps shrink.
    steps = -np.diff(rec.freq[down[-1]:].astype(np.int64))
    steps = steps[steps != 0]
    dut._log.info("lock up in cycle %d, down in cycle %d; integrator steps after the fall %s .. %s",
                  up[0], down[-1], steps[:4].tolist(), steps[-4:].tolist())
    assert steps.size >= 64, f"only {steps.size} integrator steps after lock fell"
    assert (steps > 0).all(), "the bias changed sign after lock fell"
    first, last = steps[:16].mean(), steps[-16:].mean()
    assert last < 0.9 * first, f"the bias did not leak after lock fell: steps {first:.0f} then {last:.0f}"


def model_without_centroid(stim):
    plain = Stimulus(stim.p, stim.cycles)
    plain.x, plain.y, plain.valid, plain.cfg = stim.x, stim.y, stim.valid, stim.cfg
    return model_group(plain)


# ACQUISITION TIME-OUT

def timeout_pulses(stim, rec, timeout):
    """acq_restart per cycle by the count rule of the specification, from the recorded lock."""
    pulses = np.zeros(stim.cycles, dtype=bool)
    count, fire = 0, False
    for c in range(stim.cycles):
        pulses[c] = fire
        restart = bool(stim.restart[c]) or fire
        fire = False
        if restart or rec.lock[c]:
            count = 0
        elif stim.valid[c]:
            count = min(count + 1, 65535)
            if timeout and count >= timeout:
                count, fire = 0, True
    return pulses


async def noisy_start(dut, snr_db, seed, must_time_out):
    """The channel starts noisy and then clears; where the acquisition fails, the time-out acquires again."""
    p = build_p(dut)
    timeout = regs.reset_values(p)[0][regs.TL_ACQ][0]
    cfg = TloopConfig.recommended(p)
    cfg.acq_timeout = timeout
    relock = 200 if p == 32 else 100
    clear = relock + timeout + 41
    cycles = clear + timeout + 1 + LOCK_TARGET_SYMBOLS // p + (600 if p == 32 else 250)
    stim = channel_stimulus(p, cycles, 300, seed, cfg=cfg, noisy_snr_db=snr_db, noisy_cycles=clear)
    stim.restart[relock] = True

    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)

    pulses = np.flatnonzero(rec.acq_restart)
    expected = np.flatnonzero(timeout_pulses(stim, rec, timeout))
    up, down = rises(rec), falls(rec)
    dut._log.info("%g dB until cycle %d: restart pulses in cycles %s, lock rises %s, falls %s", snr_db, clear,
                  pulses.tolist(), up.tolist(), down.tolist())
    assert np.array_equal(pulses, expected), f"acq_restart in cycles {pulses.tolist()}, expected {expected.tolist()}"
    if must_time_out:
        assert pulses.size and pulses[0] < clear, "no time-out on the noisy channel"
    assert rec.lock[-1], "lock not asserted at the end"
    last_up = up[-1]
    assert not rec.acq_restart[last_up:].any(), "a time-out after lock"
    assert not down[down > last_up].size, "lock fell after the last rise"

    start = max([relock] + [c for c in pulses if c < last_up])
    after_clear = symbols_at(stim, last_up, clear)
    dut._log.info("restart in cycle %d, lock %.0f symbols later, %.0f symbols after the channel cleared", start,
                  symbols_at(stim, last_up, start), after_clear)
    assert after_clear <= timeout * p + LOCK_TARGET_SYMBOLS, f"lock {after_clear:.0f} symbols after the channel cleared"

    # Lock time from the last restart, or from the clear where the loop locked on the noisy channel
    measured = max(start, clear)
    clean = copy.copy(rec)
    clean.eb_valid = rec.eb_valid.copy()
    clean.eb_valid[:measured] = False
    check_timing(dut, stim, clean, f"after a start at {snr_db:g} dB", start_cycle=measured)


@cocotb.test()
async def test_timeout_start_minus3db(dut):
    await noisy_start(dut, -3.0, 39, must_time_out=True)


@cocotb.test()
async def test_timeout_start_4db(dut):
    """At 4 dB the small build fails to acquire; the large build, whose blocks hold three times the symbols, may not."""
    await noisy_start(dut, 4.0, 40, must_time_out=False)


# LOSS OF LOCK WITHOUT LOS

def loss_and_return(p, timeout):
    """Lock at 100 ppm, noise at the signal's power, then the far end back at 500 ppm.

    The noise keeps the input above any loss-of-signal threshold, and the new rate lies far
    outside the Gardner loop's pull-in range, so only a new acquisition can lock again.
    """
    cfg = TloopConfig.recommended(p)
    cfg.acq_timeout = timeout
    gone = 550 if p == 32 else 300
    back = gone + 300
    cycles = back + timeout + 1 + LOCK_TARGET_SYMBOLS // p + 300
    stim = channel_stimulus(p, cycles, 500, 42, cfg=cfg)
    first = channel_stimulus(p, cycles, 100, 41, cfg=cfg)
    stim.x[:gone], stim.y[:gone] = first.x[:gone], first.y[:gone]
    scale = np.sqrt(np.mean(np.abs(first.x[:gone]) ** 2)) / (128 * np.sqrt(2))
    x, y = random_stream(np.random.default_rng(43), p, back - gone)
    for z, noise in ((stim.x, x), (stim.y, y)):
        noise = noise.reshape(-1, 2 * p) * scale
        z[gone:back] = np.clip(np.round(noise.real), -512, 511) + 1j * np.clip(np.round(noise.imag), -512, 511)
    return stim, gone, back


@cocotb.test()
async def test_timeout_after_loss(dut):
    """A lock lost without LOS re-arms the time-out, which acquires the returned channel again."""
    p = build_p(dut)
    timeout = 640 if p == 32 else 320
    stim, gone, back = loss_and_return(p, timeout)

    await reset(dut)
    rec = await drive(dut, stim)
    pulses = np.flatnonzero(rec.acq_restart)
    up, down = rises(rec), falls(rec)
    dut._log.info("noise from cycle %d, 500 ppm from cycle %d: lock rises %s, falls %s, restart pulses %s", gone,
                  back, up.tolist(), down.tolist(), pulses.tolist())
    assert up.size and up[0] < gone, "lock never asserted on the first channel"
    assert down.size and gone < down[0] < back, "the noise did not take lock down"
    assert up[-1] > back and rec.lock[-1], "no lock after the channel returned"
    assert not rec.acq_restart[up[-1]:].any(), "a time-out after the last lock"
    assert not down[down > up[-1]].size, "lock fell after the last rise"
    expected = np.flatnonzero(timeout_pulses(stim, rec, timeout))
    assert np.array_equal(pulses, expected), f"acq_restart in cycles {pulses.tolist()}, expected {expected.tolist()}"
    after_clear = symbols_at(stim, up[-1], back)
    dut._log.info("lock again %.0f symbols after the channel returned", after_clear)
    assert after_clear <= timeout * p + LOCK_TARGET_SYMBOLS, f"lock {after_clear:.0f} symbols after the return"

    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    check_lock(dut, stim, rec)
    start = int(pulses[pulses < up[-1]][-1])
    clean = copy.copy(rec)
    clean.eb_valid = rec.eb_valid.copy()
    clean.eb_valid[:start] = False
    check_timing(dut, stim, clean, "after the time-out on the returned channel", start_cycle=start)
