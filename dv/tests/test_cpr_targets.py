import cocotb
import numpy as np

from model import chain, cpr_targets
from test_cpr import ERR_DD, Stream, build_p, compare, run_stream

CI_SYMBOLS = cpr_targets.ACQUIRE + 40000


def sweep_points(p):
    """Three points of the sweeps: (setting, offset, jitter in Hz)."""
    if p == 32:
        return [(cpr_targets.STATED, 0.1, 0.0), (cpr_targets.HALF_KP, -0.05, 0.0),
                (cpr_targets.STATED, 0.0, 100e6)]
    return [(cpr_targets.LARGE, 0.1, 0.0), (cpr_targets.LARGE, -0.05, 0.0), (cpr_targets.LARGE, 0.0, 100e6)]


@cocotb.test()
async def test_model_at_sweep_points(dut):
    """svl_cpr equals the bit-true model on the sweeps' own stimulus at three points."""
    p = build_p(dut)
    blocks = 300 if p == 32 else 120
    for index, (setting, offset, jitter) in enumerate(sweep_points(p)):
        assert setting.p == p
        rng = np.random.default_rng(500 + index)
        valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
        valid[:2] = False
        stream = Stream(rng, p, blocks, valid)
        slots = np.flatnonzero(stream.valid)
        for pol, target in enumerate((stream.x, stream.y)):
            stim = cpr_targets.stimulus(40 + 2 * index + pol, blocks * p, setting.baud, offset=offset,
                                        jitter_hz=jitter)
            re, im = cpr_targets.fixed(stim.received(10.0))
            target[0, slots] = re.reshape(blocks, p)
            target[1, slots] = im.reshape(blocks, p)
        stream.ph0[:] = 0
        stream.dw[:] = 0
        stream.mode[stream.valid] = ERR_DD
        stream.set_cfg(0, **setting.cfg())
        records = await run_stream(dut, stream)
        results, _ = compare(dut, stream, records, include_last=True)
        dut._log.info("%s, offset %+.3f/T, jitter %.0f MHz: %d blocks equal to the model", setting.name,
                      offset, jitter / 1e6, len(results))


@cocotb.test()
async def test_capture_stated(dut):
    """Offsets up to 0.1/T are captured at the stated gains (model, checked against the unit above)."""
    missed = []
    for offset in (-0.1, 0.05, 0.1):
        parallel, _ = cpr_targets.capture_point(cpr_targets.STATED, offset, symbols=CI_SYMBOLS, serial=False)
        dut._log.info("offset %+.3f/T: SNR at BER 1e-3 %s dB", offset, cpr_targets.fmt(parallel))
        if parallel is None:
            missed.append(offset)
    assert not missed, f"offsets {missed} not captured at Kp 2^-4, Ki 2^-7"


@cocotb.test()
async def test_capture_aid_off(dut):
    """+0.1/T is captured at the stated gains with CPR_AID.AID_EN 0 (model)."""
    parallel, _ = cpr_targets.capture_point(cpr_targets.STATED, 0.1, symbols=CI_SYMBOLS, serial=False, aid_en=0)
    dut._log.info("offset +0.100/T, aid off: SNR at BER 1e-3 %s dB", cpr_targets.fmt(parallel))
    assert parallel is not None, \
        f"aid off, Kp 2^-4, Ki 2^-7: no BER 1e-3 up to {cpr_targets.SNR_MAX_DB:g} dB at +0.1/T"


@cocotb.test()
async def test_jitter_stated(dut):
    """Penalty against the serial loop under 1 MHz frequency jitter at the stated gains."""
    worst = 0.0
    figures = []
    for amp in (50e6, 100e6):
        parallel, serial, penalty = cpr_targets.jitter_point(cpr_targets.STATED, amp, symbols=CI_SYMBOLS)
        dut._log.info("Aj %.0f MHz: SNR at BER 1e-3 %s dB, serial %s dB, penalty %s dB", amp / 1e6,
                      cpr_targets.fmt(parallel), cpr_targets.fmt(serial), cpr_targets.fmt(penalty))
        assert serial is not None, "serial loop does not reach BER 1e-3"
        worst = float("inf") if penalty is None else max(worst, penalty)
        figures.append(f"no BER 1e-3 at {amp / 1e6:.0f} MHz" if penalty is None
                       else f"{penalty:.2f} dB at {amp / 1e6:.0f} MHz")
    assert worst <= cpr_targets.PENALTY_LIMIT_DB, \
        f"penalty above {cpr_targets.PENALTY_LIMIT_DB} dB: {', '.join(figures)}"
