import numpy as np

import cocotb

from chan import channel
from tb import regs
from tb.scenario import (TopSettings, bring_up, channel_config, check_qpsk_stream, check_unit_delays,
                         locked_snapshot, measure_latency, output_streams, program, top_p)
from tb.top_env import EpochProbe, TopEnv
from test_top_bittrue import Recorder, compare, save_record, stop_recording

LATENCY_LIMIT = 200  # cycles, large build
RECORD_CYCLES = {32: 1500, 96: 400}  # after the relock, which follows the marked blocks and first bank flips
STEP_SHIFT = 11  # FD CMA and DD-LMS step shift at which the small build's chain model converged on seed 3
FD_TAPS, FD_CENTRE, START_TAP = 65, 32, 16384
SKEW = 12  # symbols
REACH = 15  # symbols, the pilot unit's X/Y realignment in the FD builds


def fd_settings(p, **changes):
    """QPSK at a modest DGD on a random state of polarization, blind phases shortened."""
    values = dict(seed=3, blocks=9000, cd_t2=1.5, ppm=300.0, dgd=2.5, freq_offset=1e-3, linewidth_t=2e-5,
                  snr_db=16.0, eq_fd=True, cma_x=64, cma_xy=16, lock_limit=2500, check_cycles=600)
    if p == 96:
        values.update(seed=5, check_cycles=300)
    values.update(changes)
    return TopSettings(**values)


def check_aligned(env, beats, offsets, log):
    """X and Y carry the same transmitted symbol in every lane of every beat."""
    _, flags, _ = output_streams(env, beats)
    assert offsets[0] == offsets[1], f"X aligned at transmitted symbol {offsets[0]}, Y at {offsets[1]}"
    apart = np.nonzero(flags[:, 0] != flags[:, 1])[0]
    assert len(apart) == 0, f"X and Y pilot flags differ at output symbol {apart[0]}"
    log.info("X and Y aligned in %d beats, %d pilots each", len(beats), int(flags[:, 0].sum()))


def step_shift(p):
    """One shift finer at P = 96, because an update sums the errors of P symbols."""
    return STEP_SHIFT + (p == 96)


async def check_build_latency(env, epochs, log):
    """BUILD names the FD equalizer, and the first commit and a commit after lock take the budgeted latency."""
    p = env.p
    build = await env.read(regs.BUILD)
    assert build & regs.BUILD_EQ_FD, f"BUILD 0x{build:08X} has no frequency-domain equalizer"
    first = epochs.latency(0)
    log.info("first commit: latency %d, per unit %s", first, epochs.unit_delays(0))
    check_unit_delays(p, epochs.unit_delays(0), eq_fd=True)
    assert first == regs.latency(p, True), f"latency of the first commit {first}, budget {regs.latency(p, True)}"
    assert first <= LATENCY_LIMIT, f"latency {first} above {LATENCY_LIMIT} cycles"
    await measure_latency(env, epochs, log)


async def fd_link(dut, s):
    """Bring-up from reset, the build checked, the latency of the first commit and after lock."""
    log = dut._log
    env, chan_out, epochs, _ = await bring_up(dut, s, log)
    await check_build_latency(env, epochs, log)
    env.epochs = epochs
    return env, chan_out


@cocotb.test()
async def test_top_fd_qpsk(dut):
    """DGD 2.5 symbols from reset: data, X/Y alignment and latency."""
    log = dut._log
    s = fd_settings(top_p(dut))
    env, chan_out = await fd_link(dut, s)

    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    offsets = check_qpsk_stream(env, chan_out, beats, s.spacing, log)
    check_aligned(env, beats, offsets, log)


async def checked_window(env, s, chan_out, epochs, commit_cycle, record_cycles, log):
    """The lock wait and checks of the recorded run, or record_cycles and the latency alone."""
    if record_cycles is not None:
        await env.clocks(record_cycles)
        await check_build_latency(env, epochs, log)
    else:
        while True:
            await env.clocks(s.poll)
            snap = await env.snapshot()
            log.info("cycle %d: timing lock %d, pilot lock %s, EQ state %d", env.cycle, snap["tl_lock"],
                     snap["pilot_lock"], snap[regs.SNAP_EQ] & 7)
            if locked_snapshot(snap):
                break
            assert env.cycle < commit_cycle + s.lock_limit, (
                f"no lock within {s.lock_limit} cycles: timing {snap['tl_lock']}, pilot {snap['pilot_lock']}, "
                f"EQ state {snap[regs.SNAP_EQ] & 7}")
        log.info("locked %d cycles after the commit", env.cycle - commit_cycle)
        await env.clocks(s.settle)
        await check_build_latency(env, epochs, log)
        start = len(env.collect())
        await env.clocks(s.check_cycles)
        beats = env.collect()[start:]
        check_aligned(env, beats, check_qpsk_stream(env, chan_out, beats, s.spacing, log), log)


