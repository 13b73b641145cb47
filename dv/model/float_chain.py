from dataclasses import dataclass

import numpy as np

from chan import channel

OVERLAP = 64
BULK_DELAY = 32
TAPS = 15
CENTRE = 7


@dataclass
class FloatConfig:
    p: int = 32
    mod: str = "qpsk"
    spacing: int = 64
    cd_t2: float = 0.0
    ppm: float = 0.0  # only used to design the CD set
    cd_rolloff: float = None  # band-limited CD set for this rolloff, None for the whole ADC band
    acq_blocks: int = 128  # spectral-line window for the timing preload
    tl_kp: float = 2 ** -6
    tl_ki: float = 2 ** -18
    tl_delay: int = 3  # timing loop delay in blocks
    ted_form: str = "trace"  # "trace" (Gardner sum) or "det" (determinant form)
    rolloff: float = 0.2  # pulse roll-off, which sets the tone at lock that scales the determinant form
    tl_settle: int = 512  # timing-loop blocks dropped before the equalizer starts
    cma_x: int = 256  # X-only CMA updates
    cma_xy: int = 256  # joint CMA updates
    mu_cma: float = 2 ** -11  # per gradient window, 2^(1 - s) for the step s of the chain
    mu_dd: float = 2 ** -11
    rde: int = 64  # RDE updates between joint CMA and DD-LMS (16QAM)
    mu_rde: float = 2 ** -12
    eq_delay: int = 56  # blocks from the last block of a gradient window to its update
    foe_en: bool = True
    foe_win: int = 16  # blocks per estimate
    foe_avg: float = 2 ** -3
    vv_n: int = 0  # 0 disables Viterbi-and-Viterbi
    kp: float = 2 ** -5
    ki: float = 2 ** -10
    integral_blocks: int = 1
    skip_blocks: int = 0  # output blocks dropped before counting errors


# FRONT END
def front_end(lanes):
    """DC removal, Gram-Schmidt IQ correction and unit power per polarization."""
    out = []
    for pol in range(2):
        i = lanes[2 * pol].astype(float).ravel()
        q = lanes[2 * pol + 1].astype(float).ravel()
        i -= i.mean()
        q -= q.mean()
        i /= np.sqrt(np.mean(i * i))
        q -= np.mean(i * q) * i
        q /= np.sqrt(np.mean(q * q))
        out.append((i + 1j * q) / np.sqrt(2))
    return np.stack(out)


# CD COMPENSATION
def cd_response(cd_t2, n, ppm=0.0, rolloff=None):
    return channel.cd_response(cd_t2, np.fft.fftfreq(n), ppm, BULK_DELAY, rolloff)


def overlap_save(x, p, response):
    keep = 2 * p
    blocks = x.shape[-1] // keep
    out = np.empty((x.shape[0], blocks * keep), dtype=complex)
    history = np.zeros((x.shape[0], OVERLAP), dtype=complex)
    for b in range(blocks):
        frame = np.concatenate([history, x[:, b * keep:(b + 1) * keep]], axis=1)
        out[:, b * keep:(b + 1) * keep] = np.fft.ifft(np.fft.fft(frame, axis=1) * response, axis=1)[:, OVERLAP:]
        history = frame[:, -OVERLAP:]
    return out


# TIMING RECOVERY
def cubic(x, pos):
    base = np.floor(pos).astype(np.int64)
    mu = pos - base
    c0 = -mu * (mu - 1) * (mu - 2) / 6
    c1 = (mu + 1) * (mu - 1) * (mu - 2) / 2
    c2 = -(mu + 1) * mu * (mu - 2) / 2
    c3 = (mu + 1) * mu * (mu - 1) / 6
    return c0 * x[:, base - 1] + c1 * x[:, base] + c2 * x[:, base + 1] + c3 * x[:, base + 2]


