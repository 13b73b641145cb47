import argparse
import dataclasses
import json
from dataclasses import dataclass, field

import numpy as np

from chan import channel
from model import cpr, dpll_float
from model.chain import ChainModel, config_from_word
from tb import check
from tb.bus import pkg_structs

ANGLE = 1 << 16
QUARTER_UNITS = 1 << 14
WINDOW_BEFORE = 12  # CPR blocks shown before the event block
WINDOW_AFTER = 4
SETTLE_BLOCKS = 50  # blocks after pilot lock that the noise statistics leave out
MAX_EVENTS = 8
SEGMENT = 100  # beats per decision SNR reading
TWIN_SETTLE = 16000  # output symbols of the twin left out, its equalizer and estimator converge in them
SLOW_SPAN = 33  # symbols in the running average that stands for the loop's own phase error
LOCAL_HALF = 32  # symbols either side of an event in its local phase
STEADY_SEGMENT = 800  # symbols per reading of the stepped and steady runs
STEADY_READINGS = 10


# CPR STATE PER BLOCK
@dataclass
class PolTrace:
    blocks: list = field(default_factory=list)  # one dict per valid block
    clears: list = field(default_factory=list)  # global block numbers of restarts and DPLL clears


class CprProbe:
    """Wraps the CPR model's polarization class so that every block leaves its loop state behind.

    The wrappers recompute the lane errors and the aid sum from the state the block starts with,
    by the rules of the unit document, and record the state it leaves.
    """

    def __init__(self):
        self.pols = {}
        self.order = []
        self.global_block = {}
        self._saved = {}

    def install(self):
        probe = self
        cls = cpr.CprPolarization
        self._saved = {"dpll_phase": cls.dpll_phase, "clear_dpll": cls.clear_dpll, "block": cls.block}
        saved = self._saved

        def clear_dpll(state):
            saved["clear_dpll"](state)
            trace = probe.pols.get(id(state))
            if trace is not None:
                trace.clears.append(probe.global_block.get(id(state), 0))
                state._probe_b = 0

        def block(state, re, im, *args, **kwargs):
            if id(state) not in probe.pols:
                probe.pols[id(state)] = PolTrace()
                probe.order.append(id(state))
                probe.global_block[id(state)] = 0
                state._probe_b = 0
            state._probe_in = (np.asarray(re).copy(), np.asarray(im).copy())
            phase = saved["block"](state, re, im, *args, **kwargs)
            row = probe.pols[id(state)].blocks[-1]
            row.update(phase=np.asarray(phase).copy(), average=state.average, gate_after=state.aid_on,
                       run=state.run, idle=state.idle, increment=state.aid_hist[0])
            probe.global_block[id(state)] += 1
            return phase

        def dpll_phase(state, phi, cfg, ring=None):
            p = state.p
            frac = getattr(state, "frac", 24)
            k = np.arange(p, dtype=np.int64)
            g = (state.f_hist[2] >> (frac - 24)) & cpr.MASK40
            c = ((((np.asarray(phi, dtype=np.int64) << 24) - k * g) & cpr.MASK40) >> 24) % QUARTER_UNITS
            t = (c - (state.psi >> frac) % QUARTER_UNITS) % QUARTER_UNITS
            eps = t - (1 << 13)  # QPSK form, a 16QAM middle-ring lane is not traced
            aid_sum = int(cpr.signed(np.diff(np.concatenate(([state.last_eps], eps))), cpr.W).sum())
            before = {"psi": (state.psi >> frac) % ANGLE, "gate": state.aid_on}
            lanes = saved["dpll_phase"](state, phi, cfg, ring)
            probe.pols[id(state)].blocks.append(dict(
                before, b=state._probe_b, g=probe.global_block[id(state)],
                f=int(cpr.signed(state.f_hist[0], 16 + frac + 2)) / 2 ** (16 + frac), eps=eps, aid_sum=aid_sum,
                cfg=dict(cfg), inputs=state._probe_in))
            state._probe_b += 1
            return lanes

        cls.clear_dpll = clear_dpll
        cls.block = block
        cls.dpll_phase = dpll_phase

    def remove(self):
        for name, func in self._saved.items():
            setattr(cpr.CprPolarization, name, func)

    def pol(self, index):
        return self.pols[self.order[index]]


