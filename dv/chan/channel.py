from dataclasses import dataclass

import numpy as np

from model.pilot import pilot_bits, qpsk

ADC_W = 8
OVERSAMPLE = 8  # fine grid per symbol before resampling to ADC times
PULSE_SPAN = 24  # symbols of margin around the simulated stream
LANES = ("xi", "xq", "yi", "yq")
LIGHT_M_S = 299792458.0


@dataclass
class ChannelConfig:
    p: int = 32
    mod: str = "qpsk"
    mod_switch: tuple = ()  # (first stream index, mod) pairs, in order, that change the format
    spacing: int = 64  # pilot every S symbols, None for no pilots
    rolloff: float = 0.2
    cd_t2: float = 0.0  # accumulated dispersion beta2*L in symbol periods squared
    rotation: object = None  # 2x2 unitary, "random" or None for identity
    dgd: float = 0.0  # differential group delay in symbols
    dgd_rate: float = 0.0  # DGD change per symbol, ramping from dgd
    psp: object = None  # unitary aligning the principal states, "random" or None
    freq_offset: float = 0.0  # carrier offset in cycles per symbol
    linewidth_t: float = 0.0  # combined laser linewidth times T
    pn_bursts: tuple = ()  # (symbol time, length in symbols, linewidth times T) of raised Wiener noise
    fjit_amp: float = 0.0  # sinusoidal frequency jitter amplitude, cycles per symbol
    fjit_freq: float = 0.0  # its rate, cycles per symbol
    phase0: float = 0.0
    phase_steps: tuple = ()  # (symbol time, radians) carrier phase jumps
    freq_steps: tuple = ()  # (symbol time, cycles per symbol) carrier frequency steps, phase continuous
    ppm: float = 300.0  # far-end symbol rate below P times the clock
    tjit_amp: float = 0.0  # sinusoidal timing jitter amplitude in symbols
    tjit_freq: float = 0.0  # its rate, cycles per symbol
    t0: float = 0.0  # extra symbol time of ADC sample 0
    snr_db: float = None  # SNR = 2/sigma^2 with sigma^2 the complex noise power at {+-1 +-j}
    acq_snr_db: float = None  # SNR of the first acq_blocks ADC clocks, when given
    acq_blocks: int = 0
    skew: tuple = (0.0, 0.0, 0.0, 0.0)  # lane delay in ADC samples, XI XQ YI YQ
    iq_gain: tuple = (1.0, 1.0)  # Q gain per polarization
    iq_phase: tuple = (0.0, 0.0)  # Q phase error per polarization, radians
    dc: tuple = (0.0, 0.0, 0.0, 0.0)  # lane offset in ADC codes
    adc_rms: float = 32.0  # RMS code per lane before clipping
    first_symbol: int = 0  # stream index of the first transmitted symbol
    pol_gain: tuple = (1.0, 1.0)  # transmitted amplitude per polarization
    differential_from: int = None  # stream index from which data symbols are differentially encoded
    tributary_turns: tuple = ()  # (stream index, polarization, quarter turns) of one sent tributary
    far_start: float = None  # symbol time at which the far end appears, noise alone before it
    lead_rms: float = None  # RMS code per lane of that noise, adc_rms when None


@dataclass
class ChannelOutput:
    lanes: dict  # lane name -> int64 array (blocks, 2P)
    sym: np.ndarray  # transmitted symbols (2, count), unit average power
    bits: np.ndarray  # transmitted bits (2, count, 4), unused slots zero
    pilot: np.ndarray  # pilot mask (count,)
    tau: np.ndarray  # symbol time of every ADC sample, symbol k at k
    lane_tau: np.ndarray  # the same per lane (4, samples), skew included
    phase: np.ndarray  # carrier phase at every ADC sample
    scale: float  # ADC codes per unit of received field


# SYMBOL MAPPING
def qam16_level(sign_bit, inner_bit):
    """Gray 16QAM component, the sign bit first and then the inner/outer bit."""
    return (1 - 2 * np.asarray(sign_bit)) * np.where(np.asarray(inner_bit) == 0, 3, 1)


