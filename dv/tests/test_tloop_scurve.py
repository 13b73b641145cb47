import cocotb
import numpy as np

from chan.channel import ChannelConfig, principal_states
from chan.channel import run as channel_run
from model import float_chain
from model.tloop import TloopConfig, detector_det, detector_output, gardner
from test_timing import Stimulus, build_p, drive, reset
from test_tloop_det import check_all

SCURVE_OFFSETS = 8  # forced sampling offsets over half a symbol, each giving two points
SCURVE_SYMBOLS = 2048  # symbols per offset, rounded down to whole ADC clocks
SCURVE_STATES = (0.0, 45.0)  # principal states on X and Y, then at 45 degrees
HARMONICS = 3  # harmonics of the symbol rate in the S-curve fit
COLLAPSE = 0.15  # trace-form slope at half a symbol of DGD, at most this share of its slope at zero DGD
ZERO_TOLERANCE = 0.03  # symbols between the zero crossings of the bit-true and float S-curves


def scurve_ppm(p):
    """The far end is one symbol slow per offset, so that the repeated stretch of channel keeps its timing."""
    return 1e6 / (SCURVE_SYMBOLS // p * p)


def nco_step(ppm):
    """Forced NCO step excess that follows a far end ppm slow, in units of 2^-24 input samples."""
    eps = ppm * 1e-6
    return round(eps / (1 - eps) * (1 << 24))


# S-CURVE
def scurve_stimulus(p, channels, seed):
    """One channel run per (DGD, angle of the principal states), back to back, the NCO forced through the offsets.

    Every offset sees the same stretch of the channel, repeated, so that the pattern noise of the data is
    common to all points of a curve and leaves its shape alone.
    """
    length = SCURVE_SYMBOLS // p
    segment = SCURVE_OFFSETS * length
    ppm = scurve_ppm(p)
    stim = Stimulus(p, segment * len(channels), TloopConfig.recommended(p, "det"))
    taus = []
    for k, (dgd, angle) in enumerate(channels):
        chan = channel_run(ChannelConfig(p=p, spacing=None, ppm=ppm, snr_db=None, dgd=dgd,
                                         psp=principal_states(angle)), length, seed + k)
        rows = slice(k * segment, (k + 1) * segment)
        stim.x[rows] = np.tile(4 * (chan.lanes["xi"] + 1j * chan.lanes["xq"]), (SCURVE_OFFSETS, 1))
        stim.y[rows] = np.tile(4 * (chan.lanes["yi"] + 1j * chan.lanes["yq"]), (SCURVE_OFFSETS, 1))
        taus.append(np.tile(chan.tau, SCURVE_OFFSETS))
    stim.tau = np.concatenate(taus)
    stim.mixed = True
    stim.force[:] = True
    stim.delta[:] = nco_step(ppm)

    # Each load puts output 0 of the next block the wanted fraction of a symbol after a symbol centre. The
    # offsets span half a symbol, because the EB parity and the second cut add the other half.
    step = 0.5 * (1 - ppm * 1e-6)
    for n in range(SCURVE_OFFSETS * len(channels)):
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
                values = (gardner(x, y, history, p)[0], detector_output(detector_det(x, y, history, p), p),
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


SCURVE_CHANNELS = [(dgd, angle) for dgd in (0.0, 0.25, 0.5, 7.5) for angle in SCURVE_STATES]


async def scurve_run(dut, seed):
    """S-curves of every channel, {dgd: {angle: (offsets, curves, fits)}}, with the RTL checked on the way."""
    p = build_p(dut)
    stim = scurve_stimulus(p, SCURVE_CHANNELS, seed)
    await reset(dut)
    rec = await drive(dut, stim)
    check_all(dut, stim, rec)
    segment = SCURVE_OFFSETS * (SCURVE_SYMBOLS // p)
    names = ("model trace", "model det", "float trace", "float det")
    results = {}
    for k, (dgd, angle) in enumerate(SCURVE_CHANNELS):
        taus, curves = scurves(stim, rec, range(k * segment, (k + 1) * segment))
        fits = [slope_and_zero(taus, curve) for curve in curves]
        results.setdefault(dgd, {})[angle] = (taus, curves, fits)
        dut._log.info("DGD %g, states at %g degrees: %s", dgd, angle,
                      ", ".join(f"{n} slope {f[0]:.4g} zero {f[1]:+.3f}" for n, f in zip(names, fits)))
    return results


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
    results = await scurve_run(dut, 9100)
    for dgd, result in results.items():
        check_det_restoring(result, dgd)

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


# CHANNEL
def state_snr(dgd, psp, seed):
    """SNR in dB of the symbol centres of each transmitted polarization, rebuilt from the lanes by undoing the
    principal states' delays, against the sent symbols."""
    p = 32
    cfg = ChannelConfig(p=p, spacing=None, ppm=0.0, snr_db=None, dgd=dgd, psp=psp)
    chan = channel_run(cfg, 200, seed)
    received = np.stack([chan.lanes["xi"].ravel() + 1j * chan.lanes["xq"].ravel(),
                         chan.lanes["yi"].ravel() + 1j * chan.lanes["yq"].ravel()])
    freq = np.fft.fftfreq(received.shape[1], d=0.5)
    states = np.stack([np.fft.ifft(np.fft.fft(received[k]) * np.exp(-1j * np.pi * freq * sign * dgd))
                       for k, sign in ((0, -1), (1, 1))])
    unitary = principal_states(0.0) if psp is None else np.asarray(psp)
    sent_frame = np.linalg.inv(unitary) @ states
    centre = np.flatnonzero(np.abs(chan.tau - np.round(chan.tau)) < 1e-9)
    centre = centre[(centre > 800) & (centre < received.shape[1] - 800)]
    snr = []
    for pol in range(2):
        sent = chan.sym[pol, np.round(chan.tau[centre]).astype(np.int64)]
        got = sent_frame[pol, centre]
        gain = np.vdot(sent, got) / np.vdot(sent, sent)
        snr.append(10 * np.log10(1 / np.mean(np.abs(got / gain - sent) ** 2)))
    return snr


@cocotb.test()
async def test_channel_dgd_reach(dut):
    """The channel model's DGD up to 10 symbols, states on X and Y, at 45 degrees and at a fixed random state:
    undoing each state's half of the DGD gives the symbols back as well as at zero DGD, so the true timing phase
    is the mean of the two states."""
    rng = np.random.default_rng(9200)
    a, b = rng.normal(size=2) + 1j * rng.normal(size=2)
    norm = np.sqrt(abs(a) ** 2 + abs(b) ** 2)
    random_state = np.array([[a, -np.conj(b)], [b, np.conj(a)]]) / norm
    reference = min(state_snr(0.0, None, 9200))
    for dgd in (0.5, 7.5, 10.0):
        for name, psp in (("X and Y", None), ("45 degrees", principal_states(45.0)), ("random", random_state)):
            worst = min(state_snr(dgd, psp, 9200))
            dut._log.info("DGD %g, states %s: %.2f dB against %.2f dB at zero DGD", dgd, name, worst, reference)
            assert worst > reference - 0.2, f"DGD {dgd}, states {name}: {worst:.2f} dB, {reference:.2f} dB without"
