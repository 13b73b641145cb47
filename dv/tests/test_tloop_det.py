import cocotb
import numpy as np

from chan.channel import ChannelConfig, principal_states
from chan.channel import run as channel_run
from model import float_chain
from model.tloop import Tloop, TloopConfig, detector_det, detector_output, gardner
from test_timing import (LOCK_TARGET_SYMBOLS, Record, Stimulus, build_p, channel_stimulus, check_eb_invariants,
                         check_ebuf, check_interp, check_timing, check_tloop, drive, eb_complex, model_group, reset,
                         timing_report)

SCURVE_OFFSETS = 8  # forced sampling offsets over half a symbol, each giving two points
SCURVE_SYMBOLS = 3072  # ADC clocks times P per offset
# The far end is one symbol slow per offset, so that the repeated stretch of channel keeps its timing
SCURVE_PPM = 1e6 / SCURVE_SYMBOLS
SCURVE_STATES = (0.0, 45.0)  # principal states on X and Y, then at 45 degrees
HARMONICS = 3  # harmonics of the symbol rate in the S-curve fit
COLLAPSE = 0.15  # trace-form slope at half a symbol of DGD, at most this share of its slope at zero DGD
ZERO_TOLERANCE = 0.03  # symbols between the zero crossings of the bit-true and float S-curves


def nco_step(ppm):
    """Forced NCO step excess that follows a far end ppm slow, in units of 2^-24 input samples."""
    eps = ppm * 1e-6
    return round(eps / (1 - eps) * (1 << 24))


# S-CURVE
def scurve_stimulus(p, dgd, seed):
    """One channel run per state of polarization, the NCO forced through the offsets.

    Every offset sees the same stretch of the channel, repeated, so that the pattern noise of the data is
    common to all points of a curve and leaves its shape alone.
    """
    length = SCURVE_SYMBOLS // p
    segment = SCURVE_OFFSETS * length
    cycles = segment * len(SCURVE_STATES)
    stim = Stimulus(p, cycles, TloopConfig.recommended(p, "det"))
    taus = []
    for k, angle in enumerate(SCURVE_STATES):
        chan = channel_run(ChannelConfig(p=p, spacing=None, ppm=SCURVE_PPM, snr_db=None, dgd=dgd,
                                         psp=principal_states(angle)), length, seed + k)
        rows = slice(k * segment, (k + 1) * segment)
        stim.x[rows] = np.tile(4 * (chan.lanes["xi"] + 1j * chan.lanes["xq"]), (SCURVE_OFFSETS, 1))
        stim.y[rows] = np.tile(4 * (chan.lanes["yi"] + 1j * chan.lanes["yq"]), (SCURVE_OFFSETS, 1))
        taus.append(np.tile(chan.tau, SCURVE_OFFSETS))
    stim.tau = np.concatenate(taus)
    stim.mixed = True
    stim.force[:] = True
    stim.delta[:] = nco_step(SCURVE_PPM)

    # Each load puts output 0 of the next block the wanted fraction of a symbol after a symbol centre. The
    # offsets span half a symbol, because the EB parity and the second cut add the other half.
    step = 0.5 * (1 - SCURVE_PPM * 1e-6)
    for n in range(SCURVE_OFFSETS * len(SCURVE_STATES)):
        at = n * length + 1
        target = (n % SCURVE_OFFSETS) / (2 * SCURVE_OFFSETS) - 0.5
        samples = ((target - stim.tau[(at + 1) * 2 * p]) % 1.0) / step
        stim.load[at] = True
        stim.phase[at] = int(round(samples * (1 << 24))) % (1 << 25)
    return stim


def runs_of_blocks(rec, rows):
    """Valid EB blocks in the rows, split where the sample positions jump (a load); a block holding a jump
    is left out.
    """
    runs, current, last = [], [], None
    for c in rows:
        position = rec.eb_position[c]
        if not rec.eb_valid[c] or np.isnan(position).any():
            continue
        steps = np.diff(position)
        step = np.median(steps)
        if np.ptp(steps) > 0.01 or (last is not None and abs(position[0] - last - step) > 0.01):
            runs.append(current)
            current = []
            last = None
            if np.ptp(steps) > 0.01:
                continue
        current.append(c)
        last = position[-1]
    runs.append(current)
    return [run for run in runs if len(run) >= 3]


