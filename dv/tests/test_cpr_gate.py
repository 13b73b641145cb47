import cocotb
import numpy as np

from model import chain, cpr, cpr_targets, dpll_float
from test_cpr import ERR_DD, LAT, SYM_W, Stream, build_p, cfg, compare, run_stream, unpack_cplx
from test_cpr_aid import IMPULSE_ANGLE, RAIL, Recorder, aid_cfg, quiet_lanes, run_and_check

MOD_QPSK = 0
step_phase = cpr_targets.step_phase


# STIMULUS
def stream_of(p, blocks, seed, pols, mod=MOD_QPSK):
    """A stream with the given symbols on X and Y (complex, unit power) and EB-like idles."""
    rng = np.random.default_rng(seed)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid)
    slots = np.flatnonzero(stream.valid)
    for data, sym in zip((stream.x, stream.y), pols):
        re, im = chain.to_fixed(sym[:blocks * p])
        data[0, slots] = re.reshape(blocks, p)
        data[1, slots] = im.reshape(blocks, p)
    stream.ph0[:] = 0
    stream.dw[:] = 0
    stream.mode[stream.valid] = ERR_DD
    stream.mod[:] = mod
    return stream


def carrier_symbols(rng, count, phase, snr_db=None, mod="qpsk"):
    sym, _, _ = chain.tx_stream(rng, count, mod=mod)
    return chain.awgn(sym[0] * np.exp(1j * phase), rng, snr_db)


def history_of(model, name, pol):
    return [h[name][pol] for h in model.history[1:]]


# RANDOM ERRORS AT THE SHIFT LIMITS
SHIFT_CORNERS = ((0, 0), (31, 15), (0, 15), (31, 0))  # (ki_shift, aid_shift)


