import cocotb

from test_timing import closed_loop, check_timing
from timing_targets import PPM_POINTS, build_p, grid_tests, sweep_channel

SYMBOLS = 200000
SEEDS = 5
JITTER_UI = 0.05  # sinusoidal timing jitter, peak
JITTER_RATE = 3e-5  # cycles per symbol, about 300 kHz at 10.24 GBd
FAST_JITTER_RATE = 1e-4  # about 1 MHz at 10.24 GBd


async def sweep_point(dut, ppm, seed, jitter_ui, jitter_rate):
    p = build_p(dut)
    cycles = SYMBOLS // p + 400
    stim, rec = await closed_loop(dut, ppm, seed, cycles, tjit_amp=jitter_ui, tjit_freq=jitter_rate)
    check_timing(dut, stim, rec, f"{ppm} ppm, jitter {jitter_ui:+.2f} UI at {jitter_rate:g}/T")


DGD, FORM = sweep_channel()

# The four fixed points run on the release channel only
if not DGD and FORM == "trace":
    @cocotb.test()
    async def test_sweep_100ppm(dut):
        await sweep_point(dut, 100, 101, JITTER_UI, JITTER_RATE)

    @cocotb.test()
    async def test_sweep_300ppm(dut):
        await sweep_point(dut, 300, 301, -JITTER_UI, JITTER_RATE)

    @cocotb.test()
    async def test_sweep_500ppm(dut):
        await sweep_point(dut, 500, 501, JITTER_UI, JITTER_RATE)

    @cocotb.test()
    async def test_sweep_300ppm_fast_jitter(dut):
        await sweep_point(dut, 300, 302, JITTER_UI, FAST_JITTER_RATE)


# TARGET GRID
globals().update(grid_tests(PPM_POINTS, SEEDS, SYMBOLS, FORM, DGD))