# DETECTOR MATRICES
def gardner_matrix(block):
    """G, the Hermitian part of the sum of r(n-1/2) (r(n) - r(n-1))^H over the block's symbols."""
    centres, mids = block[:, 0::2], block[:, 1::2]
    g = mids[:, :-1] @ np.conj(centres[:, 1:] - centres[:, :-1]).T
    return (g + np.conj(g).T) / 2


def tone_matrix(block):
    """Q, the in-phase part of the 2-sps tone, the sum of (-1)^k r(k) r(k)^H."""
    sign = np.where(np.arange(block.shape[1]) % 2 == 0, 1.0, -1.0)
    return (block * sign) @ np.conj(block).T


def detector_matrix(block):
    return tone_matrix(block) + 1j * gardner_matrix(block)


def tone_at_lock(cfg):
    """Q of one state at lock relative to P times its power: 4 rolloff / pi for a root-raised-cosine pulse."""
    return 4 * cfg.rolloff / np.pi


def timing_error(block, cfg):
    """Detector output scaled to the timing error in symbols near lock, positive when sampling early.

    The trace form is -Im tr C, the Gardner sum. The determinant form -Im det C has the same slope
    at zero DGD, where det C = (q + jg)^2 and so Im det C = q Im tr C.
    """
    scale = np.mean(np.abs(block) ** 2) * cfg.p
    c = detector_matrix(block)
    if cfg.ted_form == "trace":
        return -np.imag(np.trace(c)) / scale
    return -np.imag(np.linalg.det(c)) / (tone_at_lock(cfg) * scale * scale)


def spectral_line(x, p, blocks):
    """Sample rate offset and the position of the first symbol centre of the last window block.

    Per block, the square-law line at 1/T is Z = sum (-1)^k (|x[k]|^2 + j Re(x[k] x*[k-1])) over both
    polarizations. Z turns by -2*pi*P*eps per block, measured over a lag of two blocks.
    """
    keep = 2 * p
    k = np.arange(keep)
    sign = np.where(k % 2 == 0, 1.0, -1.0)
    power = (np.abs(x) ** 2).sum(axis=0)
    adjacent = np.real(x[:, 1:] * np.conj(x[:, :-1])).sum(axis=0)
    adjacent = np.concatenate(([0.0], adjacent))
    first = 2
    z = np.array([np.sum(sign * (power[b * keep + k] + 1j * adjacent[b * keep + k]))
                  for b in range(first, first + blocks + 2)])
    rotation = np.angle(np.sum(z[2:] * np.conj(z[:-2])))
    eps = -rotation / (4 * np.pi * p)

    # Angle at the middle of the last block, taken back to its sample 0
    last = first + blocks + 1
    phase = np.angle(z[-1]) + np.pi * eps * p
    return eps, last * keep + 2 * ((-phase / (2 * np.pi)) % 1.0) * (1 + eps)


def tone_line(x, p, first, blocks):
    """Spectral-line matrix of every block from first: sum (-1)^k (r(k) r(k)^H + j Herm r(k) r(k-1)^H)."""
    keep = 2 * p
    sign = np.where(np.arange(keep) % 2 == 0, 1.0, -1.0)
    out = []
    for b in range(first, first + blocks):
        cur = x[:, b * keep:(b + 1) * keep]
        prev = x[:, b * keep - 1:(b + 1) * keep - 1]
        lag = (cur * sign) @ np.conj(prev).T
        out.append((cur * sign) @ np.conj(cur).T + 0.5j * (lag + np.conj(lag).T))
    return np.array(out)


def spectral_line_det(x, p, blocks):
    """spectral_line for the determinant form: det of the tone matrix turns at twice the timing rate,
    and its half angle gives the mean phase of the two principal states, modulo half a symbol.
    """
    keep = 2 * p
    first = 2
    z = np.linalg.det(tone_line(x, p, first, blocks + 2))
    rotation = np.angle(np.sum(z[2:] * np.conj(z[:-2])))
    eps = -rotation / (8 * np.pi * p)
    last = first + blocks + 1
    phase = (np.angle(z[-1]) + 2 * np.pi * eps * p) / 2
    return eps, last * keep + 2 * ((-phase / (2 * np.pi)) % 0.5) * (1 + eps)