def map_symbols(bits, mod):
    if mod == "qpsk":
        return qpsk(bits[..., 0], bits[..., 1])
    re = qam16_level(bits[..., 0], bits[..., 2])
    im = qam16_level(bits[..., 1], bits[..., 3])
    return (re + 1j * im) / np.sqrt(10)


def formats(index, mod, switch=()):
    """Format of every stream index: mod, changed at each (first index, mod) of switch."""
    out = np.full(len(index), mod, dtype=object)
    for start, new in switch:
        out[index >= start] = new
    return out


def quadrants(sym):
    """Quadrant 0 to 3 of each symbol, counter-clockwise from the first."""
    sr = (sym.real < 0).astype(np.int64)
    si = (sym.imag < 0).astype(np.int64)
    return 2 * si + (sr ^ si)


def differential_encode(sym, pilot, index, start):
    """Turn data symbol n from stream index start on by j^v, v the quadrant of the previous sent data symbol.

    Pilots are sent unchanged and skipped. v continues from the unencoded data symbol before start, so the
    switch needs no reference symbol.
    """
    data = np.flatnonzero(~pilot & (index >= start))
    before = np.flatnonzero(~pilot & (index < start))
    for pol in range(sym.shape[0]):
        first_v = quadrants(sym[pol, before[-1:]]).sum() if before.size else 0
        u = quadrants(sym[pol, data])
        v = (first_v + np.concatenate(([0], np.cumsum(u)[:-1]))) % 4
        sym[pol, data] = sym[pol, data] * 1j ** v
    return sym


def transmit(rng, count, mod="qpsk", spacing=64, first=0, switch=(), differential=None):
    """Random data with pilots at stream index n where n mod S is 0.

    A 16QAM pilot is its QPSK pilot on the outer corner, the 16QAM symbol of bits (b0, b1, 0, 0).
    The bits are those of the data before any differential encoding.
    """
    index = np.arange(first, first + count)
    pilot = np.zeros(count, dtype=bool) if spacing is None else (index % spacing == 0)
    bits = rng.integers(0, 2, size=(2, count, 4))
    qpsk_part = formats(index, mod, switch) == "qpsk"
    bits[:, qpsk_part, 2:] = 0
    sym = np.where(qpsk_part, map_symbols(bits, "qpsk"), map_symbols(bits, "16qam"))

    # Pilots
    if pilot.any():
        m = index[pilot] // spacing
        for pol in range(2):
            b0, b1 = pilot_bits(pol, int(m.max()) + 1)
            bits[pol, pilot, 0] = b0[m]
            bits[pol, pilot, 1] = b1[m]
            bits[pol, pilot, 2:] = 0
            sym[pol, pilot] = np.where(qpsk_part[pilot], map_symbols(bits[pol, pilot], "qpsk"),
                                       map_symbols(bits[pol, pilot], "16qam"))
    if differential is not None:
        sym = differential_encode(sym, pilot, index, differential)
    return sym, bits, pilot


# PULSE AND FIBRE
def rrc_response(freq, rolloff):
    """Root-raised-cosine amplitude, unit pulse energy, freq in cycles per symbol."""
    f = np.abs(freq)
    lo, hi = (1 - rolloff) / 2, (1 + rolloff) / 2
    out = np.zeros_like(f)
    out[f <= lo] = 1.0
    band = (f > lo) & (f < hi)
    out[band] = np.sqrt(0.5 * (1 + np.cos(np.pi / rolloff * (f[band] - lo))))
    return out


def dispersion(freq, cd_t2):
    """Fibre dispersion exp(j*beta2*L*w^2/2), w in radians per symbol."""
    w = 2 * np.pi * freq
    return np.exp(0.5j * cd_t2 * w * w)


def random_unitary(rng):
    a, b = rng.normal(size=2) + 1j * rng.normal(size=2)
    norm = np.sqrt(abs(a) ** 2 + abs(b) ** 2)
    a, b = a / norm, b / norm
    return np.array([[a, -np.conj(b)], [b, np.conj(a)]])


