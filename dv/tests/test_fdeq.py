import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import fdeq_model_checks
from model import chain, cpr, fdeq
from model import fdeq_adapt as fa
from tb.bus import (pack_cplx, pack_struct, pkg_structs, read_int, start_clock_reset, unpack_cplx,
                    unpack_struct)

SMP_W = 10
SYM_W = 12
STRUCTS = pkg_structs()
OUTPUTS = ["x_o", "y_o", "side_o", "stat_o", "centroid_o", "centroid_y_o", "centroid_valid_o", "centroid_joint_o",
           "tap_rdata_o"]
ERR_RETURN = fa.eq.pkg_int("LAT_FOE") + fa.eq.pkg_int("LAT_CPR_ERR")  # output cycle to error cycle 0


def build_p(dut):
    return len(dut.x_o) // (2 * SYM_W)


def fdeq_cfg(**overrides):
    cfg = dict(freeze=0, dd_en=1, u_log2=5, mu_cma_shift=11, mu_dd_shift=12, mu_rde_shift=12, cma_x_updates=3,
               cma_xy_updates=3, rde_updates=3, conv_thresh=0, conv_count=0, corr_thresh=0)
    cfg.update(overrides)
    return cfg


def signed16(v):
    return v - (1 << 16) * (v >> 15)


# STIMULUS
class Scenario:
    """Ports of every cycle but the error return, which the run forms from the outputs."""

    def __init__(self, rng, p, cycles, idle_every=None, dgd=2, angle=0.5):
        self.p = p
        self.cycles = cycles
        ep = 2 * p
        self.valid = np.ones(cycles, dtype=bool)
        if idle_every:
            self.valid = chain.idle_pattern(rng, cycles, p, density=2 * p / idle_every)
        count = int(self.valid.sum())
        sym, _, _ = chain.tx_stream(rng, count * p + 64)
        wave = chain.two_sps(sym)
        wave[1] = np.roll(wave[1], dgd)
        rx = chain.jones(angle, 0.3, -0.7) @ wave
        xr, xi = chain.quantize(rx[0], 128, SMP_W, rng, 4.0)
        yr, yi = chain.quantize(rx[1], 128, SMP_W, rng, 4.0)
        self.x = rng.integers(-512, 512, (2, cycles, ep))
        self.y = rng.integers(-512, 512, (2, cycles, ep))
        slots = np.flatnonzero(self.valid)
        for target, source in ((self.x[0], xr), (self.x[1], xi), (self.y[0], yr), (self.y[1], yi)):
            target[slots] = source[:count * ep].reshape(count, ep)
        self.epoch = np.zeros(cycles, dtype=np.int64)
        self.mod = np.zeros(cycles, dtype=np.int64)
        self.cfg = [fdeq_cfg()] * cycles
        self.restart = np.zeros(cycles, dtype=np.int64)
        self.reset = np.zeros(cycles, dtype=bool)
        self.tap_snap = np.zeros(cycles, dtype=np.int64)
        self.tap_addr = rng.integers(0, 512, cycles)
        self.tap_we = np.zeros(cycles, dtype=np.int64)
        self.tap_wdata = rng.integers(0, 1 << 32, cycles)
        self.junk = rng.integers(0, 1 << 62, (cycles, 4))

    def commit(self, cycle, mod=None, **cfg):
        self.epoch[cycle:] ^= 1
        if mod is not None:
            self.mod[cycle:] = mod
        new = fdeq_cfg(**{**self.cfg[cycle], **cfg})
        self.cfg[cycle:] = [new] * (self.cycles - cycle)

    def inputs(self, c):
        return {"x": (self.x[0, c], self.x[1, c]), "y": (self.y[0, c], self.y[1, c]), "valid": bool(self.valid[c]),
                "epoch": int(self.epoch[c]), "cfg": self.cfg[c], "mod": int(self.mod[c]),
                "restart": bool(self.restart[c]), "tap_snap": bool(self.tap_snap[c]),
                "tap_addr": int(self.tap_addr[c]), "tap_we": bool(self.tap_we[c]),
                "tap_wdata": int(self.tap_wdata[c])}

    def ports(self, c):
        side = STRUCTS["side_t"]
        return {
            "x_i": pack_cplx(self.x[0, c], self.x[1, c], SMP_W),
            "y_i": pack_cplx(self.y[0, c], self.y[1, c], SMP_W),
            "side_i": pack_struct(side, valid=int(self.valid[c]), epoch=int(self.epoch[c])),
            "cfg_i": pack_struct(STRUCTS["cfg_fdeq_t"], **self.cfg[c]),
            "mod_i": int(self.mod[c]),
            "restart_i": int(self.restart[c]),
            "tap_snap_i": int(self.tap_snap[c]),
            "tap_addr_i": int(self.tap_addr[c]),
            "tap_we_i": int(self.tap_we[c]),
            "tap_wdata_i": int(self.tap_wdata[c]),
            "rst_ni": int(not self.reset[c]),
        }

    def idle_error(self, c):
        """Error ports outside the error cycles: valid low, the rest arbitrary."""
        junk = [int(v) for v in self.junk[c]]
        return {"err_side_i": pack_struct(STRUCTS["side_t"], valid=0, epoch=junk[0] & 1), "err_phase_i": junk[1] & 3,
                "err_x_i": junk[2], "err_y_i": junk[3]}


# ERROR RETURN
class ErrorReturn:
    """The marked blocks' errors as svl_cpr forms them with no carrier phase, four cycles each."""

    def __init__(self, p):
        self.p = p
        self.pending = {}

    def block(self, c, out_x, out_y, mode, epoch, mod):
        lanes = self.p // 4
        zero = np.zeros(self.p, dtype=np.int64)
        ex = cpr.equalizer_error(out_x[0], out_x[1], zero, zero, mode, mod)
        ey = cpr.equalizer_error(out_y[0], out_y[1], zero, zero, mode, mod)
        for cc in range(4):
            part = slice(cc * lanes, (cc + 1) * lanes)
            self.pending[c + ERR_RETURN + cc] = {
                "valid": True, "epoch": epoch, "phase": cc,
                "x": (ex[0][part], ex[1][part]), "y": (ey[0][part], ey[1][part])}

    def take(self, c):
        return self.pending.pop(c, None)