def timing(x, cfg):
    """Gardner-tracked interpolation to 2 samples per symbol, preloaded from the spectral line.

    Returns the samples and their positions in the input stream.
    """
    p = cfg.p
    line = spectral_line if cfg.ted_form == "trace" else spectral_line_det
    eps, pos = line(x, p, cfg.acq_blocks)
    delta = 1.0 + eps
    integ = eps
    limit = x.shape[1] - 8
    out, where = [], []
    pending = [0.0] * cfg.tl_delay
    while pos + 2 * p * delta < limit:
        grid = pos + np.arange(2 * p) * delta
        block = cubic(x, grid)
        out.append(block)
        where.append(grid)
        if cfg.ted_form == "trace":
            centres, mids = block[:, 0::2], block[:, 1::2]
            err = np.sum(np.real(np.conj(mids[:, :-1]) * (centres[:, :-1] - centres[:, 1:])))
            err /= np.mean(np.abs(block) ** 2) * p
        else:
            err = timing_error(block, cfg)
        pending.append(err)
        e = pending.pop(0)
        integ += cfg.tl_ki * e
        pos = grid[-1] + delta + cfg.tl_kp * e
        delta = 1.0 + integ
    return np.concatenate(out, axis=1), np.concatenate(where)


# EQUALIZER
def windows(x, count):
    """x[2j+1-t] for output j and tap t, from the start of the stream."""
    start = TAPS + 1  # even, so that tap 7 stays on symbol centres
    idx = start + 2 * np.arange(count)[:, None] + 1 - np.arange(TAPS)[None, :]
    return x[:, idx]


def decide(z, mod):
    if mod == "qpsk":
        return (np.sign(z.real) + 1j * np.sign(z.imag)) / np.sqrt(2)
    levels = np.array([-3, -1, 1, 3]) / np.sqrt(10)
    re = levels[np.argmin(np.abs(z.real[..., None] - levels), axis=-1)]
    im = levels[np.argmin(np.abs(z.imag[..., None] - levels), axis=-1)]
    return re + 1j * im


# 16QAM RINGS
RDE_RADIUS = np.array([0.2, 1.0, 1.8])  # |s|^2 of the inner, middle and outer ring at unit power
MIDDLE_OFFSET = np.arctan(0.5)  # middle-ring points sit this far either side of pi/4


def rings(y):
    power = np.abs(y) ** 2
    return np.where(power < 0.6, 0, np.where(power < 1.4, 1, 2))


def lane_errors(angle, ring):
    """Angle to the nearest constellation point of the symbol's ring, modulo pi/2."""
    t = np.mod(angle, np.pi / 2)
    centre = np.full(t.shape, np.pi / 4)
    middle = ring == 1
    centre[middle] = np.where(t[middle] < np.pi / 4, np.pi / 4 - MIDDLE_OFFSET, np.pi / 4 + MIDDLE_OFFSET)
    return t - centre