def rotation_matrix(angle, phase=0.0):
    """Polarization rotation by angle with a differential phase."""
    c, s = np.cos(angle), np.sin(angle)
    return np.array([[c, -s * np.exp(-1j * phase)], [s * np.exp(1j * phase), c]])


def principal_states(angle_deg, phase=0.0):
    """Principal states turned by angle_deg from X and Y, for ChannelConfig.psp."""
    return rotation_matrix(np.deg2rad(angle_deg), phase)


def _unitary(spec, rng):
    if spec is None:
        return np.eye(2, dtype=complex)
    if isinstance(spec, str) and spec == "random":
        return random_unitary(rng)
    return np.asarray(spec, dtype=complex)


def cd_from_ps_nm(ps_nm, baud, wavelength=1550e-9):
    """beta2*L in symbol periods squared for an accumulated dispersion in ps/nm."""
    beta2_l = -ps_nm * 1e-3 * wavelength ** 2 / (2 * np.pi * LIGHT_M_S)
    return beta2_l * baud * baud


def cd_spread(cd_t2, rolloff=0.2):
    """Impulse response length of the dispersion in symbols over the signal band."""
    return abs(cd_t2) * 2 * np.pi * (1 + rolloff)


def field_on_grid(sym, cfg, rng, states=False):
    """Received field of both polarizations on a grid of OVERSAMPLE per symbol.

    With states set, the principal states come back without DGD and rotation, and the
    rotation matrix with them.
    """
    count = sym.shape[1]
    grid = count * OVERSAMPLE
    freq = np.fft.fftfreq(grid, d=1.0 / OVERSAMPLE)
    spectrum = np.fft.fft(sym, axis=1)
    spectrum = np.tile(spectrum, (1, OVERSAMPLE))
    spectrum *= rrc_response(freq, cfg.rolloff) * dispersion(freq, cfg.cd_t2)

    # Polarization: principal states, DGD, then rotation
    psp = _unitary(cfg.psp, rng)
    rot = _unitary(cfg.rotation, rng)
    spectrum = psp @ spectrum
    if states:
        return np.fft.ifft(spectrum, axis=1) * OVERSAMPLE, rot
    delay = np.exp(-1j * np.pi * freq * cfg.dgd)
    spectrum = np.stack([spectrum[0] * delay, spectrum[1] / delay])
    spectrum = rot @ spectrum
    return np.fft.ifft(spectrum, axis=1) * OVERSAMPLE


def sample_grid(wave, times):
    """Cubic Lagrange interpolation of the periodic fine grid at symbol times."""
    pos = np.asarray(times) * OVERSAMPLE
    base = np.floor(pos).astype(np.int64)
    mu = pos - base
    n = wave.shape[-1]
    taps = [wave[..., (base + k) % n] for k in (-1, 0, 1, 2)]
    c0 = -mu * (mu - 1) * (mu - 2) / 6
    c1 = (mu + 1) * (mu - 1) * (mu - 2) / 2
    c2 = -(mu + 1) * mu * (mu - 2) / 2
    c3 = (mu + 1) * mu * (mu - 1) / 6
    return c0 * taps[0] + c1 * taps[1] + c2 * taps[2] + c3 * taps[3]


# CD COEFFICIENTS
CD_MARGIN = 0.005  # pass band beyond the signal band, cycles per symbol
CD_TAPER = 0.03  # raised-cosine fall to zero, cycles per symbol


def cd_band(freq, rolloff=0.2):
    """Weight of the band-limited set at freq cycles per symbol: 1 up to the pass edge, then a raised cosine."""
    edge = (1 + rolloff) / 2 + CD_MARGIN
    over = np.clip((np.abs(freq) - edge) / CD_TAPER, 0.0, 1.0)
    return 0.5 * (1 + np.cos(np.pi * over))


