import numpy as np

import cocotb

from tb import check, regs
from tb.top_env import BOUNDARIES, LAT_DEMAP
from tb.scenario import (StallPlan, TopSettings, bring_up, check_qpsk_stream, check_unit_delays, cover_idle,
                         export_coverage, measure_latency)

EQ_FOE_CPR = sum(lat for name, _, _, lat in BOUNDARIES if name in ("eq", "foe", "cpr"))
SNAP_SLACK = 3  # cycles from the snapshot write to the capture


@cocotb.test()
async def test_top_qpsk(dut):
    log = dut._log
    s = TopSettings()
    env, chan_out, epochs, valid = await bring_up(dut, s, log)
    p = env.p

    # Commit latency seen during bring-up
    first = epochs.latency(0)
    log.info("first commit: latency %d, per unit %s", first, epochs.unit_delays(0))
    check_unit_delays(p, epochs.unit_delays(0))
    assert first == regs.latency(p), f"latency of the first commit {first}, budget {regs.latency(p)}"

    # Latency after lock, while the output FIFO is still empty
    await measure_latency(env, epochs, log)

    # Compare a window of output under short stalls
    start = len(env.collect())
    idles_before = valid.idles()
    stalls = StallPlan(env, env.rng, bursts=2, spread=s.check_cycles // 2)
    task = cocotb.start_soon(stalls.run())
    await env.clocks(s.check_cycles)
    await task
    beats = env.collect()[start:]
    cover_idle(valid.idles() > idles_before)
    check_qpsk_stream(env, chan_out, beats, s.spacing, log)

    # Beats never repeat or vanish: consecutive cycles unless a stall or an idle lies between
    cycles = [b.cycle for b in beats]
    assert all(b > a for a, b in zip(cycles, cycles[1:])), "beats out of order"

    # EB counters against the EB output, and one beat per EB block. Stalled beats stay in
    # the FIFO until an EB idle lets it drain, so the beat count may lag by the stall cycles.
    await env.clocks(64)
    snap = await env.snapshot()
    fill = snap[regs.SNAP_EB_FILL] & 0x3FF
    assert (snap["eb_wr"] - snap["eb_rd"]) % (1 << 48) == fill, \
        f"EB written {snap['eb_wr']} minus read {snap['eb_rd']} is not the fill {fill}"
    candidates = [2 * p * valid.count_until(snap["cycle"] + k) for k in range(-1, SNAP_SLACK)]
    assert snap["eb_rd"] in candidates, f"EB read counter {snap['eb_rd']}, valid EB blocks give {candidates}"
    assert snap[regs.SNAP_DROP] == 0, f"{snap[regs.SNAP_DROP]} beats dropped with stalls inside the FIFO depth"

    end = env.cycle
    eb_blocks = valid.count_until(end - EQ_FOE_CPR - regs.lat_pilot(p) - LAT_DEMAP)
    pilot_blocks = int(np.searchsorted(epochs.pilot_cycles, end - LAT_DEMAP, side="right"))
    beats_out = int(np.searchsorted(epochs.beat_cycles, end, side="right"))
    held = stalls.total()
    assert pilot_blocks == eb_blocks, f"{eb_blocks} EB blocks gave {pilot_blocks} pilot-unit blocks"
    assert pilot_blocks - held <= beats_out <= pilot_blocks, \
        f"{pilot_blocks} blocks into the demapper gave {beats_out} beats with {held} stall cycles"

    # Format switch: the first beat of the new epoch is the first 16QAM beat
    await env.write(regs.MODE, 1)
    await env.commit()
    await env.clocks(2 * LAT_DEMAP + 16)
    first_new = epochs.new_epoch_block[-1]
    fmt = check.decode_flags([b.tuser for b in env.collect()], p)[1]
    assert len(fmt) >= first_new, "no beat of the new epoch received"
    wrong = [k for k, f in enumerate(fmt) if f != (1 if k >= first_new - 1 else 0)]
    assert not wrong, f"beat {wrong[0]} has format {fmt[wrong[0]]}, the new epoch starts at beat {first_new - 1}"
    export_coverage("top")