# FREQUENCY OFFSET
class FrequencyEstimator:
    """Fourth-power differential estimate over foe_win blocks, unwrapped average, feedforward derotation."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.est, self.acc, self.dw, self.start = 0.0, 0.0, 0.0, 0.0
        self.prev = None
        self.count = 0

    def block(self, y):
        """Derotated block and the derotation phase of every symbol."""
        p = self.cfg.p
        phase = self.start + (np.arange(p) + 1) * self.dw
        if self.prev is None:
            self.prev = y[:, :1]
        diff = y * np.conj(np.concatenate([self.prev, y[:, :-1]], axis=1))
        self.acc += np.sum(diff ** 4)
        self.prev = y[:, -1:]
        self.count += 1
        if self.count % self.cfg.foe_win == 0:
            self.est += self.cfg.foe_avg * np.angle(np.exp(1j * (np.angle(self.acc) - self.est)))
            self.acc = 0.0
        self.start += p * self.dw
        if self.cfg.foe_en:
            self.dw = self.est / 4
        return y * np.exp(-1j * phase), phase


# CARRIER PHASE
class Dpll:
    """Parallel DPLL of one polarization: block-start phase plus Kp times a prefix sum of lane errors.

    The integral path acts on the block mean of the linearised error sum, l blocks late.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.psi, self.freq = 0.0, 0.0
        self.sums = [0.0] * cfg.integral_blocks
        k = np.arange(cfg.p)
        self.k = k
        self.weights = 1 - cfg.kp * (cfg.p - 1 - k)

    def block(self, y):
        cfg, k = self.cfg, self.k
        ring = rings(y) if cfg.mod != "qpsk" else np.full(cfg.p, 2)
        new_freq = self.freq + cfg.ki * self.sums[-cfg.integral_blocks] / cfg.p
        eps = lane_errors(np.angle(y) - k * self.freq - self.psi, ring)
        lane = self.psi + cfg.kp * np.cumsum(eps) + (k + 1) * new_freq
        self.sums.append(float(np.sum(self.weights * eps)))
        self.psi = self.psi + cfg.kp * eps.sum() + cfg.p * new_freq
        self.freq = new_freq
        return lane


