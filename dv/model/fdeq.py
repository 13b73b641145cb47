import numpy as np

from model import cd, chain
from model.fixed import sat

OVERLAP = 64
TAPS = 65
CENTRE = 32
SMP_W = 10
TAP_W = 16
COEF_FRAC = 14
LAT_FDEQ = 40
MULT_STAGE = 19  # block t meets the bin products in cycle t + 19


def frame_len(p):
    return 2 * p + OVERLAP


# FLOAT REFERENCE

def frames(x, y, valid):
    """Frames (cycles, 2, N) of every cycle: the last 64 samples of the previous valid block, then the block."""
    cycles, ep = x.shape
    history = np.zeros((2, OVERLAP), dtype=complex)
    out = np.zeros((cycles, 2, ep + OVERLAP), dtype=complex)
    for t in range(cycles):
        block = np.stack([x[t], y[t]])
        out[t] = np.concatenate([history, block], axis=1)
        if valid[t]:
            history = block[:, ep - OVERLAP:]
    return out


def tap_spectra(taps, n):
    """N-point DFT of each filter, taps (2, 2, 65) indexed [output][input][lag]."""
    padded = np.zeros((2, 2, n), dtype=complex)
    padded[..., :TAPS] = taps
    return np.fft.fft(padded, axis=-1)


def overlap_save(frame_rows, taps):
    """Float 2x2 overlap-save: output j of each frame is the filter output at frame sample 64 + 2j."""
    frame_rows = np.asarray(frame_rows, dtype=complex)
    n = frame_rows.shape[-1]
    spectra = np.fft.fft(frame_rows, axis=-1)
    weights = tap_spectra(taps, n)
    product = np.einsum("abk,cbk->cak", weights, spectra)
    return np.fft.ifft(product, axis=-1)[..., OVERLAP::2]


def filter_stream(x, y, taps, p):
    """Float reference over a stream of valid blocks only, (2, blocks * P) symbols."""
    ep = 2 * p
    blocks = len(x) // ep
    rows = frames(np.reshape(x[:blocks * ep], (blocks, ep)), np.reshape(y[:blocks * ep], (blocks, ep)),
                  np.ones(blocks, dtype=bool))
    out = overlap_save(rows, taps)
    return np.transpose(out, (1, 0, 2)).reshape(2, blocks * p)


def sqnr_db(reference, measured):
    reference = np.asarray(reference, dtype=complex)
    error = np.asarray(measured, dtype=complex) - reference
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(np.sum(np.abs(error) ** 2), 1e-30))


# FILTERS

def spike_taps(gain):
    taps = np.zeros((2, 2, TAPS), dtype=complex)
    taps[0, 0, CENTRE] = taps[1, 1, CENTRE] = gain
    return taps


def fractional_delay(delay, span=TAPS):
    """Hann-windowed sinc that delays by `delay` samples around the centre tap."""
    m = np.arange(span) - CENTRE - delay
    window = 0.5 * (1 + np.cos(np.pi * np.clip(m / (CENTRE + 1), -1, 1)))
    return np.sinc(m) * window


def random_taps(rng, kind="random", gain=4.0, dgd=None):
    """A 2x2 filter of 65 T/2 taps with unit-gain rows scaled by `gain`.

    kind "random" gives complex Gaussian taps under an exponential envelope around
    the centre tap; kind "channel" undoes a random polarization rotation and a DGD
    of `dgd` samples (random when None) split between the principal states.
    """
    lag = np.arange(TAPS) - CENTRE
    if kind == "random":
        taps = np.zeros((2, 2, TAPS), dtype=complex)
        for a in range(2):
            for b in range(2):
                decay = rng.uniform(3, 16)
                shift = rng.integers(-6, 7)
                envelope = np.exp(-np.abs(lag - shift) / decay) * rng.uniform(0.3, 1.0)
                taps[a, b] = envelope * (rng.normal(size=TAPS) + 1j * rng.normal(size=TAPS))
    elif kind == "channel":
        dgd = rng.uniform(0, 20) if dgd is None else dgd
        rotation = chain.jones(rng.uniform(0, np.pi), rng.uniform(-np.pi, np.pi), rng.uniform(-np.pi, np.pi))
        delays = np.stack([fractional_delay(-dgd / 2), fractional_delay(dgd / 2)])
        taps = np.einsum("ak,ab->abk", delays, np.conj(rotation).T)
    else:
        raise ValueError(kind)
    row_power = np.sum(np.abs(taps) ** 2, axis=(1, 2))
    return taps * (gain / np.sqrt(row_power))[:, None, None]


def tap_words(taps, frac, width=TAP_W):
    """Round float taps to signed words with `frac` fraction bits: (re, im) int64 arrays."""
    lim = 1 << (width - 1)
    scaled = np.asarray(taps) * (1 << frac)
    re = np.clip(np.floor(scaled.real + 0.5), -lim, lim - 1).astype(np.int64)
    im = np.clip(np.floor(scaled.imag + 0.5), -lim, lim - 1).astype(np.int64)
    return re, im


