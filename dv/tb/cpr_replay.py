import argparse
import time
from multiprocessing import Pool

import numpy as np

from model import cpr, dpll_float
from tb import start_trace

TWO_PI = 2 * np.pi
UNITS = 65536 / TWO_PI  # 16-bit angle units per radian
MEASURE = 1000  # last blocks of a replay that must stay locked
SETTLED = 2000  # first blocks left out of the spread of A, while the equalizer still converges
TIE = 1000  # a one-step difference this large comes from a lane error on a boundary, angle units


# RECORD
def record(args):
    """DPLL input phases, rings, configurations and input cycles of every CPR block of one start-up run, with
    the restarts and pilot-loss falls in their order, per polarization."""
    events = {}
    order = []
    cls = cpr.CprPolarization
    saved = (cls.dpll_block, cls.clear, cls.pilot_loss)

    def log(state, item):
        if id(state) not in events:
            events[id(state)] = []
            order.append(id(state))
        events[id(state)].append(item)

    def dpll_block(state, phi, cfg, ring=None, cycle=None):
        log(state, ("block", np.asarray(phi).copy(), dict(cfg), None if ring is None else np.asarray(ring).copy(),
                    cycle))
        return saved[0](state, phi, cfg, ring, cycle)

    def clear(state):
        log(state, ("clear",))
        return saved[1](state)

    def pilot_loss(state, cycle):
        log(state, ("loss", cycle))
        return saved[2](state, cycle)

    cls.dpll_block, cls.clear, cls.pilot_loss = dpll_block, clear, pilot_loss
    try:
        run_args = argparse.Namespace(kind="startup", mod=args.mod, p=args.p, snr=args.snr, blocks=args.blocks,
                                      cd=args.cd, set=[])
        start_trace.run(run_args, args.seed)
    finally:
        cls.dpll_block, cls.clear, cls.pilot_loss = saved
    return [events[key] for key in order]


# LOOPS
class BitTrue(cpr.CprPolarization):
    """The bit-true polarization, with its state after every block in angle units."""

    def __init__(self, p):
        super().__init__(p)
        self.log = []

    def aid(self, eps, cfg, cycle):
        previous = self.last_eps
        super().aid(eps, cfg, cycle)
        self.log.append(dict(f=self.f_hist[0] / 2.0 ** self.frac, d=self.d_hist[0] / 2.0 ** 16,
                             psi=self.psi / 2.0 ** self.frac, gate=self.aid_on,
                             measure=int(cpr.signed(np.diff(np.concatenate(([previous], eps))), cpr.W).sum()),
                             average=self.average / 8))


