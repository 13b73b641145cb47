import numpy as np

from model import chain

OVERLAP = 64
TAPS = 65
CENTRE = 32
SMP_W = 10
TAP_W = 16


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
