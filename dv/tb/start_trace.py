import argparse
from dataclasses import replace

import numpy as np

from chan import channel
from model import cpr
from model.chain import ChainModel
from tb import ber, startup

SNR_WINDOW = 250  # clocks per reading of the equalizer and carrier quality
MOD_SLOTS = {"qpsk": 2, "16qam": 4}


# CPR STATE PER BLOCK
class GateProbe:
    """Records the aid gate, lock bit and frequency of each polarization after every CPR block.

    It wraps the public block method alone, so it follows either form of the CPR model.
    """

    def __init__(self):
        self.rows = {}
        self.order = []
        self._saved = None

    def install(self):
        probe = self
        self._saved = cpr.CprPolarization.block

        def block(state, *args, **kwargs):
            phase = probe._saved(state, *args, **kwargs)
            if id(state) not in probe.rows:
                probe.rows[id(state)] = []
                probe.order.append(id(state))
            probe.rows[id(state)].append((kwargs.get("cycle"), bool(state.lock), state.freq, getattr(state, "idle", 0)))
            return phase

        cpr.CprPolarization.block = block

    def remove(self):
        cpr.CprPolarization.block = self._saved

    def pol(self, index):
        return self.rows[self.order[index]] if index < len(self.order) else []


# RUNS
def start_setting(args, seed):
    s = ber.Setting(p=args.p, mod=args.mod, blocks=args.blocks, cd_t2=args.cd, snr_db=args.snr, acq_snr_db=None,
                    acq_blocks=0, seed=seed)
    if args.mod != "qpsk":
        s = replace(ber.qam16_setting(s), acq_snr_db=None, acq_blocks=0)
    return s


def run(args, seed):
    """One run of the start-up or acquisition harness with its traces and the CPR gate history."""
    s = start_setting(args, seed)
    probe = GateProbe()
    probe.install()
    try:
        if args.kind == "startup":
            chan_out = channel.run(ber.channel_config(s), s.blocks, seed=s.seed)
            lanes = np.stack([chan_out.lanes[name] for name in channel.LANES], axis=1)
            mod = startup.MOD_QPSK if args.mod == "qpsk" else startup.MOD_16QAM
            fields = startup.bring_up_fields(args.p, mod, s.spacing)
            epoch, cfgs, restart, coef = startup.register_outputs(args.p, s.cd_t2, s.ppm, fields, s.blocks)
            trace = {}
            beats = ChainModel(args.p).run(lanes, epoch, cfgs, restart=restart, coef=coef, trace=trace)["beats"]
        else:
            s = ber.bring_up_setting(s)
            chan_out, beats, trace = ber.run_bit_true(s)
    finally:
        probe.remove()
    return s, chan_out, beats, trace, probe


# TIMELINE
def changes(values, cycles):
    """(cycle, new value) at every change of a per-cycle sequence."""
    out = []
    last = None
    for cycle, value in zip(cycles, values):
        if value != last:
            out.append((int(cycle), value))
            last = value
    return out


def ring_snr(z, mod):
    """Modulus quality of the equalizer output, blind to the carrier phase."""
    r = np.abs(z)
    r = r / np.sqrt(np.mean(r ** 2))
    radii = np.array([1.0]) if mod == "qpsk" else np.sqrt(np.array([2, 10, 18]) / 10)
    nearest = radii[np.argmin(np.abs(r[:, None] - radii[None, :]), axis=1)]
    return 10 * np.log10(np.mean(nearest ** 2) / np.mean((r - nearest) ** 2))


def report(args, seed):
    s, chan_out, beats, trace, probe = run(args, seed)
    p = args.p
    print(f"\nseed {seed}: {args.kind}, {args.mod} P = {p} at {args.snr} dB, {s.blocks} clocks")

    # timing
    lock = trace["tl"]["lock"]
    restarts = np.flatnonzero(trace["tl"]["acq_restart"])
    print(f"  timing: first lock {int(np.argmax(lock)) if lock.any() else None}, lock changes "
          f"{changes(lock.astype(int), range(len(lock)))[1:8]}, acquisition restarts at {restarts.tolist()}")

    # equalizer
    modes = [(c, r["mode"]) for c, r in enumerate(trace["eq"]) if r["valid"]]
    print(f"  equalizer error mode changes (cycle, mode): {changes([m for _, m in modes], [c for c, _ in modes])}")
    quality = []
    for start in range(0, len(trace["eq"]), SNR_WINDOW):
        outs = [r["out"] for r in trace["eq"][start:start + SNR_WINDOW] if r["valid"] and "out" in r]
        if outs:
            z = np.concatenate([np.asarray(o[0][0]) + 1j * np.asarray(o[0][1]) for o in outs])
            quality.append(f"{ring_snr(z, args.mod):.1f}")
    print(f"  equalizer X modulus SNR per {SNR_WINDOW} clocks (dB): {' '.join(quality)}")

    # carrier recovery
    for pol in range(2):
        rows = probe.pol(pol)
        if not rows:
            continue
        cycles = [r[0] if r[0] is not None else n for n, r in enumerate(rows)]
        gate = changes([int(r[1]) for r in rows], cycles)
        freqs = np.array([r[2] for r in rows]) / 65536
        tail = freqs[-SNR_WINDOW:]
        print(f"  CPR {'XY'[pol]}: lock bit changes (cycle, lock) {gate[1:12]}{' ...' if len(gate) > 12 else ''} "
              f"({len(gate) - 1} in all), frequency in the last {len(tail)} blocks {tail.mean():+.5f} "
              f"+- {tail.std():.5f} c/T, channel offset {s.freq_offset:+.5f}")

    # pilot lock and decisions
    lock_bits = np.array([(b["tuser"] >> (2 * p + 2)) & 3 for b in beats])
    beat_cycles = [b["cycle"] for b in beats]
    print(f"  pilot lock changes (cycle, bits): {changes(lock_bits.tolist(), beat_cycles)[:12]}")
    decisions = []
    for start in range(0, len(trace["pilot"]), SNR_WINDOW):
        part = trace["pilot"][start:start + SNR_WINDOW]
        z = np.concatenate([np.asarray(r["x"][0]) + 1j * np.asarray(r["x"][1]) for r in part])
        decisions.append(f"{ber.decision_snr(z, args.mod, 512.0):.1f}")
    print(f"  carrier-recovered X decision SNR per {SNR_WINDOW} blocks (dB): {' '.join(decisions)}")


def main():
    parser = argparse.ArgumentParser(description="timeline of the loops in start-up and acquisition runs")
    parser.add_argument("--kind", choices=("startup", "acquire"), default="startup")
    parser.add_argument("--mod", default="qpsk")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--snr", type=float, required=True)
    parser.add_argument("--seeds", type=int, nargs="+", required=True)
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--cd", type=float, default=4.0, help="dispersion beta2*L in T^2, start-up runs")
    args = parser.parse_args()
    for seed in args.seeds:
        report(args, seed)


if __name__ == "__main__":
    main()