def cd_response(cd_t2, nu, ppm=0.0, bulk_delay=32, rolloff=0.2):
    """Compensation with the common bulk delay at nu cycles per ADC sample.

    The ADC runs at 2/(1 - ppm) samples per symbol. With rolloff None the inverse dispersion
    covers the whole ADC band.
    """
    nu = np.asarray(nu, dtype=float)
    freq = nu * 2.0 / (1.0 - ppm * 1e-6)
    response = np.conj(dispersion(freq, cd_t2)) * np.exp(-2j * np.pi * nu * bulk_delay)
    if rolloff is None:
        return response
    return response * cd_band(freq, rolloff)


def coefficient_words(response, one=1 << 14):
    top = (1 << 15) - 1
    re = np.clip(np.floor(response.real * one + 0.5), -top - 1, top).astype(np.int64)
    im = np.clip(np.floor(response.imag * one + 0.5), -top - 1, top).astype(np.int64)
    return list(zip(re, im))


def cd_coefficients(cd_t2, p, one=1 << 14, bulk_delay=32, ppm=0.0, rolloff=0.2):
    """The band-limited set of the CD unit specification for every overlap-save bin, as integer pairs."""
    nu = np.fft.fftfreq(2 * p + 64)
    return coefficient_words(cd_response(cd_t2, nu, ppm, bulk_delay, rolloff), one)


def full_band_cd_coefficients(cd_t2, p, one=1 << 14, bulk_delay=32, ppm=0.0):
    """Inverse dispersion over the whole ADC band, as integer pairs.

    Its response spans 8*pi*cd_t2 samples, so above 2.5 T^2 it outgrows the overlap and
    out-of-band noise wraps around the frame.
    """
    return cd_coefficients(cd_t2, p, one, bulk_delay, ppm, rolloff=None)


# RECEIVER
def lead_in(cfg):
    """Symbol time of ADC sample 0, clear of the circular wrap of the fine grid."""
    return PULSE_SPAN + np.ceil(cd_spread(cfg.cd_t2, cfg.rolloff) + cfg.dgd) + cfg.t0


def sample_times(samples, cfg):
    """Symbol time of each ADC sample: 2P samples per clock, symbols 1 - ppm slower."""
    n = np.arange(samples)
    step = 0.5 * (1.0 - cfg.ppm * 1e-6)
    tau = lead_in(cfg) + n * step
    if cfg.tjit_amp:
        tau = tau + cfg.tjit_amp * np.sin(2 * np.pi * cfg.tjit_freq * n * step)
    return tau


def carrier_phase(tau, cfg, rng):
    phase = cfg.phase0 + 2 * np.pi * cfg.freq_offset * tau
    if cfg.fjit_amp:
        phase += cfg.fjit_amp / cfg.fjit_freq * np.sin(2 * np.pi * cfg.fjit_freq * tau)
    for when, jump in cfg.phase_steps:
        phase += np.where(tau >= when, jump, 0.0)
    for when, step in cfg.freq_steps:
        phase += 2 * np.pi * step * np.maximum(tau - when, 0.0)
    if cfg.linewidth_t or cfg.pn_bursts:
        step = np.diff(tau, prepend=tau[0])
        linewidth = np.full(len(tau), float(cfg.linewidth_t))
        for start, length, burst in cfg.pn_bursts:
            linewidth[(tau >= start) & (tau < start + length)] = burst
        phase += np.cumsum(rng.normal(size=len(tau)) * np.sqrt(2 * np.pi * linewidth * step))
    return phase


def drifting_dgd(states, times, cfg):
    """Both polarizations at the given times, the principal states split by a DGD that ramps.

    The delay is applied by sampling each state at its own time, which a frequency-domain
    delay cannot do once it changes along the stream.
    """
    field, rot = states
    dgd = cfg.dgd + cfg.dgd_rate * (times - times[0])
    split = np.stack([sample_grid(field[0], times - dgd / 2), sample_grid(field[1], times + dgd / 2)])
    return rot @ split


def state_times(tau, cfg):
    """Symbol time seen by each principal state at the sample times tau, (2, samples).

    The DGD is split evenly, so tau stays the mean timing phase of the two states at any DGD.
    """
    tau = np.asarray(tau, dtype=float)
    dgd = cfg.dgd + cfg.dgd_rate * (tau - tau[..., :1])
    return np.stack([tau - dgd / 2, tau + dgd / 2])


