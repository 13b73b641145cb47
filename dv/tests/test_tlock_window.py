import cocotb
import numpy as np

from model.tloop import TloopConfig
from test_timing import Stimulus, build_p, check_ebuf, check_interp, drive, reset
from test_tlock import check_lock

D_LOCK = {32: 22, 96: 23}  # last block of a window on eb_x_i to its metric on stat_o


def faint_stream(rng, p, cycles):
    """Samples of a few LSB, so that a window's total power stays far below 2^16."""
    shape = (2, cycles * 2 * p)
    return rng.integers(-3, 4, shape) + 1j * rng.integers(-3, 4, shape)


def window_metric(rec, blocks):
    """min(floor(MID * 2^16 / TOT), 65535) over the given EB cycles."""
    data = rec.eb_data[blocks].astype(np.int64)
    power = data[:, 0] ** 2 + data[:, 1] ** 2 + data[:, 2] ** 2 + data[:, 3] ** 2
    mid = int(power[:, 1::2].sum())
    total = int(power.sum())
    if total == 0:
        return 65535, mid, total
    return min(mid * 65536 // total, 65535), mid, total


def tracked_windows(rec, start, size, delay):
    """Windows of used EB blocks from the first tracked block on, as (last block, blocks)."""
    used = [c for c in np.flatnonzero(rec.eb_valid) if c >= start]
    windows = []
    for first in range(0, len(used) - size + 1, size):
        blocks = used[first:first + size]
        if blocks[-1] + delay < len(rec.metric):
            windows.append((blocks[-1], blocks))
    return windows


@cocotb.test()
async def test_window_after_restart(dut):
    """Faint input, tracking without acquisition: every window before and after a restart reads its share.

    With acquisition off the loop tracks from the first valid CD block, so every valid EB
    block from then on is used. The windows are short and the samples small, so one unit
    of MID moves the metric by about 16 and the accumulators must start from zero.
    """
    p = build_p(dut)
    delay = D_LOCK[p]
    cycles = 160 if p == 32 else 140
    restart = 70
    cfg = TloopConfig.recommended(p)
    cfg.acq_en = 0
    cfg.lock_win_log2 = 2
    stim = Stimulus(p, cycles, cfg)
    stim.set_stream(*faint_stream(np.random.default_rng(61), p, cycles))
    stim.restart[restart] = True

    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)

    # Tracking starts in the cycle after the first valid CD block
    starts = {"reset": int(np.argmax(stim.valid)) + 1,
              "restart": restart + 1 + int(np.argmax(stim.valid[restart + 1:])) + 1}
    checked = {"reset": 0, "restart": 0}
    bad = []
    for label, start in starts.items():
        end = restart if label == "reset" else cycles
        for last, blocks in tracked_windows(rec, start, 1 << cfg.lock_win_log2, delay):
            if last >= end or (label == "reset" and last + delay >= restart):
                continue
            want, mid, total = window_metric(rec, blocks)
            assert 0 < total < 65536, f"{label}: window ending in cycle {last} has TOT {total}"
            got = int(rec.metric[last + delay])
            checked[label] += 1
            if got != want:
                bad.append(f"{label}: window ending in cycle {last} (MID {mid}, TOT {total}) "
                           f"reads {got}, expected {want}")
    for line in bad[:6]:
        dut._log.error("%s", line)
    dut._log.info("windows checked: %d after reset, %d after the restart", checked["reset"], checked["restart"])
    assert checked["reset"] >= 2 and checked["restart"] >= 3, f"too few windows ended: {checked}"
    assert not bad, f"{len(bad)} windows read a wrong metric"
    check_lock(dut, stim, rec)
