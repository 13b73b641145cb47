import cocotb
import numpy as np

from model import chain, cpr, cpr_targets
from tb.bus import pkg_structs, unpack_struct
from test_cpr import ERR_DD, LAT, Stream, build_p, cfg, compare, run_stream

STRUCTS = pkg_structs()

# Lane angles 8199 and 8185 (the CORDIC's nearest to pi/4 on these inputs) give lane
# errors of +7 and -7. In the order +, -, -, + both the error sum and its weighted sum
# are zero, so every loop state stays exactly zero until the impulse block.
QUIET = ((512, 512), (516, 513), (516, 513), (512, 512))
IMPULSE_ANGLE = 0.75  # rad, inside the quarter turn around pi/4
IMPULSE_AT = 6
AID_DELAY = 5
RAIL = 1 << 13  # 1/(8T) in stat_o.freq units


def quiet_lanes(p, angle=0.0):
    lanes = np.array([QUIET[k % 4] for k in range(p)], dtype=float)
    z = (lanes[:, 0] + 1j * lanes[:, 1]) * np.exp(1j * angle)
    return np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64)


def stat_trace(records, name, p_count=2):
    """stat_o field per polarization over the cycles, with repeats collapsed."""
    layout = STRUCTS["stat_cpr_t"]
    width = dict(layout)[name] // p_count
    trace = []
    for rec in records:
        if rec["stat_o"] is None:
            continue
        word = unpack_struct(layout, rec["stat_o"])[name]
        value = tuple((word >> (width * pol)) & ((1 << width) - 1) for pol in range(p_count))
        if not trace or trace[-1] != value:
            trace.append(value)
    return trace


def collapse(values):
    out = []
    for value in values:
        if not out or out[-1] != value:
            out.append(value)
    return out


class Recorder(cpr.CprModel):
    """The unit model, keeping the status and aid state after every valid block."""

    def __init__(self, p):
        super().__init__(p)
        self.history = [self.snapshot()]
        self.restarts = []

    def snapshot(self):
        return {"freq": tuple((pol.f_hist[0] >> pol.frac) % (1 << 16) for pol in self.pols),
                "lock": tuple(int(pol.lock) for pol in self.pols),
                "aid": tuple(int(pol.aid_on) for pol in self.pols)}

    def restart(self):
        super().restart()
        self.restarts.append((len(self.history) - 1, self.snapshot()))

    def block(self, *args, **kwargs):
        result = super().block(*args, **kwargs)
        self.history.append(self.snapshot())
        return result


def model_trace(stream, include_last=True):
    return stream.expected(include_last, Recorder(stream.p))


async def run_and_check(dut, stream, include_last=True):
    """Bit-exact outputs and the same sequence of status values as the model."""
    records = await run_stream(dut, stream)
    results, _ = compare(dut, stream, records, include_last)
    _, model = model_trace(stream, include_last)
    for name in ("freq", "lock"):
        got = stat_trace(records, name)
        want = collapse([h[name] for h in model.history])
        if got != want:
            at = next((i for i, (a, b) in enumerate(zip(got, want)) if a != b), min(len(got), len(want)))
            raise AssertionError(f"stat_o.{name}: value {at} of the sequence differs, unit {got[at - 2:at + 3]}, "
                                 f"model {want[at - 2:at + 3]}")
    return records, results, model


def aid_cfg(setting=None, **overrides):
    base = cfg(vv_en=0, aid_en=1, aid_shift=cpr.AID_SHIFT_DEFAULT, aid_count=cpr.AID_COUNT_DEFAULT,
               aid_thresh=cpr.AID_THRESH_DEFAULT, nolock_blocks=0)
    if setting is not None:
        base.update(kp_shift=setting.kp_shift, ki_shift=setting.ki_shift, l2=setting.l2)
    base.update(overrides)
    return base


def stated(p):
    return cpr_targets.STATED if p == 32 else cpr_targets.LARGE


