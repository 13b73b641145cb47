import cocotb

from tb.scenario import top_p
from test_top_bittrue import compare, save_record, start_recorded, stop_recording
from test_top_qam import QamSettings, channel_config, configure

RUN_CYCLES = 1900  # after the relock: both CMA phases, RDE and the first DD-LMS updates


@cocotb.test()
async def test_qam_start_bittrue(dut):
    """16QAM start-up with the CD commit and relock, through CMA, RDE and into DD-LMS; the whole chain
    against the model at every unit boundary."""
    log = dut._log
    p = top_p(dut)
    s = QamSettings(blocks=3000)
    env, rec = await start_recorded(dut, s, channel_config(p, s), configure)
    await env.clocks(RUN_CYCLES)
    await stop_recording(dut, rec)
    log.info("recorded %d cycles, saved to %s", len(rec), save_record(rec))

    front, back, got, want = compare(rec, p, log)
    assert got > 0, "no beat on the output"
    assert front is None, f"front half parts at {front[0]}, cycle {front[1]}: {front[2]}"
    assert back is None, f"back half parts at {back[0]}: {back[1]}"
    assert got == want, f"{got} beats from the RTL, {want} from the model"
