import argparse
import sys
from dataclasses import dataclass

import numpy as np

from model import chain, cpr

BER_TARGET = 1e-3
PENALTY_LIMIT_DB = 0.3
CAPTURE_LIMIT = 0.1  # cycles per symbol
SNR_START_DB = 9.0
SNR_STEP_DB = 0.5
SNR_MAX_DB = 16.0  # no capture when BER 1e-3 is not reached by here
ACQUIRE = 20000  # symbols left out of the error count
MEASURE = 100000
JITTER_RATE_HZ = 1e6
SERIAL_KP = 0.12
SERIAL_KI = 0.001


@dataclass(frozen=True)
class Setting:
    name: str
    p: int
    baud: float
    kp_shift: int
    ki_shift: int
    l2: int = 0

    def cfg(self):
        return dict(vv_en=0, vv_n=0, dpll_en=1, kp_shift=self.kp_shift, ki_shift=self.ki_shift, l2=self.l2,
                    aid_en=1, aid_shift=cpr.AID_SHIFT_DEFAULT, aid_count=cpr.AID_COUNT_DEFAULT,
                    aid_thresh=cpr.AID_THRESH_DEFAULT, nolock_blocks=cpr.NOLOCK_DEFAULT)


# Small build at the stated gains and at Kp = 2^-5. The large build keeps the small build's
# bandwidth in Hz: Kp a third and the per-symbol Ki a ninth, rounded to powers of two, with the
# block mean taken as a sum over 2^7 lanes.
STATED = Setting("small, Kp 2^-4, Ki 2^-7", 32, 10.24e9, 4, 7)
HALF_KP = Setting("small, Kp 2^-5, Ki 2^-7", 32, 10.24e9, 5, 7)
LARGE = Setting("large, Kp 2^-6, Ki 2^-8", 96, 30.72e9, 6, 8)
SETTINGS = {"stated": STATED, "half": HALF_KP, "large": LARGE}


# STIMULUS
@dataclass
class Stimulus:
    bits: np.ndarray  # (symbols, 2)
    clean: np.ndarray  # symbols under the carrier phase, unit power
    noise: np.ndarray  # unit complex Gaussian, scaled per SNR

    def received(self, snr_db):
        sigma = np.sqrt(10 ** (-snr_db / 10))
        return self.clean + sigma * self.noise


