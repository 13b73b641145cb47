import numpy as np

from model.fixed import sat

OVERLAP = 64
BULK_DELAY = 32


def frame_len(p):
    return 2 * p + OVERLAP


# FLOAT REFERENCE

def dispersion_response(n, spread, delay=BULK_DELAY):
    """Frequency response over natural bins 0..n-1 of a quadratic-phase filter.

    `spread` is the impulse response length in samples (group delay range over
    the band), centred on `delay`.
    """
    w = 2 * np.pi * np.fft.fftfreq(n)
    curvature = spread / (4 * np.pi)
    return np.exp(1j * curvature * w * w) * np.exp(-1j * w * delay)


def overlap_save(x, response):
    """Float overlap-save over the whole stream: frames of n, first 64 dropped."""
    n = len(response)
    keep = n - OVERLAP
    x = np.asarray(x, dtype=complex)
    blocks = len(x) // keep
    history = np.zeros(OVERLAP, dtype=complex)
    out = np.empty(blocks * keep, dtype=complex)
    for b in range(blocks):
        block = x[b * keep:(b + 1) * keep]
        frame = np.concatenate([history, block])
        out[b * keep:(b + 1) * keep] = np.fft.ifft(np.fft.fft(frame) * response)[OVERLAP:]
        history = frame[-OVERLAP:]
    return out


def apply_dispersion(x, spread):
    """Whole-stream circular dispersion without bulk delay, for test signals."""
    n = len(x)
    return np.fft.ifft(np.fft.fft(x) * dispersion_response(n, spread, delay=0))


def sqnr_db(reference, measured):
    reference = np.asarray(reference, dtype=complex)
    error = np.asarray(measured, dtype=complex) - reference
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(np.sum(np.abs(error) ** 2), 1e-30))


# BIT-TRUE TRANSFORM

LAT_CD = 40
MULT_STAGE = 19  # block t meets the coefficient multiplier in cycle t + 19
COEF_FRAC = 14

_m = np.arange(256)
COS = np.round(16384 * np.cos(2 * np.pi * _m / 256)).astype(np.int64)
SIN = np.round(16384 * np.sin(2 * np.pi * _m / 256)).astype(np.int64)
ORDER = (0, 2, 1, 3)


def bitrev(n):
    bits = n.bit_length() - 1
    idx = np.arange(n)
    rev = np.zeros(n, dtype=np.int64)
    for b in range(bits):
        rev |= ((idx >> b) & 1) << (bits - 1 - b)
    return rev


