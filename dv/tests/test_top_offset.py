import numpy as np

import cocotb

from tb import regs
from tb.scenario import TopSettings, bring_up, check_qpsk_stream, measure_latency, top_p

OFFSET = 0.1  # cycles per symbol
FREQ_ONE = 1 << 16  # integral path frequency of one cycle per symbol
FREQ_TOLERANCE = 0.002  # cycles per symbol, the testbench's own bound
FOE_EN = 1 << 0
VV_EN = 1 << 0


def signed16(value):
    return value - (1 << 16) if value >> 15 else value


async def estimator_off(env, *_):
    """Carrier recovery alone: estimator and its fixed step off, V&V off as it must be without the estimator."""
    await env.write(regs.FOE_CTRL, await env.read(regs.FOE_CTRL) & ~FOE_EN)
    await env.write(regs.FOE_DW, 0)
    await env.write(regs.CPR_CTRL, await env.read(regs.CPR_CTRL) & ~VV_EN)


# CHECKS AFTER LOCK
def pilot_lock_bits(env, beats):
    return np.array([(b.tuser >> (2 * env.p + 2)) & 3 for b in beats])


async def lock_snapshot(env):
    """A snapshot with the event counts and the carrier lock word, which the environment's snapshot leaves out."""
    snap = await env.snapshot()
    snap[regs.SNAP_EVENTS] = await env.read(regs.SNAP_EVENTS)
    snap[regs.SNAP_CPR_LOCK] = await env.read(regs.SNAP_CPR_LOCK)
    snap["status"] = await env.read(regs.STATUS)
    return snap


async def check_locked_window(env, beats, before, log):
    """Pilot and carrier lock held over the window: lock bits in every beat, in the snapshot and in STATUS,
    and no loss of either counted."""
    lock = pilot_lock_bits(env, beats)
    assert (lock == 3).all(), f"pilot lock bit low in {int((lock != 3).sum())} of {len(beats)} beats"
    after = await lock_snapshot(env)
    pilot_losses = [(snap[regs.SNAP_EVENTS] >> 16) & 0xFF for snap in (before, after)]
    cpr_losses = [(snap[regs.SNAP_CPR_LOCK] >> 8) & 0xFF for snap in (before, after)]
    cpr_lock = after[regs.SNAP_CPR_LOCK] & 3
    live = (after["status"] & (regs.CPR_LOCK_X | regs.CPR_LOCK_Y)) == regs.CPR_LOCK_X | regs.CPR_LOCK_Y
    log.info("pilot lock %s, carrier lock %d (STATUS %d), losses of pilot lock %s and of carrier lock %s",
             after["pilot_lock"], cpr_lock, live, pilot_losses, cpr_losses)
    assert all(after["pilot_lock"]), f"pilot lock {after['pilot_lock']} at the end of the window"
    assert pilot_losses[0] == pilot_losses[1], f"pilot lock lost in the window ({pilot_losses})"
    assert cpr_lock == 3 and live, f"carrier lock {cpr_lock:02b} in SNAP_CPR_LOCK, STATUS 0x{after['status']:02X}"
    assert cpr_losses[0] == cpr_losses[1], f"carrier lock lost in the window ({cpr_losses})"
    return after


def check_frequency(snap, offset, log):
    """The DPLL's integral path must hold the carrier offset, because the estimator is off."""
    word = snap[regs.SNAP_CPR]
    freq = [signed16(word & 0xFFFF) / FREQ_ONE, signed16(word >> 16) / FREQ_ONE]
    log.info("integral path frequency X %.5f, Y %.5f cycles per symbol, offset %.5f", *freq, offset)
    wrong = [f for f in freq if abs(f - offset) > FREQ_TOLERANCE]
    assert not wrong, f"integral path frequency {freq} cycles per symbol for an offset of {offset}"


# QPSK
def qpsk_settings(offset, p):
    if p == 32:
        return TopSettings(freq_offset=offset, blocks=4500, lock_limit=3000)
    return TopSettings(freq_offset=offset, blocks=3200, lock_limit=2000, check_cycles=200)


async def run_qpsk(dut, offset):
    log = dut._log
    s = qpsk_settings(offset, top_p(dut))
    env, chan_out, epochs, _ = await bring_up(dut, s, log, setup=estimator_off)
    await measure_latency(env, epochs, log)
    before = await lock_snapshot(env)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    check_qpsk_stream(env, chan_out, beats, s.spacing, log)
    check_frequency(await check_locked_window(env, beats, before, log), offset, log)


@cocotb.test()
async def test_top_offset_positive(dut):
    """QPSK at +0.1/T with the estimator off: lock, right data, pilot lock held and LATENCY."""
    await run_qpsk(dut, OFFSET)


@cocotb.test()
async def test_top_offset_negative(dut):
    """QPSK at -0.1/T with the estimator off."""
    await run_qpsk(dut, -OFFSET)