# INTEGRAL IMPULSE
def impulse_stream(p, blocks, impulse_block, seed, **settings):
    rng = np.random.default_rng(seed)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid, snr_db=None)
    slots = np.flatnonzero(stream.valid)
    for b, t in enumerate(slots):
        angle = IMPULSE_ANGLE if b == impulse_block else 0.0
        re, im = quiet_lanes(p, angle)
        for data in (stream.x, stream.y):
            data[0, t], data[1, t] = re, im
    stream.ph0[:] = 0
    stream.dw[:] = 0
    stream.mode[stream.valid] = ERR_DD
    stream.set_cfg(0, **cfg(vv_en=0, **settings))
    return stream


def first_difference(records_a, records_b, slots):
    for b, t in enumerate(slots):
        if any(records_a[t + LAT][n] != records_b[t + LAT][n] for n in ("x_o", "y_o")):
            return b
    return None


async def impulse_block(dut, at, settings, field, values):
    """First block whose output depends on `field`, for an error impulse in block `at`."""
    p = build_p(dut)
    blocks = 24
    runs = []
    for value in values:
        stream = impulse_stream(p, blocks, at, 121, **dict(settings, **{field: value}))
        records, _, _ = await run_and_check(dut, stream)
        runs.append((stream, records))
    slots = np.flatnonzero(runs[0][0].valid)[:blocks]
    return first_difference(runs[0][1], runs[1][1], slots)


@cocotb.test()
async def test_integral_impulse(dut):
    """An error impulse moves the lane phases through the integral path l blocks later.

    Two runs differ only in Ki, with the aid off, so their outputs part in the first block
    that the impulse's integral sum reaches: block b + 1 for l = 1 and b + 2 for l = 2.
    l = 1 is the small build's setting and l = 2 the large build's, and both run on either
    build.
    """
    p = build_p(dut)
    kp = 4 if p == 32 else 6
    for l2 in (0, 1):
        settings = dict(kp_shift=kp, l2=l2, aid_en=0)
        found = await impulse_block(dut, IMPULSE_AT, settings, "ki_shift", (5, 12))
        expected = IMPULSE_AT + 1 + l2
        dut._log.info("P = %d, l = %d: impulse in block %d, integral path first moves block %s, expected %d",
                      p, l2 + 1, IMPULSE_AT, found, expected)
        assert found == expected, f"l = {l2 + 1}: integral path reached block {found}, expected {expected}"


@cocotb.test()
async def test_aid_impulse(dut):
    """The aid measured on block b reaches the lane phases of block b + 5.

    The impulse sits in block 0, because the quiet lanes give every later block a zero aid
    sum but block 0 sees the last lane error of a cleared block. The gate stays on
    (threshold 0) and the two runs differ only in the aid gain.
    """
    p = build_p(dut)
    kp = 4 if p == 32 else 6
    settings = dict(kp_shift=kp, ki_shift=12, aid_en=1, aid_count=255, aid_thresh=0, nolock_blocks=0)
    found = await impulse_block(dut, 0, settings, "aid_shift", (2, 8))
    dut._log.info("P = %d: aid of block 0 first moves block %s, expected %d", p, found, AID_DELAY)
    assert found == AID_DELAY, f"aid reached block {found}, expected {AID_DELAY}"


# AID TRANSITIONS AFTER LOCK
def transitions_after_lock(locks):
    """On/off changes of the aid after the first lock; None when lock never came."""
    locks = list(locks)
    if True not in locks:
        return None
    first = locks.index(True)
    return sum(a != b for a, b in zip(locks[first:], locks[first + 1:]))


BER_SNR_DB = 11.4  # QPSK at BER 1e-3


