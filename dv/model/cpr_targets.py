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
                    aid_thresh=cpr.AID_THRESH_DEFAULT, nolock_blocks=cpr.NOLOCK_DEFAULT,
                    reopen_thresh=cpr.REOPEN_THRESH_DEFAULT[self.p], reopen_shift=cpr.REOPEN_SHIFT_DEFAULT,
                    reopen_count=cpr.REOPEN_COUNT_DEFAULT)


# Small build at the stated gains and at Kp = 2^-5. The large build keeps the small build's
# bandwidth in Hz: Kp a third and the per-symbol Ki a ninth, rounded to powers of two, with the
# block mean taken as a sum over 2^7 lanes.
STATED = Setting("small, Kp 2^-4, Ki 2^-7", 32, 10.24e9, 4, 7)
HALF_KP = Setting("small, Kp 2^-5, Ki 2^-7", 32, 10.24e9, 5, 7)
LARGE = Setting("large, Kp 2^-6, Ki 2^-8", 96, 30.72e9, 6, 8)
SETTINGS = {"stated": STATED, "half": HALF_KP, "large": LARGE}
RESET = {32: Setting("small, reset gains Kp 2^-5, Ki 2^-10", 32, 10.24e9, 5, 10),
         96: Setting("large, reset gains Kp 2^-6, Ki 2^-10", 96, 30.72e9, 6, 10)}
BER_SNR_DB = {"qpsk": 11.4, "16qam": 19.4}

# Pull-in reach of the loop without the aid at the reset gains, cycles per symbol (make cpr-reach)
REACH = {32: 0.00275, 96: 0.0008}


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
def parallel_decisions(setting, rx, **overrides):
    """Bit-true svl_cpr DPLL on one polarization, V&V off; returns the rotated symbols."""
    p = setting.p
    re, im = fixed(rx)
    blocks = len(re) // p
    state = cpr.CprPolarization(p)
    cfg = dict(setting.cfg(), **overrides)
    theta = cpr.cordic_angle(re, im)
    phase = np.empty(blocks * p, dtype=np.int64)
    for b in range(blocks):
        lanes = slice(b * p, (b + 1) * p)
        phase[lanes] = state.dpll_block(theta[lanes], cfg)
    zr, zi = cpr.rotate_out(re[:blocks * p], im[:blocks * p], phase)
    return zr + 1j * zi


