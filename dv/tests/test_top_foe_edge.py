import cocotb

from foe_edge import case, faults, run_edge
from tb.scenario import top_p


async def run_case(dut, sign):
    p = top_p(dut)
    seed = case("P96" if p == 96 else "P32")["positive" if sign > 0 else "negative"]
    result = await run_edge(dut, p, seed, sign)
    found = faults(result)
    assert not found, f"seed {seed}, {result['offset']:+.4f}/T: " + "; ".join(found)


@cocotb.test()
async def test_top_foe_edge_positive(dut):
    """QPSK at +(1/8 - 0.002)/T and 10 dB from reset at the reset values: SNAP_FOE, symbol errors and no
    quarter-turn progression after lock."""
    await run_case(dut, 1)


@cocotb.test()
async def test_top_foe_edge_negative(dut):
    """The same at -(1/8 - 0.002)/T."""
    await run_case(dut, -1)
