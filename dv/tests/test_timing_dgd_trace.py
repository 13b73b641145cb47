import cocotb
import numpy as np

from model.tloop import TloopConfig
from test_timing import (build_p, channel_stimulus, check_ebuf, check_interp, check_timing, check_tloop, drive, reset,
                         timing_report)
from test_timing_dgd import DGD, SYMBOLS
from timing_targets import jitter_mask, symbol_rate


@cocotb.test()
async def test_dgd_trace_300ppm_100khz(dut):
    """The release detector on the same kind of channel, its figures logged before the targets are checked."""
    p = build_p(dut)
    fj = 100e3
    stim = channel_stimulus(p, SYMBOLS // p + 400, 300, 7104, tjit_amp=jitter_mask(fj),
                            tjit_freq=fj / symbol_rate(p, 300), cfg=TloopConfig.recommended(p, "trace"), dgd=DGD,
                            psp=45.0)
    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    report = timing_report(stim, rec)
    rises = np.flatnonzero(rec.lock[1:] & ~rec.lock[:-1]) + 1
    dut._log.info("trace form, DGD %g at 45 degrees, 300 ppm: stat_o.lock rises in cycles %s, lock metric %d to %d "
                  "after the preload, timing report %s", DGD, rises.tolist(), int(rec.metric[rec.acq_done].min()),
                  int(rec.metric[rec.acq_done].max()), report)
    check_timing(dut, stim, rec, "trace form at half a symbol of DGD")
    assert rec.lock[-1], "trace form at half a symbol of DGD: stat_o.lock low at the end"