def lock_trace(setting, rx, **overrides):
    """CPR lock of one polarization after every block, V&V off."""
    p = setting.p
    re, im = fixed(rx)
    state = cpr.CprPolarization(p)
    cfg = dict(setting.cfg(), **overrides)
    theta = cpr.cordic_angle(re, im)
    locks = []
    for b in range(len(re) // p):
        state.dpll_block(theta[b * p:(b + 1) * p], cfg)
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
        coarse = value >= 20 * BER_TARGET
        snr += 4 * SNR_STEP_DB if coarse else SNR_STEP_DB
        if snr > SNR_MAX_DB and low < SNR_MAX_DB:
            snr = SNR_MAX_DB
        if snr > SNR_MAX_DB:
            return None
        value = ber(snr)
        if coarse and value <= BER_TARGET and snr - low > SNR_STEP_DB:
            # A slip at the low end must not stretch the interpolation over 2 dB, so the coarse
            # interval is walked again in fine steps.
            snr, value = low, low_ber
            while value > BER_TARGET:
                low, low_ber = snr, value
                snr += SNR_STEP_DB
                value = ber(snr)
    if snr == start_db:
        low, low_ber = snr - SNR_STEP_DB, ber(snr - SNR_STEP_DB)
    high, high_ber = snr, value
    frac = (np.log10(low_ber) - np.log10(BER_TARGET)) / (np.log10(low_ber) - np.log10(high_ber))
    return float(low + frac * (high - low))


# MEASUREMENTS
def capture_point(setting, offset, seed=1, symbols=ACQUIRE + MEASURE, serial=True, **overrides):
    stim = stimulus(seed, symbols, setting.baud, offset=offset)
    parallel = snr_at_ber(lambda rx: parallel_decisions(setting, rx, **overrides), stim)
    return parallel, snr_at_ber(serial_decisions, stim) if serial else None


def jitter_point(setting, jitter_hz, seed=1, symbols=ACQUIRE + MEASURE, **overrides):
    stim = stimulus(seed, symbols, setting.baud, jitter_hz=jitter_hz)
    parallel = snr_at_ber(lambda rx: parallel_decisions(setting, rx, **overrides), stim)
    serial = snr_at_ber(serial_decisions, stim)
    penalty = None if parallel is None or serial is None else parallel - serial
    return parallel, serial, penalty


def fmt(value, digits=2):
    return "none" if value is None else f"{value:.{digits}f}"


def capture_sweep(setting, offsets, symbols=ACQUIRE + MEASURE, **overrides):
    missed = []
    print(f"capture, {setting.name}" + (f", {overrides}" if overrides else "") + ": SNR (dB) at BER 1e-3")
    print("offset/T  parallel  serial")
    for offset in offsets:
        parallel, serial = capture_point(setting, offset, symbols=symbols, **overrides)
        print(f"{offset:+8.3f}  {fmt(parallel):>8}  {fmt(serial):>6}")
        if abs(offset) <= CAPTURE_LIMIT + 1e-9 and parallel is None:
            missed.append(float(offset))
    return missed


def jitter_sweep(setting, amplitudes_hz, symbols=ACQUIRE + MEASURE):
    """Penalty against the serial loop with the aid at its reset settings and with the aid off.

    Returns the amplitudes that miss the penalty limit and those at which the aid makes the loop worse."""
    missed, worse = [], []
    print(f"jitter at {JITTER_RATE_HZ / 1e6:g} MHz, {setting.name}: SNR (dB) at BER 1e-3")
    print("Aj (MHz)  parallel  serial  penalty  aid off  penalty")
    for amp in amplitudes_hz:
        parallel, serial, penalty = jitter_point(setting, amp, symbols=symbols)
        plain, _, plain_penalty = jitter_point(setting, amp, symbols=symbols, aid_en=0)
        print(f"{amp / 1e6:8.0f}  {fmt(parallel):>8}  {fmt(serial):>6}  {fmt(penalty):>7}  {fmt(plain):>7}  "
              f"{fmt(plain_penalty):>7}", flush=True)
        if penalty is None or penalty > PENALTY_LIMIT_DB:
            missed.append(amp)
        if plain is not None and (parallel is None or parallel > plain):
            worse.append(amp)
    return missed, worse


AID_VARIANTS = (("reset", {}), ("off", {"aid_en": 0}), ("no reopen", {"reopen_thresh": 0}))
GATE_SNR_DB = 10.0


def aid_cost(setting, symbols=ACQUIRE + MEASURE):
    """SNR at BER 1e-3 without offset and at 50 MHz jitter, and gate changes at 10 dB, per aid variant."""
    print(f"aid, {setting.name}: SNR (dB) at BER 1e-3, lock changes at {GATE_SNR_DB:g} dB")
    print("aid        Aj 0  Aj 50 MHz  changes")
    for label, overrides in AID_VARIANTS:
        row = []
        for jitter in (0.0, 50e6):
            stim = stimulus(1, symbols, setting.baud, jitter_hz=jitter)
            row.append(snr_at_ber(lambda rx: parallel_decisions(setting, rx, **overrides), stim))
        stim = stimulus(1, symbols, setting.baud)
        locks = lock_trace(setting, stim.received(GATE_SNR_DB), **overrides)
        changes = sum(a != b for a, b in zip(locks, locks[1:]))
        print(f"{label:<9}  {fmt(row[0]):>5}  {fmt(row[1]):>9}  {changes:>7}")


# REACH AND GATE
REACH_BLOCKS = 8192
REACH_TAIL = 1024
REACH_GRID = {32: np.round(np.arange(0.0015, 0.00451, 0.00025), 5), 96: np.round(np.arange(0.0006, 0.00201, 0.0001), 5)}
GATE_SYMBOLS = 1_000_000
CAPTURE_BLOCKS = 2000  # blocks allowed for the first lock from +/-0.1/T
JITTER_AJ_HZ = {32: 50e6, 96: 75e6}  # largest Aj at which BER 1e-3 is reached (make cpr-jitter)
JITTER_SNR_DB = {32: 13.33, 96: 12.27}  # SNR at BER 1e-3 there
JITTER_SETTING = {32: STATED, 96: LARGE}
TRUE_LOCK = 2e-4  # frequency error of a true lock, cycles per symbol


def step_phase(count, p, step, at_block, offset=0.0, phase0=0.3, baud=None, jitter_hz=0.0):
    """Carrier phase: offset, a frequency step from block at_block on and 1 MHz frequency jitter."""
    n = np.arange(count)
    phase = phase0 + 2 * np.pi * (offset * n + step * np.maximum(n - at_block * p, 0))
    if jitter_hz:
        rate = JITTER_RATE_HZ / baud
        phase += jitter_hz / baud / rate * np.sin(2 * np.pi * rate * n)
    return phase


def gate_run(setting, phase, snr_db, mod="qpsk", seed=1, restarts=(), rearms=(), **overrides):
    """Bit-true DPLL of one polarization, V&V off. After every block: lock, frequency (cycles per symbol)
    and the slow average of the reopen rule in the unit of its threshold.

    restarts and rearms are the blocks that a restart or a pilot-loss re-arm marks."""
    p = setting.p
    rng = np.random.default_rng(seed)
    sym, _, _ = chain.tx_stream(rng, len(phase), mod=mod)
    re, im = chain.to_fixed(chain.awgn(sym[0] * np.exp(1j * phase), rng, snr_db))
    state = cpr.CprPolarization(p)
    cfg = dict(setting.cfg(), mod=0 if mod == "qpsk" else 1)
    cfg.update(overrides)
    assert not cfg["vv_en"]
    theta = cpr.cordic_angle(re, im)
    ring = cpr.rings(re, im, cfg["mod"])
    blocks = len(phase) // p
    locks = np.zeros(blocks, dtype=bool)
    freqs = np.zeros(blocks)
    slow = np.zeros(blocks)
    scale = 2.0 ** (16 + state.frac)
    slow_scale = 16.0 / (p * 2 ** cfg["reopen_shift"])
    for b in range(blocks):
        if b in restarts:
            state.clear()
        if b in rearms:
            state.pilot_loss(b - cpr.REARM_CYCLES)
        lanes = slice(b * p, (b + 1) * p)
        state.dpll_block(theta[lanes], cfg, ring[lanes], cycle=b)
        locks[b] = state.lock
        freqs[b] = state.stat_freq / scale
        slow[b] = abs(state.slow) * slow_scale
    return locks, freqs, slow


def changes_after_lock(locks, start=0, error=None, tolerance=TRUE_LOCK):
    """First true lock at or after start and the lock changes after it (None, None without one).

    With the frequency error of every block given, a lock counts only once the error is within the
    tolerance, so a close on a false lock and the reopen that ends it are not counted."""
    good = locks[start:] if error is None else locks[start:] & (np.abs(error[start:]) <= tolerance)
    if not good.any():
        return None, None
    first = int(np.argmax(good))
    part = locks[start + first:]
    return start + first, int(np.count_nonzero(part[1:] != part[:-1]))


def pulls_in(setting, step, snr_db, seed):
    p = setting.p
    phase = step_phase(REACH_BLOCKS * p, p, step, 64)
    # the gate must not start a no-lock clear in the plain loop's run
    _, freqs, _ = gate_run(setting, phase, snr_db, seed=seed, aid_en=0, reopen_thresh=0, nolock_blocks=0)
    tail = freqs[-REACH_TAIL:].mean()
    return abs(tail - step) < 0.05 * abs(step), tail


def reach_sweep(p):
    """Largest step that the loop without the aid pulls in, both signs, seeds 1 and 2, no noise and 11.4 dB."""
    setting = RESET[p]
    print(f"reach without the aid, {setting.name}, {REACH_BLOCKS} blocks: final frequency (cycles per symbol)")
    print("step/T    " + "  ".join(f"{s:+d} {'clean' if snr is None else f'{snr:g} dB':>8} seed {seed}"
                               for s in (1, -1) for snr in (None, BER_SNR_DB['qpsk']) for seed in (1, 2)))
    reach, broken = None, False
    for step in REACH_GRID[p]:
        row, good = [], True
        for sign in (1, -1):
            for snr in (None, BER_SNR_DB["qpsk"]):
                for seed in (1, 2):
                    ok, tail = pulls_in(setting, sign * step, snr, seed)
                    good &= ok
                    row.append(f"{tail:+.5f}{'' if ok else '*'}")
        print(f"{step:.5f}  " + "  ".join(f"{v:>21}" for v in row), flush=True)
        if not good:
            if broken:
                break
            broken = True
        elif not broken:
            reach = step
    print(f"reach P = {p}: {reach} cycles per symbol (* not pulled in)")
    return reach


def gate_cases(p, mods=("qpsk", "16qam")):
    """Gate runs of a build: (label, setting, mod, SNR, phase, offset, tolerance, restarts, rearms, start, counted).

    The jitter runs take the jitter target's own gains and, for QPSK, the SNR at which that loop reaches
    BER 1e-3 under this jitter. The same jitter at the reset gains is listed but not counted, because
    that loop does not reach BER 1e-3 under it."""
    setting = RESET[p]
    blocks = CAPTURE_BLOCKS + GATE_SYMBOLS // p
    count = blocks * p
    count2 = (blocks + CAPTURE_BLOCKS) * p
    relock = CAPTURE_BLOCKS
    jitter = JITTER_SETTING[p]
    swing = JITTER_AJ_HZ[p] / jitter.baud
    cases = []
    for mod in mods:
        snr = BER_SNR_DB[mod]
        for offset in (0.1, -0.1):
            cases.append((f"capture {offset:+.1f}/T", setting, mod, snr, step_phase(count, p, 0.0, 0, offset), offset,
                          TRUE_LOCK, (), (), 0, True))
        cases.append(("capture +0.1/T, restart", setting, mod, snr, step_phase(count2, p, 0.0, 0, 0.1), 0.1, TRUE_LOCK,
                      (relock,), (), relock, True))
        cases.append(("capture +0.1/T, pilot-loss re-arm", setting, mod, snr, step_phase(count2, p, 0.0, 0, 0.1), 0.1,
                      TRUE_LOCK, (), (relock,), relock, True))
        jitter_snr = JITTER_SNR_DB[p] if mod == "qpsk" else snr
        for gains, counted in ((jitter, True), (setting, False)):
            phase = step_phase(count, p, 0.0, 0, 0.1, baud=gains.baud, jitter_hz=JITTER_AJ_HZ[p])
            label = f"+0.1/T, jitter {JITTER_AJ_HZ[p] / 1e6:g} MHz, Kp 2^-{gains.kp_shift} Ki 2^-{gains.ki_shift}"
            cases.append((label, gains, mod, jitter_snr, phase, 0.1, TRUE_LOCK + swing, (), (), 0, counted))
    return cases


def gate_sweep(p, seeds=(1, 2), mods=("qpsk", "16qam"), **overrides):
    """Lock changes after the first true lock near the SNR of BER 1e-3 with the reset gate settings."""
    misses = []
    print(f"gate near the SNR of BER 1e-3, P = {p}, {GATE_SYMBOLS} symbols after the capture allowance"
          + (f", {overrides}" if overrides else ""))
    print("case                                             format  SNR (dB)  seed  first lock  true lock"
          "  changes after it  peak slow average")
    for label, setting, mod, snr, phase, offset, tolerance, restarts, rearms, start, counted in gate_cases(p, mods):
        for seed in seeds:
            locks, freqs, slow = gate_run(setting, phase, snr, mod, seed, restarts, rearms, **overrides)
            first, _ = changes_after_lock(locks, start)
            true, changes = changes_after_lock(locks, start, freqs - offset, tolerance)
            late = true is None or true - start > CAPTURE_BLOCKS
            peak = slow[true:].max() if true is not None else 0.0
            print(f"{label:<48} {mod:>6}  {snr:8.2f}  {seed:>4}  {str(first):>10}  {str(true):>9}  "
                  f"{str(changes):>16}  {peak:17.0f}{'' if counted else '  (not counted)'}", flush=True)
            if counted and (late or changes):
                misses.append(f"P = {p}, {mod}, {label}, seed {seed}: true lock at {true}, changes {changes}")
    return misses


def step_sweep(p, factors=(1.05, 1.25, 2.0), seeds=(1, 2), mods=("qpsk", "16qam"), **overrides):
    """A step beyond the reach after lock: the loop must end locked on it, with the gate reopened where
    the loop alone does not pull it in. Blocks of the reopen and the relock count from the step."""
    setting = RESET[p]
    cfg = dict(setting.cfg(), **overrides)
    window = (1 << cfg["reopen_shift"]) * 4 + cfg["reopen_count"]
    at, after = 500, 4 * window + 2000
    misses = []
    print(f"step after lock, {setting.name}, reach {REACH[p]}/T" + (f", {overrides}" if overrides else ""))
    print("step/T    format  SNR (dB)  seed  reopen after  relock after  final frequency")
    for factor in factors:
        for mod, snrs in (("qpsk", (None, BER_SNR_DB["qpsk"])), ("16qam", (BER_SNR_DB["16qam"],))):
            if mod not in mods:
                continue
            for snr in snrs:
                for seed in seeds:
                    for sign in (1, -1):
                        step = sign * factor * REACH[p]
                        phase = step_phase((at + after) * p, p, step, at)
                        locks, freqs, _ = gate_run(setting, phase, snr, mod, seed, **overrides)
                        opened = np.flatnonzero(~locks[at:])
                        reopen = int(opened[0]) if len(opened) else None
                        relock = None
                        if reopen is not None:
                            closed = np.flatnonzero(locks[at + reopen:])
                            relock = int(closed[0]) + reopen if len(closed) else None
                        final = freqs[-256:].mean()
                        ok = bool(locks[at - 1] and locks[-1] and abs(final - step) < 0.05 * abs(step))
                        print(f"{step:+.5f}  {mod:>6}  {'clean' if snr is None else snr:>8}  {seed:>4}  "
                              f"{str(reopen):>12}  {str(relock):>12}  {final:+.5f}{'' if ok else '  MISS'}",
                              flush=True)
                        if not ok:
                            misses.append(f"P = {p}: {mod} step {step:+.5f}/T at {snr} dB, seed {seed}")
    return misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sweep", choices=("capture", "jitter", "aid", "reach", "gate", "step"))
    parser.add_argument("--setting", choices=sorted(SETTINGS), action="append")
    parser.add_argument("--p", type=int, choices=(32, 96), action="append")
    parser.add_argument("--reopen-shift", type=int)
    parser.add_argument("--reopen-thresh", type=int)
    parser.add_argument("--aid-shift", type=int)
    parser.add_argument("--aid-en", type=int, choices=(0, 1), help="CPR_AID.AID_EN of the capture sweep")
    parser.add_argument("--mod", choices=("qpsk", "16qam"), action="append", help="formats of the gate and step runs")
    args = parser.parse_args()
    misses = []
    overrides = {name: value for name, value in (("reopen_shift", args.reopen_shift),
                                                 ("reopen_thresh", args.reopen_thresh),
                                                 ("aid_shift", args.aid_shift)) if value is not None}
    mods = tuple(args.mod or ("qpsk", "16qam"))
    if args.sweep in ("reach", "gate", "step"):
        for p in args.p or [32, 96]:
            if args.sweep == "reach":
                reach_sweep(p)
            elif args.sweep == "gate":
                misses += gate_sweep(p, mods=mods, **overrides)
            else:
                misses += step_sweep(p, mods=mods, **overrides)
            print()
        for line in misses:
            print("MISS", line)
        return 1 if misses else 0
    for key in args.setting or ["stated", "half", "large"]:
        setting = SETTINGS[key]
        if args.sweep == "aid":
            aid_cost(setting)
        elif args.sweep == "capture":
            offsets = np.round(np.arange(-0.125, 0.1251, 0.025), 3)
            capture_overrides = {} if args.aid_en is None else {"aid_en": args.aid_en}
            missed = capture_sweep(setting, offsets, **capture_overrides)
            if missed:
                misses.append(f"{setting.name}" + (f", {capture_overrides}" if capture_overrides else "")
                              + f": no capture at {missed}")
        else:
            missed, worse = jitter_sweep(setting, np.arange(0, 101e6, 25e6))
            if missed:
                misses.append(f"{setting.name}: penalty above {PENALTY_LIMIT_DB} dB at Aj {[a / 1e6 for a in missed]} MHz")
            if worse:
                misses.append(f"{setting.name}: the aid is worse than the loop without it at Aj "
                              f"{[a / 1e6 for a in worse]} MHz")
        print()
    for line in misses:
        print("MISS", line)
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