def scurves(stim, rec, rows):
    """Mean detector output per timing offset, for the model's trace and determinant forms and the float twin's.

    The EB blocks of a run of one forced offset are joined and cut again at both parities, so every load
    gives two points half a symbol apart whatever the EB parity it met. The first block of each cut only
    supplies the detector history.
    """
    p = stim.p
    ep = 2 * p
    index = np.arange(len(stim.tau))
    float_cfg = {form: float_chain.FloatConfig(p=p, ted_form=form) for form in ("trace", "det")}
    points = {}
    for run in runs_of_blocks(rec, rows):
        data = np.concatenate([rec.eb_data[c] for c in run], axis=1)
        where = np.concatenate([rec.eb_position[c] for c in run])
        stream = np.stack([data[0] + 1j * data[1], data[2] + 1j * data[3]])
        for first in (0, 1):
            blocks = (stream.shape[1] - first) // ep
            for b in range(1, blocks):
                at = first + b * ep
                x, y = stream[0, at:at + ep], stream[1, at:at + ep]
                history = (stream[0, at - 2:at], stream[1, at - 2:at])
                tau = np.interp(where[at:at + ep:2], index, stim.tau)
                key = round(np.mean(tau - np.round(tau)) * 2 * SCURVE_OFFSETS) / (2 * SCURVE_OFFSETS)
                key = ((key + 0.5) % 1.0) - 0.5
                block = np.stack([x, y])
                values = (gardner(x, y, history, p)[0], detector_output(detector_det(x, y, history, p)),
                          float_chain.timing_error(block, float_cfg["trace"]),
                          float_chain.timing_error(block, float_cfg["det"]))
                for k, value in enumerate(values):
                    points.setdefault(key, [[], [], [], []])[k].append(value)
    taus = np.array(sorted(points))
    curves = np.array([[np.mean(points[t][k]) for t in taus] for k in range(4)])
    return taus, curves


def slope_and_zero(taus, curve):
    """Slope at zero offset and the restoring zero crossing nearest it, from a fit of the first harmonics.

    The fit uses every offset, which averages the pattern noise of the few blocks behind each point.
    """
    basis = [np.ones_like(taus)]
    for h in range(1, HARMONICS + 1):
        basis += [np.sin(2 * np.pi * h * taus), np.cos(2 * np.pi * h * taus)]
    coef = np.linalg.lstsq(np.stack(basis, axis=1), curve, rcond=None)[0]
    sines, cosines = coef[1::2], coef[2::2]
    h = np.arange(1, HARMONICS + 1)

    def fitted(t):
        return coef[0] + np.sum(sines * np.sin(2 * np.pi * h * t) + cosines * np.cos(2 * np.pi * h * t))

    slope = float(np.sum(2 * np.pi * h * sines))
    grid = np.linspace(-0.25, 0.25, 501)
    values = np.array([fitted(t) for t in grid])
    falls = np.flatnonzero((values[:-1] > 0) & (values[1:] <= 0))
    zero = float(grid[falls[np.argmin(np.abs(grid[falls]))]]) if falls.size else np.nan
    return slope, zero


async def scurve_run(dut, dgd, seed):
    p = build_p(dut)
    stim = scurve_stimulus(p, dgd, seed)
    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    segment = SCURVE_OFFSETS * SCURVE_SYMBOLS // p
    result = {}
    for k, angle in enumerate(SCURVE_STATES):
        rows = set(range(k * segment, (k + 1) * segment))
        taus, curves = scurves(stim, rec, rows)
        fits = [slope_and_zero(taus, curve) for curve in curves]
        result[angle] = (taus, curves, fits)
        names = ("model trace", "model det", "float trace", "float det")
        dut._log.info("DGD %g, states at %g degrees: %s", dgd, angle,
                      ", ".join(f"{n} slope {f[0]:.4g} zero {f[1]:+.3f}" for n, f in zip(names, fits)))
    return result


def check_det_restoring(result, dgd):
    """Every state: the determinant form's S-curves have a restoring slope and agree on the zero crossing."""
    for angle, (_, _, fits) in result.items():
        (_, _), (det_slope, det_zero), (_, _), (float_slope, float_zero) = fits
        label = f"DGD {dgd:g}, states at {angle:g} degrees"
        assert det_slope < 0 and float_slope < 0, f"{label}: determinant form not restoring ({det_slope:.4g})"
        assert not np.isnan(det_zero), f"{label}: no restoring zero crossing within a quarter symbol"
        assert abs(det_zero) < ZERO_TOLERANCE, f"{label}: determinant form settles {det_zero:+.3f} symbol off"
        assert abs(det_zero - float_zero) < ZERO_TOLERANCE, \
            f"{label}: zero crossing {det_zero:+.3f}, float twin {float_zero:+.3f}"


def relative_slopes(result, reference):
    """Slopes of every curve relative to the same curve's slope at zero DGD."""
    return {angle: [fit[0] / ref[0] for fit, ref in zip(fits, reference[angle][2])]
            for angle, (_, _, fits) in result.items()}