def word_taps(re, im, frac):
    return (np.asarray(re) + 1j * np.asarray(im)) / (1 << frac)


# TEST SIGNALS

def random_signal(rng, p, blocks, kind="gauss", rms=128.0, dgd=4.0):
    """Both polarizations of `blocks` EQ input blocks, 10-bit complex integers, shape (2, blocks * 2P).

    Kinds: "gauss" (Gaussian at `rms` per component), "uniform" (full scale),
    "qpsk" (dual-polarization QPSK at 2 samples per symbol through a random rotation
    and a DGD of `dgd` samples).
    """
    count = blocks * 2 * p
    lim = 1 << (SMP_W - 1)
    if kind == "uniform":
        return rng.integers(-lim, lim, (2, count)) + 1j * rng.integers(-lim, lim, (2, count))
    if kind == "gauss":
        z = rng.normal(0, rms, (2, count)) + 1j * rng.normal(0, rms, (2, count))
    elif kind == "qpsk":
        sym, _, _ = chain.tx_stream(rng, count // 2 + 64)
        wave = chain.two_sps(sym)
        wave = np.stack([np.convolve(wave[0], fractional_delay(dgd / 2), mode="same"),
                         np.convolve(wave[1], fractional_delay(-dgd / 2), mode="same")])
        rotation = chain.jones(rng.uniform(0, np.pi), rng.uniform(-np.pi, np.pi), rng.uniform(-np.pi, np.pi))
        z = (rotation @ wave)[:, 64:64 + count]
        z = z * rms / np.sqrt(np.mean(np.abs(z) ** 2) / 2)
    else:
        raise ValueError(kind)
    re = np.clip(np.floor(z.real + 0.5), -lim, lim - 1)
    im = np.clip(np.floor(z.imag + 0.5), -lim, lim - 1)
    return re + 1j * im


# BIT-TRUE FILTER PATH

def bfp(re, im, width):
    """Per-row block floating point for inputs of up to `width` bits: shift 0..width-16 to 16 bits."""
    peak = np.maximum(np.max(np.maximum(re, -re - 1), axis=-1), np.max(np.maximum(im, -im - 1), axis=-1))
    shift = np.full(peak.shape, width - 16, dtype=np.int64)
    for s in range(width - 17, -1, -1):
        shift = np.where(peak < (1 << (15 + s)), s, shift)
    return sat(cd.rnd_rows(re, shift), 16), sat(cd.rnd_rows(im, shift), 16), shift


def spectra(frame_re, frame_im):
    """Forward transform of frames (rows, N): natural-order bins and exponents, as in svl_cd."""
    return cd.forward(np.asarray(frame_re, dtype=np.int64), np.asarray(frame_im, dtype=np.int64))


def inverse_groups(half):
    groups = [half]
    while groups[-1] > 4:
        groups.append(groups[-1] // 4)
    return groups


def filter_spectra(xr, xi, ex, yr, yi, ey, bank_re, bank_im):
    """Bin products, decimation and N/2-point inverse of rows of spectra.

    xr .. yi are (rows, N) bins, ex and ey (rows,) exponents, and bank_re and
    bank_im (4, N) or (rows, 4, N) in the order xx, xy, yx, yy. Returns
    ((x_re, x_im), (y_re, y_im)), each (rows, P).
    """
    xr, xi, yr, yi = (np.atleast_2d(np.asarray(v, dtype=np.int64)) for v in (xr, xi, yr, yi))
    ex, ey = np.atleast_1d(np.asarray(ex, dtype=np.int64)), np.atleast_1d(np.asarray(ey, dtype=np.int64))
    rows, n = xr.shape
    half = n // 2
    p = (n - OVERLAP) // 2
    bank_re = np.broadcast_to(np.asarray(bank_re, dtype=np.int64), (rows, 4, n))
    bank_im = np.broadcast_to(np.asarray(bank_im, dtype=np.int64), (rows, 4, n))

    # ALIGNMENT
    e = np.maximum(ex, ey)
    dx = (e - ex)[:, None]
    dy = (e - ey)[:, None]

    outputs = []
    for a in range(2):
        ar, ai = bank_re[:, 2 * a], bank_im[:, 2 * a]
        br, bi = bank_re[:, 2 * a + 1], bank_im[:, 2 * a + 1]

        # BIN PRODUCTS
        s_re = ((xr * ar) >> dx) - ((xi * ai) >> dx) + ((yr * br) >> dy) - ((yi * bi) >> dy)
        s_im = ((xr * ai) >> dx) + ((xi * ar) >> dx) + ((yr * bi) >> dy) + ((yi * br) >> dy)

        # DECIMATION
        d_re = (s_re[:, :half] + s_re[:, half:] + (1 << 13)) >> 14
        d_im = (s_im[:, :half] + s_im[:, half:] + (1 << 13)) >> 14
        d_re, d_im, s = bfp(d_re, d_im, 21)
        exponent = e + s

        # INVERSE OF N/2 POINTS
        groups = inverse_groups(half)
        for group in groups[:-1]:
            d_re, d_im = cd.section(d_re, d_im, group, True)
            d_re, d_im, s = bfp(d_re, d_im, 19)
            exponent = exponent + s
        d_re, d_im = cd.section(d_re, d_im, groups[-1], True)
        rev = cd.bitrev(half)
        u_re, u_im = d_re[:, rev][:, 32:32 + p], d_im[:, rev][:, 32:32 + p]
        shift = 4 + (n.bit_length() - 1) - exponent
        outputs.append((sat(cd.scale_rows(u_re, shift), 12), sat(cd.scale_rows(u_im, shift), 12)))
    return tuple(outputs)


def start_bank(n):
    """Start transform of the four filters: spike of 16384 on tap 32 of xx and yy, cross filters zero."""
    spike_re, spike_im = cd.bypass_coefficients(n)
    re = np.zeros((4, n), dtype=np.int64)
    im = np.zeros((4, n), dtype=np.int64)
    re[0], im[0] = spike_re, spike_im
    re[3], im[3] = spike_re, spike_im
    return re, im


def bank_words(taps, n):
    """Nominal bank of float taps given as output gains: N-point DFT, 16384 for a gain of 4, rounded and saturated."""
    w = tap_spectra(taps, n).reshape(4, n) * (1 << COEF_FRAC) / 4
    return sat(np.floor(w.real + 0.5), 16), sat(np.floor(w.imag + 0.5), 16)


# UNIT MODEL

class FiltModel:
    """Cycle model of svl_fdeq_filt with svl_fdeq_bank from reset.

    Inputs are given per cycle from the first cycle after reset; block t leaves
    in cycle t + 40 and uses the bank that is active in cycle t + 19.
    """

    def __init__(self, p):
        self.p = p
        self.n = frame_len(p)

    def run(self, x, y, valid, epoch=None, we=None, filt=None, wdata_re=None, wdata_im=None, flip=None,
            start=None):
        cycles, ep = x.shape
        n = self.n
        zero = np.zeros(cycles, dtype=np.int64)
        epoch = zero if epoch is None else np.asarray(epoch)
        we = zero if we is None else np.asarray(we)
        filt = zero if filt is None else np.asarray(filt)
        flip = zero if flip is None else np.asarray(flip)
        start = zero if start is None else np.asarray(start)

        # FRAMES AND FORWARD TRANSFORM
        rows = frames(x, y, valid).reshape(cycles * 2, n)
        f_re, f_im = np.real(rows).astype(np.int64), np.imag(rows).astype(np.int64)
        bins_re, bins_im, exponent = spectra(f_re, f_im)
        bins_re = bins_re.reshape(cycles, 2, n)
        bins_im = bins_im.reshape(cycles, 2, n)
        exponent = exponent.reshape(cycles, 2)

        # BANKS, CYCLE BY CYCLE
        start_re, start_im = start_bank(n)
        banks_re = [start_re.copy(), start_re.copy()]
        banks_im = [start_im.copy(), start_im.copy()]
        select = 0
        sel = np.zeros(cycles + LAT_FDEQ, dtype=np.int64)
        used_re = np.zeros((cycles, 4, n), dtype=np.int64)
        used_im = np.zeros((cycles, 4, n), dtype=np.int64)
        for c in range(cycles + MULT_STAGE):
            sel[c] = select
            t = c - MULT_STAGE
            if t >= 0:
                used_re[t], used_im[t] = banks_re[select], banks_im[select]
            if c >= cycles:
                continue
            if start[c]:
                banks_re = [start_re.copy(), start_re.copy()]
                banks_im = [start_im.copy(), start_im.copy()]
                select = 0
                continue
            if we[c]:
                banks_re[1 - select][int(filt[c])] = wdata_re[c]
                banks_im[1 - select][int(filt[c])] = wdata_im[c]
            if flip[c]:
                select ^= 1
        sel[cycles + MULT_STAGE:] = select

        # PRODUCTS AND INVERSE
        (xo_re, xo_im), (yo_re, yo_im) = filter_spectra(
            bins_re[:, 0], bins_im[:, 0], exponent[:, 0], bins_re[:, 1], bins_im[:, 1], exponent[:, 1],
            used_re, used_im)
        out_x = np.zeros((cycles + LAT_FDEQ, self.p), dtype=complex)
        out_y = np.zeros((cycles + LAT_FDEQ, self.p), dtype=complex)
        out_valid = np.zeros(cycles + LAT_FDEQ, dtype=bool)
        out_epoch = np.zeros(cycles + LAT_FDEQ, dtype=np.int64)
        out_x[LAT_FDEQ:] = xo_re + 1j * xo_im
        out_y[LAT_FDEQ:] = yo_re + 1j * yo_im
        out_valid[LAT_FDEQ:] = valid
        out_epoch[LAT_FDEQ:] = epoch
        return {"x": out_x, "y": out_y, "valid": out_valid, "epoch": out_epoch, "sel": sel,
                "bank_re": used_re, "bank_im": used_im, "spectra": (bins_re, bins_im, exponent)}
