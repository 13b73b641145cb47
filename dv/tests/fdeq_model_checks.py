import numpy as np

from model import cd
from model import fdeq_adapt as fa

# Spectra of 16 bits with block floating point that only shifts down leave the
# gradient about 50 dB under its peak at small error amplitudes. A wrong exponent,
# lag or conjugate gives an error as large as the peak.
REL_TOL = 2.0 ** -6
MIN_SQNR_DB = 40.0


def random_case(rng, p):
    n = fa.frame_len(p)
    amp = rng.choice([8, 64, 512, 2047])
    err = np.clip(np.round(rng.normal(0, amp, (2, p))), -2048, 2047).astype(np.int64)
    xamp = rng.choice([4, 32, 128, 511])
    frame = np.clip(np.round(rng.normal(0, xamp, (2, n))), -512, 511).astype(np.int64)
    return err, frame


def direct_sum(err, frame, p, lags):
    """sum over j of e(j) * conj(x(64 + 2j - m)), circular in the frame."""
    n = frame.shape[1]
    e = err[0] + 1j * err[1]
    x = frame[0] + 1j * frame[1]
    j = np.arange(p)
    return np.array([np.sum(e * np.conj(x[(64 + 2 * j - m) % n])) for m in lags])


def scaled_gradient(err, frame, p):
    n = fa.frame_len(p)
    xr, xi, ex = cd.forward(frame[0][None], frame[1][None])
    spec_e = fa.pass_one(err[0], err[1], n)
    gr, gi, exponent = fa.gradient(spec_e, (xr[0], xi[0], int(ex[0])))
    return (gr + 1j * gi) * 2.0 ** (exponent + 5 - fa.log2(n)), (spec_e, (xr[0], xi[0], int(ex[0])))


def check_gradient_against_direct_sum(p, cases=40, seed=5):
    rng = np.random.default_rng(seed)
    n = fa.frame_len(p)
    for case in range(cases):
        err, frame = random_case(rng, p)
        g, _ = scaled_gradient(err, frame, p)
        want = direct_sum(err, frame, p, range(n))
        miss = np.abs(g - want)
        peak = np.max(np.abs(want))
        sqnr = 10 * np.log10(np.sum(np.abs(want) ** 2) / max(np.sum(miss ** 2), 1e-30))
        assert np.max(miss) <= REL_TOL * peak and sqnr >= MIN_SQNR_DB, \
            f"P={p} case {case}: gradient off the direct sum by {np.max(miss) / peak:.2e} of its peak, {sqnr:.1f} dB"


def check_tap_step_scale(p, cases=20, seed=6):
    """The step of a lag is the direct sum over 2^(s+2), for the lags 0 to 64 only."""
    rng = np.random.default_rng(seed)
    n = fa.frame_len(p)
    for case in range(cases):
        err, frame = random_case(rng, p)
        _, (spec_e, spec_x) = scaled_gradient(err, frame, p)
        want = direct_sum(err, frame, p, range(fa.TAPS))
        shift = int(np.ceil(np.log2(np.max(np.abs(want)) + 1))) - 12
        sr, si = fa.tap_step(spec_e, spec_x, shift, n)
        assert sr.shape == (fa.TAPS,) and si.shape == (fa.TAPS,)
        ideal = want / 2.0 ** (shift + 2)
        miss = np.abs(sr + 1j * si - ideal)
        assert np.max(miss) <= REL_TOL * np.max(np.abs(ideal)) + 1, \
            f"P={p} case {case}: step at shift {shift} off by {np.max(miss):.1f} LSB"


def impulse_case(p, lag, j=5, amplitude=(1500, -700), sample=(400, 300)):
    """One error symbol and one input sample whose only correlation sits at `lag` (mod N)."""
    n = fa.frame_len(p)
    err = np.zeros((2, p), dtype=np.int64)
    err[:, j] = amplitude
    frame = np.zeros((2, n), dtype=np.int64)
    frame[:, (64 + 2 * j - lag) % n] = sample
    return err, frame


def check_lags_beyond_taps(p):
    """Correlation at lags 65 to N-1 leaves every tap alone, the same at lags 0 to 64 moves one tap."""
    n = fa.frame_len(p)
    shift = 4
    peak = None
    for lag in (0, 1, 32, 63, 64):
        err, frame = impulse_case(p, lag)
        _, (spec_e, spec_x) = scaled_gradient(err, frame, p)
        sr, si = fa.tap_step(spec_e, spec_x, shift, n)
        size = np.abs(sr + 1j * si)
        assert np.argmax(size) == lag and size[lag] > 1000, f"P={p}: lag {lag} did not reach tap {lag}"
        rest = np.delete(size, lag)
        assert np.max(rest) <= REL_TOL * size[lag], f"P={p}: lag {lag} leaked into other taps"
        peak = size[lag]
    for lag in (65, 66, 100, n - 33, n - 2, n - 1):
        err, frame = impulse_case(p, lag)
        want = direct_sum(err, frame, p, range(n))
        assert np.argmax(np.abs(want)) == lag, "impulse case misplaced"
        _, (spec_e, spec_x) = scaled_gradient(err, frame, p)
        sr, si = fa.tap_step(spec_e, spec_x, shift, n)
        assert np.max(np.abs(sr + 1j * si)) <= REL_TOL * peak, f"P={p}: lag {lag} reached the taps"