# EQUALIZER, FREQUENCY AND CARRIER LOOP
def receiver(x, cfg):
    """Equalizer, frequency estimator and DPLL block by block, with the DD error formed after the
    carrier rotation and rotated back into the equalizer output frame, as the chain forms it.

    Block b contributes the symbols j = b mod 4 (mod 4) to the gradient window, and a window of four
    blocks updates the taps eq_delay blocks after its last block, as the error return pairs them.
    """
    p = cfg.p
    count = (x.shape[1] - 2 * TAPS) // 2
    win = windows(x, count)
    h = np.zeros((2, 2, TAPS), dtype=complex)  # output, input, tap
    h[0, 0, CENTRE] = 1.0
    radius = 1.0 if cfg.mod == "qpsk" else 1.32
    estimator = FrequencyEstimator(cfg)
    loops = [Dpll(cfg), Dpll(cfg)]
    out = np.empty((2, count // p * p), dtype=complex)
    window = np.zeros_like(h)
    pending = []  # (block at which it applies, window number, step)
    for b in range(count // p):
        while pending and pending[0][0] <= b:
            _, n, step = pending.pop(0)
            h += step
            if n == cfg.cma_x:
                h[1, 1] = np.conj(h[0, 0][::-1])
                h[1, 0] = -np.conj(h[0, 1][::-1])
        u = win[:, b * p:(b + 1) * p]  # input, symbol, tap
        y = np.einsum("oit,ist->os", h, u)
        derotated, foe_phase = estimator.block(y)
        lanes = np.stack([loop.block(derotated[pol]) for pol, loop in enumerate(loops)])
        z = derotated * np.exp(-1j * lanes)
        out[:, b * p:(b + 1) * p] = z

        # Error in the equalizer output frame
        n = b // 4 + 1  # window of this block, counted from 1
        if n <= cfg.cma_x + cfg.cma_xy:
            err = y * (radius - np.abs(y) ** 2)
            mu = cfg.mu_cma
        elif cfg.mod != "qpsk" and n <= cfg.cma_x + cfg.cma_xy + cfg.rde:
            err = y * (RDE_RADIUS[rings(y)] - np.abs(y) ** 2)
            mu = cfg.mu_rde
        else:
            err = (decide(z, cfg.mod) - z) * np.exp(1j * (lanes + foe_phase))
            mu = cfg.mu_dd
        used = np.arange(b % 4, p, 4)
        window += np.einsum("os,ist->oit", err[:, used], np.conj(u[:, used]))
        if b % 4 == 3:
            step = mu * window
            if n <= cfg.cma_x:
                step[1] = 0
            pending.append((b + cfg.eq_delay, n, step))
            window = np.zeros_like(h)
    return out


# PILOTS AND DECISIONS
def resolve_quadrant(z, pilot_sym, first_index, spacing):
    """Rotate each pilot period by the quadrant that two successive pilots agree on."""
    out = z.copy()
    index = first_index + np.arange(len(z))
    where = np.nonzero(index % spacing == 0)[0]
    rot, last = 0, None
    for n, pos in enumerate(where):
        r = int(np.round(np.angle(z[pos] / pilot_sym[n]) / (np.pi / 2))) % 4
        if r == last:
            rot = r
        last = r
        end = where[n + 1] if n + 1 < len(where) else len(z)
        out[pos:end] = z[pos:end] * (-1j) ** rot
    return out


def hard_bits(z, mod):
    if mod == "qpsk":
        return np.stack([(z.real < 0), (z.imag < 0)], axis=-1).astype(np.int64)
    inner_re = np.abs(z.real) * np.sqrt(10) < 2
    inner_im = np.abs(z.imag) * np.sqrt(10) < 2
    return np.stack([(z.real < 0), (z.imag < 0), inner_re, inner_im], axis=-1).astype(np.int64)


def align(z, sym, probe=1024):
    """Transmitted polarization and offset of a recovered stream, by correlation over all quadrants.

    The probe is taken from the middle of the stream, where the loops have settled.
    """
    at = max(len(z) // 2 - probe, 0)
    best = None
    for source in range(sym.shape[0]):
        ref = sym[source]
        window = z[at:at + probe]
        corr = np.abs(np.correlate(np.sign(ref.real) + 1j * np.sign(ref.imag),
                                   np.sign(window.real) + 1j * np.sign(window.imag), mode="valid"))
        if best is None or corr.max() > best[0]:
            best = (corr.max(), source, int(np.argmax(corr)) - at)
    return best[1], best[2]


def recover(chan_out, cfg):
    """Carrier-recovered symbols of both polarizations, from the first equalizer block on."""
    lanes = [chan_out.lanes[name] for name in ("xi", "xq", "yi", "yq")]
    x = front_end(lanes)
    x = overlap_save(x, cfg.p, cd_response(cfg.cd_t2, 2 * cfg.p + OVERLAP, cfg.ppm, cfg.cd_rolloff))
    x, _ = timing(x, cfg)
    return receiver(x[:, cfg.tl_settle * 2 * cfg.p:], cfg)


def run(chan_out, cfg):
    """Bit errors and bits counted per polarization.

    Left out against the RTL: fixed-point arithmetic, fractional deskew, loss of signal,
    the equalizer's error delay and four-block gradient sampling, the timing loop's
    pipeline beyond a few blocks, V&V, configuration epochs and the pilot search (the
    pilot grid comes from the transmitted stream, the quadrant from received pilots).
    """
    z = recover(chan_out, cfg)
    start = cfg.skip_blocks * cfg.p
    result = []
    for pol in range(2):
        stream = z[pol, start:]
        source, offset = align(stream, chan_out.sym)
        tx = chan_out.sym[source]
        stream = stream[:len(tx) - offset]
        pilots = tx[offset:offset + len(stream)][chan_out.pilot[offset:offset + len(stream)]]
        fixed = resolve_quadrant(stream, pilots, offset, cfg.spacing)
        bits = hard_bits(fixed, cfg.mod)
        ref = chan_out.bits[source, offset:offset + len(fixed), :bits.shape[1]]
        # The quadrant is known once two pilots agree
        data = ~chan_out.pilot[offset:offset + len(fixed)]
        data[:2 * cfg.spacing] = False
        errors = int((bits[data] != ref[data]).sum())
        result.append((errors, int(data.sum()) * bits.shape[1]))
    return result
