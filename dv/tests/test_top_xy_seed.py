import os

import cocotb

from tb.scenario import top_p
from test_top_xy_reach import run_case

LOCK_LIMIT = {32: 6000, 96: 4000}
CHECK_CYCLES = {32: 600, 96: 300}


@cocotb.test()
async def test_top_xy_seed(dut):
    """One seed of the reach case from XY_SEED and XY_SKEW (lane skews in samples, comma separated), with the rate
    from XY_PPM, TL_CTRL.ACQ_LOG2 from XY_ACQ_LOG2 and EQ_CTRL.MU_CMA_SHIFT from XY_MU_CMA when they are set."""
    p = top_p(dut)
    seed = int(os.environ["XY_SEED"])
    skew = [int(v) for v in os.environ.get("XY_SKEW", "9,5,8,6").split(",")]
    ppm = os.environ.get("XY_PPM")
    acq_log2 = os.environ.get("XY_ACQ_LOG2")
    mu_cma = os.environ.get("XY_MU_CMA")
    await run_case(dut, seed, skew, LOCK_LIMIT[p], CHECK_CYCLES[p], ppm=None if not ppm else float(ppm),
                   acq_log2=None if not acq_log2 else int(acq_log2), mu_cma=None if not mu_cma else int(mu_cma))