# INPUTS
def record_inputs(path, p):
    from test_top_bittrue import Replay, model_inputs
    rec = Replay(path)
    return model_inputs(rec, p)


def case_inputs(path, cycles=None, offset=None):
    """Register outputs and channel of a case file, as the register block gave them in the recorded run.

    cycles runs the case longer than it was recorded, with the last configuration held.
    """
    with open(path) as handle:
        case = json.load(handle)
    if cycles:
        case["cycles"] = cycles
        case["settings"]["blocks"] = max(case["settings"].get("blocks", 0), cycles + 64)
    if offset is not None:
        case["settings"]["freq_offset"] = offset
    p, cycles = case["p"], case["cycles"]
    structs = pkg_structs()
    bits = sum(width for _, width in structs["cfg_t"])
    if case.get("cfg_bits") != bits:
        raise SystemExit(f"{path}: written for a cfg_t of {case.get('cfg_bits')} bits, the package has {bits}. "
                         "Record the run again and extract a new case file.")
    words = {int(c): int(w, 16) for c, w in case["cfg"]}
    cfgs, current = [], None
    cache = {}
    for c in range(cycles):
        if c in words:
            word = words[c]
            current = cache.setdefault(word, config_from_word(word, structs))
        cfgs.append(current)
    epoch = np.zeros(cycles, dtype=np.int64)
    for c, value in case["epoch"]:
        epoch[c:] = value
    restart = np.zeros(cycles, dtype=bool)
    restart[case["restart"]] = True
    coef = {key: np.zeros(cycles, dtype=np.int64) for key in ("coef_we", "coef_bank", "coef_addr", "coef_re",
                                                              "coef_im")}
    for c, bank, addr, re, im in case["coef"]:
        coef["coef_we"][c], coef["coef_bank"][c], coef["coef_addr"][c] = 1, bank, addr
        coef["coef_re"][c], coef["coef_im"][c] = re, im
    chan_out = channel_from_case(case)
    lanes = np.stack([chan_out.lanes[name] for name in channel.LANES], axis=1)
    lanes = np.concatenate((np.zeros((case["adc_delay"], 4, 2 * p), dtype=np.int64), lanes))[:cycles]
    return (lanes, epoch, cfgs, restart, coef), chan_out, case


def channel_from_case(case):
    from tb.scenario import TopSettings, channel_config
    s = TopSettings(**case["settings"])
    cfg = channel_config(case["p"], s)
    if case.get("freq_steps"):
        cfg = dataclasses.replace(cfg, freq_steps=tuple(tuple(step) for step in case["freq_steps"]))
    if case.get("far_clocks") is not None:
        cfg = type(cfg)(**{**cfg.__dict__, "far_start": channel.lead_in(cfg) + case["far_clocks"] * case["p"]
                           * (1 - s.ppm * 1e-6)})
    return channel.run(cfg, s.blocks, seed=s.seed)


# CASE FILES
def extract_case(record, p, settings, far_clocks, out, target, freq_steps=None, check_from=None):
    """Write the register outputs of a recorded run and the channel that fed it into a case file."""
    from test_top_bittrue import Replay, model_inputs
    rec = Replay(record)
    lanes, epoch, _, restart, coef = model_inputs(rec, p)
    case = {"generator": f"dv/tb/cpr_event.py --extract, from the record of make {target}", "p": p,
            "cycles": len(rec), "settings": settings, "far_clocks": far_clocks}
    if freq_steps:
        case["freq_steps"] = freq_steps
    if check_from is not None:
        case["check_from"] = check_from
    case["cfg_bits"] = sum(width for _, width in pkg_structs()["cfg_t"])
    chan_out = channel_from_case(case)
    first = np.stack([chan_out.lanes[name][0] for name in channel.LANES])
    delay = next(c for c in range(len(lanes)) if np.array_equal(lanes[c], first))
    expect = np.stack([chan_out.lanes[name] for name in channel.LANES], axis=1)[:len(lanes) - delay]
    assert np.array_equal(lanes[delay:], expect), "recorded ADC lanes differ from the channel of the settings"
    case["adc_delay"] = delay
    words = rec.rows["cfg"]
    case["cfg"] = [[c, f"{int(w or 0):x}"] for c, w in enumerate(words) if c == 0 or w != words[c - 1]]
    case["epoch"] = [[c, int(v)] for c, v in enumerate(epoch) if c == 0 or v != epoch[c - 1]]
    case["restart"] = [int(c) for c in np.flatnonzero(restart)]
    case["coef"] = [[int(c), int(coef["coef_bank"][c]), int(coef["coef_addr"][c]), int(coef["coef_re"][c]),
                     int(coef["coef_im"][c])] for c in np.flatnonzero(coef["coef_we"])]
    lines = []
    for key, value in case.items():
        if isinstance(value, list) and value and isinstance(value[0], list):
            rows = ",\n".join("  " + json.dumps(row) for row in value)
            lines.append(f'"{key}": [\n{rows}\n]')
        else:
            lines.append(f"{json.dumps(key)}: {json.dumps(value)}")
    with open(out, "w") as handle:
        handle.write("{\n" + ",\n".join(lines) + "\n}\n")


