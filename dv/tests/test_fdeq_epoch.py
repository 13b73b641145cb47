import cocotb
import numpy as np

from model import fdeq_adapt as fa
from model.eq import pkg_int
from tb.bus import unpack_struct
from test_fdeq import (STRUCTS, ErrorReturn, Scenario, build_p, check_banks, check_stat, closes, compare, fdeq_cfg,
                       first_difference, logged_run, marked_input, model_inputs, run_dut)

STAT_LAG = 8  # cycles allowed from a flip to its count on stat_o


def hold_off(p):
    """Cycles from the equalizer input to the demapper input in the FD builds."""
    pilot = -(-pkg_int("PILOT_MAX") // p) + 6 + pkg_int("LAT_PILOT_FD")
    return pkg_int("LAT_FDEQ") + pkg_int("LAT_FOE") + pkg_int("LAT_CPR") + pilot


class LateLoadModel(fa.FdeqModel):
    """Copies loaded late: U at slot 0 and the decision copy in slot 0 of pass two, both straight from cfg_i
    and only when the block's epoch bit differs from the copy's. Every scenario must tell it from the model."""

    def __init__(self, p):
        self.mark_epoch = None
        self.decision_epoch = None
        super().__init__(p)

    def _load_working(self, epoch, cfg_now, slot):
        self.work_cfg = cfg_now
        if slot == 0 and (self.mark_u is None or epoch != self.mark_epoch):
            self.mark_u, self.mark_epoch = 1 << int(cfg_now["u_log2"]), epoch

    def _load_decision(self, c, u, cfg_now):
        if self.decision_cfg is not None and u.block_epoch == self.decision_epoch:
            return
        old_mod = None if self.decision_cfg is None else self.decision_cfg["mod"]
        self.decision_cfg, self.decision_epoch = cfg_now, u.block_epoch
        if old_mod is not None and old_mod != cfg_now["mod"]:
            self._change(c)
            u.epoch = self.epoch


# STIMULUS
def commit_plan(sc, plan):
    """Commits (input cycle, fields) in order, each after the previous epoch's first block reached the demapper."""
    gap = hold_off(sc.p)
    cycles = [c for c, _ in plan]
    assert all(b - a >= gap for a, b in zip(cycles, cycles[1:])), f"commits {cycles} closer than {gap} cycles"
    for c, fields in plan:
        sc.commit(c, **fields)
    return cycles


def mark_cycles(sc, first, every, count):
    """Input cycle of the block of every marking step first, first + every and so on, with no hold."""
    slots = np.flatnonzero(sc.valid)
    return [int(slots[first + every * j]) for j in range(count)]


def run_model(sc, model_class=fa.FdeqModel):
    model = model_class(sc.p)
    errors = ErrorReturn(sc.p)
    records = []
    for c in range(sc.cycles):
        rec = model.cycle(model_inputs(sc, c, errors.take(c)))
        rec["cycle"] = c
        records.append(rec)
        if rec["valid"] and rec["mark"] and c >= fa.LAT:
            errors.block(c, rec["x"], rec["y"], rec["mode"], rec["epoch"], int(sc.mod[c - fa.LAT]))
    return records, model


def check_updates(got, model):
    """stat_o.updates against the updates the model put in force, away from the flips."""
    flips = [f["cycle"] for f in model.flips if f["update"] is not None]
    checked = 0
    for c, rec in enumerate(got):
        if any(c - STAT_LAG <= f < c for f in flips):
            continue
        count = unpack_struct(STRUCTS["stat_eq_t"], rec["stat_o"])["updates"]
        want = sum(f < c - STAT_LAG for f in flips) % (1 << 16)
        assert count == want, f"cycle {c}: stat_o.updates {count}, expected {want}"
        checked += 1
    return checked


def flipped_marks(model, steps):
    return [f for f in model.flips if f["update"] is not None and f["update"] in steps]


def epoch_steps(sc, start, end):
    """Steps of the blocks that enter in cycles start to end - 1."""
    before = np.concatenate([[0], np.cumsum(sc.valid)])
    return set(range(int(before[start]), int(before[end])))


async def check_epochs(dut, sc):
    """The rule of the specification bit-exact, after the old rule was seen to give other outputs."""
    want, model = run_model(sc)
    late, _ = run_model(sc, LateLoadModel)
    differs = first_difference(want, late)
    assert differs is not None, "the late load of the copies gives the same outputs, the scenario shows nothing"
    dut._log.info("late load of the copies differs from cycle %d", differs)

    got = await run_dut(dut, sc)
    compare(sc, got, want)
    check_banks([model])
    check_stat(sc, got, model)
    checked = check_updates(got, model)
    dut._log.info("%d updates in force, stat_o.updates checked in %d cycles, %d re-seeds", model.update_count,
                  checked, model.seq.reseeds)
    return want, model


# SCENARIOS
def u32_scenario(p):
    """Epochs that end once their first block has left the unit: FREEZE, steps, the X-only test and the guard's
    limit for the block of a closing update."""
    gap = hold_off(p)
    plan = [
        (350, dict(freeze=1)),
        (350 + gap, dict(freeze=0, mu_cma_shift=9)),
        (350 + 2 * gap, dict(mu_cma_shift=13)),
        (360 + 3 * gap, dict(conv_thresh=65535, conv_count=1)),
        (360 + 4 * gap, dict(conv_thresh=0, conv_count=0, mu_cma_shift=11)),
    ]
    sc = u32_base(p, plan, 2400)
    _, model = logged_run(sc)
    close = closes(model, 0)[0]["cycle"]
    limit = marked_input(sc, close) - 10
    sc = u32_base(p, plan + [
        (limit, dict(corr_thresh=1, cma_xy_updates=1)),
        (limit + gap, dict(corr_thresh=0, cma_xy_updates=1000, freeze=1)),
        (limit + 2 * gap, dict(freeze=0, mu_cma_shift=10)),
    ], limit + 2 * gap + 350)
    return sc, [c for c, _ in plan] + [limit, limit + gap, limit + 2 * gap]


def u32_base(p, plan, cycles):
    sc = Scenario(np.random.default_rng(211), p, cycles, idle_every=70)
    sc.cfg = [fdeq_cfg(cma_x_updates=1000, cma_xy_updates=1000)] * cycles
    commit_plan(sc, plan)
    return sc


def u256_scenario(p):
    """Epochs shorter than U = 256 valid blocks, with and without a marked block, and a short U = 32 epoch."""
    gap = hold_off(p) + 10
    sc = Scenario(np.random.default_rng(223), p, 2600, idle_every=70)
    sc.cfg = [fdeq_cfg(u_log2=8, cma_x_updates=1000)] * sc.cycles
    marks = mark_cycles(sc, fa.S_MARK, 256, 9)
    assert marks[-1] + 200 < sc.cycles, "scenario too short for its marks"

    # The epochs of FREEZE and of the second step each follow one without a marked block
    steps = marks[6] + 10
    starts = commit_plan(sc, [
        (marks[1] + 10, dict(mu_dd_shift=14)),
        (marks[1] + 10 + gap, dict(freeze=1)),
        (marks[4] + 10, dict(freeze=0, mu_cma_shift=9)),
        (marks[4] + 10 + gap, dict(mu_cma_shift=13)),
        (steps, dict(u_log2=5, mu_cma_shift=10)),
        (steps + gap, dict(u_log2=8, mu_cma_shift=12, conv_thresh=65535, conv_count=1)),
    ])
    assert all(not (starts[0] <= m < starts[1] or starts[2] <= m < starts[3]) for m in marks), \
        "a short U = 256 epoch holds a marked block"
    assert len([m for m in marks if starts[1] <= m < starts[2]]) >= 2, "the frozen epoch holds too few marks"
    return sc, starts


# TESTS
@cocotb.test()
async def test_short_epochs_u32(dut):
    """Epochs that end once their first block has left the unit, at U = 32 with idles."""
    sc, starts = u32_scenario(build_p(dut))
    want, model = await check_epochs(dut, sc)

    frozen = epoch_steps(sc, starts[0], starts[1]) | epoch_steps(sc, starts[6], starts[7])
    assert not flipped_marks(model, frozen), "an update marked while frozen was put in force"
    modes = {w["mode"] for w in want if w["valid"]}
    assert fa.ERR_CMA in modes and model.seq.reseeds >= 1, "the X-only test did not seed or no re-seed followed"


@cocotb.test()
async def test_short_epochs_u256(dut):
    """Epochs shorter than U = 256 valid blocks, then a short epoch at U = 32, with idles."""
    sc, starts = u256_scenario(build_p(dut))
    want, model = await check_epochs(dut, sc)

    frozen = epoch_steps(sc, starts[1], starts[2])
    assert not flipped_marks(model, frozen), "an update marked while frozen was put in force"
    short = [w for w in want if w["valid"] and w["mark"] and starts[4] <= w["cycle"] - fa.LAT < starts[5]]
    assert len(short) >= 2, f"{len(short)} marks in the short U = 32 epoch"
