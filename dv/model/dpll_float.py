"""Floating-point carrier-recovery loops: the serial DPLL and the parallel DPLL.

Phases are in radians. The parallel loop follows the block structure of
svl_cpr (block-start phase, proportional prefix, integral ramp, linearised
integral error sum, frequency aid and frequency limit) without quantization.
"""
import numpy as np

QUARTER = np.pi / 2
FREQ_LIMIT = 2 * np.pi / 8  # 1/(8T), in radians per symbol
MIDDLE_HALF = np.arctan(0.5)


def wrap_quarter(v):
    """Phase error of QPSK modulation removal: (v mod pi/2) - pi/4."""
    return np.mod(v, QUARTER) - np.pi / 4


def wrap_diff(v):
    """A phase difference reduced modulo pi/2 into [-pi/4, pi/4)."""
    return np.mod(v + np.pi / 4, QUARTER) - np.pi / 4


def serial_dpll(theta, kp=0.12, ki=0.001):
    """Type-II serial DPLL on the symbol angles; returns the NCO phase per symbol."""
    psi = np.zeros(len(theta))
    prev = 0.0
    acc = 0.0
    for n, t in enumerate(theta):
        err = wrap_quarter(t - prev)
        prev = prev + kp * err + ki * acc
        acc += err
        psi[n] = prev
    return psi


class Aid:
    """Frequency aid settings.

    shift: gain 2^-shift on the block sum of wrapped lane-error differences,
      scaled by 2^-ceil(log2(P)) as the integral sum is.
    thresh: residual frequency in cycles per symbol below which a block counts
      towards closing the gate.
    count: consecutive blocks below thresh that close the gate.
    reopen_thresh: residual frequency of the slow average from which a block
      counts towards reopening the gate, 0 never.
    reopen_shift: the slow average runs over 2^reopen_shift blocks, only while
      the gate is closed, and starts from zero at every close.
    reopen_count: consecutive blocks at or above reopen_thresh that reopen it.
    lag: blocks from the measuring block to the frequency it updates.
    nolock: blocks with the aid on after which the loop state is cleared, 0 never.
    smooth: the gate compares a leaky average of the block measure with
      weight 2^-smooth on the newest block.
    """

    def __init__(self, shift=4, thresh=0.004, count=16, lag=5, nolock=0, smooth=3, reopen_thresh=0.0,
                 reopen_shift=8, reopen_count=64):
        self.shift = shift
        self.smooth = smooth
        self.thresh = thresh
        self.count = count
        self.lag = lag
        self.nolock = nolock
        self.reopen_thresh = reopen_thresh
        self.reopen_shift = reopen_shift
        self.reopen_count = reopen_count


def lane_error(v, middle):
    """Angle to the nearest point: QPSK-like lanes against pi/4, 16QAM middle-ring lanes against pi/4 -/+ atan(1/2)."""
    if middle is None:
        return wrap_quarter(v)
    t = np.mod(v, QUARTER)
    near = np.where(t < np.pi / 4, np.pi / 4 - MIDDLE_HALF, np.pi / 4 + MIDDLE_HALF)
    return np.where(middle, t - near, t - np.pi / 4)


def middle_ring(sym):
    """16QAM middle-ring symbols at unit mean power, by the unit's power thresholds."""
    return (np.abs(sym) ** 2 >= 0.6) & (np.abs(sym) ** 2 < 1.4)


