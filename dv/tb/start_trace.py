import argparse
from dataclasses import replace

import numpy as np

from chan import channel
from model import cpr, dpll_float
from model.chain import ChainModel
from tb import ber, startup

SNR_WINDOW = 250  # clocks per reading of the equalizer and carrier quality
MOD_SLOTS = {"qpsk": 2, "16qam": 4}


# CPR STATE PER BLOCK
class GateProbe:
    """Records the aid gate, lock bit and frequency of each polarization after every CPR block, with the
    block's input symbols and configuration, and the blocks at which a restart cleared the unit.

    It wraps the public block and clear methods alone, so it follows either form of the CPR model.
    """

    def __init__(self):
        self.rows = {}
        self.inputs = {}
        self.clears = {}
        self.order = []
        self._saved = None

    def install(self):
        probe = self
        cls = cpr.CprPolarization
        self._saved = (cls.block, cls.clear)

        def block(state, re, im, next_re, next_im, cfg, *args, **kwargs):
            phase = probe._saved[0](state, re, im, next_re, next_im, cfg, *args, **kwargs)
            if id(state) not in probe.rows:
                probe.rows[id(state)] = []
                probe.inputs[id(state)] = []
                probe.order.append(id(state))
            probe.rows[id(state)].append((kwargs.get("cycle"), bool(state.lock), state.freq, getattr(state, "idle", 0)))
            probe.inputs[id(state)].append((np.asarray(re).copy(), np.asarray(im).copy(), dict(cfg)))
            return phase

        def clear(state):
            probe._saved[1](state)
            probe.clears.setdefault(id(state), []).append(len(probe.rows.get(id(state), [])))

        cls.block = block
        cls.clear = clear

    def remove(self):
        cpr.CprPolarization.block, cpr.CprPolarization.clear = self._saved

    def pol(self, index):
        return self.rows[self.order[index]] if index < len(self.order) else []

    def float_loop(self, index, mod):
        """The float parallel DPLL with the aid of the same settings on this polarization's CPR input
        symbols from its latest restart on: gate after every block, frequency and decision SNR per window."""
        key = self.order[index]
        start = max([0] + [c for c in self.clears.get(key, []) if c < len(self.inputs[key])])
        blocks = self.inputs[key][start:]
        cfg = blocks[-1][2]
        p = len(blocks[0][0])
        re = np.concatenate([b[0] for b in blocks])
        im = np.concatenate([b[1] for b in blocks])
        settings = dict(shift=cfg["aid_shift"], thresh=cfg["aid_thresh"] / 2 ** 20, count=cfg["aid_count"],
                        lag=cpr.AID_DELAY, nolock=cfg["nolock_blocks"])
        if "reopen_thresh" in cfg:
            settings.update(reopen_thresh=cfg["reopen_thresh"] / 2 ** 20, reopen_shift=cfg["reopen_shift"],
                            reopen_count=cfg["reopen_count"])
        aid = dpll_float.Aid(**settings) if cfg["aid_en"] else None
        middle = cpr.rings(re, im, 1) == cpr.MIDDLE if mod != "qpsk" else None
        freqs, gates = [], []
        m_bits = (p - 1).bit_length()
        phase = dpll_float.parallel_dpll(np.angle(re + 1j * im), p, 2.0 ** -cfg["kp_shift"],
                                         2.0 ** -cfg["ki_shift"] * p / 2 ** m_bits, l=2 if cfg["l2"] else 1,
                                         ramp_lag=3, aid=aid, freqs_out=freqs, gate_out=gates, middle=middle)
        z = (re + 1j * im) * np.exp(-1j * phase)
        snr = [ber.decision_snr(z[n * p:(n + SNR_WINDOW) * p], mod, 512.0) for n in range(0, len(blocks), SNR_WINDOW)]
        return start, np.array(gates), np.array(freqs) / (2 * np.pi), snr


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
            for item in args.set:
                name, value = item.split("=")
                unit, field = name.split(".")
                fields[unit][field] = int(value, 0)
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
            z = [np.concatenate([np.asarray(o[pol][0]) + 1j * np.asarray(o[pol][1]) for o in outs]) for pol in (0, 1)]
            quality.append(f"{ring_snr(z[0], args.mod):.1f}/{ring_snr(z[1], args.mod):.1f}")
    print(f"  equalizer X/Y modulus SNR per {SNR_WINDOW} clocks (dB): {' '.join(quality)}")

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
        steps = range(0, len(freqs), SNR_WINDOW)
        print(f"  CPR {'XY'[pol]} frequency per {SNR_WINDOW} blocks, mean and spread (1e-3 c/T): " + " ".join(
            f"{1e3 * freqs[n:n + SNR_WINDOW].mean():+.2f}/{1e3 * freqs[n:n + SNR_WINDOW].std():.2f}" for n in steps))

    # float loop on the same CPR input
    if args.float_cpr:
        for pol in range(2):
            start, gates, freqs, snr = probe.float_loop(pol, args.mod)
            closed = np.flatnonzero(~gates)
            changes_after = int(np.sum(gates[closed[0] + 1:] != gates[closed[0]:-1])) if closed.size else None
            print(f"  float CPR {'XY'[pol]} from block {start}: gate first closed at block "
                  f"{start + closed[0] if closed.size else None}, {changes_after} changes after it, frequency per "
                  f"{SNR_WINDOW} blocks (1e-3 c/T): " + " ".join(
                      f"{1e3 * freqs[n:n + SNR_WINDOW].mean():+.2f}/{1e3 * freqs[n:n + SNR_WINDOW].std():.2f}"
                      for n in range(0, len(freqs), SNR_WINDOW)))
            print(f"  float CPR {'XY'[pol]} decision SNR per {SNR_WINDOW} blocks (dB): "
                  + " ".join(f"{v:.1f}" for v in snr))

    # pilot lock and decisions
    lock_bits = np.array([(b["tuser"] >> (2 * p + 2)) & 3 for b in beats])
    beat_cycles = [b["cycle"] for b in beats]
    print(f"  pilot lock changes (cycle, bits): {changes(lock_bits.tolist(), beat_cycles)[:12]}")
    for pol in "xy":
        decisions = []
        for start in range(0, len(trace["pilot"]), SNR_WINDOW):
            part = trace["pilot"][start:start + SNR_WINDOW]
            z = np.concatenate([np.asarray(r[pol][0]) + 1j * np.asarray(r[pol][1]) for r in part])
            decisions.append(f"{ber.decision_snr(z, args.mod, 512.0):.1f}")
        print(f"  carrier-recovered {pol.upper()} decision SNR per {SNR_WINDOW} blocks (dB): {' '.join(decisions)}")


def main():
    parser = argparse.ArgumentParser(description="timeline of the loops in start-up and acquisition runs")
    parser.add_argument("--kind", choices=("startup", "acquire"), default="startup")
    parser.add_argument("--mod", default="qpsk")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--snr", type=float, required=True)
    parser.add_argument("--seeds", type=int, nargs="+", required=True)
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--cd", type=float, default=4.0, help="dispersion beta2*L in T^2, start-up runs")
    parser.add_argument("--float-cpr", action="store_true", help="also run the float DPLL on the CPR input")
    parser.add_argument("--set", action="append", default=[], metavar="UNIT.FIELD=VALUE",
                        help="unit field after the bring-up writes, start-up runs (cpr.aid_en=0)")
    args = parser.parse_args()
    for seed in args.seeds:
        report(args, seed)


if __name__ == "__main__":
    main()