@cocotb.test()
async def test_aid_transitions(dut):
    """At the SNR of BER 1e-3 the aid switches off once and stays off.

    The unit runs a few hundred blocks bit-exact against the model, then the model alone
    runs the sweep's length on the same settings. Both count aid changes after lock.
    """
    p = build_p(dut)
    setting = stated(p)
    blocks = 400 if p == 32 else 160
    rng = np.random.default_rng(131)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid)
    slots = np.flatnonzero(stream.valid)
    for pol, target in enumerate((stream.x, stream.y)):
        stim = cpr_targets.stimulus(60 + pol, blocks * p, setting.baud, offset=0.05)
        re, im = cpr_targets.fixed(stim.received(BER_SNR_DB))
        target[0, slots] = re.reshape(blocks, p)
        target[1, slots] = im.reshape(blocks, p)
    stream.ph0[:] = 0
    stream.dw[:] = 0
    stream.mode[stream.valid] = ERR_DD
    stream.set_cfg(0, **aid_cfg(setting))
    records, _, _ = await run_and_check(dut, stream)
    for pol in range(2):
        unit = transitions_after_lock(bool(v[pol]) for v in stat_trace(records, "lock"))
        dut._log.info("pol %d: unit %d blocks, aid changes after lock %s", pol, blocks, unit)
        assert unit is not None, f"pol {pol}: no CPR lock within {blocks} blocks"
        assert unit == 0, f"pol {pol}: the aid changed {unit} times after lock"

    long_run = cpr_targets.aid_transitions(setting, 0.05, BER_SNR_DB, cpr_targets.ACQUIRE + cpr_targets.MEASURE)
    dut._log.info("model, %s: lock at block %s, aid changes after lock %s", setting.name, *long_run)
    assert long_run[0] is not None, "model: no CPR lock"
    assert long_run[1] == 0, f"model: the aid changed {long_run[1]} times after lock"


# RESTART, TIME-OUT AND EPOCH DURING ACQUISITION
def acquisition_stream(p, blocks, seed, offset=0.1, snr_db=14.0):
    rng = np.random.default_rng(seed)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid, offset=offset, snr_db=snr_db)
    stream.ph0[:] = 0
    stream.dw[:] = 0
    stream.mode[stream.valid] = ERR_DD
    return stream


def block_of(stream, cycle):
    """Number of valid blocks before a cycle."""
    return int(stream.valid[:cycle].sum())


@cocotb.test()
async def test_relock_during_acquisition(dut):
    """restart_i while the aid pulls in clears the frequency and re-arms the aid."""
    p = build_p(dut)
    setting = stated(p)
    stream = acquisition_stream(p, 90, 141)
    stream.set_cfg(0, **aid_cfg(setting))
    cut = int(np.flatnonzero(stream.valid)[40])
    stream.restart[cut] = 1
    records, _, model = await run_and_check(dut, stream)
    last_old = block_of(stream, cut + 1)
    before = model.history[last_old]
    assert any(before["aid"]) and all(before["freq"]), \
        f"the restart should land in acquisition, model state {before}"
    assert [b for b, _ in model.restarts] == [last_old], f"model restarts after blocks {model.restarts}"
    after = model.restarts[0][1]
    assert after["freq"] == (0, 0) and after["aid"] == (1, 1), f"state after the restart {after}"
    dut._log.info("restart after block %d: model state before %s, after %s", last_old, before, after)


def expected_clears(limit, slots, restart_after=None):
    """Cleared blocks with the gate held on. The count reaches the limit on block r, whose request marks
    the first block entering CLEAR_CYCLES cycles after it, and counting starts again from the cleared
    block. A restart after block r cancels a waiting clear and starts the count at block r + 1."""
    clears, start = [], 0
    while True:
        trigger = start + limit - 1
        if trigger >= len(slots):
            return clears
        clear = int(np.searchsorted(slots, slots[trigger] + cpr.CLEAR_CYCLES))
        if restart_after is not None and start <= restart_after < clear:
            start, restart_after = restart_after + 1, None
            continue
        if clear >= len(slots):
            return clears
        clears.append(clear)
        start = clear


