from dataclasses import replace

import cocotb

from tb import ber
from tb.scenario import program_band_limited
from model.chain import ChainModel
from test_top_bittrue import (check_counts, first_back_mismatch, first_front_mismatch, model_inputs, save_record,
                              start_recorded, stop_recording)

QPSK_LIMIT_DB = 0.5
QAM16_LIMIT_DB = 1.0


async def record_chain(dut, s, cycles):
    env, rec = await start_recorded(dut, s, ber.channel_config(s), program_band_limited)
    await env.clocks(cycles)
    await stop_recording(dut, rec)
    return env, rec


class LockMasked:
    """A record with the pilot lock bits of tuser cleared."""

    def __init__(self, rec, mask):
        self.rows = dict(rec.rows)
        self.rows["m_axis_tuser_o"] = [None if v is None else v & mask for v in rec.rows["m_axis_tuser_o"]]

    def __len__(self):
        return len(self.rows["epoch"])


def compare_without_lock(rec, p, log):
    """Whole chain against the model, every net and beat but the tuser pilot lock bits."""
    lanes, epoch, cfgs, restart, coef = model_inputs(rec, p)
    trace = {}
    result = ChainModel(p).run(lanes, epoch, cfgs, restart=restart, coef=coef, trace=trace)
    mask = ~(3 << (2 * p + 2))
    masked = LockMasked(rec, mask)
    beats = [dict(b, tuser=b["tuser"] & mask) for b in result["beats"]]
    front = first_front_mismatch(rec, trace, result["eb"], p)
    back = first_back_mismatch(masked, trace, beats, p)
    got, want = check_counts(masked, beats)
    log.info("whole chain: front %s, back %s, beats %d RTL / %d model", front, back, got, want)
    return front, back, got, want


def penalty_check(s, limit, log):
    """The bit-true chain at SNR + limit must not have more bit errors per bit than the float twin at SNR."""
    twin = ber.float_ber(s)
    chain = ber.bit_true_ber(replace(s, snr_db=s.snr_db + limit))
    assert chain is not None, f"bit-true chain lost lock or alignment at {s.snr_db + limit} dB"
    twin_ber, chain_ber = twin[0] / twin[1], chain[0] / chain[1]
    log.info("float twin at %.2f dB: %d errors in %d bits (%.3e); bit-true chain at %.2f dB: %d in %d (%.3e)",
             s.snr_db, twin[0], twin[1], twin_ber, s.snr_db + limit, chain[0], chain[1], chain_ber)
    assert twin[0] >= 50, f"float twin made only {twin[0]} errors at {s.snr_db} dB, too few to compare"
    assert chain_ber <= twin_ber, \
        f"bit-true BER {chain_ber:.3e} at {s.snr_db + limit} dB above the twin's {twin_ber:.3e} at {s.snr_db} dB"


# TESTS
@cocotb.test()
async def test_ber_setting_bittrue(dut):
    """The RTL at the BER setting (dispersion filling the overlap, random rotation and PSP, T/4 DGD, offset,
    phase noise), through acquisition and into the low-SNR part, against the chain model bit for bit.

    The pilot lock bits of tuser are left to test_top_bittrue, because the BER counts do not use them.
    """
    log = dut._log
    s = ber.Setting(snr_db=11.5, acq_blocks=1100, blocks=2600)
    env, rec = await record_chain(dut, s, 1600)
    log.info("recorded %d cycles, record saved to %s", len(rec), save_record(rec))
    front, back, got, want = compare_without_lock(rec, env.p, log)
    assert got > 300, f"only {got} beats on the output"
    assert front is None, f"front half parts at {front[0]}, cycle {front[1]}: {front[2]}"
    assert back is None, f"back half parts at {back[0]}: {back[1]}"
    assert got == want, f"{got} beats from the RTL, {want} from the model"


@cocotb.test()
async def test_ber_penalty_qpsk(dut):
    """QPSK: the bit-true chain needs at most 0.5 dB more SNR than the float twin near BER 1e-3."""
    penalty_check(ber.Setting(snr_db=10.5, seed=2), QPSK_LIMIT_DB, dut._log)


@cocotb.test()
async def test_ber_penalty_16qam(dut):
    """16QAM: the bit-true chain needs at most 1.0 dB more SNR than the float twin near its BER 1e-3."""
    s = ber.qam16_setting(ber.Setting(snr_db=17.5, seed=1, blocks=6000))
    penalty_check(s, QAM16_LIMIT_DB, dut._log)