def parallel_dpll(theta, p, kp, ki, l=1, mean=True, ramp_lag=None, aid=None, lane_sum=False,
                  freqs_out=None, gate_out=None, middle=None):
    """Parallel DPLL with block-start phase and linearised integral sum.

    theta: symbol angles, a whole number of blocks of p.
    l: block latency of the integral path (block b uses sums up to b - l).
    mean: scale the block error sum by 1/p before it enters the integrator.
      svl_cpr scales by 2^-ceil(log2(p)), so at P = 96 ki must carry 96/128.
    ramp_lag: None ramps the in-block errors with the block's own frequency,
      as in the reference paper. An integer r ramps them with the frequency of
      r blocks earlier, then corrects the proportional sum and the prefix
      linearly to the frequency of the previous block, as svl_cpr does.
    aid: an Aid, or None for the loop without frequency aid.
    lane_sum: use the reference paper's integral sum of per-lane re-wrapped
      errors instead of the linearised sum.
    freqs_out: a list that receives the stored frequency of every block.
    gate_out: a list that receives the aid state (True on) after every block.
    middle: a mask of 16QAM middle-ring symbols, or None for QPSK.
    Returns the phase of every symbol: the block-start phase, which is that
    of lane 0, plus m times the frequency and Kp times the error prefix
    including the lane's own error.
    """
    blocks = len(theta) // p
    lanes = np.arange(p)
    scale = p if mean else 1
    aid_scale = 2.0 ** int(np.ceil(np.log2(p)))
    psi = 0.0
    freqs = [] if freqs_out is None else freqs_out
    gates = [] if gate_out is None else gate_out
    deltas = []
    aids = []
    out = np.zeros(blocks * p)
    last_err = 0.0
    gate_on = True
    run = 0
    average = 0.0
    slow = 0.0
    up = 0
    unlocked = 0
    start = 0  # first block after the latest clear

    def freq_of(b):
        return freqs[b] if b >= start else 0.0

    for b in range(blocks):
        seg = theta[b * p:(b + 1) * p]
        mid = None if middle is None else middle[b * p:(b + 1) * p]
        step = ki * deltas[b - l] / scale if b - l >= start else 0.0
        boost = aids[b - aid.lag] if aid is not None and b - aid.lag >= start else 0.0
        # the stored frequency enters the update clamped to the limit
        previous = float(np.clip(freq_of(b - 1), -FREQ_LIMIT, FREQ_LIMIT))
        freq = previous + step + boost
        if ramp_lag is None:
            err = lane_error(seg - psi - lanes * freq, mid)
            corr = err
        else:
            err = lane_error(seg - psi - lanes * freq_of(b - ramp_lag), mid)
            corr = err - lanes * (freq_of(b - 1) - freq_of(b - ramp_lag))
        prefix = np.cumsum(corr)
        out[b * p:(b + 1) * p] = psi + kp * prefix + lanes * freq
        if lane_sum:
            lane_err = corr - kp * np.concatenate(([0.0], prefix[:-1]))
            delta = float(np.sum(wrap_quarter(lane_err + np.pi / 4)))
        else:
            delta = float(prefix[-1] - kp * np.dot(p - 1 - lanes, err))
        deltas.append(delta)
        freqs.append(freq)
        psi = psi + kp * prefix[-1] + p * freq

        if aid is None:
            aids.append(0.0)
            gates.append(False)
            continue
        diffs = wrap_diff(np.diff(np.concatenate(([last_err], err))))
        last_err = err[-1]
        measure = float(np.sum(diffs))
        aids.append(measure / aid_scale * 2.0**-aid.shift if gate_on else 0.0)
        average += (measure - average) * 2.0**-aid.smooth
        if gate_on:
            run = run + 1 if abs(average) / p / (2 * np.pi) < aid.thresh else 0
            if run >= max(aid.count, 1):
                gate_on, run, slow, up = False, 0, 0.0, 0
        else:
            slow += (measure - slow) * 2.0**-aid.reopen_shift
            high = aid.reopen_thresh and abs(slow) / p / (2 * np.pi) >= aid.reopen_thresh
            up = up + 1 if high else 0
            if up >= max(aid.reopen_count, 1):
                gate_on, slow, up = True, 0.0, 0
        unlocked = unlocked + 1 if gate_on else 0
        gates.append(gate_on)
        if aid.nolock and unlocked >= aid.nolock:
            # clear the loop state and re-arm the aid, as the unit does
            start = b + 1
            psi = 0.0
            last_err = 0.0
            average = 0.0
            slow = 0.0
            gate_on = True
            run = 0
            up = 0
            unlocked = 0
    return out


def qpsk(rng, count, offset, snr_db, phase=0.3):
    n = np.arange(count)
    sym = np.exp(1j * (np.pi / 4 + rng.integers(0, 4, count) * QUARTER))
    return noisy(rng, sym * np.exp(1j * (2 * np.pi * offset * n + phase)), snr_db)


def qam16(rng, count, offset, snr_db, phase=0.3):
    n = np.arange(count)
    levels = np.array([-3, -1, 1, 3])
    sym = (levels[rng.integers(0, 4, count)] + 1j * levels[rng.integers(0, 4, count)]) / np.sqrt(10)
    return noisy(rng, sym * np.exp(1j * (2 * np.pi * offset * n + phase)), snr_db)


