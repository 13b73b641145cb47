import os

import cocotb
import numpy as np

from test_timing import build_p, check_timing, closed_loop, timing_report

CLOCK_HZ = 320e6
JITTER_UI = 0.05  # peak at and below the corner
JITTER_CORNER_HZ = 100e3
PPM_POINTS = (100, 200, 300, 400, 500)
JITTER_POINTS_HZ = (100e3, 1e6, 3e6)


def sweep_channel():
    """DGD in symbols and detector form of a sweep, from the environment (make timing-sweep DGD=... FORM=...)."""
    return float(os.environ.get("TIMING_DGD") or 0.0), os.environ.get("TIMING_FORM") or "trace"


def states_of(seed, dgd):
    """Principal states of a seed under DGD: on X and Y, at 45 degrees and random, in turn."""
    if not dgd:
        return None
    return (0.0, 45.0, "random")[seed % 3]


def jitter_mask(fj):
    """Peak sinusoidal timing jitter in UI at rate fj."""
    return JITTER_UI * min(1.0, JITTER_CORNER_HZ / fj)


def symbol_rate(p, ppm):
    return p * CLOCK_HZ * (1.0 - ppm * 1e-6)


async def target_point(dut, ppm, fj, seeds, symbols, form="trace", dgd=0.0):
    """Run every seed at one point and check lock time, continuity and RMS error against the targets."""
    p = build_p(dut)
    cycles = symbols // p + 400
    amp = jitter_mask(fj)
    rate = fj / symbol_rate(p, ppm)
    failures = []
    rows = []
    for seed in seeds:
        psp = states_of(seed, dgd)
        label = f"{ppm} ppm, {amp:.4f} UI at {fj / 1e6:g} MHz, seed {seed}"
        if dgd or form != "trace":
            states = "random" if psp == "random" else f"at {psp:g} degrees"
            label += f", {form} form, DGD {dgd:g} with the principal states {states}"
        stim, rec = await closed_loop(dut, ppm, seed, cycles, tjit_amp=amp, tjit_freq=rate, form=form, dgd=dgd,
                                      psp=psp)
        try:
            report = check_timing(dut, stim, rec, label)
        except AssertionError as err:
            failures.append(str(err))
            report = timing_report(stim, rec)
        rows.append(report)
    locked = [r for r in rows if r["locked"]]
    if locked:
        dut._log.info("%d ppm, %g MHz: worst lock %.0f symbols, worst RMS %.4f UI, %d lost or repeated, "
                      "over %d seeds", ppm, fj / 1e6, max(r["lock_symbols"] for r in locked),
                      max(r["rms_ui"] for r in locked), sum(r["lost_or_repeated"] for r in locked), len(rows))
    assert not failures, "; ".join(failures)
    return rows


def grid_tests(ppm_points, seeds, symbols, form="trace", dgd=0.0):
    """One test per rate, jitter frequency and seed of the target grid, by name.

    A DGD or the determinant form appends both to the names, so that every channel keeps its own results.
    """
    suffix = f"_dgd{dgd:g}_{form}".replace(".", "p") if dgd or form != "trace" else ""
    tests = {}
    for ppm in ppm_points:
        for fj in JITTER_POINTS_HZ:
            for seed in range(1, seeds + 1):
                async def run(dut, ppm=ppm, fj=fj, seed=seed):
                    await target_point(dut, ppm, fj, [seed], symbols, form, dgd)

                name = f"test_grid_{ppm}ppm_{int(fj // 1e3)}khz_seed{seed}{suffix}"
                run.__name__ = run.__qualname__ = name
                tests[name] = cocotb.test(run)
    return tests