class FloatTwin:
    """The unit's DPLL, aid and gate without quantization, with the same block rules, delayed no-lock clear
    and pilot-loss re-arm as the bit-true model."""

    def __init__(self, p):
        self.p = p
        self.m_bits = (p - 1).bit_length()
        self.log = []
        self.rearm_at = []
        self.clear()

    def clear(self):
        self.clear_dpll()
        self.clear_at = None
        self.hold_idle = False

    def clear_dpll(self):
        self.psi = 0.0
        self.f_hist = [0.0, 0.0, 0.0]
        self.d_hist = [0.0, 0.0]
        self.aid_hist = [0.0] * cpr.AID_DELAY
        self.last_eps = 0.0
        self.average = 0.0
        self.idle = 0
        self.rearm()

    def rearm(self):
        self.aid_on, self.run, self.slow, self.up = True, 0, 0.0, 0

    def pilot_loss(self, cycle):
        self.rearm_at.append(cycle + cpr.REARM_CYCLES)

    def flags(self, cycle):
        if self.clear_at is not None and cycle >= self.clear_at:
            self.clear_at = None
            self.hold_idle = False
            self.clear_dpll()
        if any(t <= cycle for t in self.rearm_at):
            self.rearm_at = [t for t in self.rearm_at if t > cycle]
            if not self.aid_on:
                self.average = 0.0
                self.rearm()

    def dpll_block(self, phi, cfg, ring=None, cycle=None):
        p = self.p
        self.flags(cycle)
        k = np.arange(p)
        kp, ki = 2.0 ** -cfg["kp_shift"], 2.0 ** -cfg["ki_shift"]
        latency = 2 if cfg["l2"] else 1
        middle = None if ring is None or cfg.get("mod", 0) == 0 else np.asarray(ring) == cpr.MIDDLE

        # frequency, lane errors and sums
        clamped = float(np.clip(self.f_hist[0], -dpll_float.FREQ_LIMIT, dpll_float.FREQ_LIMIT))
        freq = clamped + ki * self.d_hist[latency - 1] / 2 ** self.m_bits + self.aid_hist[-1]
        theta = np.asarray(phi, dtype=float) / UNITS
        err = dpll_float.lane_error(theta - self.psi - k * self.f_hist[2], middle)
        corrected = err - k * (self.f_hist[0] - self.f_hist[2])
        total = float(corrected.sum())
        self.d_hist = [total - kp * float(np.dot(p - 1 - k, err))] + self.d_hist[:1]
        self.psi += kp * total + p * freq
        self.f_hist = [freq] + self.f_hist[:2]

        # aid and gate
        measure = float(dpll_float.wrap_diff(np.diff(np.concatenate(([self.last_eps], err)))).sum())
        self.last_eps = float(err[-1])
        on = cfg["aid_en"] and self.aid_on
        self.aid_hist = [measure / 2 ** self.m_bits * 2.0 ** -cfg["aid_shift"] if on else 0.0] + self.aid_hist[:-1]
        self.average += (measure - self.average) / 8
        if self.aid_on:
            low = abs(self.average) * UNITS / p < cfg["aid_thresh"] / 16
            self.run = self.run + 1 if low else 0
            if self.run >= max(cfg["aid_count"], 1):
                self.aid_on, self.run = False, 0
        else:
            self.slow += (measure - self.slow) * 2.0 ** -cfg["reopen_shift"]
            high = cfg["reopen_thresh"] and abs(self.slow) * UNITS / p >= cfg["reopen_thresh"] / 16
            self.up = min(self.up + 1, cpr.UP_MAX) if high else 0
            if self.up >= max(cfg["reopen_count"], 1):
                self.rearm()

        # no-lock count
        self.idle = 0 if self.hold_idle or not self.aid_on else min(self.idle + 1, cpr.IDLE_MAX)
        if cfg["nolock_blocks"] and self.idle == cfg["nolock_blocks"]:
            self.clear_at = cycle + cpr.CLEAR_CYCLES
            self.hold_idle = True
        self.log.append(dict(f=self.f_hist[0] * UNITS, d=self.d_hist[0] * UNITS, psi=self.psi * UNITS,
                             gate=self.aid_on, measure=measure * UNITS, average=self.average * UNITS))


def replay(events, loop, rotation=0, overrides=None):
    for item in events:
        if item[0] == "clear":
            loop.clear()
        elif item[0] == "loss":
            loop.pilot_loss(item[1])
        else:
            _, phi, cfg, ring, cycle = item
            if overrides and cfg.get("mod", 0):
                cfg = dict(cfg, **overrides)
            loop.dpll_block((phi + rotation) % 65536, cfg, ring, cycle)
    return loop


# STEP BY STEP
def one_step(events, p):
    """Each block run on both loops from the same bit-true state: differences of the float twin's results."""
    exact = BitTrue(p)
    twin = FloatTwin(p)
    frac = exact.frac
    rows = []
    for item in events:
        if item[0] == "clear":
            exact.clear()
            twin.clear()
            continue
        if item[0] == "loss":
            exact.pilot_loss(item[1])
            twin.pilot_loss(item[1])
            continue
        _, phi, cfg, ring, cycle = item
        twin.psi = exact.psi / 2.0 ** frac / UNITS
        twin.f_hist = [f / 2.0 ** frac / UNITS for f in exact.f_hist]
        twin.d_hist = [d / 2.0 ** 16 / UNITS for d in exact.d_hist]
        twin.aid_hist = [a / 2.0 ** 24 / UNITS for a in exact.aid_hist]
        twin.last_eps = exact.last_eps / UNITS
        twin.average = exact.average / 8 / UNITS
        twin.slow = exact.slow / 2.0 ** cfg["reopen_shift"] / UNITS
        twin.run, twin.up, twin.aid_on, twin.idle = exact.run, exact.up, exact.aid_on, exact.idle
        twin.clear_at, twin.hold_idle, twin.rearm_at = exact.clear_at, exact.hold_idle, list(exact.rearm_at)
        exact.dpll_block(phi, cfg, ring, cycle)
        twin.dpll_block(phi, cfg, ring, cycle)
        a, b = exact.log[-1], twin.log[-1]
        rows.append((a["f"] - b["f"], a["measure"] - b["measure"], a["average"] - b["average"], a["d"] - b["d"],
                     (a["psi"] - b["psi"] + 32768) % 65536 - 32768, a["gate"] != b["gate"]))
    return np.array(rows, dtype=float)