@cocotb.test()
async def test_scurve(dut):
    """S-curves at DGD 0, 0.25, 0.5 and 7.5 symbols, the states on X and Y and at 45 degrees."""
    results = {}
    for n, dgd in enumerate((0.0, 0.25, 0.5, 7.5)):
        results[dgd] = await scurve_run(dut, dgd, 9100 + 10 * n)
        check_det_restoring(results[dgd], dgd)

    # the determinant form keeps its slope where the trace form loses it, in the model as in the twin
    p = build_p(dut)
    for angle, (_, _, fits) in results[0.0].items():
        ratio = fits[1][0] / fits[0][0]
        dut._log.info("P=%d, states at %g degrees: determinant slope %.3f of the trace slope at zero DGD "
                      "(float twin %.3f)", p, angle, ratio, fits[3][0] / fits[2][0])
    for dgd in (0.25, 0.5, 7.5):
        for angle, rel in relative_slopes(results[dgd], results[0.0]).items():
            dut._log.info("DGD %g, %g degrees: slopes relative to DGD 0, model trace %.3f det %.3f, "
                          "float trace %.3f det %.3f", dgd, angle, *rel)
    for angle, rel in relative_slopes(results[0.5], results[0.0]).items():
        assert abs(rel[0]) < COLLAPSE and abs(rel[2]) < COLLAPSE, \
            f"trace form at DGD 0.5, {angle:g} degrees: slope {rel[0]:.3f} of its zero-DGD slope (float {rel[2]:.3f})"
        assert rel[1] > 0.5 and rel[3] > 0.5, \
            f"determinant form at DGD 0.5, {angle:g} degrees: slope {rel[1]:.3f} of its zero-DGD slope"


# WINDOWS AFTER A RESET
def window(stim, rec, start, end=None):
    """Stimulus and record of cycles start to end, as if the run began at start."""
    p = stim.p
    end = stim.cycles if end is None else end
    part = Stimulus(p, end - start, stim.cfg[start])
    for name, value in vars(stim).items():
        if isinstance(value, np.ndarray) and value.shape[:1] == (stim.cycles,):
            setattr(part, name, value[start:end].copy())
    part.cfg = stim.cfg[start:end]
    part.tau = stim.tau[start * 2 * p:]
    part.symbols, part.mixed = stim.symbols, stim.mixed
    part.either_parity = bool(part.cfg[0].ted_det)
    rest = Record(p, end - start)
    for name, value in vars(rec).items():
        setattr(rest, name, value[start:end].copy())
    rest.eb_position -= start * 2 * p
    return part, rest


def check_status(dut, stim, rec):
    """lock, lock_metric and acq_restart against the loop model on the recorded EB stream."""
    tloop = Tloop(stim.p)
    bad = []
    for c in range(stim.cycles):
        out = tloop.output()
        got = (bool(rec.lock[c]), int(rec.metric[c]), bool(rec.acq_restart[c]))
        want = (out["lock"], out["lock_metric"], out["acq_restart"])
        if got != want:
            bad.append(f"cycle {c}: lock/lock_metric/acq_restart {got}, expected {want}")
        tloop.step(stim.x[c], stim.y[c], stim.valid[c], stim.epoch[c], eb_complex(rec.eb_data[c], 0),
                   eb_complex(rec.eb_data[c], 1), rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c],
                   stim.restart[c], stim.cfg[c], int(stim.centroid[c]), bool(stim.centroid_valid[c]),
                   int(stim.centroid_y[c]), bool(stim.centroid_joint[c]))
    for line in bad[:6]:
        dut._log.error("status: %s", line)
    assert not bad, f"lock or acq_restart differs from the model in {len(bad)} cycles"


def check_all(dut, stim, rec):
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    check_status(dut, stim, rec)


def check_in_reset(rec, cycles):
    """Every output of the group at its reset value in the given cycles, the first one excepted."""
    for c in cycles[1:]:
        assert not rec.ip_valid[c] and not rec.eb_valid[c], f"valid output in reset, cycle {c}"
        assert rec.delta[c] == 0 and not rec.load[c] and rec.freq[c] == 0, f"NCO controls not reset in cycle {c}"
        assert not rec.lock[c] and not rec.acq_done[c] and not rec.acq_restart[c] and rec.metric[c] == 65535, \
            f"status not reset in cycle {c}"
        assert rec.fill[c] == rec.wr[c] == rec.rd[c] == 0, f"EB counters not reset in cycle {c}"


def form_cfg(p, form):
    return TloopConfig.recommended(p, form)


# EITHER PARITY
PARITY_PPM = 300
PARITY_SEED = 4


