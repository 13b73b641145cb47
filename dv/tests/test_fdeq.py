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
def run_model(sc):
    """Model records per cycle (None in reset) and the model of each reset interval."""
    models, records = [], []
    model = None
    errors = ErrorReturn(sc.p)
    for c in range(sc.cycles):
        err = errors.take(c)
        if sc.reset[c]:
            model = None
            records.append(None)
            continue
        if model is None:
            model = fa.FdeqModel(sc.p)
            models.append(model)
        rec = model.cycle(model_inputs(sc, c, err))
        rec["cycle"] = c
        records.append(rec)
        if rec["valid"] and rec["mark"] and c >= fa.LAT:
            errors.block(c, rec["x"], rec["y"], rec["mode"], rec["epoch"], int(sc.mod[c - fa.LAT]))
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


DD_OFF = 1230
FREEZE = (1450, 1800)


def start_up_freeze_scenario(p, cycles, seed=71):
    """The start-up scenario, then DD-LMS turned off and on again around a frozen stretch."""
    sc = start_up_scenario(p, cycles, seed, passing=450, no_reseed=825)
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
    cycles = 2100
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


def joint_decisions(sc):
    """Model run of the scenario, with the phase, statistic and action of every sequence decision."""
    seen = []
    decide = fa.Sequence.decide

    def record(seq, cfg, disp, match, p):
        phase = seq.phase
        action = decide(seq, cfg, disp, match, p)
        seen.append((phase, match, action))
        return action

    fa.Sequence.decide = record
    try:
        want, models = run_model(sc)
    finally:
        fa.Sequence.decide = decide
    return want, models, [(match, action) for phase, match, action in seen if phase == fa.PHASE_JOINT]


@cocotb.test()
async def test_correlation_threshold(dut):
    """Joint CMA decisions on a correlation limit that sits between the common statistics."""
    p = build_p(dut)
    rng = np.random.default_rng(101)
    sc = Scenario(rng, p, 1200, idle_every=70)

    # Statistics at P = 32 are multiples of four, mostly 16 to 24 here. A limit of 21 re-seeds on
    # 24 and keeps the taps on 20, so an error of four on either side changes the sequence.
    limit = 21
    thresh = -(-limit * 65536 // (2 * (p - fa.CORR_LAG)))
    sc.cfg = [fdeq_cfg(dd_en=0, cma_x_updates=1, cma_xy_updates=1, corr_thresh=thresh)] * sc.cycles
    want, models, joint = joint_decisions(sc)
    got = await run_dut(dut, sc)
    compare(sc, got, want)
    check_stat(sc, got, models[-1])
    reseeds = sum(action == "reseed" for _, action in joint)
    dut._log.info("joint decisions (statistic, action): %s", joint)
    assert reseeds >= 2 and len(joint) - reseeds >= 1, f"{reseeds} re-seeds in {len(joint)} joint decisions"
    assert sum(abs(match - limit) < 4 for match, _ in joint) >= 4, "too few statistics next to the limit"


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