def split(exact, twin):
    """First block at which the two free-running loops differ in frequency by more than 1e-6 cycles per symbol."""
    f = np.array([x["f"] for x in exact.log]) - np.array([x["f"] for x in twin.log])
    far = np.flatnonzero(np.abs(f) / 65536 > 1e-6)
    return int(far[0]) if far.size else None


def gate_summary(log):
    gate = np.array([x["gate"] for x in log])
    off = np.flatnonzero(~gate)
    first = int(off[0]) if off.size else None
    held = first is not None and first < len(gate) - MEASURE and not gate[-MEASURE:].any()
    return first, bool(held)


def rotated(job):
    events, p, kind, rotation, overrides = job
    loop = BitTrue(p) if kind == "bit-true" else FloatTwin(p)
    return gate_summary(replay(events, loop, rotation, overrides).log)


def main():
    parser = argparse.ArgumentParser(description="bit-true and floating-point carrier loops on the CPR input of a "
                                                 "start-up run")
    parser.add_argument("--mod", default="16qam")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--snr", type=float, default=19.4)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--cd", type=float, default=4.0)
    parser.add_argument("--copies", type=int, default=20, help="rotated copies of each record")
    parser.add_argument("--aid-shift", type=int, nargs="*", default=[],
                        help="also replay the 16QAM blocks at these aid shifts")
    args = parser.parse_args()

    start = time.time()
    totals = {}
    for seed in args.seeds:
        args.seed = seed
        records = record(args)
        print(f"seed {seed}: {args.mod} P = {args.p} at {args.snr} dB, CPR input of {len(records)} polarizations")
        for pol, events in enumerate(records):
            name = "XY"[pol]
            exact = replay(events, BitTrue(args.p))
            twin = replay(events, FloatTwin(args.p))
            rows = one_step(events, args.p)
            first_exact, held_exact = gate_summary(exact.log)
            first_twin, held_twin = gate_summary(twin.log)
            print(f"  {name}: gate first off at block {first_exact} (bit-true), {first_twin} (float), held to the "
                  f"end {held_exact} and {held_twin}; free runs part at block {split(exact, twin)}")
            for shift in [None] + args.aid_shift:
                loop = exact if shift is None else replay(events, BitTrue(args.p), overrides={"aid_shift": shift})
                gate = np.array([True] + [x["gate"] for x in loop.log[:-1]])[SETTLED:]
                measure = np.array([x["measure"] for x in loop.log], dtype=float)[SETTLED:]
                spread = [f"{measure[gate == on].std():.0f}" if (gate == on).any() else "-" for on in (True, False)]
                first, held = gate_summary(loop.log)
                print(f"    bit-true, {'recorded aid shift' if shift is None else f'aid shift {shift}'}: gate first "
                      f"off at block {first}, held {held}, standard deviation of A from block {SETTLED} on with the gate "
                      f"on {spread[0]} and off {spread[1]}")
            ties = (np.abs(rows[:, 1]) > TIE) | (np.abs(rows[:, 3]) > TIE)
            plain = rows[~ties]
            labels = ("frequency (units/T)", "aid measure", "fast average", "integral sum", "phase", "gate")
            print(f"    one step from the same state, bit-true minus float, {int(ties.sum())} of {len(rows)} blocks "
                  "with a decision at a wrap or middle-ring boundary left out: " + ", ".join(
                      f"{label} mean {plain[:, i].mean():+.3g} max {np.abs(plain[:, i]).max():.3g}"
                      for i, label in enumerate(labels)))
        rotations = [int(r) for r in np.random.default_rng(seed).integers(0, 65536, args.copies)]
        variants = [("bit-true", None), ("float", None)]
        variants += [("bit-true", {"aid_shift": shift}) for shift in args.aid_shift]
        variants += [("float", {"aid_shift": shift}) for shift in args.aid_shift]
        with Pool(2) as pool:
            for kind, overrides in variants:
                results = pool.map(rotated, [(events, args.p, kind, r, overrides) for events in records
                                                for r in rotations])
                held = [sum(h for _, h in results[n * args.copies:(n + 1) * args.copies]) for n in range(len(records))]
                label = kind + ("" if overrides is None else f", aid shift {overrides['aid_shift']}")
                totals[label] = totals.get(label, 0) + sum(held)
                print(f"  rotated copies locked and held, {label}: " + ", ".join(
                    f"{'XY'[n]} {h} of {args.copies}" for n, h in enumerate(held)), flush=True)
    print("all seeds: " + ", ".join(f"{label} {count} of {args.copies * 2 * len(args.seeds)}"
                                    for label, count in totals.items()) + f" ({time.time() - start:.0f} s)")


if __name__ == "__main__":
    main()
