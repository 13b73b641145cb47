import json
import os

import cocotb

from foe_edge import faults, run_edge, sweep_seeds
from tb.scenario import top_p

# One line per run beside the results file, for the sweep's table; a new run starts it afresh
RUNS = os.path.join(os.path.dirname(os.environ.get("COCOTB_RESULTS_FILE", "./results.xml")), "foe_edge_runs.jsonl")
if os.path.exists(RUNS):
    os.remove(RUNS)


def record(result, found):
    with open(RUNS, "a") as f:
        f.write(json.dumps(dict(result, faults=found), default=float) + "\n")


@cocotb.test()
@cocotb.parametrize(sign=(1, -1), seed=sweep_seeds("1-16"))
async def test_top_foe_edge_sweep(dut, sign, seed):
    """QPSK at +/-(1/8 - 0.002)/T and 10 dB from reset at the reset values, one seed of the sweep."""
    result = await run_edge(dut, top_p(dut), seed, sign)
    found = faults(result)
    record(result, found)
    assert not found, f"seed {seed}, {result['offset']:+.4f}/T: " + "; ".join(found)