def noisy(rng, sym, snr_db):
    if snr_db is None:
        return sym
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    return sym + sigma * (rng.standard_normal(len(sym)) + 1j * rng.standard_normal(len(sym)))


def captured_offset(loop, p, offset, blocks, rng, snr_db=None, source=qpsk):
    """Final integral frequency, in cycles per symbol, of a loop run at a carrier offset."""
    freqs = []
    loop(np.angle(source(rng, blocks * p, offset, snr_db)), freqs)
    return freqs[-1] / (2 * np.pi)


def phase_response(loop, freqs_hz, baud, symbols=1 << 16, amp=0.02):
    """Small-signal phase transfer |psi/theta| at each frequency, in dB."""
    n = np.arange(symbols)
    mags = []
    for f in freqs_hz:
        w = 2 * np.pi * f / baud
        phase = amp * np.sin(w * n)
        psi = loop(np.pi / 4 + phase)
        half = symbols // 2
        ref = np.exp(-1j * w * n[half:])
        gain = np.dot(psi[half:] - np.mean(psi[half:]), ref) / np.dot(phase[half:], ref)
        mags.append(20 * np.log10(abs(gain)))
    return np.array(mags)


def bandwidth_and_peaking(freqs_hz, mags_db):
    """-3 dB bandwidth (interpolated) and peaking of a response."""
    peak = float(np.max(mags_db))
    below = np.nonzero(mags_db < -3.0)[0]
    if len(below) == 0:
        return float("nan"), peak
    i = below[0]
    if i == 0:
        return float(freqs_hz[0]), peak
    f0, f1 = np.log10(freqs_hz[i - 1]), np.log10(freqs_hz[i])
    m0, m1 = mags_db[i - 1], mags_db[i]
    return float(10 ** (f0 + (f1 - f0) * (-3.0 - m0) / (m1 - m0))), peak


def acquisition(p, kp, ki, aid, offset, snr_db, blocks, seed, source=qpsk):
    """Final frequency error in cycles per symbol, first block with the gate off, and gate changes after it."""
    rng = np.random.default_rng(seed)
    sym = source(rng, blocks * p, offset, snr_db)
    middle = middle_ring(sym) if source is qam16 else None
    freqs = []
    gates = []
    parallel_dpll(np.angle(sym), p, kp, ki, ramp_lag=3, aid=aid, freqs_out=freqs, gate_out=gates, middle=middle)
    gates = np.array(gates)
    off = np.nonzero(~gates)[0]
    locked = int(off[0]) if len(off) else None
    changes = int(np.sum(gates[locked + 1:] != gates[locked:-1])) if locked is not None else None
    return freqs[-1] / (2 * np.pi) - offset, locked, changes


RESET_AID = {
    32: Aid(shift=3, thresh=1049 / 2**20, count=16, lag=5, reopen_thresh=2048 / 2**20, reopen_shift=9,
            reopen_count=64),
    96: Aid(shift=3, thresh=1049 / 2**20, count=16, lag=5, reopen_thresh=640 / 2**20, reopen_shift=9,
            reopen_count=64),
}
SETTINGS = [
    ("P=32 Kp=2^-4 Ki=2^-7", 32, 2**-4, 2**-7),
    ("P=32 Kp=2^-5 Ki=2^-7", 32, 2**-5, 2**-7),
    ("P=32 Kp=2^-5 Ki=2^-10", 32, 2**-5, 2**-10),
    ("P=96 Kp=2^-6 Ki=2^-8", 96, 2**-6, 2**-8 * 96 / 128),
    ("P=96 Kp=2^-6 Ki=2^-10", 96, 2**-6, 2**-10 * 96 / 128),
]


