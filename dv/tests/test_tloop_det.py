import cocotb
import numpy as np

from model.tloop import Tloop, TloopConfig
from test_timing import (Record, Stimulus, build_p, channel_stimulus, check_eb_invariants,
                         check_ebuf, check_interp, check_timing, check_tloop, drive, eb_complex, model_group, reset,
                         timing_report)


# WINDOWS AFTER A RESET
def window(stim, rec, start, end=None):
    """Stimulus and record of cycles start to end, as if the run began at start."""
    p = stim.p
    end = stim.cycles if end is None else end
    part = Stimulus(p, end - start, stim.cfg[start])
    for name, value in vars(stim).items():
        if isinstance(value, np.ndarray) and value.shape[:1] == (stim.cycles,):
            setattr(part, name, value[start:end].copy())
    part.cfg = stim.cfg[start:end]
    part.tau = stim.tau[start * 2 * p:]
    part.symbols, part.mixed = stim.symbols, stim.mixed
    part.either_parity = bool(part.cfg[0].ted_det)
    rest = Record(p, end - start)
    for name, value in vars(rec).items():
        setattr(rest, name, value[start:end].copy())
    rest.eb_position -= start * 2 * p
    return part, rest


def check_status(dut, stim, rec):
    """lock, lock_metric and acq_restart against the loop model on the recorded EB stream."""
    tloop = Tloop(stim.p)
    bad = []
    for c in range(stim.cycles):
        out = tloop.output()
        got = (bool(rec.lock[c]), int(rec.metric[c]), bool(rec.acq_restart[c]))
        want = (out["lock"], out["lock_metric"], out["acq_restart"])
        if got != want:
            bad.append(f"cycle {c}: lock/lock_metric/acq_restart {got}, expected {want}")
        tloop.step(stim.x[c], stim.y[c], stim.valid[c], stim.epoch[c], eb_complex(rec.eb_data[c], 0),
                   eb_complex(rec.eb_data[c], 1), rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c],
                   stim.restart[c], stim.cfg[c], int(stim.centroid[c]), bool(stim.centroid_valid[c]),
                   int(stim.centroid_y[c]), bool(stim.centroid_joint[c]))
    for line in bad[:6]:
        dut._log.error("status: %s", line)
    assert not bad, f"lock or acq_restart differs from the model in {len(bad)} cycles"


def check_all(dut, stim, rec):
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    check_status(dut, stim, rec)


def check_in_reset(rec, cycles):
    """Every output of the group at its reset value in the given cycles, the first one excepted."""
    for c in cycles[1:]:
        assert not rec.ip_valid[c] and not rec.eb_valid[c], f"valid output in reset, cycle {c}"
        assert rec.delta[c] == 0 and not rec.load[c] and rec.freq[c] == 0, f"NCO controls not reset in cycle {c}"
        assert not rec.lock[c] and not rec.acq_done[c] and not rec.acq_restart[c] and rec.metric[c] == 65535, \
            f"status not reset in cycle {c}"
        assert rec.fill[c] == rec.wr[c] == rec.rd[c] == 0, f"EB counters not reset in cycle {c}"


def form_cfg(p, form):
    return TloopConfig.recommended(p, form)


# EITHER PARITY
PARITY_PPM = 300
PARITY_SEED = 4


@cocotb.test()
async def test_parity_half_symbol_off(dut):
    """Determinant form, no DGD: a preload moved by half a symbol locks at the other parity, no sample lost."""
    p = build_p(dut)
    cycles = 900 if p == 32 else 500
    stim = channel_stimulus(p, cycles, PARITY_PPM, PARITY_SEED, cfg=form_cfg(p, "det"))
    solved = model_group(stim)
    as_solved = timing_report(stim, solved)
    pulse = int(np.flatnonzero(solved.load)[0])
    dut._log.info("model: preload in cycle %d, d0 %d, position %#x, centres on %s positions", pulse,
                  solved.delta[pulse], solved.phase[pulse], "odd" if as_solved["parity"] else "even")

    # One input sample later is half a symbol
    stim.force[pulse] = True
    stim.delta[pulse] = solved.delta[pulse]
    stim.load[pulse] = True
    stim.phase[pulse] = (int(solved.phase[pulse]) + (1 << 24)) % (1 << 25)
    await reset(dut)
    rec = await drive(dut, stim)
    check_all(dut, stim, rec)
    moved = check_timing(dut, stim, rec, "preload half a symbol off")
    assert moved["parity"] != as_solved["parity"], "the loop went back to the parity of the solved preload"


# RESET
async def reset_run(dut, form, dgd, psp, reset_at, reset_cycles, cycles, seed):
    """Closed loop with rst_ni low for reset_cycles from reset_at; the run from the release is checked
    against fresh models, and its first cycle carries a valid block on both streams."""
    p = build_p(dut)
    stim = channel_stimulus(p, cycles, 300, seed, cfg=form_cfg(p, form), dgd=dgd, psp=psp)
    stim.reset[reset_at:reset_at + reset_cycles] = True
    await reset(dut)
    rec = await drive(dut, stim)
    release = reset_at + reset_cycles
    if reset_at:
        check_all(dut, *window(stim, rec, 0, reset_at))
    check_in_reset(rec, range(reset_at, release))
    after, after_rec = window(stim, rec, release)
    check_all(dut, after, after_rec)
    pulses = np.flatnonzero(after_rec.load)
    check_eb_invariants(dut, after, after_rec, armed_from=pulses[-1] + 40 if pulses.size else None)
    return check_timing(dut, after, after_rec, f"{form} form, from the release of rst_ni")


