import cocotb

from timing_targets import target_point

SYMBOLS = 40000
DGD = 0.5  # symbols, where the trace form's two states cancel (test_timing_dgd_trace)


@cocotb.test()
async def test_dgd_det_500ppm_100khz(dut):
    await target_point(dut, 500, 100e3, [7101], SYMBOLS, "det", DGD)


@cocotb.test()
async def test_dgd_det_100ppm_1mhz(dut):
    await target_point(dut, 100, 1e6, [7102], SYMBOLS, "det", DGD)


@cocotb.test()
async def test_dgd_det_300ppm_3mhz(dut):
    await target_point(dut, 300, 3e6, [7103], SYMBOLS, "det", DGD)
