import cocotb

from chan import channel
from tb import ber
from tb.scenario import program_band_limited
from test_top_bittrue import compare, rtl_beats, save_record, start_recorded, stop_recording

QPSK_OPERATING_DB = 11.4  # SNR of BER 1e-3
OPERATING_RECORD = 5000  # cycles recorded after the bring-up writes


async def operating_seed(dut, seed):
    """QPSK at its BER 1e-3 SNR from reset, brought up as specified on the BER setting's channel, against the
    chain model."""
    log = dut._log
    s = ber.bring_up_setting(ber.Setting(snr_db=QPSK_OPERATING_DB, acq_snr_db=None, seed=seed,
                                         blocks=OPERATING_RECORD + 1000))
    env, rec = await start_recorded(dut, s, ber.channel_config(s), program_band_limited)
    await env.clocks(OPERATING_RECORD)
    await stop_recording(dut, rec)
    log.info("seed %d: recorded %d cycles, saved to %s", seed, len(rec), save_record(rec))

    front, back, got, want = compare(rec, env.p, log)
    assert got > 0, "no beat on the output"
    assert front is None, f"front half parts at {front[0]}, cycle {front[1]}: {front[2]}"
    assert back is None, f"back half parts at {back[0]}: {back[1]}"
    assert got == want, f"{got} beats from the RTL, {want} from the model"

    # acquisition, judged on the RTL output as the model sweep judges its own
    chan_out = channel.run(ber.channel_config(s), s.blocks, seed=s.seed)
    beats = [{"cycle": c, "tdata": d, "tuser": u} for c, d, u in rtl_beats(rec)]
    pilot, counted = ber.held_lock(beats, chan_out, s)
    assert counted is not None, f"seed {seed}: pilot lock held from cycle {pilot}, or alignment missing"
    errors, bits = counted
    log.info("seed %d: pilot lock held from cycle %d, then %d errors in %d bits (%.2e)", seed, pilot, errors, bits,
             errors / bits)
    assert errors <= ber.ACQ_BER_LIMIT * bits, f"seed {seed}: BER {errors / bits:.2e} after acquisition"


@cocotb.test()
async def test_top_acq_operating_seed1(dut):
    await operating_seed(dut, 1)


@cocotb.test()
async def test_top_acq_operating_seed2(dut):
    await operating_seed(dut, 2)