async def recorded_link(dut, s, record_cycles=None):
    """Bring-up from reset with every unit boundary recorded, compared with the chain model at the end.

    With record_cycles the latency is checked after them, else the run goes on to lock and checks latency,
    data and X/Y alignment. A failed check is raised after the comparison.
    """
    log = dut._log
    p = top_p(dut)
    env = TopEnv(dut, p, seed=s.seed)
    env.eq_fd = True
    chan_out = channel.run(channel_config(p, s), s.blocks, seed=s.seed)
    rec = Recorder(dut)
    epochs = EpochProbe(env)
    await env.start()
    env.load(chan_out)
    commit_cycle = await program(env, s)

    failure = None
    try:
        await checked_window(env, s, chan_out, epochs, commit_cycle, record_cycles, log)
    except AssertionError as error:
        failure = error

    await stop_recording(dut, rec)
    log.info("recorded %d cycles, record saved to %s", len(rec), save_record(rec))
    front, back, got, want = compare(rec, p, log, eq_fd=True)
    assert got > 0, "no beat on the output"
    assert front is None, f"front half parts at {front[0]}, cycle {front[1]}: {front[2]}"
    assert back is None, f"back half parts at {back[0]}: {back[1]}"
    assert got == want, f"{got} beats from the RTL, {want} from the model"
    if failure is not None:
        raise failure


@cocotb.test()
async def test_top_fd_bittrue(dut):
    """The bring-up of test_top_fd_qpsk from reset, every unit boundary against the chain model."""
    p = top_p(dut)
    await recorded_link(dut, fd_settings(p, blocks=RECORD_CYCLES[p] + 1500), RECORD_CYCLES[p])


def tap_word(name, tap):
    return regs.FD_TAP_BASE + 4 * (("xx", "xy", "yx", "yy").index(name) * FD_TAPS + tap)


async def wait_pilot_lock(env, s, log):
    start = env.cycle
    while env.cycle < start + s.lock_limit:
        await env.clocks(s.poll)
        snap = await env.snapshot()
        log.info("cycle %d: timing lock %d, pilot lock %s", env.cycle, snap["tl_lock"], snap["pilot_lock"])
        if snap["tl_lock"] and all(snap["pilot_lock"]):
            return env.cycle - start
    raise AssertionError(f"no timing and pilot lock within {s.lock_limit} cycles of the tap writes")


async def frozen_skew(dut, skew):
    """Y taken `skew` symbols ahead of X by frozen taps, realigned by the pilot unit."""
    log = dut._log
    p = top_p(dut)

    # No DGD and no rotation, so the start spikes need no adaptation. The spike does no matched filtering,
    # so the SNR is raised to keep the window free of noise errors.
    s = fd_settings(p, seed=7, blocks=6000, dgd=0.0, rotation_deg=0.0, freq_offset=1e-4, snr_db=25.0,
                    lock_limit=4000)

    async def freeze(env, chan_out):
        await env.write(regs.FDEQ_CTRL, await env.read(regs.FDEQ_CTRL) | 1)

    env = TopEnv(dut, p, seed=s.seed)
    env.eq_fd = True
    chan_out = channel.run(channel_config(p, s), s.blocks, seed=s.seed)
    await env.start()
    env.load(chan_out)
    await freeze(env, chan_out)
    await program(env, s)
    await env.clocks(64)

    # The Y filter's spike moves from the centre tap 2 * skew taps back, so Y leaves skew symbols early
    moved = FD_CENTRE - 2 * skew
    await env.write(tap_word("yy", FD_CENTRE), 0)
    await env.write(tap_word("yy", moved), START_TAP << 16)
    await env.write(regs.CTRL, regs.TAP_SNAPSHOT)
    words = [await env.read(tap_word("yy", t)) for t in (moved, FD_CENTRE)]
    assert words == [START_TAP << 16, 0], f"Y taps {moved} and {FD_CENTRE} read {words} after the writes"
    took = await wait_pilot_lock(env, s, log)
    log.info("timing and pilot lock %d cycles after the tap writes", took)

    # The pilot grids found on the two inputs must lie skew symbols apart
    pilot = (await env.snapshot())[regs.SNAP_PILOT]
    offsets = (pilot >> 8) & 0xFF, (pilot >> 16) & 0xFF
    apart = (offsets[0] - offsets[1]) % s.spacing
    log.info("pilot offsets X %d, Y %d", *offsets)
    assert apart in (skew, s.spacing - skew), f"pilot offsets X {offsets[0]}, Y {offsets[1]} are not {skew} apart"
    await env.clocks(s.settle)

    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    offsets = check_qpsk_stream(env, chan_out, beats, s.spacing, log)
    check_aligned(env, beats, offsets, log)


@cocotb.test()
async def test_top_fd_skew(dut):
    """Y taken 12 symbols ahead of X by frozen taps, realigned by the pilot unit."""
    await frozen_skew(dut, SKEW)


@cocotb.test()
async def test_top_fd_skew_reach(dut):
    """Y taken 15 symbols ahead of X, the reach of the realignment."""
    await frozen_skew(dut, REACH)
