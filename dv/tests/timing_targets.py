import cocotb
import numpy as np

from test_timing import build_p, check_timing, closed_loop, timing_report

CLOCK_HZ = 320e6
JITTER_UI = 0.05  # peak at and below the corner
JITTER_CORNER_HZ = 100e3
PPM_POINTS = (100, 200, 300, 400, 500)
JITTER_POINTS_HZ = (100e3, 1e6, 3e6)


def jitter_mask(fj):
    """Peak sinusoidal timing jitter in UI at rate fj."""
    return JITTER_UI * min(1.0, JITTER_CORNER_HZ / fj)


def symbol_rate(p, ppm):
    return p * CLOCK_HZ * (1.0 - ppm * 1e-6)


async def target_point(dut, ppm, fj, seeds, symbols):
    """Run every seed at one point and check lock time, continuity and RMS error against the targets."""
    p = build_p(dut)
    cycles = symbols // p + 400
    amp = jitter_mask(fj)
    rate = fj / symbol_rate(p, ppm)
    failures = []
    rows = []
    for seed in seeds:
        label = f"{ppm} ppm, {amp:.4f} UI at {fj / 1e6:g} MHz, seed {seed}"
        stim, rec = await closed_loop(dut, ppm, seed, cycles, tjit_amp=amp, tjit_freq=rate)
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


def grid_tests(ppm_points, seeds, symbols):
    """One test per rate, jitter frequency and seed of the target grid, by name."""
    tests = {}
    for ppm in ppm_points:
        for fj in JITTER_POINTS_HZ:
            for seed in range(1, seeds + 1):
                async def run(dut, ppm=ppm, fj=fj, seed=seed):
                    await target_point(dut, ppm, fj, [seed], symbols)

                name = f"test_grid_{ppm}ppm_{int(fj // 1e3)}khz_seed{seed}"
                run.__name__ = run.__qualname__ = name
                tests[name] = cocotb.test(run)
    return tests
