import dataclasses

import cocotb

from chan import channel
from tb import regs
from tb.scenario import TopSettings, channel_config, check_qpsk_stream, locked_snapshot, top_p
from tb.top_env import TopEnv
from test_top_bittrue import Recorder, compare, stop_recording

NOISY_SNR_DB = -3.0
CLEAR_SNR_DB = 16.0
NOISY_TIMEOUTS = 1.5  # noisy part in time-out periods, so at least one time-out falls inside it
NOISY_MIN = 1500  # ADC clocks
RELOCK_MARGIN = 4000  # cycles allowed after the second time-out following the clearing
POLL = 128


# STATUS WITHOUT WRITES
def pilot_locked(beat, p):
    return (beat.tuser >> (2 * p + 2)) & 3 == 3


def cpr_locked(status):
    return status & (regs.CPR_LOCK_X | regs.CPR_LOCK_Y) == regs.CPR_LOCK_X | regs.CPR_LOCK_Y


async def wait_output_lock(env, deadline, log):
    """Poll the output stream and STATUS, reads only, until pilot and CPR lock hold over two polls."""
    held = 0
    while env.cycle < deadline:
        first = len(env.collect())
        await env.clocks(POLL)
        beats = env.collect()[first:]
        status = await env.read(regs.STATUS)
        locked = bool(beats) and all(pilot_locked(b, env.p) for b in beats) and cpr_locked(status)
        held = held + 1 if locked else 0
        if held == 2:
            log.info("pilot and CPR lock held since cycle %d", env.cycle - 2 * POLL)
            return
    raise AssertionError(f"no pilot and CPR lock by cycle {deadline}")


# TESTS
@cocotb.test()
async def test_top_acq_noisy(dut):
    """From reset on a channel at -3 dB that clears to 16 dB: every loop locks with no register write."""
    log = dut._log
    p = top_p(dut)
    spacing = regs.reset_values(p)[0][regs.PILOT_CTRL][0] & 0x1FF
    s = TopSettings(seed=61, cd_t2=0.0, snr_db=CLEAR_SNR_DB, spacing=spacing)
    env = TopEnv(dut, p, seed=s.seed)
    rec = Recorder(dut)
    await env.start()

    # The reset time-out sets the length of the noisy part, which must hold a time-out
    timeout = await env.read(regs.TL_ACQ) & 0xFFFF
    noisy = max(int(NOISY_TIMEOUTS * timeout), NOISY_MIN)
    deadline = noisy + 2 * timeout + RELOCK_MARGIN
    log.info("TL_ACQ.TIMEOUT %d blocks, %d noisy clocks at %.1f dB, then %.1f dB", timeout, noisy, NOISY_SNR_DB,
             CLEAR_SNR_DB)
    cfg = dataclasses.replace(channel_config(p, s), acq_snr_db=NOISY_SNR_DB, acq_blocks=noisy)
    chan_out = channel.run(cfg, deadline + 2000, seed=s.seed)
    start = env.cycle
    env.load(chan_out)

    await wait_output_lock(env, start + deadline, log)
    log.info("locked %d cycles after the signal cleared", env.cycle - start - noisy)
    first = len(env.collect())
    await env.clocks(s.check_cycles)
    check_qpsk_stream(env, chan_out, env.collect()[first:], s.spacing, log)

    # A snapshot command once the data is checked, the first write since reset
    snap = await env.snapshot()
    restarts = (await env.read(regs.SNAP_EVENTS) >> 24) & 0xFF
    log.info("timing lock %d, EQ state %d, pilot lock %s, acquisition time-outs %d", snap["tl_lock"],
             snap[regs.SNAP_EQ] & 7, snap["pilot_lock"], restarts)
    assert locked_snapshot(snap), "timing, pilot or equalizer not locked in the snapshot"
    assert cpr_locked(await env.read(regs.STATUS)), "CPR lock not held after the data check"
    if timeout:
        assert restarts >= 1, "no acquisition time-out counted though the noise outlasted the time-out"

    # the whole run, time-outs included, against the chain model
    await stop_recording(dut, rec)
    front, back, got, want = compare(rec, p, log)
    assert front is None, f"front half parts at {front[0]}, cycle {front[1]}: {front[2]}"
    assert back is None, f"back half parts at {back[0]}: {back[1]}"
    assert got == want, f"{got} beats from the RTL, {want} from the model"