@cocotb.test()
async def test_reset_alone_trace(dut):
    """Reset held with the streams running, then released into traffic: trace form."""
    p = build_p(dut)
    await reset_run(dut, "trace", 0.0, None, 0, 20, 900 if p == 32 else 500, 9301)


@cocotb.test()
async def test_reset_alone_det(dut):
    """The same in the determinant form at DGD 0.5, the states at 45 degrees."""
    p = build_p(dut)
    await reset_run(dut, "det", 0.5, 45.0, 0, 20, 900 if p == 32 else 500, 9302)


@cocotb.test()
async def test_reset_mid_traffic_trace(dut):
    """rst_ni low for 3 cycles after lock: everything returns to reset and acquires again."""
    p = build_p(dut)
    at = 600 if p == 32 else 350
    await reset_run(dut, "trace", 0.0, None, at, 3, at + (700 if p == 32 else 350), 9303)


@cocotb.test()
async def test_reset_mid_traffic_det(dut):
    p = build_p(dut)
    at = 600 if p == 32 else 350
    await reset_run(dut, "det", 0.5, 45.0, at, 3, at + (700 if p == 32 else 350), 9304)


# FORM CHANGE
@cocotb.test()
async def test_form_change_by_commit(dut):
    """Trace form to determinant form and back by epoch, each after lock: one restart per change, then lock."""
    p = build_p(dut)
    stretch = 700 if p == 32 else 400
    cycles = 3 * stretch
    stim = channel_stimulus(p, cycles, 300, 9305, cfg=form_cfg(p, "trace"))
    forms = ["trace"] * stretch + ["det"] * stretch + ["trace"] * stretch
    stim.cfg = [form_cfg(p, form) for form in forms]
    stim.epoch[stretch:2 * stretch] = 1
    await reset(dut)
    rec = await drive(dut, stim)
    check_all(dut, stim, rec)

    # the reload of the new epoch is the first valid CD block of it, every CD block being valid
    restarts = np.flatnonzero(rec.acq_restart)
    dut._log.info("acq_restart in cycles %s, lock rises in %s", restarts.tolist(),
                  (np.flatnonzero(rec.lock[1:] & ~rec.lock[:-1]) + 1).tolist())
    assert restarts.tolist() == [stretch + 1, 2 * stretch + 1], f"restarts in cycles {restarts.tolist()}"
    for start, end in ((0, stretch + 1), (stretch + 1, 2 * stretch + 1), (2 * stretch + 1, cycles)):
        part, part_rec = window(stim, rec, start, end)
        label = f"{forms[start]} form from cycle {start}"
        assert part_rec.lock[-1], f"{label}: not locked at the end of its stretch"
        check_timing(dut, part, part_rec, label)


# CENTROID
@cocotb.test()
async def test_centroid_joint(dut):
    """Determinant form: pulses add nothing until centroid_joint_i rises, then the rounded X/Y mean is used."""
    p = build_p(dut)
    cycles = 2000 if p == 32 else 1800
    joint_from = 800
    cfg = form_cfg(p, "det")
    cfg.cent_en, cfg.cent_shift, cfg.cent_dead = 1, 5, 16
    stim = channel_stimulus(p, cycles, 300, 9306, cfg=cfg)
    rng = np.random.default_rng(9306)
    stim.centroid_valid[:] = True
    stim.centroid[:] = 200 + rng.integers(-60, 61, cycles)
    stim.centroid_y[:] = -150 + rng.integers(-60, 61, cycles)
    stim.centroid_joint[joint_from:] = True
    await reset(dut)
    rec = await drive(dut, stim)
    check_all(dut, stim, rec)

    # the model's bias on the recorded stream shows that the run reached the rule's both sides
    tloop = Tloop(p)
    bias = np.zeros(cycles, dtype=np.int64)
    for c in range(cycles):
        tloop.output()
        tloop.step(stim.x[c], stim.y[c], stim.valid[c], stim.epoch[c], eb_complex(rec.eb_data[c], 0),
                   eb_complex(rec.eb_data[c], 1), rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c],
                   stim.restart[c], stim.cfg[c], int(stim.centroid[c]), bool(stim.centroid_valid[c]),
                   int(stim.centroid_y[c]), bool(stim.centroid_joint[c]))
        bias[c] = tloop.bias
    used = np.flatnonzero(bias)
    dut._log.info("bias first nonzero in cycle %s, %d at the end", used[:1].tolist(), bias[-1])
    assert used.size and used[0] > joint_from, "bias before centroid_joint_i rose"
    assert bias[-1] > 0, "the joint mean never reached the loop"