def bypass_coefficients(n):
    m = (BULK_DELAY * np.arange(n) * 256 // n) % 256
    return COS[m].copy(), -SIN[m]


def rotate(re, im, m, inverse):
    c, s = COS[m], SIN[m]
    if inverse:
        return (re * c - im * s + 8192) >> 14, (im * c + re * s + 8192) >> 14
    return (re * c + im * s + 8192) >> 14, (im * c - re * s + 8192) >> 14


def section(re, im, group, inverse):
    """One DIF section over the last axis; `re`/`im` have shape (rows, N)."""
    rows, n = re.shape
    if group == 2:
        a_re = re.reshape(rows, n // 2, 2)
        a_im = im.reshape(rows, n // 2, 2)
        z_re = np.stack([a_re[..., 0] + a_re[..., 1], a_re[..., 0] - a_re[..., 1]], axis=-1)
        z_im = np.stack([a_im[..., 0] + a_im[..., 1], a_im[..., 0] - a_im[..., 1]], axis=-1)
        return z_re.reshape(rows, n), z_im.reshape(rows, n)
    quarter = group // 4
    a_re = re.reshape(rows, n // group, 4, quarter)
    a_im = im.reshape(rows, n // group, 4, quarter)
    b0 = (a_re[:, :, 0] + a_re[:, :, 2], a_im[:, :, 0] + a_im[:, :, 2])
    b2 = (a_re[:, :, 0] - a_re[:, :, 2], a_im[:, :, 0] - a_im[:, :, 2])
    b1 = (a_re[:, :, 1] + a_re[:, :, 3], a_im[:, :, 1] + a_im[:, :, 3])
    d_re, d_im = a_re[:, :, 1] - a_re[:, :, 3], a_im[:, :, 1] - a_im[:, :, 3]
    b3 = (-d_im, d_re) if inverse else (d_im, -d_re)
    c = [(b0[0] + b1[0], b0[1] + b1[1]), (b0[0] - b1[0], b0[1] - b1[1]),
         (b2[0] + b3[0], b2[1] + b3[1]), (b2[0] - b3[0], b2[1] - b3[1])]
    n2 = np.arange(quarter)
    z_re = np.empty_like(a_re)
    z_im = np.empty_like(a_im)
    for q in range(4):
        m = n2 * ORDER[q] * 256 // group
        z_re[:, :, q], z_im[:, :, q] = rotate(c[q][0], c[q][1], m, inverse)
    return z_re.reshape(rows, n), z_im.reshape(rows, n)


def bfp(re, im):
    """Per-row block floating point: smallest shift 0..3 that fits 16 bits."""
    peak = np.maximum(np.max(np.maximum(re, -re - 1), axis=1), np.max(np.maximum(im, -im - 1), axis=1))
    shift = np.select([peak < (1 << 15), peak < (1 << 16), peak < (1 << 17)], [0, 1, 2], 3)
    out_re = sat(rnd_rows(re, shift), 16)
    out_im = sat(rnd_rows(im, shift), 16)
    return out_re, out_im, shift


def rnd_rows(v, shift):
    shift = shift[:, None]
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    return (v + half) >> shift


def forward(frame_re, frame_im):
    """Frames (rows, N) of 10-bit samples to natural-order bins and exponents."""
    n = frame_re.shape[1]
    re, im = frame_re * 64, frame_im * 64
    exponent = np.zeros(frame_re.shape[0], dtype=np.int64)
    for group in (n, n // 4, n // 16, n // 64):
        re, im = section(re, im, group, False)
        re, im, s = bfp(re, im)
        exponent += s
    rev = bitrev(n)
    return re[:, rev], im[:, rev], exponent


def inverse(bins_re, bins_im, coef_re, coef_im, exponent):
    """Coefficient product, inverse transform and output scaling to 10 bits."""
    n = bins_re.shape[1]
    re = (bins_re * coef_re - bins_im * coef_im + 8192) >> 14
    im = (bins_re * coef_im + bins_im * coef_re + 8192) >> 14
    re, im, s = bfp(re, im)
    exponent = exponent + s
    for group in (n, n // 4, n // 16):
        re, im = section(re, im, group, True)
        re, im, s = bfp(re, im)
        exponent += s
    re, im = section(re, im, n // 64, True)
    rev = bitrev(n)
    re, im = re[:, rev][:, OVERLAP:], im[:, rev][:, OVERLAP:]
    shift = 6 + (n.bit_length() - 1) - exponent
    return sat(scale_rows(re, shift), 10), sat(scale_rows(im, shift), 10)


def scale_rows(v, shift):
    up = np.maximum(-shift, 0)[:, None]
    return rnd_rows(v << up, np.maximum(shift, 0))


# UNIT MODEL

class CdModel:
    """Cycle model of svl_cd. Inputs per cycle, outputs per cycle."""

    def __init__(self, p):
        self.p = p
        self.n = frame_len(p)
        self.bank_re = [np.zeros(self.n, dtype=np.int64) for _ in range(2)]
        self.bank_im = [np.zeros(self.n, dtype=np.int64) for _ in range(2)]
        self.bypass = bypass_coefficients(self.n)

    def run(self, x, y, valid, epoch, cfg_bypass, cfg_bank, coef_we=None, coef_bank=None,
            coef_addr=None, coef_re=None, coef_im=None, read_bank=None, read_addr=None):
        """x, y: complex int (cycles, 2P). Returns per-cycle outputs and the block records."""
        cycles = len(valid)
        ep = 2 * self.p
        n = self.n
        zero = np.zeros(cycles, dtype=np.int64)
        coef_we = zero if coef_we is None else coef_we
        coef_bank = zero if coef_bank is None else coef_bank
        coef_addr = zero if coef_addr is None else coef_addr
        coef_re = zero if coef_re is None else coef_re
        coef_im = zero if coef_im is None else coef_im
        read_bank = coef_bank if read_bank is None else read_bank
        read_addr = coef_addr if read_addr is None else read_addr

        # FRAMES AND FORWARD TRANSFORM
        history = np.zeros((2, OVERLAP), dtype=complex)
        frames = np.zeros((cycles, 2, n), dtype=complex)
        for t in range(cycles):
            block = np.stack([x[t], y[t]])
            frames[t] = np.concatenate([history, block], axis=1)
            if valid[t]:
                history = block[:, ep - OVERLAP:]
        flat = frames.reshape(cycles * 2, n)
        f_re = np.real(flat).astype(np.int64)
        f_im = np.imag(flat).astype(np.int64)
        bins_re, bins_im, exponent = forward(f_re, f_im)

        # CONTROL AND BANKS, CYCLE BY CYCLE
        out_x = np.zeros((cycles + LAT_CD, ep), dtype=complex)
        out_y = np.zeros((cycles + LAT_CD, ep), dtype=complex)
        out_valid = np.zeros(cycles + LAT_CD, dtype=bool)
        out_epoch = np.zeros(cycles + LAT_CD, dtype=np.int64)
        bank_use = np.zeros(cycles + LAT_CD, dtype=np.int64)
        rdata = np.zeros((cycles + 1, 2), dtype=np.int64)
        used = np.zeros((cycles, 2), dtype=np.int64)  # (bypass, bank) per block
        work_bypass, work_bank, work_epoch, loaded = 0, 0, 0, False
        coefs = np.zeros((cycles, 2, n), dtype=np.int64)
        for c in range(cycles + LAT_CD):
            bank_use[c] = work_bank
            t = c - MULT_STAGE
            if 0 <= t < cycles:
                if work_bypass:
                    coefs[t, 0], coefs[t, 1] = self.bypass
                else:
                    coefs[t, 0] = self.bank_re[work_bank]
                    coefs[t, 1] = self.bank_im[work_bank]
                used[t] = (work_bypass, work_bank)
            if c < cycles:
                if coef_we[c] and coef_addr[c] < n:
                    self.bank_re[int(coef_bank[c])][int(coef_addr[c])] = coef_re[c]
                    self.bank_im[int(coef_bank[c])][int(coef_addr[c])] = coef_im[c]
                if read_addr[c] < n:
                    rdata[c + 1] = (self.bank_re[int(read_bank[c])][int(read_addr[c])],
                                    self.bank_im[int(read_bank[c])][int(read_addr[c])])
                else:
                    rdata[c + 1] = (0, 0)
            t = c - (MULT_STAGE - 1)
            if 0 <= t < cycles and valid[t] and (not loaded or epoch[t] != work_epoch):
                cc = min(c, cycles - 1)
                work_bypass, work_bank = int(cfg_bypass[cc]), int(cfg_bank[cc])
                work_epoch, loaded = int(epoch[t]), True

        # PRODUCT AND INVERSE
        coef_re_rows = np.repeat(coefs[:, 0], 2, axis=0)
        coef_im_rows = np.repeat(coefs[:, 1], 2, axis=0)
        o_re, o_im = inverse(bins_re, bins_im, coef_re_rows, coef_im_rows, exponent)
        out = (o_re + 1j * o_im).reshape(cycles, 2, ep)
        out_x[LAT_CD:] = out[:, 0]
        out_y[LAT_CD:] = out[:, 1]
        out_valid[LAT_CD:] = valid
        out_epoch[LAT_CD:] = epoch
        return {"x": out_x, "y": out_y, "valid": out_valid, "epoch": out_epoch,
                "bank_use": bank_use, "rdata": rdata, "used": used, "coefs": coefs,
                "frames": frames}
