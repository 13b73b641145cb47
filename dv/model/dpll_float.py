"""Floating-point carrier-recovery loops: the serial DPLL and the parallel DPLL.

Phases are in radians. The parallel loop follows the block structure of
svl_cpr (block-start phase, proportional prefix, integral ramp and the
linearised integral error sum) without quantization.
"""
import numpy as np

QUARTER = np.pi / 2


def wrap_quarter(v):
    """Phase error of QPSK modulation removal: (v mod pi/2) - pi/4."""
    return np.mod(v, QUARTER) - np.pi / 4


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


def parallel_dpll(theta, p, kp, ki, l=1, mean=True, ramp_lag=None, wrap_lag=9, lane_sum=False,
                  freqs_out=None):
    """Parallel DPLL with block-start phase and linearised integral sum.

    theta: symbol angles, a whole number of blocks of p.
    l: block latency of the integral path (block b uses sums up to b - l).
    mean: scale the block error sum by 1/p before it enters the integrator.
    ramp_lag: None ramps the in-block errors with the block's own frequency,
      as in the reference paper. An integer r ramps them with the frequency of
      r blocks earlier, then corrects the proportional sum and the prefix
      linearly to the frequency of the previous block, as svl_cpr does.
    wrap_lag: blocks after which the quarter turns removed by comparing each
      lane error with its own lane phase enter the integral sum (None leaves
      them out).
    lane_sum: use the reference paper's integral sum of per-lane re-wrapped
      errors instead of the linearised sum (wrap_lag is then ignored).
    freqs_out: a list that receives the frequency of every block.
    Returns the phase of every symbol, psi(n+m) including its own error.
    """
    blocks = len(theta) // p
    lanes = np.arange(p)
    psi = 0.0
    freqs = [] if freqs_out is None else freqs_out
    deltas = []
    turns = []
    out = np.zeros(blocks * p)

    def freq_of(b):
        return freqs[b] if b >= 0 else 0.0

    for b in range(blocks):
        seg = theta[b * p:(b + 1) * p]
        hist = b - l
        acc = sum(deltas[:hist + 1]) if hist >= 0 else 0.0
        if mean:
            acc /= p
        freq = ki * acc
        freqs.append(freq)
        if ramp_lag is None:
            err = wrap_quarter(seg - psi - lanes * freq)
            corr = err
        else:
            err = wrap_quarter(seg - psi - lanes * freq_of(b - ramp_lag))
            corr = err - lanes * (freq_of(b - 1) - freq_of(b - ramp_lag))
        prefix = np.cumsum(corr)
        out[b * p:(b + 1) * p] = psi + kp * prefix + (lanes + 1) * freq
        lane_err = corr - kp * np.concatenate(([0.0], prefix[:-1]))
        count = np.floor(lane_err / QUARTER + 0.5)
        turns.append(-QUARTER * float(count.sum()))
        if lane_sum:
            delta = float(np.sum(lane_err - QUARTER * count))
        else:
            delta = float(prefix[-1] - kp * np.dot(p - 1 - lanes, err))
            if wrap_lag is not None and b - wrap_lag >= 0:
                delta += turns[b - wrap_lag]
        deltas.append(delta)
        psi = psi + kp * prefix[-1] + p * freq
    return out


def captured_offset(loop, p, offset, blocks, rng, snr_db=None):
    """Final integral frequency, in cycles per symbol, of a loop run on QPSK at a carrier offset."""
    n = np.arange(blocks * p)
    sym = np.exp(1j * (np.pi / 4 + rng.integers(0, 4, len(n)) * QUARTER + 2 * np.pi * offset * n + 0.3))
    if snr_db is not None:
        sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
        sym = sym + sigma * (rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n)))
    freqs = []
    loop(np.angle(sym), freqs)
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

    print("pull-in at P=32 Kp=2^-5 Ki=2^-7 l=1, 3000 blocks, 10 dB SNR: final frequency (cycles/symbol)")
    loops = [
        ("svl_cpr", lambda t, f: parallel_dpll(t, 32, 2**-5, 2**-7, ramp_lag=3, freqs_out=f)),
        ("svl_cpr without count",
         lambda t, f: parallel_dpll(t, 32, 2**-5, 2**-7, ramp_lag=3, wrap_lag=None, freqs_out=f)),
        ("per-lane sum", lambda t, f: parallel_dpll(t, 32, 2**-5, 2**-7, lane_sum=True, freqs_out=f)),
    ]
    for offset in (0.002, 0.005, 0.01, 0.02, 0.03, 0.05):
        row = [f"{captured_offset(loop, 32, offset, 3000, np.random.default_rng(1), 10.0):8.4f}"
               for _, loop in loops]
        print(f"offset {offset:6.3f}: " + "  ".join(f"{name} {v}" for (name, _), v in zip(loops, row)))