def check_spike_gives_start_transform(p):
    n = fa.frame_len(p)
    taps = fa.start_taps()
    want_re, want_im = fa.start_transform(n)
    for f, name in enumerate(fa.FILTERS):
        wr, wi = fa.pass_three(*taps[name], n)
        assert np.array_equal(wr, want_re[f]) and np.array_equal(wi, want_im[f]), \
            f"N={n}: pass three of the start taps of {name} differs from the start transform"
    k = np.arange(n)
    exact = 16384 * np.exp(-2j * np.pi * 32 * k / n)
    assert np.max(np.abs(want_re[0] + 1j * want_im[0] - exact)) <= 0.5 * np.sqrt(2), "start transform off"


def check_pass_three_is_the_dft(p, cases=20, seed=8):
    rng = np.random.default_rng(seed)
    n = fa.frame_len(p)
    for case in range(cases):
        amp = rng.choice([64, 1024, 8192])
        taps = np.clip(np.round(rng.normal(0, amp, (2, fa.TAPS))), -32768, 32767).astype(np.int64)
        wr, wi = fa.pass_three(taps[0], taps[1], n)
        padded = np.zeros(n, dtype=complex)
        padded[:fa.TAPS] = taps[0] + 1j * taps[1]
        want = np.fft.fft(padded)
        inside = np.maximum(np.abs(want.real), np.abs(want.imag)) < 32000
        miss = np.abs(wr + 1j * wi - want)[inside]
        assert np.max(miss) <= REL_TOL * np.max(np.abs(want)) + 2, f"N={n} case {case}: bank words off the DFT"


def quadrant(v):
    return (1 if v.real >= 0 else -1) + 1j * (1 if v.imag >= 0 else -1)


def direct_lag_sums(prev, block, p):
    """A_d + jB_d as the sum of q(first) * conj(q(second)) over the spec's pairs, symbol -i at P - i of prev."""
    def symbol(pol, j):
        return block[pol][j] if j >= 0 else prev[pol][p + j]

    sums = []
    for d in range(-fa.CORR_LAG, fa.CORR_LAG + 1):
        pairs = [((0, j), (1, j - d)) if d >= 0 else ((1, j), (0, j + d)) for j in range(fa.CORR_FIRST, p)]
        sums.append(sum(quadrant(symbol(*a)) * np.conj(quadrant(symbol(*b))) for a, b in pairs))
    return np.array(sums)


def random_block(rng, p):
    return [rng.integers(-600, 600, p) + 1j * rng.integers(-600, 600, p) for _ in range(2)]


def parts(block):
    return [(v.real.astype(np.int64), v.imag.astype(np.int64)) for v in block]


def check_lag_sums(p, cases=10, seed=9):
    """The model's A_d and B_d against the complex sum, and a copy of X at every lag found with no error."""
    rng = np.random.default_rng(seed)
    for case in range(cases):
        prev, block = random_block(rng, p), random_block(rng, p)
        want = direct_lag_sums(prev, block, p)
        got_a, got_b = fa.block_correlation(*parts(block), *parts(prev), p)
        assert np.array_equal(got_a, want.real) and np.array_equal(got_b, want.imag), \
            f"P={p} case {case}: lag sums differ from the direct sum"
    stream = np.concatenate(random_block(rng, p) + random_block(rng, p))
    for lag in (-32, -17, -1, 0, 5, 16, 32):
        x = stream[:2 * p]
        y = 1j * np.roll(stream, lag)[:2 * p]
        prev, block = [x[:p], y[:p]], [x[p:], y[p:]]
        corr_a, corr_b = fa.block_correlation(*parts(block), *parts(prev), p)
        size = np.abs(corr_a) + np.abs(corr_b)
        best = int(np.argmax(size)) - fa.CORR_LAG
        assert best == -lag and size.max() == 2 * (p - fa.CORR_FIRST), \
            f"P={p}: Y delayed by {lag} found at lag {best} with {size.max()}"


def check_schedule_constants():
    assert fa.D_E == 71 and fa.S_MARK == 25
    assert max(fa.PASS_ONE_READ) + fa.LAT_FFT + 2 <= fa.ROUND
    assert max(fa.PASS_THREE_READ) + fa.LAT_FFT + 1 == max(fa.PASS_THREE_WRITE) < fa.PASS_THREE_FLIP < fa.ROUND
    issue = [0, 1] + [3, 4, 5, 6] + list(fa.PASS_THREE_READ)
    assert len(set(issue)) == len(issue), "two passes issue in one slot"


def test_model_self_checks():
    check_schedule_constants()
    for p in (32, 96):
        check_gradient_against_direct_sum(p)
        check_tap_step_scale(p)
        check_lags_beyond_taps(p)
        check_spike_gives_start_transform(p)
        check_pass_three_is_the_dft(p)
        check_lag_sums(p)