def error_ports(err):
    side = STRUCTS["side_t"]
    return {"err_side_i": pack_struct(side, valid=1, epoch=err["epoch"]), "err_phase_i": err["phase"],
            "err_x_i": pack_cplx(err["x"][0], err["x"][1], SYM_W), "err_y_i": pack_cplx(err["y"][0], err["y"][1], SYM_W)}


def model_inputs(sc, c, err):
    inp = sc.inputs(c)
    if err is None:
        inp.update(err_valid=False, err_epoch=0, err_phase=0, err_x=None, err_y=None)
    else:
        inp.update(err_valid=True, err_epoch=err["epoch"], err_phase=err["phase"], err_x=err["x"], err_y=err["y"])
    return inp


# RUNS
def model_cycles(sc, model_class=fa.FdeqModel, stop=None):
    """Model record of every cycle (None in reset) with the model of its reset interval, up to cycle `stop`."""
    model = None
    errors = ErrorReturn(sc.p)
    for c in range(sc.cycles if stop is None else stop):
        err = errors.take(c)
        if sc.reset[c]:
            model = None
            yield None, None
            continue
        if model is None:
            model = model_class(sc.p)
        rec = model.cycle(model_inputs(sc, c, err))
        rec["cycle"] = c
        if rec["valid"] and rec["mark"] and c >= fa.LAT:
            errors.block(c, rec["x"], rec["y"], rec["mode"], rec["epoch"], int(sc.mod[c - fa.LAT]))
        yield rec, model


def run_model(sc, model_class=fa.FdeqModel, stop=None):
    """Model records per cycle (None in reset) and the model of each reset interval, up to cycle `stop`."""
    models, records = [], []
    for rec, model in model_cycles(sc, model_class, stop):
        records.append(rec)
        if model is not None and (not models or models[-1] is not model):
            models.append(model)
    return records, models


async def run_dut(dut, sc):
    """Drive the scenario and return the raw output words of every cycle."""
    first = sc.ports(0)
    for name, value in first.items():
        if name != "rst_ni":
            getattr(dut, name).value = value
    for name, value in sc.idle_error(0).items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    handles = {name: getattr(dut, name) for name in OUTPUTS}
    inputs = {}
    side = STRUCTS["sym_side_t"]
    errors = ErrorReturn(sc.p)
    records = []
    for c in range(sc.cycles):
        rec = {name: read_int(h) for name, h in handles.items()}
        records.append(rec)
        if rec["side_o"] is not None and c >= fa.LAT and not sc.reset[c]:
            s = unpack_struct(side, rec["side_o"])
            if s["valid"] and s["mark"] and rec["x_o"] is not None and rec["y_o"] is not None:
                errors.block(c, unpack_cplx(rec["x_o"], SYM_W, sc.p), unpack_cplx(rec["y_o"], SYM_W, sc.p),
                             s["mode"], s["epoch"], int(sc.mod[c - fa.LAT]))
        err = errors.take(c)
        values = sc.ports(c)
        values.update(sc.idle_error(c) if err is None else error_ports(err))
        for name, value in values.items():
            if name not in inputs:
                inputs[name] = getattr(dut, name)
            inputs[name].value = value
        await FallingEdge(dut.clk_i)
    return records


def compare(sc, got, want, label=""):
    """Outputs, sideband, centroid and snapshot reads, cycle by cycle."""
    side = STRUCTS["sym_side_t"]
    p = sc.p
    for c in range(sc.cycles):
        w, g = want[c], got[c]
        if w is None:
            continue
        where = f"{label}cycle {c}"
        assert g["side_o"] is not None, f"{where}: side_o unknown"
        s = unpack_struct(side, g["side_o"])
        assert s["valid"] == w["valid"], f"{where}: side_o.valid {s['valid']}, expected {w['valid']}"
        if w["usable"] is not None:
            assert s["usable"] == w["usable"], f"{where}: side_o.usable {s['usable']}, expected {w['usable']}"
        if w["valid"]:
            for field in ("epoch", "mode", "mark"):
                assert s[field] == w[field], f"{where}: side_o.{field} {s[field]}, expected {w[field]}"
            for name, key in (("x_o", "x"), ("y_o", "y")):
                assert g[name] is not None, f"{where}: {name} unknown"
                re, im = unpack_cplx(g[name], SYM_W, p)
                bad = np.flatnonzero((re != w[key][0]) | (im != w[key][1]))
                assert bad.size == 0, (f"{where}: {name} symbol {bad[0]} ({re[bad[0]]}, {im[bad[0]]}), expected "
                                       f"({w[key][0][bad[0]]}, {w[key][1][bad[0]]}), {bad.size} symbols differ")
        cent = (g["centroid_o"], g["centroid_y_o"], g["centroid_joint_o"], g["centroid_valid_o"])
        assert None not in cent, f"{where}: centroid ports unknown"
        cent = (signed16(cent[0]), signed16(cent[1]), cent[2], cent[3])
        assert cent == (w["centroid"], w["centroid_y"], w["joint"], w["centroid_valid"]), \
            (f"{where}: centroid x/y/joint/valid {cent}, expected "
             f"{(w['centroid'], w['centroid_y'], w['joint'], w['centroid_valid'])}")
        assert g["tap_rdata_o"] == w["rdata"], \
                f"{where}: tap_rdata_o {g['tap_rdata_o']:#010x}, expected {w['rdata']:#010x}"


def records_differ(x, y):
    keys = ("valid", "epoch", "mode", "mark", "usable", "centroid", "centroid_y", "joint", "centroid_valid")
    if x is None or y is None:
        return (x is None) != (y is None)
    if any(x.get(key) != y.get(key) for key in keys):
        return True
    return bool(x["valid"]) and any(not np.array_equal(u, v) for key in ("x", "y") for u, v in zip(x[key], y[key]))


def first_difference(a, b):
    """First cycle in which two model runs differ at the ports, None if they never do."""
    return next((c for c, (x, y) in enumerate(zip(a, b)) if records_differ(x, y)), None)