def quantize(v):
    top = (1 << (ADC_W - 1)) - 1
    return np.clip(np.floor(v + 0.5), -top - 1, top).astype(np.int64)


def run(cfg, blocks, seed=1):
    """Transmit, propagate and sample `blocks` ADC clocks of 2P samples per lane."""
    rng = np.random.default_rng(seed)
    samples = blocks * 2 * cfg.p
    skew = np.asarray(cfg.skew, dtype=float)
    tau = sample_times(samples, cfg)
    count = int(np.ceil(tau[-1] + lead_in(cfg) + abs(cfg.tjit_amp))) + 1
    sym, bits, pilot = transmit(rng, count, cfg.mod, cfg.spacing, cfg.first_symbol, cfg.mod_switch,
                                cfg.differential_from)
    index = np.arange(cfg.first_symbol, cfg.first_symbol + count)
    for at, pol, turns in cfg.tributary_turns:
        sym[pol, index >= at] *= 1j ** turns
    wave = field_on_grid(sym * np.asarray(cfg.pol_gain)[:, None], cfg, rng, states=bool(cfg.dgd_rate))

    # Lanes sampled at their own skewed times
    step = 0.5 * (1.0 - cfg.ppm * 1e-6)
    lane_tau = np.stack([tau - s * step for s in skew])
    phase = carrier_phase(tau, cfg, rng)
    rot = np.exp(1j * phase)
    rx = np.empty((4, samples))
    for lane in range(4):
        pol = lane // 2
        if cfg.dgd_rate:
            value = drifting_dgd(wave, lane_tau[lane], cfg)[pol] * rot
        else:
            value = sample_grid(wave[pol], lane_tau[lane]) * rot
        rx[lane] = value.real if lane % 2 == 0 else value.imag

    # Noise, IQ imbalance, DC and ADC
    if cfg.snr_db is not None:
        sigma = np.full(samples, np.sqrt(1.0 / 10 ** (cfg.snr_db / 10)))
        if cfg.acq_snr_db is not None:
            sigma[:cfg.acq_blocks * 2 * cfg.p] = np.sqrt(1.0 / 10 ** (cfg.acq_snr_db / 10))
        rx += sigma * rng.normal(size=rx.shape)
    for pol in range(2):
        i, q = rx[2 * pol], rx[2 * pol + 1]
        rx[2 * pol + 1] = cfg.iq_gain[pol] * (q * np.cos(cfg.iq_phase[pol]) + i * np.sin(cfg.iq_phase[pol]))
    scale = cfg.adc_rms / np.sqrt(0.5)

    # Noise alone until the far end appears, drawn last so that the rest of the stream keeps its values
    if cfg.far_start is not None:
        lead = tau < cfg.far_start
        rms = cfg.adc_rms if cfg.lead_rms is None else cfg.lead_rms
        rx[:, lead] = rng.normal(size=(4, int(lead.sum()))) * rms / scale
    codes = quantize(rx * scale + np.asarray(cfg.dc, dtype=float)[:, None])
    lanes = {name: codes[k].reshape(blocks, 2 * cfg.p) for k, name in enumerate(LANES)}
    return ChannelOutput(lanes, sym, bits, pilot, tau, lane_tau, phase, scale)


def splice(outputs, starts):
    """Lanes of several runs of one seed and length, run k from ADC block starts[k] on.

    Runs that differ only in noise level or transmitted amplitude carry the same symbols,
    sample times and carrier, so the result is one stream whose channel changes at the joins.
    """
    first = outputs[0]
    lanes = {}
    for name in LANES:
        lanes[name] = first.lanes[name].copy()
        for out, start in zip(outputs[1:], starts[1:]):
            lanes[name][start:] = out.lanes[name][start:]
    return ChannelOutput(lanes, first.sym, first.bits, first.pilot, first.tau, first.lane_tau, first.phase,
                         first.scale)