# CHAIN RUN
def run_chain(inputs, p):
    """The chain model with the probe in place. The CPR output of every block joins the probe's row."""
    probe = CprProbe()
    probe.install()
    trace = {}
    try:
        lanes, epoch, cfgs, restart, coef = inputs
        result = ChainModel(p).run(lanes, epoch, cfgs, restart=restart, coef=coef, trace=trace)
    finally:
        probe.remove()
    for index, out in enumerate(trace["cpr"]):
        for pol in range(2):
            probe.pol(pol).blocks[index]["out"] = out[pol][0] + 1j * out[pol][1]
    return probe, trace, result


def sent_blocks(rows, chan_out, pol, offset, p):
    """Transmitted symbols of every global block whose output symbols all have one."""
    return {r["g"]: chan_out.sym[pol][offset + r["g"] * p + np.arange(p)] for r in rows
            if 0 <= offset + r["g"] * p and offset + (r["g"] + 1) * p <= chan_out.sym.shape[1]}


# OUTPUT CHECK
def wrong_symbols(beats, chan_out, p, check_from=None):
    """Per polarization: alignment offset, the output symbols after pilot lock whose hard bits differ from
    transmitted symbol `check_from` on, and those before it."""
    llr = check.decode_llr([b["tdata"] for b in beats], p).reshape(-1, 2, 4)
    lock = np.array([(b["tuser"] >> (2 * p + 2)) & 3 for b in beats])
    held = np.flatnonzero(lock != 3)
    first = (held[-1] + 1 if held.size else 0) * p
    hard = check.hard_bits(llr[:, :, :2])
    result = []
    for pol in range(2):
        codes = check.symbol_codes(hard[first:, pol])
        offsets = check.find_alignment(codes, check.symbol_codes(chan_out.bits[pol]))
        if len(offsets) != 1:
            result.append((None, [], []))
            continue
        offset = offsets[0] - first
        errors, _ = check.compare(hard[first:, pol], chan_out.bits[pol][:, :2], offset + first)
        errors = [int(e) + first for e in errors]
        start = -offset if check_from is None else check_from - offset
        result.append((offset, [e for e in errors if e >= start], [e for e in errors if e < start]))
    return result, first


# FLOATING-POINT TWIN
def float_loop(rows, p):
    """The float parallel DPLL with the aid on the CPR input symbols of the bit-true run, from the
    latest restart or clear before the last row on. Returns the lane phases in 16-bit angle units."""
    cfg = rows[-1]["cfg"]
    m_bits = (p - 1).bit_length()
    kp = 2.0 ** -cfg["kp_shift"]
    ki = 2.0 ** -cfg["ki_shift"] * p / 2 ** m_bits
    aid = dpll_float.Aid(shift=cfg["aid_shift"], thresh=cfg["aid_thresh"] / 2 ** 20, count=cfg["aid_count"],
                         lag=cpr.AID_DELAY, nolock=cfg["nolock_blocks"],
                         reopen_thresh=cfg["reopen_thresh"] / 2 ** 20, reopen_shift=cfg["reopen_shift"],
                         reopen_count=cfg["reopen_count"])
    theta = np.concatenate([np.angle(r["inputs"][0] + 1j * r["inputs"][1]) for r in rows])
    freqs, gates = [], []
    phase = dpll_float.parallel_dpll(theta, p, kp, ki, l=2 if cfg["l2"] else 1, ramp_lag=3, aid=aid,
                                     freqs_out=freqs, gate_out=gates)
    return phase * ANGLE / (2 * np.pi), np.array(freqs) / (2 * np.pi), np.array(gates)


