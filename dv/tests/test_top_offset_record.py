import cocotb

from test_top_bittrue import Recorder, compare, save_record, stop_recording
from test_top_offset import OFFSET, run_qpsk


async def recorded(dut, scenario):
    """Run a scenario with every boundary recorded, then replay the record on the chain model.

    The scenario's own checks are logged rather than raised, because a check that fails on the data is
    the event the record is kept for; the test itself asserts that the chain model follows the RTL bit
    for bit over the whole run.
    """
    log = dut._log
    rec = Recorder(dut)
    try:
        await scenario(dut)
        log.info("scenario checks passed")
    except AssertionError as failure:
        log.info("scenario check failed: %s", failure)
    await stop_recording(dut, rec)
    log.info("recorded %d cycles, saved to %s", len(rec), save_record(rec))

    p = len(dut.adc_xi_i) // 16
    front, back, got, want = compare(rec, p, log)
    assert got > 0, "no beat on the output"
    assert front is None, f"front half parts at {front[0]}, cycle {front[1]}: {front[2]}"
    assert back is None, f"back half parts at {back[0]}: {back[1]}"
    assert got == want, f"{got} beats from the RTL, {want} from the model"


@cocotb.test()
async def test_offset_positive_recorded(dut):
    """QPSK at +0.1/T with the estimator off, as test_top_offset runs it, against the chain model."""
    await recorded(dut, lambda d: run_qpsk(d, OFFSET))

