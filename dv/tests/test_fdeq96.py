import cocotb

from test_fdeq import (NarrowLags, ReseedToJoint, bit_true, build_p, check_stat, dd_copies, start_up_scenario,
                       summary, with_sequence)


@cocotb.test()
async def test_start_up_bit_true_large(dut):
    """The start-up sequence at P = 96 on fewer blocks, bit-exact with the model."""
    p = build_p(dut)
    assert p == 96, f"built with P = {p}"
    sc = start_up_scenario(p, 700)
    got, want, models = await bit_true(dut, sc)
    check_stat(sc, got, models[-1])
    marks, modes, pulses = summary(want)
    dut._log.info("%d marked blocks, modes %s, %d centroid pulses", marks, modes, pulses)
    assert marks >= 15 and pulses >= 2, "too few updates"


@cocotb.test()
async def test_guard_in_dd_large(dut):
    """Y written onto X's polarization in DD-LMS at P = 96, 17 symbols earlier and 32 later, each re-seeded."""
    await dd_copies(dut, (-17, 32), 4500, [with_sequence(NarrowLags), with_sequence(ReseedToJoint)])