@cocotb.test()
async def test_parity_half_symbol_off(dut):
    """Determinant form, no DGD: a preload moved by half a symbol locks at the other parity, no sample lost."""
    p = build_p(dut)
    cycles = 900 if p == 32 else 500
    stim = channel_stimulus(p, cycles, PARITY_PPM, PARITY_SEED, cfg=form_cfg(p, "det"))
    solved = model_group(stim)
    as_solved = timing_report(stim, solved)
    pulse = int(np.flatnonzero(solved.load)[0])
    dut._log.info("model: preload in cycle %d, d0 %d, position %#x, centres on %s positions", pulse,
                  solved.delta[pulse], solved.phase[pulse], "odd" if as_solved["parity"] else "even")

    # One input sample later is half a symbol
    stim.force[pulse] = True
    stim.delta[pulse] = solved.delta[pulse]
    stim.load[pulse] = True
    stim.phase[pulse] = (int(solved.phase[pulse]) + (1 << 24)) % (1 << 25)
    await reset(dut)
    rec = await drive(dut, stim)
    check_all(dut, stim, rec)
    moved = check_timing(dut, stim, rec, "preload half a symbol off")
    assert moved["parity"] != as_solved["parity"], "the loop went back to the parity of the solved preload"


# RESET
async def reset_run(dut, form, dgd, psp, reset_at, reset_cycles, cycles, seed):
    """Closed loop with rst_ni low for reset_cycles from reset_at; the run from the release is checked
    against fresh models, and its first cycle carries a valid block on both streams."""
    p = build_p(dut)
    stim = channel_stimulus(p, cycles, 300, seed, cfg=form_cfg(p, form), dgd=dgd, psp=psp)
    stim.reset[reset_at:reset_at + reset_cycles] = True
    await reset(dut)
    rec = await drive(dut, stim)
    release = reset_at + reset_cycles
    if reset_at:
        check_all(dut, *window(stim, rec, 0, reset_at))
    check_in_reset(rec, range(reset_at, release))
    after, after_rec = window(stim, rec, release)
    check_all(dut, after, after_rec)
    pulses = np.flatnonzero(after_rec.load)
    check_eb_invariants(dut, after, after_rec, armed_from=pulses[-1] + 40 if pulses.size else None)
    return check_timing(dut, after, after_rec, f"{form} form, from the release of rst_ni")


@cocotb.test()
async def test_reset_alone_trace(dut):
    """Reset held with the streams running, then released into traffic: trace form."""
    p = build_p(dut)
    await reset_run(dut, "trace", 0.0, None, 0, 20, 900 if p == 32 else 500, 9301)


@cocotb.test()
async def test_reset_alone_det(dut):
    """The same in the determinant form at DGD 0.5, the states at 45 degrees."""
    p = build_p(dut)
    await reset_run(dut, "det", 0.5, 45.0, 0, 20, 900 if p == 32 else 500, 9302)


@cocotb.test()
async def test_reset_mid_traffic_trace(dut):
    """rst_ni low for 3 cycles after lock: everything returns to reset and acquires again."""
    p = build_p(dut)
    at = 600 if p == 32 else 350
    await reset_run(dut, "trace", 0.0, None, at, 3, at + (700 if p == 32 else 350), 9303)


@cocotb.test()
async def test_reset_mid_traffic_det(dut):
    p = build_p(dut)
    at = 600 if p == 32 else 350
    await reset_run(dut, "det", 0.5, 45.0, at, 3, at + (700 if p == 32 else 350), 9304)


# FORM CHANGE
@cocotb.test()
async def test_form_change_by_commit(dut):
    """Trace form to determinant form and back by epoch, each after lock: one restart per change, then lock."""
    p = build_p(dut)
    stretch = 700 if p == 32 else 400
    cycles = 3 * stretch
    stim = channel_stimulus(p, cycles, 300, 9305, cfg=form_cfg(p, "trace"))
    forms = ["trace"] * stretch + ["det"] * stretch + ["trace"] * stretch
    stim.cfg = [form_cfg(p, form) for form in forms]
    stim.epoch[stretch:2 * stretch] = 1
    await reset(dut)
    rec = await drive(dut, stim)
    check_all(dut, stim, rec)

    # the reload of the new epoch is the first valid CD block of it, every CD block being valid
    restarts = np.flatnonzero(rec.acq_restart)
    dut._log.info("acq_restart in cycles %s, lock rises in %s", restarts.tolist(),
                  (np.flatnonzero(rec.lock[1:] & ~rec.lock[:-1]) + 1).tolist())
    assert restarts.tolist() == [stretch + 1, 2 * stretch + 1], f"restarts in cycles {restarts.tolist()}"
    for start, end in ((0, stretch + 1), (stretch + 1, 2 * stretch + 1), (2 * stretch + 1, cycles)):
        part, part_rec = window(stim, rec, start, end)
        label = f"{forms[start]} form from cycle {start}"
        assert part_rec.lock[-1], f"{label}: not locked at the end of its stretch"
        check_timing(dut, part, part_rec, label)