if __name__ == "__main__":
    BAUD = 10e9
    FREQS = np.logspace(7.5, 9.3, 24)
    cases = [
        ("serial Kp=0.12 Ki=0.001", lambda t: serial_dpll(t)),
        ("P=16 Kp=2^-4 Ki=2^-7 l=1 block sum",
         lambda t: parallel_dpll(t, 16, 2**-4, 2**-7, l=1, mean=False)),
        ("P=16 Kp=2^-4 Ki=2^-7 l=1 block mean",
         lambda t: parallel_dpll(t, 16, 2**-4, 2**-7, l=1)),
        ("P=16 Kp=2^-4 Ki=2^-7 l=2 block mean",
         lambda t: parallel_dpll(t, 16, 2**-4, 2**-7, l=2)),
        ("P=16 Kp=2^-4 Ki=2^-7 l=1 mean, svl_cpr ramp",
         lambda t: parallel_dpll(t, 16, 2**-4, 2**-7, l=1, ramp_lag=3)),
        ("P=32 Kp=2^-4 Ki=2^-7 l=1 mean, svl_cpr ramp",
         lambda t: parallel_dpll(t, 32, 2**-4, 2**-7, l=1, ramp_lag=3)),
        ("P=32 Kp=2^-5 Ki=2^-7 l=1 mean, svl_cpr ramp",
         lambda t: parallel_dpll(t, 32, 2**-5, 2**-7, l=1, ramp_lag=3)),
        ("P=32 Kp=2^-5 Ki=2^-7 l=1 mean, exact ramp",
         lambda t: parallel_dpll(t, 32, 2**-5, 2**-7, l=1)),
    ]
    for name, loop in cases:
        bw, peak = bandwidth_and_peaking(FREQS, phase_response(loop, FREQS, BAUD))
        print(f"{name:48s} bandwidth {bw / 1e6:7.1f} MHz  peaking {peak:5.2f} dB")

    print("pull-in without aid at P=32 Kp=2^-5 Ki=2^-7 l=1, 3000 blocks, 10 dB SNR: final frequency (cycles/symbol)")
    loops = [
        ("svl_cpr", lambda t, f: parallel_dpll(t, 32, 2**-5, 2**-7, ramp_lag=3, freqs_out=f)),
        ("per-lane sum", lambda t, f: parallel_dpll(t, 32, 2**-5, 2**-7, lane_sum=True, freqs_out=f)),
    ]
    for offset in (0.005, 0.01, 0.02, 0.03, 0.05):
        row = [f"{captured_offset(loop, 32, offset, 3000, np.random.default_rng(1), 10.0):8.4f}"
               for _, loop in loops]
        print(f"offset {offset:6.3f}: " + "  ".join(f"{name} {v}" for (name, _), v in zip(loops, row)))

    print("capture with the aid at its reset settings, QPSK, 3000 blocks, two seeds;"
          " worst final error (cycles/symbol), latest first block with the gate off")
    for name, p, kp, ki in SETTINGS:
        for snr in (16.0, 13.0, 10.0):
            worst = 0.0
            latest = 0
            for offset in (0.1, -0.1, 0.05, -0.02, 0.005):
                for seed in (1, 2):
                    err, locked, _ = acquisition(p, kp, ki, RESET_AID[p], offset, snr, 3000, seed)
                    worst = max(worst, abs(err))
                    latest = max(latest, locked if locked is not None else 10**6)
            print(f"{name:24s} {snr:4.1f} dB: error {worst:.5f}  gate off by block {latest}")

    print("gate changes after the first lock at the SNR of BER 1e-3, 3000 blocks, offsets 0, 0.002, 0.01,"
          " -0.02, -0.05, two seeds; worst final error (cycles/symbol)")
    for name, p, kp, ki in SETTINGS:
        for label, source, snr in (("QPSK 11.4 dB", qpsk, 11.4), ("16QAM 19.4 dB", qam16, 19.4)):
            changes = []
            worst = 0.0
            for offset in (0.0, 0.002, 0.01, -0.02, -0.05):
                for seed in (1, 2):
                    err, locked, count = acquisition(p, kp, ki, RESET_AID[p], offset, snr, 3000, seed, source)
                    changes.append("never locked" if count is None else f"{count}")
                    worst = max(worst, abs(err))
            print(f"{name:24s} {label}: " + " ".join(changes) + f"  error {worst:.5f}")

    print("gate changes after the first lock below that SNR, QPSK, offset 0, 3750 blocks, seeds 1 and 2")
    for name, p, kp, ki in SETTINGS:
        changes = []
        for snr in (9.5, 10.0, 10.5):
            for seed in (1, 2):
                err, locked, count = acquisition(p, kp, ki, RESET_AID[p], 0.0, snr, 3750, seed)
                changes.append("never locked" if count is None else f"{count}")
        print(f"{name:24s} 9.5, 10.0, 10.5 dB: " + " ".join(changes))
