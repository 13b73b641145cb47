import cocotb

from timing_targets import JITTER_POINTS_HZ, target_point

PPM_POINTS = (100, 300, 500)
SEEDS = 3
SYMBOLS = 200000


def grid_test(ppm, fj, seed):
    async def run(dut):
        await target_point(dut, ppm, fj, [seed], SYMBOLS)

    name = f"test_grid_{ppm}ppm_{int(fj // 1e3)}khz_seed{seed}"
    run.__name__ = run.__qualname__ = name
    return name, cocotb.test(run)


for _ppm in PPM_POINTS:
    for _fj in JITTER_POINTS_HZ:
        for _seed in range(1, SEEDS + 1):
            _name, _test = grid_test(_ppm, _fj, _seed)
            globals()[_name] = _test

# The loop variable would be collected as a second copy of the last test
del _name, _test