def check_stat(sc, got, model):
    stat = unpack_struct(STRUCTS["stat_eq_t"], got[-1]["stat_o"])
    want = {"phase": model.phase_in_force, "restarts": model.seq.restarts, "reseeds": model.seq.reseeds}
    for field, value in want.items():
        assert stat[field] == value, f"stat_o.{field} {stat[field]}, expected {value}"


def check_banks(models):
    """Every flip of an update put the transform of that update's own taps in the bank."""
    for model in models:
        for flip in model.flips:
            assert flip["update"] is None or flip["check"], f"model bank of cycle {flip['cycle']} not its update's"


def summary(want):
    rec = [w for w in want if w is not None]
    marks = sum(1 for w in rec if w["valid"] and w["mark"])
    modes = sorted({w["mode"] for w in rec if w["valid"]})
    pulses = sum(w["centroid_valid"] for w in rec)
    return marks, modes, pulses


async def bit_true(dut, sc, label=""):
    want, models = run_model(sc)
    got = await run_dut(dut, sc)
    compare(sc, got, want, label)
    check_banks(models)
    return got, want, models


# SCENARIOS
def start_up_scenario(p, cycles, seed=71, passing=None, no_reseed=None):
    """X restarts until the dispersion test passes from cycle `passing` on, then re-seeds until `no_reseed`."""
    rng = np.random.default_rng(seed)
    sc = Scenario(rng, p, cycles, idle_every=70)
    sc.cfg = [fdeq_cfg(cma_x_updates=2, conv_count=2, conv_thresh=0)] * cycles
    sc.commit(passing or cycles * 30 // 100, conv_thresh=65535, cma_xy_updates=2, corr_thresh=1)
    sc.commit(no_reseed or cycles * 55 // 100, corr_thresh=0)
    sc.tap_snap[rng.integers(0, cycles, cycles // 40)] = 1
    return sc


DD_OFF = 2150
FREEZE = (2370, 2720)


def start_up_freeze_scenario(p, cycles, seed=71):
    """The start-up scenario, then DD-LMS turned off and on again around a frozen stretch."""
    sc = start_up_scenario(p, cycles, seed, passing=450, no_reseed=1900)
    sc.commit(DD_OFF, dd_en=0)
    sc.commit(FREEZE[0], freeze=1)
    sc.commit(FREEZE[1], freeze=0, dd_en=1)
    return sc


@cocotb.test()
async def test_model_self_checks(dut):
    """Gradient against the direct sum, no lag past 64 in the taps, pass three of the spike."""
    fdeq_model_checks.test_model_self_checks()


@cocotb.test()
async def test_start_up_bit_true(dut):
    """X restarts, the Y seed, a re-seed and DD-LMS with the errors formed from the outputs, bit-exact."""
    p = build_p(dut)
    cycles = 3050
    sc = start_up_freeze_scenario(p, cycles)
    got, want, models = await bit_true(dut, sc)
    check_stat(sc, got, models[-1])
    marks, modes, pulses = summary(want)
    model = models[-1]
    dut._log.info("%d marked blocks, modes %s, %d centroid pulses, %d X restarts, %d re-seeds", marks, modes, pulses,
                  model.seq.restarts, model.seq.reseeds)
    assert fa.ERR_DD in modes and model.seq.restarts >= 1 and model.seq.reseeds >= 1, "start-up sequence not covered"
    frozen = range(FREEZE[0] + 230, FREEZE[1])
    assert not any(f["cycle"] in frozen for f in model.flips), "an update was put in force while frozen"
    modes_after = [w["mode"] for w in want[DD_OFF + 260:FREEZE[1]] if w and w["valid"]]
    assert modes_after and fa.ERR_DD not in modes_after, "DD-LMS not left with dd_en clear"
    assert fa.ERR_DD in {w["mode"] for w in want[-100:] if w and w["valid"]}, "DD-LMS not resumed"


@cocotb.test()
async def test_idle_patterns(dut):
    """Back-to-back updates at U = 32: the same blocks give the same outputs whatever the idles."""
    p = build_p(dut)
    blocks = 900
    runs = []
    base = Scenario(np.random.default_rng(73), p, blocks, dgd=3)
    for idle_every in (None, 40, 9, "slots"):
        valid = np.ones(blocks * 2, dtype=bool)
        if idle_every == "slots":
            valid = slot_idles(blocks, (0, 1, 18, 24, 25, 26, 27, 30, 31))
        elif idle_every:
            pick = np.random.default_rng(idle_every)
            valid = pick.random(blocks * 2) >= 1 / idle_every
            bursts = np.flatnonzero(~valid)[::5]
            for length in range(1, 3):
                valid[np.minimum(bursts + length, valid.size - 1)] = False
            valid[:3] = True
        slots = np.flatnonzero(valid)[:blocks]
        # The stream goes on after the compared blocks, because a stopped input also stops the
        # engine while errors keep arriving.
        sc = Scenario(np.random.default_rng(74), p, int(slots[-1]) + 1 + fa.LAT + 40)
        sc.valid[:slots[-1] + 1] = False
        sc.valid[slots] = True
        sc.x[:, slots], sc.y[:, slots] = base.x, base.y
        sc.cfg = [fdeq_cfg(cma_x_updates=1000)] * sc.cycles
        got, want, models = await bit_true(dut, sc, f"idles 1 in {idle_every}: ")
        outs = [(g["x_o"], g["y_o"]) for g, w in zip(got, want) if w is not None and w["valid"]]
        flips = models[0].flips
        assert flips and all(f["update"] is not None and f["check"] for f in flips), "a bank not of its own update"
        marks = sum(1 for w in want if w is not None and w["valid"] and w["mark"])
        assert marks >= blocks // fa.ROUND - 1, f"{marks} marked blocks in {blocks}"
        runs.append(outs[:blocks])
        delays = loop_delays(sc, got)
        assert delays and set(delays) == {fa.D_E + 3 * fa.ROUND}, f"loop delays {sorted(set(delays))} in steps"
        dut._log.info("idles 1 in %s: %d blocks, %d updates in force, loop delay %d steps", idle_every, len(outs),
                      len(flips), delays[0])
    for other in runs[1:]:
        count = min(len(other), len(runs[0]))
        assert other[:count] == runs[0][:count], "outputs depend on the idle pattern"


def slot_idles(blocks, slots):
    """Valid pattern with one idle after every step of the given slots, in every other round."""
    valid = []
    for k in range(blocks):
        valid.append(True)
        if k % fa.ROUND in slots and (k // fa.ROUND) % 2:
            valid.append(False)
    return np.array(valid + [True] * blocks, dtype=bool)


def loop_delays(sc, got):
    """Steps from each marked block to the first step after its centroid pulse, from the unit's ports alone."""
    side = STRUCTS["sym_side_t"]
    steps = np.concatenate([[0], np.cumsum(np.concatenate([np.zeros(fa.MULT_STAGE, dtype=bool), sc.valid]))])
    marks, pulses = [], []
    for c, g in enumerate(got):
        s = unpack_struct(side, g["side_o"])
        if c >= fa.LAT and s["valid"] and s["mark"]:
            marks.append(steps[c - (fa.LAT - fa.MULT_STAGE)])  # steps before the marked one
        if g["centroid_valid_o"]:
            pulses.append(steps[c])  # steps up to the flip in the cycle before
    return [pulse - mark for mark, pulse in zip(marks, pulses)]


@cocotb.test()
async def test_reset(dut):
    """Reset in mid-traffic with errors in flight, and tap access in the first cycle after each reset."""
    p = build_p(dut)
    rng = np.random.default_rng(79)
    cycles = 1200
    sc = Scenario(rng, p, cycles, idle_every=60)
    sc.tap_we[0], sc.tap_addr[0], sc.tap_wdata[0] = 1, fa.TAPS + 30, (1200 << 16) | (0xFFFF & -800)
    sc.tap_snap[0] = 1
    mid = 480
    sc.reset[mid:mid + 3] = True
    after = mid + 3
    sc.tap_snap[after], sc.tap_we[after] = 1, 1
    sc.tap_addr[after], sc.tap_wdata[after] = 3 * fa.TAPS + 31, (900 << 16) | 700
    sc.tap_snap[after + 200] = 1

    # Reset alone: the input stops, reset comes two cycles later, and blocks come back after 60 cycles
    quiet = 900
    sc.valid[quiet:quiet + 65] = False
    sc.reset[quiet + 2:quiet + 5] = True
    sc.tap_snap[quiet + 5], sc.tap_addr[quiet + 5] = 1, fa.TAPS + 30
    sc.tap_addr[quiet + 6] = 3 * fa.TAPS + 31
    got, want, models = await bit_true(dut, sc)
    assert len(models) == 3 and models[1].flips, "no update after the mid-traffic reset"


@cocotb.test()
async def test_relock(dut):
    """A restart after the sequence reached DD-LMS starts again from the spike, then a held restart."""
    p = build_p(dut)
    rng = np.random.default_rng(83)
    sc = Scenario(rng, p, 1300, idle_every=70)
    sc.cfg = [fdeq_cfg(cma_x_updates=2, cma_xy_updates=2)] * sc.cycles
    first = 700
    sc.restart[first] = 1
    sc.restart[1100:1112] = 1
    got, want, models = await bit_true(dut, sc)
    assert fa.ERR_DD in {w["mode"] for w in want[:first] if w is not None and w["valid"]}, "no DD-LMS before relock"

    checked = check_start_filter(sc, got, models[0], first)
    assert checked > 50, f"only {checked} blocks after the restart"


def check_start_filter(sc, got, model, first):
    """Blocks multiplied after the restart in cycle `first` and up to the next flip see the start transform."""
    p = sc.p
    n = fa.frame_len(p)
    bank_re, bank_im = fa.start_transform(n)
    flips = [f["cycle"] for f in model.flips if f["cycle"] > first]
    end = flips[0] if flips else sc.cycles
    checked = 0
    for c in range(first + 1, min(end + 1, sc.cycles - fa.LAT + fa.MULT_STAGE)):
        t = c - fa.MULT_STAGE
        if not sc.valid[t]:
            continue
        frames = frames_of(sc, t)
        bins_re, bins_im, exponent = fdeq.spectra(frames[0], frames[1])
        out = fdeq.filter_spectra(bins_re[0], bins_im[0], exponent[0], bins_re[1], bins_im[1], exponent[1], bank_re,
                                  bank_im)
        for name, (re_want, im_want) in zip(("x_o", "y_o"), out):
            re, im = unpack_cplx(got[t + fa.LAT][name], SYM_W, p)
            assert np.array_equal(re, re_want[0]) and np.array_equal(im, im_want[0]), \
                f"{name} of the block of cycle {t} not filtered by the start taps"
        checked += 1
    return checked


def frames_of(sc, t):
    """Frames of the block of cycle t: the last 64 samples of the previous valid block, then the block."""
    prev = np.flatnonzero(sc.valid[:t])
    rows = []
    for part in (0, 1):
        row = []
        for v in (sc.x, sc.y):
            hist = v[part, prev[-1], -64:] if prev.size else np.zeros(64, dtype=np.int64)
            row.append(np.concatenate([hist, v[part, t]]))
        rows.append(np.stack(row))
    return rows


@cocotb.test()
async def test_commit_mid_round(dut):
    """Commits of U and of the modulation in mid-round, each taking effect at its own boundary."""
    p = build_p(dut)
    rng = np.random.default_rng(89)
    cycles = 1600
    sc = Scenario(rng, p, cycles, idle_every=80)
    sc.cfg = [fdeq_cfg(dd_en=0, cma_x_updates=2, cma_xy_updates=2, rde_updates=2, u_log2=5)] * cycles
    sc.commit(300 + 13, u_log2=6)
    sc.commit(620 + 7, mod=1)
    sc.commit(900 + 21, u_log2=7)
    sc.commit(1250 + 3, mod=0, u_log2=5)
    got, want, models = await bit_true(dut, sc)
    marks = [w["cycle"] for w in want if w is not None and w["valid"] and w["mark"]]
    gaps = sorted(set(np.diff(marks)))
    modes = {w["mode"] for w in want if w is not None and w["valid"]}
    dut._log.info("mark spacing in cycles %s, modes %s", gaps, sorted(modes))
    assert fa.ERR_RDE in modes, "16QAM never reached RDE"


@cocotb.test()
async def test_tap_access_during_update(dut):
    """Snapshots and tap writes while updates are in flight, one inside the transform reads of pass three."""
    p = build_p(dut)
    rng = np.random.default_rng(97)
    cycles = 1200
    sc = Scenario(rng, p, cycles)
    sc.cfg = [fdeq_cfg(cma_x_updates=1000)] * cycles
    step_cycle = np.flatnonzero(sc.valid) + fa.MULT_STAGE
    for round_index, slot in ((9, 8), (14, 15), (20, 24), (27, 3), (33, 23)):
        c = int(step_cycle[round_index * fa.ROUND + slot])
        sc.tap_snap[c] = 1
        if slot != 24:
            re, im = rng.integers(-2000, 2000, 2)
            sc.tap_we[c], sc.tap_addr[c] = 1, int(rng.integers(0, fa.TAP_WORDS))
            sc.tap_wdata[c] = ((int(re) & 0xFFFF) << 16) | (int(im) & 0xFFFF)
    sc.tap_snap[int(step_cycle[31 * fa.ROUND + 28])] = 1
    got, want, models = await bit_true(dut, sc)
    model = models[0]
    forced = [f for f in model.flips if f["update"] is None]
    assert len(forced) >= 4, f"{len(forced)} refresh transforms after four tap writes"


@cocotb.test()
async def test_tap_write_meets_seed_and_restart(dut):
    """A tap write in the slot of the Y seed's write, and one in the cycle of a restart."""
    p = build_p(dut)
    rng = np.random.default_rng(101)
    cycles = 760
    sc = Scenario(rng, p, cycles)
    sc.cfg = [fdeq_cfg(cma_x_updates=2, cma_xy_updates=50)] * cycles
    step_cycle = np.flatnonzero(sc.valid) + fa.MULT_STAGE

    # The second update (marked in round 1) seeds Y in slot 27 of its pass two, round 5
    seed = int(step_cycle[5 * fa.ROUND + 27])
    sc.tap_we[seed], sc.tap_addr[seed] = 1, 3 * fa.TAPS + 40
    sc.tap_wdata[seed] = (1500 << 16) | (0xFFFF & -300)
    sc.tap_snap[seed], sc.tap_snap[seed + 1] = 1, 1

    restart = int(step_cycle[15 * fa.ROUND + 12])
    sc.restart[restart] = 1
    sc.tap_we[restart], sc.tap_addr[restart], sc.tap_wdata[restart] = 1, fa.CENTRE, 2000 << 16
    sc.tap_snap[restart + 1] = 1
    got, want, models = await bit_true(dut, sc)
    model = models[0]
    after = [f for f in model.flips if seed < f["cycle"] < restart]
    assert after and after[0]["update"] is None, "the seeded and written taps did not come into force by a refresh"
    start = fa.tap_words(fa.start_taps())
    assert model.snapshot == start, "the restart did not win over the tap write"


def thresh_at(p, statistic):
    """The corr_thresh whose limit is exactly `statistic`: equal keeps the taps and one more re-seeds."""
    thresh = -(-1024 * statistic // (p - fa.CORR_FIRST))
    assert 65536 * statistic <= fa.guard_limit(p, thresh) < 65536 * (statistic + 1)
    return thresh


class AtLimit(fa.Sequence):
    """A statistic equal to the limit re-seeds."""

    def guard(self, cfg, match, p):
        closing = self.guard_count == self.guard_updates - 1
        statistic = fa.guard_statistic(self.guard_a + match[0], self.guard_b + match[1])
        return super().guard(cfg, match, p) or (
            closing and cfg["corr_thresh"] != 0 and 65536 * statistic == fa.guard_limit(p, cfg["corr_thresh"]))


class AllSymbols(fa.Sequence):
    """The limit taken with J = P."""

    def guard(self, cfg, match, p):
        return super().guard(cfg, match, p + fa.CORR_FIRST)


@cocotb.test()
async def test_correlation_threshold(dut):
    """Two guard closes of separated outputs, the first exactly at its limit and the second one above it."""
    p = build_p(dut)
    sc = guard_scenario(p, 2700, 101, corr_thresh=0xFFFF)
    _, model = logged_run(sc, 0, fa.GUARD_UPDATES + 8)
    first = closes(model, 0)[0]
    sc.cfg = [fdeq_cfg(**{**cfg, "corr_thresh": thresh_at(p, first["statistic"])}) for cfg in sc.cfg]
    _, model = logged_run(sc, first["cycle"], fa.GUARD_UPDATES)
    second = closes(model, first["cycle"] + 1)[0]
    sc.commit(first["cycle"] + 50, corr_thresh=thresh_at(p, second["statistic"] - 1))

    want, model = logged_run(sc)
    actions = [(d["statistic"], d["action"]) for d in closes(model, 0)]
    assert actions[:2] == [(first["statistic"], None), (second["statistic"], "reseed")], f"closes {actions}"
    check_mutants(dut, sc, want, [with_sequence(AtLimit), with_sequence(AllSymbols), with_sequence(ReseedToJoint)])
    got = await run_dut(dut, sc)
    compare(sc, got, want)
    check_stat(sc, got, model)
    dut._log.info("guard closes (statistic, action): %s", actions)


def tap_changes(sc):
    """Model run of the scenario, with the cycle of every change of the working taps."""
    seen = []
    change = fa.FdeqModel._change

    def record(model, c):
        seen.append(c)
        change(model, c)

    fa.FdeqModel._change = record
    try:
        want, models = run_model(sc)
    finally:
        fa.FdeqModel._change = change
    return want, models, seen


@cocotb.test()
async def test_tap_write_on_seed(dut):
    """A tap write in the cycle of the Y seed drops the update that seeded, like any other write."""
    p = build_p(dut)
    rng = np.random.default_rng(103)
    sc = Scenario(rng, p, 700, idle_every=70)
    sc.cfg = [fdeq_cfg(cma_x_updates=1, cma_xy_updates=1000)] * sc.cycles
    _, _, seeds = tap_changes(sc)
    assert seeds, "no Y seed in the scenario"

    c = seeds[0]
    sc.tap_we[c], sc.tap_addr[c], sc.tap_wdata[c] = 1, 2 * fa.TAPS + 9, (300 << 16) | (0xFFFF & -450)
    sc.tap_snap[c + 40] = 1
    want, models, changes = tap_changes(sc)
    assert changes.count(c) == 2, f"changes in cycles {changes}, expected two in cycle {c}"
    got = await run_dut(dut, sc)
    compare(sc, got, want)
    check_banks(models)
    assert any(f["update"] is None for f in models[0].flips if f["cycle"] > c), "no refresh after the write"


# CORRELATION GUARD
GUARD_THRESH = 32768  # reset value of corr_thresh
ALL_LAGS = np.arange(-fa.CORR_LAG, fa.CORR_LAG + 1)


class LoggedModel(fa.FdeqModel):
    """The model with every sequence decision logged: cycle, phase, guard count, and at a close the statistic
    and its lag."""

    def _restart(self):
        super()._restart()
        self.decisions = getattr(self, "decisions", [])
        seq = self.seq
        decide = seq.decide

        def logged(cfg, disp, match, p):
            phase, statistic, lag = seq.phase, None, None
            counted = phase != fa.PHASE_X
            if counted and seq.guard_count == seq.guard_updates - 1:
                sums = np.abs(seq.guard_a + match[0]) + np.abs(seq.guard_b + match[1])
                statistic, lag = int(np.max(sums)), int(ALL_LAGS[np.argmax(sums)])
            count = seq.guard_count + counted
            action = decide(cfg, disp, match, p)
            self.decisions.append({"cycle": self.cycle_now - 1, "phase": phase, "count": count,
                                   "statistic": statistic, "lag": lag, "action": action})
            return action

        seq.decide = logged


class NarrowLags(fa.Sequence):
    """Lags -16 to 16 only."""

    def guard(self, cfg, match, p):
        keep = np.abs(ALL_LAGS) <= 16
        return super().guard(cfg, (match[0] * keep, match[1] * keep), p)


class ShortGuard(fa.Sequence):
    guard_updates = fa.GUARD_UPDATES - 1


class LongGuard(fa.Sequence):
    guard_updates = fa.GUARD_UPDATES + 1


class ReseedToJoint(fa.Sequence):
    """A re-seed in RDE or DD-LMS goes back to joint CMA."""

    def decide(self, cfg, disp, match, p):
        action = super().decide(cfg, disp, match, p)
        if action == "reseed":
            self.phase = fa.PHASE_JOINT
        return action


class IdleWhenOff(fa.Sequence):
    """The guard neither adds nor counts while corr_thresh is 0."""

    def guard(self, cfg, match, p):
        return cfg["corr_thresh"] != 0 and super().guard(cfg, match, p)


def with_sequence(sequence):
    return type(f"{sequence.__name__}Model", (fa.FdeqModel,), {"sequence_class": sequence})


class NoHistory(fa.FdeqModel):
    """Symbols before the marked block read as zero."""

    @property
    def last_out(self):
        zero = np.zeros((2, self.p), dtype=np.int64)
        return [zero, zero]

    @last_out.setter
    def last_out(self, value):
        pass


class KeptOverChange(fa.FdeqModel):
    """Changes of the update epoch leave the guard as it is."""

    def _change(self, c):
        seq = self.seq
        kept = seq.guard_count, seq.guard_a.copy(), seq.guard_b.copy()
        super()._change(c)
        seq.guard_count, seq.guard_a, seq.guard_b = kept


class ClearedFirst(fa.FdeqModel):
    """A tap write clears the guard ahead of the decision of its cycle."""

    def _engine(self, c, block, out, inp):
        if inp["tap_we"] and int(inp["tap_addr"]) < fa.TAP_WORDS:
            self.seq.clear_guard()
        return super()._engine(c, block, out, inp)


class KeptOverModChange(fa.FdeqModel):
    """A change of the decision modulation leaves the guard as it is."""

    def _load_decision(self, c, u, cfg_now):
        seq = self.seq
        kept = seq.guard_count, seq.guard_a.copy(), seq.guard_b.copy()
        super()._load_decision(c, u, cfg_now)
        seq.guard_count, seq.guard_a, seq.guard_b = kept


class FrozenCounted(fa.FdeqModel):
    """Frozen updates take their part in the guard."""

    def _load_decision(self, c, u, cfg_now):
        super()._load_decision(c, u, cfg_now)
        if self.decision_cfg["freeze"] and self.seq.phase != fa.PHASE_X:
            self.seq.guard(self.decision_cfg, u.match, self.p)


def check_mutants(dut, sc, want, mutants):
    """Every wrong rule gives other outputs on the scenario, so the bit-exact run decides between them."""
    for mutant in mutants:
        differs = next((c for c, (rec, _) in enumerate(model_cycles(sc, mutant)) if records_differ(want[c], rec)),
                       None)
        assert differs is not None, f"{mutant.__name__} gives the same outputs, the scenario shows nothing"
        dut._log.info("%s differs from cycle %d", mutant.__name__, differs)


def shifted(v, shift):
    out = np.zeros(fa.TAPS, dtype=np.int64)
    m = np.arange(fa.TAPS)
    keep = (m >= shift) & (m - shift < fa.TAPS)
    out[m[keep]] = np.asarray(v)[m[keep] - shift]
    return out


def same_polarization(taps, lag):
    """Tap words that move the main X tap to 32 - lag and give Y the X output `lag` symbols later (earlier for a
    negative lag), its main tap at 32 + lag."""
    energy = sum(v.astype(np.float64) ** 2 for name in ("xx", "xy") for v in taps[name])
    to_x = fa.CENTRE - lag - int(np.argmax(energy))
    moved = {}
    for name, source, shift in (("xx", "xx", to_x), ("xy", "xy", to_x), ("yx", "xx", to_x + 2 * lag),
                                ("yy", "xy", to_x + 2 * lag)):
        moved[name] = [shifted(v, shift) for v in taps[source]]
    return fa.tap_words(moved)


def write_words(sc, first, words, addresses=None):
    """Tap writes in consecutive cycles from `first`; returns the cycle of the last."""
    for i, word in enumerate(words):
        c = first + i
        sc.tap_we[c], sc.tap_wdata[c] = 1, word
        sc.tap_addr[c] = i if addresses is None else addresses[i]
    return first + len(words) - 1


def copy_onto_y(sc, first, lag):
    """Writes all 260 taps from `first` on so that Y carries X's polarization `lag` symbols later."""
    _, models = run_model(sc, stop=first)
    return write_words(sc, first, same_polarization(models[-1].taps, lag))


def harmless_write(sc, c):
    """A write of zero to xy tap 64, which every scenario here leaves at zero: an epoch change alone."""
    write_words(sc, c, [0], [2 * fa.TAPS - 1])


def guard_scenario(p, cycles, seed, **cfg):
    rng = np.random.default_rng(seed)
    sc = Scenario(rng, p, cycles, idle_every=70)
    sc.cfg = [fdeq_cfg(**{"cma_x_updates": 2, "cma_xy_updates": 2, "corr_thresh": GUARD_THRESH, **cfg})] * cycles
    return sc


def logged_run(sc, after=None, decisions=None):
    """The logged model over the whole scenario, or far enough for that many decisions after cycle `after`."""
    stop = None if after is None else min(sc.cycles, after + 40 * decisions + 400)
    want, models = run_model(sc, LoggedModel, stop)
    return want, models[-1]


def stat_trace(got):
    return [unpack_struct(STRUCTS["stat_eq_t"], g["stat_o"]) for g in got]


def check_reseed(stats, start, phase, label, limit=2 * fa.GUARD_UPDATES):
    """The unit's ports after the last write of cycle `start`: exactly one re-seed within `limit` updates, and
    `phase` in force throughout, up to the second update put in force after it. Returns the cycle in which
    stat_o.reseeds moved."""
    before = stats[start]
    assert before["phase"] == phase, f"{label}: phase {before['phase']} at the write, expected {phase}"
    moved = next((c for c in range(start, len(stats)) if stats[c]["reseeds"] != before["reseeds"]), None)
    assert moved is not None, f"{label}: no re-seed after the write in cycle {start}"
    assert stats[moved]["reseeds"] == (before["reseeds"] + 1) % 256, f"{label}: reseeds jumped"
    updates = (stats[moved]["updates"] - before["updates"]) % (1 << 16)
    assert updates <= limit, f"{label}: re-seed after {updates} updates"

    # A tap write in the cycle of the decision drops the re-seed's own flip, so wait for two flips
    held = next((c for c in range(moved, len(stats))
                 if (stats[c]["updates"] - stats[moved]["updates"]) % (1 << 16) >= 2), None)
    assert held is not None, f"{label}: fewer than two updates put in force after the re-seed"
    left = next((c for c in range(start, held + 1) if stats[c]["phase"] != phase), None)
    assert left is None, f"{label}: phase {stats[left]['phase']} in cycle {left}, the re-seed kept {phase}"
    return moved


def closes(model, first, last=None):
    """Guard closes decided in cycles first to last."""
    return [d for d in model.decisions if d["statistic"] is not None and first <= d["cycle"]
            and (last is None or d["cycle"] <= last)]


def marked_input(sc, decision_cycle):
    """Input cycle of the block whose update is decided in `decision_cycle`."""
    slots = np.flatnonzero(sc.valid)
    step = int(np.searchsorted(slots, decision_cycle - fa.MULT_STAGE))
    assert slots[step] + fa.MULT_STAGE == decision_cycle, f"no step in cycle {decision_cycle}"
    return int(slots[step - (4 * fa.ROUND + fa.PASS_TWO_DECIDE - fa.S_MARK)])


def first_decision(model, after, phase):
    return next(d["cycle"] for d in model.decisions if d["cycle"] > after and d["phase"] == phase)


def decision_at_count(model, after, count):
    return next(d["cycle"] for d in model.decisions if d["cycle"] > after and d["count"] == count
                and d["phase"] != fa.PHASE_X)


def reseed_after(model, after):
    return next(d for d in model.decisions if d["cycle"] >= after and d["action"] == "reseed")


async def copies_re_seeded(dut, sc, events, phases, mutants):
    """Bit-exact run of a scenario with Y put on X's polarization at each (last write cycle, lag) of `events`,
    and the re-seed that each must bring."""
    want, model = logged_run(sc)
    for (last, lag), phase in zip(events, phases):
        close = reseed_after(model, last)
        assert close["lag"] == -lag and close["phase"] == phase, \
            f"model: close after the write of lag {lag} at lag {close['lag']} in phase {close['phase']}"
        dut._log.info("lag %d written by cycle %d: statistic %d at lag %d, re-seed decided in cycle %d", lag, last,
                      close["statistic"], close["lag"], close["cycle"])
    check_mutants(dut, sc, want, mutants)

    got = await run_dut(dut, sc)
    compare(sc, got, want)
    check_stat(sc, got, model)
    stats = stat_trace(got)
    assert stats[events[0][0]]["reseeds"] == 0, "re-seeded before Y was put on X's polarization"
    for (last, lag), phase in zip(events, phases):
        check_reseed(stats, last, phase, f"lag {lag}")
    return want, model, stats


async def dd_copies(dut, lags, cycles, mutants):
    """From DD-LMS, Y put on X's polarization at the first lag, then after the re-seed, still in DD-LMS, at the
    second."""
    p = build_p(dut)
    sc = guard_scenario(p, cycles, 301)
    events = []
    start = 0
    for lag in lags:
        _, model = logged_run(sc, events[-1][0] if events else 0, fa.GUARD_UPDATES + 8)
        if events:
            start = reseed_after(model, events[-1][0])["cycle"]
        first = first_decision(model, start, fa.PHASE_DD) + 100
        events.append((copy_onto_y(sc, first, lag), lag))
    await copies_re_seeded(dut, sc, events, [fa.PHASE_DD] * len(lags), mutants)


@cocotb.test()
async def test_guard_in_dd(dut):
    """Y written onto X's polarization in DD-LMS, 17 symbols later and 32 earlier: each re-seeded by the guard."""
    await dd_copies(dut, (17, -32), 4500, [with_sequence(NarrowLags), NoHistory, with_sequence(ReseedToJoint)])


@cocotb.test()
async def test_guard_in_joint_and_rde(dut):
    """16QAM: Y on X's polarization in joint CMA before its end, then in RDE, each re-seeded by the guard."""
    p = build_p(dut)
    sc = guard_scenario(p, 5200, 307, dd_en=0, cma_xy_updates=1000)
    sc.mod[:] = fa.MOD_16QAM
    _, model = logged_run(sc, 0, 8)
    joint_write = copy_onto_y(sc, first_decision(model, 0, fa.PHASE_JOINT) + 100, 24)
    _, model = logged_run(sc, joint_write, fa.GUARD_UPDATES)
    reseed = reseed_after(model, joint_write)["cycle"]
    sc.commit(reseed + 100, cma_xy_updates=2)
    _, model = logged_run(sc, reseed, 8)
    rde_write = copy_onto_y(sc, first_decision(model, reseed, fa.PHASE_RDE) + 100, -20)

    want, model, stats = await copies_re_seeded(dut, sc, [(joint_write, 24), (rde_write, -20)],
                                                [fa.PHASE_JOINT, fa.PHASE_RDE],
                                                [with_sequence(ShortGuard), with_sequence(LongGuard),
                                                 with_sequence(ReseedToJoint)])
    left = next((c for c in range(rde_write, sc.cycles) if stats[c]["phase"] != fa.PHASE_RDE), None)
    assert left is None, f"RDE left in cycle {left} after the re-seed"


@cocotb.test()
async def test_guard_cadence(dut):
    """The guard closes on every 32nd decided update, and a tap write or a new modulation starts it again."""
    p = build_p(dut)
    sc = guard_scenario(p, 6800, 311)
    _, model = logged_run(sc, 0, 8)
    copied = copy_onto_y(sc, first_decision(model, 0, fa.PHASE_DD) + 100, 20)

    # A write in the cycle of the 20th decision after the copy, then one in the cycle of the closing decision
    _, model = logged_run(sc, copied, 20)
    early = decision_at_count(model, copied, 20)
    harmless_write(sc, early)
    _, model = logged_run(sc, early, fa.GUARD_UPDATES)
    closing = decision_at_count(model, early, fa.GUARD_UPDATES)
    harmless_write(sc, closing)

    # After the re-seed, still in DD-LMS, a second copy and a new modulation 16 decisions later
    _, model = logged_run(sc, closing, 8)
    reseed = reseed_after(model, closing)
    assert reseed["cycle"] == closing, "the closing decision did not re-seed"
    second = copy_onto_y(sc, first_decision(model, closing, fa.PHASE_DD) + 100, -25)
    _, model = logged_run(sc, second, 16)
    sc.commit(decision_at_count(model, second, 16), mod=fa.MOD_16QAM)

    want, model = logged_run(sc)
    counts = [d["count"] for d in model.decisions if copied < d["cycle"] <= closing]
    assert counts == list(range(1, 21)) + list(range(1, fa.GUARD_UPDATES + 1)), f"guard counts {counts}"
    check_mutants(dut, sc, want, [KeptOverChange, KeptOverModChange, ClearedFirst, with_sequence(ShortGuard),
                                  with_sequence(LongGuard), with_sequence(ReseedToJoint)])

    got = await run_dut(dut, sc)
    compare(sc, got, want)
    check_stat(sc, got, model)
    stats = stat_trace(got)
    assert stats[closing]["reseeds"] == 0, "re-seeded before the closing decision"
    moved = check_reseed(stats, closing, fa.PHASE_DD, "first copy", limit=8)
    updates = (stats[moved]["updates"] - stats[copied]["updates"]) % (1 << 16)
    assert updates >= 20 + fa.GUARD_UPDATES - 4, f"re-seeded {updates} updates after the copy"
    check_reseed(stats, second, fa.PHASE_DD, "second copy")
    dut._log.info("re-seeds decided in cycles %s", [d["cycle"] for d in model.decisions if d["action"] == "reseed"])


@cocotb.test()
async def test_guard_freeze_and_off(dut):
    """With corr_thresh 0 the guard closes without a re-seed, frozen updates leave it alone, and once the limit
    is back the running count re-seeds."""
    p = build_p(dut)
    sc = guard_scenario(p, 4600, 313)
    _, model = logged_run(sc, 0, 8)
    dd = first_decision(model, 0, fa.PHASE_DD)
    sc.commit(dd + 50, corr_thresh=0)
    copied = copy_onto_y(sc, dd + 300, 18)
    _, model = logged_run(sc, copied, fa.GUARD_UPDATES + 12)
    off_close = decision_at_count(model, copied, fa.GUARD_UPDATES)
    frozen = decision_at_count(model, off_close, 12)
    sc.commit(frozen, freeze=1)
    sc.commit(frozen + 200, freeze=0, corr_thresh=GUARD_THRESH)

    want, model = logged_run(sc)
    close = [d for d in closes(model, copied) if d["cycle"] == off_close]
    assert close and close[0]["action"] is None, "the close with corr_thresh 0 re-seeded"
    assert 65536 * close[0]["statistic"] > fa.guard_limit(p, GUARD_THRESH), "the outputs were not correlated"
    reseed = reseed_after(model, copied)
    check_mutants(dut, sc, want, [with_sequence(IdleWhenOff), FrozenCounted, with_sequence(ReseedToJoint)])

    got = await run_dut(dut, sc)
    compare(sc, got, want)
    check_stat(sc, got, model)
    stats = stat_trace(got)
    assert stats[reseed["cycle"]]["reseeds"] == 0, "re-seeded with corr_thresh 0 or while frozen"
    check_reseed(stats, frozen + 200, fa.PHASE_DD, "limit back")

    # Updates marked before the freeze are in force 190 cycles after it, the first after it 367 cycles later
    held = {stats[c]["updates"] for c in range(frozen + 200, frozen + 360)}
    assert len(held) == 1, "updates put in force while frozen"
    dut._log.info("close with corr_thresh 0 at statistic %d, re-seed decided in cycle %d", close[0]["statistic"],
                  reseed["cycle"])