# NOISE STATISTICS
def local_quarters(residual, span=257):
    """Remove the quarter turn of the surrounding symbols, so that a lone symbol keeps its own error."""
    phi = np.angle(np.convolve(residual ** 4, np.ones(span) / span, mode="same")) / 4
    turns = np.round((np.angle(residual) - phi) / (np.pi / 2)).astype(np.int64) % 4
    votes = np.stack([np.convolve((turns == k).astype(float), np.ones(span), mode="same") for k in range(4)])
    return residual * np.exp(-0.5j * np.pi * np.argmax(votes, axis=0))


def error_vectors(z, sent):
    u = local_quarters(z * np.conj(sent) / np.abs(sent))
    return u / np.mean(u.real)


def noise_summary(name, u):
    """Decision SNR and the tail of the component margins against a Gaussian of the same spread."""
    snr = 10 * np.log10(1 / np.mean(np.abs(u - 1) ** 2))
    w = u * np.exp(0.25j * np.pi)
    margin = np.concatenate((w.real, w.imag))
    mean, spread = margin.mean(), margin.std()
    tail = "  ".join(f"{int((margin < mean - t * spread).sum())}/{len(margin) * norm_tail(t):.2f}" for t in (4, 4.5, 5))
    angle = np.degrees(np.abs(np.angle(u)))
    print(f"{name}: {len(u)} symbols, decision SNR {snr:.2f} dB, margin {mean / spread:.2f} sd, beyond 4/4.5/5 sd "
          f"(counted/Gaussian) {tail}, angle over 40 deg {int((angle > 40).sum())}, over 45 deg {int((angle > 45).sum())}")
    return u


def segment_snr(rows, tx, start, end):
    u = np.concatenate([rows[g]["out"] * np.conj(tx[g]) for g in range(start, end) if g in tx])
    u = local_quarters(u / np.abs(u).mean())
    u = u / np.mean(u.real)
    return 10 * np.log10(1 / np.mean(np.abs(u - 1) ** 2))


def norm_tail(t):
    from math import erfc, sqrt
    return 0.5 * erfc(t / sqrt(2))