def stimulus(seed, symbols, baud, offset=0.0, jitter_hz=0.0, jitter_rate_hz=JITTER_RATE_HZ):
    """QPSK under a carrier offset (cycles per symbol) and sinusoidal frequency jitter of peak jitter_hz."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, (symbols, 2))
    sym = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
    phase = chain.carrier(symbols, rng, offset=offset, jitter_amp=jitter_hz / baud,
                          jitter_freq=jitter_rate_hz / baud, phase0=rng.uniform(-np.pi, np.pi))
    noise = (rng.standard_normal(symbols) + 1j * rng.standard_normal(symbols)) / np.sqrt(2)
    return Stimulus(bits, sym * np.exp(1j * phase), noise)


def fixed(rx):
    """12-bit symbols at the CPR input, QPSK components at +/-512."""
    return chain.to_fixed(rx)


# LOOPS
def parallel_decisions(setting, rx):
    """Bit-true svl_cpr DPLL on one polarization, V&V off; returns the rotated symbols."""
    p = setting.p
    re, im = fixed(rx)
    blocks = len(re) // p
    state = cpr.CprPolarization(p)
    cfg = setting.cfg()
    out = np.empty(blocks * p, dtype=complex)
    for b in range(blocks):
        lanes = slice(b * p, (b + 1) * p)
        phase = state.block(re[lanes], im[lanes], re[lanes], im[lanes], cfg)
        zr, zi = cpr.rotate_out(re[lanes], im[lanes], phase)
        out[lanes] = zr + 1j * zi
    return out


def lock_trace(setting, rx):
    """CPR lock of one polarization after every block, V&V off."""
    p = setting.p
    re, im = fixed(rx)
    state = cpr.CprPolarization(p)
    cfg = setting.cfg()
    locks = []
    for b in range(len(re) // p):
        lanes = slice(b * p, (b + 1) * p)
        state.block(re[lanes], im[lanes], re[lanes], im[lanes], cfg)
        locks.append(bool(state.lock))
    return locks


def aid_transitions(setting, offset, snr_db, symbols, seed=1):
    """First block with CPR lock and the number of lock changes after it (None, None without lock)."""
    stim = stimulus(seed, symbols, setting.baud, offset=offset)
    locks = lock_trace(setting, stim.received(snr_db))
    if True not in locks:
        return None, None
    first = locks.index(True)
    return first, sum(a != b for a, b in zip(locks[first:], locks[first + 1:]))


def serial_decisions(rx, kp=SERIAL_KP, ki=SERIAL_KI):
    """Symbol n is rotated by psi(n-1), the phase its error was measured against."""
    psi = cpr.serial_dpll(np.angle(rx), kp, ki)
    return rx * np.exp(-1j * np.concatenate(([0.0], psi[:-1])))


def bit_errors(z, bits, start=ACQUIRE):
    """Bit errors after start, with the one quadrant that fits the whole window best."""
    z = z[start:]
    ref = bits[start:len(z) + start]
    best = None
    for turn in range(4):
        w = z * 1j ** turn
        errors = int(np.count_nonzero((w.real < 0) != ref[:, 0]) + np.count_nonzero((w.imag < 0) != ref[:, 1]))
        best = errors if best is None else min(best, errors)
    return best, 2 * len(z)


def snr_at_ber(decide, stim, start_db=SNR_START_DB):
    """SNR in dB at which the BER crosses 1e-3, interpolated in log BER; None beyond SNR_MAX_DB."""
    def ber(snr_db):
        errors, bits = bit_errors(decide(stim.received(snr_db)), stim.bits)
        return max(errors, 0.5) / bits

    snr = start_db
    value = ber(snr)
    while value <= BER_TARGET and snr > 4.0:
        snr -= SNR_STEP_DB
        value = ber(snr)
    while value > BER_TARGET:
        low, low_ber = snr, value
        snr += SNR_STEP_DB if value < 20 * BER_TARGET else 4 * SNR_STEP_DB
        if snr > SNR_MAX_DB and low < SNR_MAX_DB:
            snr = SNR_MAX_DB
        if snr > SNR_MAX_DB:
            return None
        value = ber(snr)
    if snr == start_db:
        low, low_ber = snr - SNR_STEP_DB, ber(snr - SNR_STEP_DB)
    high, high_ber = snr, value
    frac = (np.log10(low_ber) - np.log10(BER_TARGET)) / (np.log10(low_ber) - np.log10(high_ber))
    return float(low + frac * (high - low))


# MEASUREMENTS
def capture_point(setting, offset, seed=1, symbols=ACQUIRE + MEASURE, serial=True):
    stim = stimulus(seed, symbols, setting.baud, offset=offset)
    parallel = snr_at_ber(lambda rx: parallel_decisions(setting, rx), stim)
    return parallel, snr_at_ber(serial_decisions, stim) if serial else None


def jitter_point(setting, jitter_hz, seed=1, symbols=ACQUIRE + MEASURE):
    stim = stimulus(seed, symbols, setting.baud, jitter_hz=jitter_hz)
    parallel = snr_at_ber(lambda rx: parallel_decisions(setting, rx), stim)
    serial = snr_at_ber(serial_decisions, stim)
    penalty = None if parallel is None or serial is None else parallel - serial
    return parallel, serial, penalty


def fmt(value, digits=2):
    return "none" if value is None else f"{value:.{digits}f}"


def capture_sweep(setting, offsets, symbols=ACQUIRE + MEASURE):
    missed = []
    print(f"capture, {setting.name}: SNR (dB) at BER 1e-3")
    print("offset/T  parallel  serial")
    for offset in offsets:
        parallel, serial = capture_point(setting, offset, symbols=symbols)
        print(f"{offset:+8.3f}  {fmt(parallel):>8}  {fmt(serial):>6}")
        if abs(offset) <= CAPTURE_LIMIT + 1e-9 and parallel is None:
            missed.append(offset)
    return missed


def jitter_sweep(setting, amplitudes_hz, symbols=ACQUIRE + MEASURE):
    missed = []
    print(f"jitter at {JITTER_RATE_HZ / 1e6:g} MHz, {setting.name}: SNR (dB) at BER 1e-3")
    print("Aj (MHz)  parallel  serial  penalty")
    for amp in amplitudes_hz:
        parallel, serial, penalty = jitter_point(setting, amp, symbols=symbols)
        print(f"{amp / 1e6:8.0f}  {fmt(parallel):>8}  {fmt(serial):>6}  {fmt(penalty):>7}")
        if penalty is None or penalty > PENALTY_LIMIT_DB:
            missed.append(amp)
    return missed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sweep", choices=("capture", "jitter"))
    parser.add_argument("--setting", choices=sorted(SETTINGS), action="append")
    args = parser.parse_args()
    misses = []
    for key in args.setting or ["stated", "half", "large"]:
        setting = SETTINGS[key]
        if args.sweep == "capture":
            offsets = np.round(np.arange(-0.125, 0.1251, 0.025), 3)
            missed = capture_sweep(setting, offsets)
            if missed:
                misses.append(f"{setting.name}: no capture at {missed}")
        else:
            missed = jitter_sweep(setting, np.arange(0, 101e6, 25e6))
            if missed:
                misses.append(f"{setting.name}: penalty above {PENALTY_LIMIT_DB} dB at Aj {[a / 1e6 for a in missed]} MHz")
        print()
    for line in misses:
        print("MISS", line)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