@cocotb.test()
async def test_random_errors_shift_limits(dut):
    """Random lane errors at the smallest and largest Ki and aid shifts, l = 1 and l = 2, bit-exact.

    Uniform random symbol angles give lane errors over the whole quarter turn, so every bit of the
    integral pair and the frequency is exercised. Ki = 1 drives the frequency onto the clamp within a
    few blocks. The gate is held open so the aid increment enters every block.
    """
    p = build_p(dut)
    per_corner = 40 if p == 32 else 24
    blocks = per_corner * len(SHIFT_CORNERS) * 2
    rng = np.random.default_rng(181)
    pols = [np.exp(2j * np.pi * rng.random(blocks * p)) * rng.uniform(0.5, 1.2, blocks * p) for _ in range(2)]
    stream = stream_of(p, blocks, 182, pols)
    slots = np.flatnonzero(stream.valid)
    own_l2 = 0 if p == 32 else 1
    kp = 5 if p == 32 else 6
    corner = 0
    for l2 in (own_l2, 1 - own_l2):
        for ki, aid_shift in SHIFT_CORNERS:
            settings = aid_cfg(None, kp_shift=kp, ki_shift=ki, l2=l2, aid_shift=aid_shift, aid_thresh=0,
                               aid_count=1)
            cycle = int(slots[corner * per_corner])
            if corner == 0:
                stream.set_cfg(0, **settings)
            else:
                stream.commit(cycle, **settings)
            corner += 1
    stream.restart[int(slots[5 * per_corner + per_corner // 2])] = 1
    records, results, model = await run_and_check(dut, stream)
    freqs = [int(cpr.signed(f, 16)) for pol in range(2) for f in history_of(model, "freq", pol)]
    assert max(abs(f) for f in freqs) >= RAIL, "the random run never reached the frequency limit"
    dut._log.info("P = %d: %d blocks bit-exact over %d shift corners, |freq| up to %d", p, len(results),
                  len(SHIFT_CORNERS) * 2, max(abs(f) for f in freqs))


# INTEGRAL IMPULSE
def impulse_run(p, kp, ki, l2, blocks, at, seed):
    rng = np.random.default_rng(seed)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid, snr_db=None)
    for b, t in enumerate(np.flatnonzero(stream.valid)):
        re, im = quiet_lanes(p, IMPULSE_ANGLE if b == at else 0.0)
        for data in (stream.x, stream.y):
            data[0, t], data[1, t] = re, im
    stream.ph0[:] = 0
    stream.dw[:] = 0
    stream.mode[stream.valid] = ERR_DD
    stream.set_cfg(0, **cfg(vv_en=0, kp_shift=kp, ki_shift=ki, l2=l2, aid_en=0, aid_thresh=0))
    return stream


class PhaseRecorder(Recorder):
    """Keeps psi and the block frequency u of X before every block."""

    def block(self, *args, **kwargs):
        pol = self.pols[0]
        before = (pol.psi, pol.f_hist[0])
        result = super().block(*args, **kwargs)
        self.history[-1]["start"] = before[0]
        self.history[-1]["u"] = pol.f_hist[0] % pol.wrap
        return result


def output_angles(records, stream, blocks):
    angles = []
    for t in np.flatnonzero(stream.valid)[:blocks]:
        re, im = unpack_cplx(records[t + LAT]["x_o"], SYM_W, stream.p)
        angles.append(np.angle(stream.x[0, t] + 1j * stream.x[1, t]) - np.angle(re + 1j * im))
    return np.array(angles)


@cocotb.test()
async def test_impulse_start_and_ramp(dut):
    """An integral impulse moves the start phase and every lane's ramp in the same block.

    Two runs differ only in Ki. With l = 1 the impulse's integral sum D(b) enters u(b+1): block b + 1
    turns lane m by m * du and its start-phase sum carries P * du into block b + 2, so the phase
    difference between the runs is one unbroken ramp across the block edge. The unit is bit-exact
    with the model on both runs, the model's start phase and block frequency are checked exactly,
    and the unit's output angles are checked against the floating-point loop.
    """
    p = build_p(dut)
    kp = 5 if p == 32 else 7
    at, blocks = 6, 16
    for l2 in (0, 1):
        runs = []
        for ki in (4, 31):
            stream = impulse_run(p, kp, ki, l2, blocks, at, 191)
            records = await run_stream(dut, stream)
            compare(dut, stream, records, include_last=True)
            _, model = stream.expected(True, PhaseRecorder(p))
            runs.append((stream, records, model))
        hist = [[h for h in run[2].history[1:]] for run in runs]
        first = at + 1 + l2
        frac = runs[0][2].pols[0].frac
        wrap = runs[0][2].pols[0].wrap
        du = (hist[0][first]["u"] - hist[1][first]["u"]) % wrap
        for b in range(first + 1):
            assert hist[0][b]["start"] == hist[1][b]["start"], f"l = {l2 + 1}: start phase of block {b} moved"
        for b in range(first):
            assert hist[0][b]["u"] == hist[1][b]["u"], f"l = {l2 + 1}: block frequency of block {b} moved"
        assert du != 0, f"l = {l2 + 1}: the impulse never reached u({first})"
        moved = (hist[0][first + 1]["start"] - hist[1][first + 1]["start"]) % wrap
        assert moved == (p * du) % wrap, \
            f"l = {l2 + 1}: start phase of block {first + 1} moved by {moved}, expected P * du = {p * du % wrap}"

        # the unit's output phases against the floating-point loop
        angles = [output_angles(run[1], run[0], blocks) for run in runs]
        got = np.angle(np.exp(1j * (angles[0] - angles[1])))
        # the float loops take the unit's own symbol angles, on which the quiet lanes cancel exactly
        slots = np.flatnonzero(runs[0][0].valid)[:blocks]
        theta = [cpr.cordic_angle(run[0].x[0][slots], run[0].x[1][slots]).ravel() * (2 * np.pi / 2 ** 16)
                 for run in runs]
        scale = p / 2.0 ** cpr.loop_bits(p)[0]
        float_phase = [dpll_float.parallel_dpll(theta[0], p, 2.0 ** -kp, 2.0 ** -ki * scale, l=l2 + 1, ramp_lag=3)
                       for ki in (4, 31)]
        want = np.angle(np.exp(1j * (float_phase[0] - float_phase[1]))).reshape(blocks, p)
        du_float = want[first, 1] - want[first, 0]
        ramp = want[first] - want[first, 0]
        assert np.allclose(ramp, np.arange(p) * du_float, atol=1e-9), "float loop: block is not a pure ramp"
        error = np.max(np.abs(got[first:first + 2] - want[first:first + 2]))
        dut._log.info("P = %d, l = %d: du = %.5f rad per symbol (unit %.5f), start phase of block %d moved "
                      "%.4f rad, largest difference to the float loop %.4f rad", p, l2 + 1, du_float,
                      du * 2 * np.pi / 2.0 ** (16 + frac), first + 1, want[first + 1, 0], error)
        assert abs(got[first, 0]) < 0.01 and abs(got[first - 1]).max() < 0.01, \
            f"l = {l2 + 1}: the output moved before block {first} or at its lane 0"
        assert error < 0.02, f"l = {l2 + 1}: output phase differs from the float loop by {error:.4f} rad"


# FREQUENCY LIMIT WITH A RESTART AND A NO-LOCK CLEAR ON ONE BLOCK
@cocotb.test()
async def test_clamp_restart_and_clear(dut):
    """X is driven to +1/(8T) and Y to -1/(8T) by the aid at full gain; the block that the no-lock
    clear marks also takes a restart and a pilot-loss re-arm.

    The frequency may pass the limit by one step and one aid increment and never wraps. The marked
    block starts both polarizations from zero, and both reach their limits again.
    """
    p = build_p(dut)
    setting = cpr_targets.STATED if p == 32 else cpr_targets.LARGE
    limit = 24
    blocks = 120
    rng = np.random.default_rng(201)
    count = blocks * p
    pols = [carrier_symbols(rng, count, step_phase(count, p, 0.0, 0, offset=sign * 0.11), 20.0)
            for sign in (1, -1)]
    stream = stream_of(p, blocks, 202, pols)
    stream.set_cfg(0, **aid_cfg(setting, aid_shift=0, aid_thresh=0, nolock_blocks=limit))
    slots = np.flatnonzero(stream.valid)
    request = limit - 1  # first block whose count reaches the limit
    marked = int(np.searchsorted(slots, slots[request] + cpr.CLEAR_CYCLES))
    stream.restart[slots[marked] - 1] = 1
    stream.pilot_lock[:slots[marked] - 1] = 1
    records, _, model = await run_and_check(dut, stream)
    bound = 2 * RAIL + (1 << 12)
    for pol, sign in enumerate((1, -1)):
        freqs = [int(cpr.signed(f, 16)) for f in history_of(model, "freq", pol)]
        before, after = freqs[:marked], freqs[marked + 1:]
        dut._log.info("pol %d: frequency %s .. %s | %s .. %s", pol, before[:4], before[-3:], freqs[marked:marked + 3],
                      after[-3:])
        assert max(f * sign for f in before) >= RAIL, f"pol {pol}: the limit was not reached before the clear"
        assert max(f * sign for f in after) >= RAIL, f"pol {pol}: the limit was not reached after the clear"
        assert all(abs(f) < bound for f in freqs), f"pol {pol}: the frequency ran past the limit or wrapped"
        assert model.history[marked + 1]["aid"][pol] == 1
    assert model.restarts and model.restarts[0][0] == marked, f"restart after block {model.restarts}"


# GATE AFTER LOCK
def gate_cfg(p, setting, **overrides):
    base = aid_cfg(setting, reopen_thresh=cpr.REOPEN_THRESH_DEFAULT[p], reopen_shift=cpr.REOPEN_SHIFT_DEFAULT,
                   reopen_count=cpr.REOPEN_COUNT_DEFAULT, nolock_blocks=0)
    base.update(overrides)
    return base


def reset_setting(p):
    return cpr_targets.RESET[p]


@cocotb.test()
async def test_capture_relock_no_reopen(dut):
    """Capture from +0.1/T (X) and -0.1/T (Y) at the SNR of BER 1e-3, then a restart and a capture again.

    The slow average and the reopen count start from zero at every close, so the pull-in's residual
    never reaches the reopen rule: after each close the lock stays set. The gate runs at its reset
    values, so the unit is bit-exact with the model on the settings of its long runs (make cpr-gate).
    """
    p = build_p(dut)
    setting = reset_setting(p)
    blocks = 700 if p == 32 else 360
    rng = np.random.default_rng(211)
    count = blocks * p
    snr = cpr_targets.BER_SNR_DB["qpsk"]
    pols = [carrier_symbols(rng, count, step_phase(count, p, 0.0, 0, offset=sign * 0.1), snr) for sign in (1, -1)]
    stream = stream_of(p, blocks, 212, pols)
    stream.set_cfg(0, **gate_cfg(p, setting))
    slots = np.flatnonzero(stream.valid)
    cut = blocks // 2
    stream.restart[slots[cut]] = 1
    records, _, model = await run_and_check(dut, stream)
    for pol in range(2):
        locks = history_of(model, "lock", pol)
        for start, end in ((0, cut + 1), (cut + 1, blocks)):
            part = locks[start:end]
            assert True in part, f"pol {pol}: no lock in blocks {start} to {end}"
            first = part.index(True)
            changes = sum(a != b for a, b in zip(part[first:], part[first + 1:]))
            dut._log.info("pol %d, blocks %d to %d: lock at block %d, changes after it %d", pol, start, end,
                          start + first, changes)
            assert changes == 0, f"pol {pol}: the gate reopened {changes} times after lock"


@cocotb.test()
async def test_step_beyond_reach_reopens(dut):
    """A frequency step just beyond the plain loop's reach after lock reopens the gate and the loop relocks.

    The run uses a short slow average and reopen count so that it fits a unit test. The step is the
    measured reach of the build plus a margin; the step within the reach must not reopen the gate.
    """
    p = build_p(dut)
    setting = reset_setting(p)
    blocks = 900 if p == 32 else 700
    at = 150
    rng = np.random.default_rng(221)
    count = blocks * p
    reach = cpr_targets.REACH[p]
    steps = (reach * 1.25, reach * 0.5)
    pols = [carrier_symbols(rng, count, step_phase(count, p, step, at), 16.0) for step in steps]
    stream = stream_of(p, blocks, 222, pols)
    stream.set_cfg(0, **gate_cfg(p, setting, reopen_shift=5, reopen_count=32))
    records, _, model = await run_and_check(dut, stream)
    frac = model.pols[0].frac
    for pol, step in enumerate(steps):
        locks = history_of(model, "lock", pol)
        assert locks[at - 1], f"pol {pol}: not locked before the step"
        after = locks[at:]
        reopened = False in after
        final = model.pols[pol].stat_freq / 2.0 ** (16 + frac)
        dut._log.info("pol %d: step %.5f/T, reopened %s, lock at the end %s, frequency %.5f/T", pol, step,
                      reopened, after[-1], final)
        if pol == 0:
            assert reopened, f"step {step:.5f}/T beyond the reach did not reopen the gate"
            assert after[-1] and abs(final - step) < 0.1 * step, "the loop did not relock on the step"
        else:
            assert not reopened, f"step {step:.5f}/T within the reach reopened the gate"


@cocotb.test()
async def test_pilot_loss_rearm(dut):
    """A pilot lock fall re-arms the aid of its polarization only, and the aid pulls in the step.

    After lock X takes a step beyond the reach with reopening disabled, so only the re-arm can open the
    gate. The fall of pilot_lock_i[0] marks the first block entering two cycles later; the frequency is
    kept through the re-arm. A fall on Y, whose gate is on, changes nothing.
    """
    p = build_p(dut)
    setting = reset_setting(p)
    blocks = 700 if p == 32 else 500
    at = 150
    rng = np.random.default_rng(231)
    count = blocks * p
    step = cpr_targets.REACH[p] * 1.25
    pols = [carrier_symbols(rng, count, step_phase(count, p, step, at), 16.0),
            carrier_symbols(rng, count, step_phase(count, p, 0.0, 0, offset=0.05), 16.0)]
    stream = stream_of(p, blocks, 232, pols)
    stream.set_cfg(0, **gate_cfg(p, setting, reopen_thresh=0))
    slots = np.flatnonzero(stream.valid)
    fall = int(slots[at + 60]) + 1
    stream.pilot_lock[:fall, 0] = 1
    stream.pilot_lock[:int(slots[3]), 1] = 1
    records, _, model = await run_and_check(dut, stream)
    marked = int(np.searchsorted(slots, fall + cpr.REARM_CYCLES))
    locks = history_of(model, "lock", 0)
    freqs = [int(cpr.signed(f, 16)) for f in history_of(model, "freq", 0)]
    dut._log.info("X: lock before the re-arm block %s, after %s; frequency %d then %d, final %d", locks[marked - 1],
                  locks[marked], freqs[marked - 1], freqs[marked], freqs[-1])
    assert locks[marked - 1] and not locks[marked], "the re-arm did not open the gate on its block"
    assert not any(not v for v in locks[at - 5:marked]), "the gate opened before the re-arm"
    assert abs(freqs[marked] - freqs[marked - 1]) < 64, "the re-arm cleared the frequency"
    assert locks[-1] and abs(freqs[-1] / 2 ** 16 - step) < 0.1 * step, "the aid did not pull in the step"