def twin_chain(chan_out, case):
    """The floating-point receiver on the same channel, from the far end's arrival. The estimator stands in
    for the frequency aid, which the twin lacks. Returns per polarization the transmitted index of its first
    output symbol and its residual angles and magnitudes."""
    from model import float_chain
    from tb.scenario import TopSettings
    s = TopSettings(**case["settings"])
    cfg = float_chain.FloatConfig(p=32, cd_t2=s.cd_t2, ppm=s.ppm, cma_x=s.cma_x, cma_xy=s.cma_xy, kp=2.0 ** -5,
                                  ki=2.0 ** -10, foe_en=True)
    far = case.get("far_clocks") or 0
    samples = 64 * ((chan_out.lanes["xi"].size - far * 2 * case["p"]) // 64)
    lanes = {name: chan_out.lanes[name].ravel()[far * 2 * case["p"]:][:samples].reshape(-1, 64)
             for name in channel.LANES}
    z = float_chain.recover(type(chan_out)(**{**chan_out.__dict__, "lanes": lanes}), cfg)
    result = []
    for pol in range(2):
        source, offset = float_chain.align(z[pol], chan_out.sym)
        skip = TWIN_SETTLE
        count = min(len(z[pol]), chan_out.sym.shape[1] - offset) - skip
        sent = chan_out.sym[source][skip + offset:skip + offset + count]
        result.append((source, skip + offset, error_vectors(z[pol][skip:skip + count], sent)))
    return result


def compare_receivers(name, chain, twin, events):
    """Error vectors of both receivers on the symbols they share, and at each wrong symbol of the chain."""
    (chain_start, chain_u), (twin_start, twin_u) = chain, twin
    first, last = max(chain_start, twin_start), min(chain_start + len(chain_u), twin_start + len(twin_u))
    if last <= first:
        print(f"{name}: no symbols shared with the twin")
        return
    noise_summary(f"twin {name[0]} on them", twin_u[first - twin_start:last - twin_start])
    chain_err = chain_u[first - chain_start:last - chain_start] - 1
    twin_err = twin_u[first - twin_start:last - twin_start] - 1
    diff = chain_err - twin_err
    rms = np.sqrt(np.mean(np.abs(diff) ** 2))
    corr = np.real(np.vdot(chain_err, twin_err)) / np.sqrt(np.vdot(chain_err, chain_err).real
                                                           * np.vdot(twin_err, twin_err).real)
    parts = np.concatenate((diff.real, diff.imag)) / (rms / np.sqrt(2))
    print(f"{name}: {last - first} shared symbols, error rms chain {np.sqrt(np.mean(np.abs(chain_err) ** 2)):.3f}, "
          f"twin {np.sqrt(np.mean(np.abs(twin_err) ** 2)):.3f}, correlation {corr:.3f}, chain minus twin rms {rms:.3f} "
          f"(components beyond 4/5 sd {int((np.abs(parts) > 4).sum())}/{int((np.abs(parts) > 5).sum())}, Gaussian "
          f"{2 * len(parts) * norm_tail(4):.1f}/{2 * len(parts) * norm_tail(5):.2f})")
    for index in events:
        k = index - first
        if 0 <= k < len(diff):
            print(f"  transmitted symbol {index}: angle chain {np.degrees(np.angle(chain_err[k] + 1)):+.1f} deg, "
                  f"twin {np.degrees(np.angle(twin_err[k] + 1)):+.1f} deg, error |{abs(chain_err[k]):.3f}| and "
                  f"|{abs(twin_err[k]):.3f}|, chain minus twin {abs(diff[k]) / rms:.2f} x rms")
            chain_local, chain_from = event_angles(chain_err + 1, k)
            twin_local, twin_from = event_angles(twin_err + 1, k)
            print(f"  local phase chain {chain_local:+.2f} deg, twin {twin_local:+.2f} deg, symbol from it chain "
                  f"{chain_from:+.2f} deg, twin {twin_from:+.2f} deg")


# STEADY RUN
def steady_inputs(case, inputs):
    """The case's inputs on a channel that has the frequency after its step from the start, with the phase
    moved so that every ADC code from the step on equals that of the stepped channel."""
    from tb.scenario import TopSettings, channel_config
    (when, step), = case["freq_steps"]
    s = TopSettings(**case["settings"])
    cfg = channel_config(case["p"], s)
    cfg = dataclasses.replace(cfg, freq_offset=cfg.freq_offset + step, phase0=cfg.phase0 - 2 * np.pi * step * when)
    steady = channel.run(cfg, s.blocks, seed=s.seed)
    stepped = channel_from_case(case)
    after = stepped.tau.reshape(s.blocks, -1)[:, 0] >= when
    for name in channel.LANES:
        assert np.array_equal(steady.lanes[name][after], stepped.lanes[name][after]), \
            "steady channel differs from the stepped one after the step"
    lanes = np.stack([steady.lanes[name] for name in channel.LANES], axis=1)
    lanes = np.concatenate((np.zeros((case["adc_delay"], 4, 2 * case["p"]), dtype=np.int64), lanes))
    return (lanes[:case["cycles"]],) + tuple(inputs[1:]), steady


def slow_phase(u):
    """Running average angle of error vectors, which follows the loop's phase error and not the noise."""
    return np.angle(np.convolve(u, np.ones(SLOW_SPAN) / SLOW_SPAN, mode="same"))


def without_slow_phase(u):
    """Slow phase error RMS in degrees and the decision SNR once it is removed."""
    slow = slow_phase(u)
    v = (u * np.exp(-1j * slow))[SLOW_SPAN:-SLOW_SPAN]
    v = v / np.mean(v.real)
    rms = np.degrees(np.sqrt(np.mean(slow[SLOW_SPAN:-SLOW_SPAN] ** 2)))
    return rms, 10 * np.log10(1 / np.mean(np.abs(v - 1) ** 2))


def event_angles(u, k):
    """Local phase error around symbol k without it, and the symbol's angle from it, in degrees."""
    near = np.delete(u[max(k - LOCAL_HALF, 0):k + LOCAL_HALF + 1], min(k, LOCAL_HALF))
    local = np.angle(np.mean(near))
    return np.degrees(local), np.degrees(np.angle(u[k] * np.exp(-1j * local)))


def compare_steady(name, stepped, steady, events):
    """The stepped run against the steady run on the same ADC codes, by segment and at each wrong symbol."""
    (stepped_start, stepped_u), (steady_start, steady_u) = stepped, steady
    first = max(stepped_start, steady_start)
    last = min(stepped_start + len(stepped_u), steady_start + len(steady_u))
    a = stepped_u[first - stepped_start:last - stepped_start]
    b = steady_u[first - steady_start:last - steady_start]
    print(f"{name}: transmitted symbols {first} to {last - 1}, slow phase error RMS and decision SNR without it, "
          f"stepped / steady")
    for at in range(0, min(len(a) - STEADY_SEGMENT + 1, STEADY_READINGS * STEADY_SEGMENT), STEADY_SEGMENT):
        pa, sa = without_slow_phase(a[at:at + STEADY_SEGMENT])
        pb, sb = without_slow_phase(b[at:at + STEADY_SEGMENT])
        print(f"  from {first + at}: {pa:5.2f} / {pb:5.2f} deg  {sa:6.2f} / {sb:6.2f} dB")
    for index in events:
        k = index - first
        if 0 <= k < len(a):
            (la, ea), (lb, eb) = event_angles(a, k), event_angles(b, k)
            print(f"  transmitted symbol {index}: local phase {la:+.2f} / {lb:+.2f} deg, symbol from it "
                  f"{ea:+.2f} / {eb:+.2f} deg")


# REPORT
def residual_degrees(z, s):
    """Angle of z against the transmitted symbol, in degrees."""
    return np.degrees(np.angle(z * np.conj(s)))


def quarter_turns(degrees):
    return np.round(np.asarray(degrees) / 90).astype(np.int64) % 4


def loop_table(rows, tx, lane, rot_of):
    print(" blk  loop  f(b) c/T    psi(b) deg  eps mean/max deg  A(b)  G/8P c/T  gate  run  idle  "
          "quarter turns of lanes  pilot rot")
    for row in rows:
        p = len(row["eps"])
        z = row["out"]
        turns = quarter_turns(residual_degrees(z, tx[row["g"]]))
        values, counts = np.unique(turns, return_counts=True)
        mix = " ".join(f"{v}:{n}" for v, n in zip(values, counts))
        eps_deg = row["eps"] * 360.0 / ANGLE
        residual = row["average"] / 8 / p / ANGLE
        mark = "<" if lane is not None and row is rows[-1 - WINDOW_AFTER] else " "
        print(f"{row['g']:4d}{mark}{row['b']:5d}  {row['f']:+.6f}  "
              f"{row['psi'] * 360 / ANGLE:9.2f}  {eps_deg.mean():+7.2f} {np.abs(eps_deg).max():6.2f}"
              f"  {row['aid_sum']:+5d}  {residual:+.6f}  {'on ' if row['gate_after'] else 'off'}  {row['run']:3d} "
              f"{row['idle']:5d}  {mix:22s}  {rot_of(row['g'])}")


def lane_table(row, tx, lane, rot, float_phase):
    z = row["out"]
    y = row["inputs"][0] + 1j * row["inputs"][1]
    residual = residual_degrees(z, tx[row["g"]])
    print("lane  eps deg  phase deg  residual deg  quarter  pilot rot  decision  float residual deg")
    for k in range(max(lane - 6, 0), min(lane + 4, len(residual))):
        final = (residual[k] - 90 * rot[k] + 180) % 360 - 180
        twin = None
        if float_phase is not None:
            zf = y[k] * np.exp(-2j * np.pi * float_phase[k] / ANGLE)
            twin = float(residual_degrees(zf, tx[row["g"]][k]))
        print(f"{k:4d}{'<' if k == lane else ' '} {row['eps'][k] * 360 / ANGLE:+7.2f}  "
              f"{row['phase'][k] * 360 / ANGLE:9.2f}  {residual[k]:+11.2f}  {quarter_turns(residual[k]):7d}  "
              f"{rot[k]:9d}  {'right' if abs(final) < 45 else 'WRONG'}    "
              + ("" if twin is None else f"{twin:+8.2f}"))


def main():
    parser = argparse.ArgumentParser()
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--record", help="record.npz of a recorded RTL run")
    source.add_argument("--case", help="case file with the register outputs of a recorded run")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--settings", default="{}", help="TopSettings fields of the channel as JSON, with --record")
    parser.add_argument("--far-clocks", type=int, help="ADC clocks of noise before the far end, with --record")
    parser.add_argument("--extract", metavar="CASE", help="write the record's register outputs to a case file")
    parser.add_argument("--target", default="", help="make target of the record, named in the case file")
    parser.add_argument("--freq-steps", default="[]", help="carrier frequency steps of the channel as JSON, "
                        "[[symbol time, cycles per symbol], ...], with --record")
    parser.add_argument("--check-from", type=int, help="first transmitted symbol whose decision is checked, "
                        "with --record")
    parser.add_argument("--cycles", type=int, help="run a case this many cycles, longer than its record")
    parser.add_argument("--offset", type=float, help="carrier offset of the channel in place of the case's")
    parser.add_argument("--twin", action="store_true", help="also run the floating-point receiver on the channel")
    parser.add_argument("--steady", action="store_true", help="also run the chain on a channel with the frequency "
                        "after its one step from the start and the same ADC codes from the step on")
    args = parser.parse_args()

    if args.extract:
        extract_case(args.record, args.p, json.loads(args.settings), args.far_clocks, args.extract, args.target,
                     json.loads(args.freq_steps), args.check_from)
        return
    if args.case:
        inputs, chan_out, case = case_inputs(args.case, args.cycles, args.offset)
        p = case["p"]
    else:
        p = args.p
        case = {"settings": json.loads(args.settings), "p": p, "far_clocks": args.far_clocks,
                "freq_steps": json.loads(args.freq_steps), "check_from": args.check_from}
        inputs = record_inputs(args.record, p)
        chan_out = channel_from_case(case)

    if args.steady and (len(case.get("freq_steps") or []) != 1 or case.get("check_from") is None):
        parser.error("--steady needs one frequency step and a first checked symbol")

    probe, trace, result = run_chain(inputs, p)
    beats = result["beats"]
    print(f"P = {p}: {len(inputs[0])} cycles, {len(beats)} beats, timing restarts {trace['tl']['restarts']}")
    pilot_out = trace["pilot"]
    check_from = case.get("check_from")
    found, first = wrong_symbols(beats, chan_out, p, check_from)
    events = []
    chain_errors = [None, None]
    print(f"pilot lock held from beat {first // p}")
    unaligned = []
    for pol, (offset, errors, earlier) in enumerate(found):
        name = "XY"[pol]
        if offset is None:
            print(f"{name}: no unique alignment")
            unaligned.append(name)
            continue
        since = "after lock" if check_from is None else f"from transmitted symbol {check_from}"
        print(f"{name}: output symbol i is transmitted symbol {offset} + i, {len(errors)} wrong symbols {since}")
        if earlier:
            print(f"{name}: {len(earlier)} wrong symbols with pilot lock set before it, in beats {earlier[0] // p} "
                  f"to {earlier[-1] // p}")
        rows = probe.pol(pol).blocks
        tx = sent_blocks(rows, chan_out, pol, offset, p)

        def rot_lanes(g):
            if g >= len(pilot_out) or g not in tx:
                return np.full(p, -1)
            final = np.asarray(pilot_out[g]["xy"[pol]][0]) + 1j * np.asarray(pilot_out[g]["xy"[pol]][1])
            before = rows[g]["out"]
            return quarter_turns(residual_degrees(before, tx[g]) - residual_degrees(final, tx[g]))

        def rot_text(g):
            values = np.unique(rot_lanes(g))
            return ",".join(str(v) for v in values)

        print(f"{name}: DPLL clears and restarts at global blocks {probe.pol(pol).clears}")
        gates = [r["gate_after"] for r in rows]
        print(f"{name}: aid gate after global blocks " + ", ".join(
            f"{rows[b]['g']} {'on' if gates[b] else 'off'}" for b in range(1, len(rows)) if gates[b] != gates[b - 1]))
        if check_from is None:
            settled = [g for g in tx if g >= first // p + SETTLE_BLOCKS]
        else:
            settled = [g for g in tx if offset + g * p >= check_from]
        if settled:
            chain_u = error_vectors(np.concatenate([rows[g]["out"] for g in settled]),
                                    np.concatenate([tx[g] for g in settled]))
            noise_summary(f"chain {name} from beat {settled[0]}", chain_u)
            chain_errors[pol] = (offset + settled[0] * p, chain_u)
            print(f"chain {name} decision SNR by {SEGMENT} beats from beat {first // p}: " + " ".join(
                f"{segment_snr(rows, tx, g, g + SEGMENT):.2f}" for g in range(first // p, max(tx) - SEGMENT + 2, SEGMENT)))
        if len(errors) > MAX_EVENTS:
            print(f"{name}: more than {MAX_EVENTS} wrong symbols, no event tables")
            errors = []
        for symbol in errors:
            g, lane = divmod(symbol, p)
            print(f"\n{name}: wrong symbol {symbol}, beat {g} lane {lane}")
            window = [r for r in rows if g - WINDOW_BEFORE <= r["g"] <= g + WINDOW_AFTER and r["g"] in tx]
            loop_table(window, tx, lane, rot_text)
            start = max(c for c in [0] + probe.pol(pol).clears if c <= g)
            phase, freqs, gates = float_loop(rows[start:g + 1], p)
            twin = phase[(g - start) * p:(g - start + 1) * p]
            print(f"float twin from block {start}: frequency {freqs[-1]:+.6f} c/T, gate {'on' if gates[-1] else 'off'}")
            lane_table(rows[g], tx, lane, rot_lanes(g), twin)
            twin_turns = [quarter_turns(residual_degrees(
                rows[b]["inputs"][0] + 1j * rows[b]["inputs"][1], tx[b]) - phase[(b - start) * p:(b - start + 1) * p]
                * 360 / ANGLE) for b in range(max(start, g - WINDOW_BEFORE), g + 1) if b in tx]
            print("float twin quarter turns per block: "
                  + " ".join("".join(str(t) for t in np.unique(turns)) for turns in twin_turns))
            events.append((pol, offset + symbol))

    if args.steady:
        print()
        steady_in, steady_chan = steady_inputs(case, inputs)
        steady_probe, _, steady_result = run_chain(steady_in, p)
        steady_found, _ = wrong_symbols(steady_result["beats"], steady_chan, p, check_from)
        for pol, (offset, errors, _) in enumerate(steady_found):
            name = "XY"[pol]
            if offset is None or chain_errors[pol] is None:
                print(f"steady {name}: no unique alignment or no stepped run to compare")
                unaligned.append(f"steady {name}")
                continue
            print(f"steady {name}: output symbol i is transmitted symbol {offset} + i, {len(errors)} wrong symbols "
                  f"from transmitted symbol {check_from}")
            rows = steady_probe.pol(pol).blocks
            blocks = [g for g in sent_blocks(rows, steady_chan, pol, offset, p) if offset + g * p >= check_from]
            tx = sent_blocks(rows, steady_chan, pol, offset, p)
            steady_u = error_vectors(np.concatenate([rows[g]["out"] for g in blocks]),
                                     np.concatenate([tx[g] for g in blocks]))
            compare_steady(f"{name} stepped against steady", chain_errors[pol], (offset + blocks[0] * p, steady_u),
                           [index for source, index in events if source == pol])

    if args.twin:
        print()
        for source, start, twin_u in twin_chain(chan_out, case):
            if chain_errors[source] is not None:
                compare_receivers(f"{'XY'[source]} against the twin", chain_errors[source], (start, twin_u),
                                  [index for pol, index in events if pol == source])
    if unaligned:
        raise SystemExit(f"no unique alignment of {', '.join(unaligned)} with the transmitted stream")

if __name__ == "__main__":
    main()