@cocotb.test()
async def test_nolock_timeout(dut):
    """Without CPR lock for nolock_blocks blocks the DPLL is cleared, and a restart cancels a waiting clear.

    With the threshold at 0 the gate never switches off, so the count runs from every clear or restart.
    A cleared block reads frequency 0 and starts its DPLL from zero.
    """
    p = build_p(dut)
    setting = stated(p)
    limit = 12
    blocks = 170
    stream = acquisition_stream(p, blocks, 151, offset=0.2, snr_db=3.0)
    stream.set_cfg(0, **aid_cfg(setting, aid_thresh=0, nolock_blocks=limit))
    restart_after = 2 * (limit + cpr.CLEAR_CYCLES) + limit + 5
    slots = np.flatnonzero(stream.valid)
    stream.restart[slots[restart_after]] = 1
    expected = expected_clears(limit, slots[:blocks - 1], restart_after)
    records, _, model = await run_and_check(dut, stream)
    history = model.history
    assert len(expected) >= 3, expected
    for b in expected:
        assert history[b + 1]["freq"] == (0, 0) and history[b]["freq"] != (0, 0), \
            f"block {b}: frequency {history[b]['freq']} before and {history[b + 1]['freq']} after"
    dut._log.info("cleared blocks %s, restart after block %d", expected, restart_after)


@cocotb.test()
async def test_frequency_rail(dut):
    """With the aid at full gain the frequency overshoots past +/-1/(8T) and is held near it.

    The stored frequency enters every update clamped to the limit, so a value beyond it is at most one
    integral step and one aid increment out, and the next update starts from the limit itself.
    """
    p = build_p(dut)
    setting = stated(p)
    for sign in (1, -1):
        stream = acquisition_stream(p, 60, 171 + sign, offset=0.1 * sign, snr_db=20.0)
        stream.set_cfg(0, **aid_cfg(setting, aid_shift=0, aid_thresh=0))
        records, _, model = await run_and_check(dut, stream)
        freqs = [int(cpr.signed(h["freq"][0], 16)) for h in model.history]
        dut._log.info("offset %+.1f/T: frequency %s", 0.1 * sign, freqs[:20])
        beyond = [b for b, f in enumerate(freqs) if f * sign >= RAIL]
        assert beyond, f"the model never reached the rail: {freqs}"
        assert max(abs(f) for f in freqs) < 2 * RAIL, f"the frequency ran far past the rail: {freqs}"
        after = [freqs[b + 1] * sign for b in beyond if b + 1 < len(freqs)]
        assert all(f > 0 for f in after), f"a frequency beyond the rail was followed by a wrap: {freqs}"


@cocotb.test()
async def test_epoch_during_acquisition(dut):
    """A commit while the aid pulls in keeps the frequency and the gate, and its own gain applies at once.

    The new epoch changes Kp and the aid gain. The frequency must carry on from the old epoch's value
    and the gate must stay on, as the commit touches no state.
    """
    p = build_p(dut)
    setting = stated(p)
    stream = acquisition_stream(p, 90, 161)
    stream.set_cfg(0, **aid_cfg(setting))
    cut = int(np.flatnonzero(stream.valid)[40])
    stream.commit(cut, **aid_cfg(setting, kp_shift=setting.kp_shift + 1, aid_shift=cpr.AID_SHIFT_DEFAULT + 1))
    records, _, model = await run_and_check(dut, stream)
    history = model.history
    b = block_of(stream, cut)
    dut._log.info("commit at block %d: model state before %s, after %s", b, history[b], history[b + 1])
    assert all(history[b]["aid"]) and all(history[b]["freq"]), \
        f"the commit should land in acquisition, model state {history[b]}"
    assert all(history[b + 1]["aid"]) and all(history[b + 1]["freq"]), \
        f"the first block of the new epoch cleared state: {history[b + 1]}"
