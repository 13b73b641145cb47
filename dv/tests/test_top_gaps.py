import numpy as np

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from chan import channel
from model.demap import fifo_cycles
from tb import regs
from tb.scenario import (TopSettings, bring_up, check_qpsk_stream, cover_idle, cover_stall, export_coverage,
                         measure_latency, output_streams, program, top_p)
from tb.top_env import LAT_DEMAP
from test_top_reset import relock_to_data

FIFO_STAGE = LAT_DEMAP - 2  # demapper input to the FIFO write stage
RESET_CYCLES = 5
LANDING_TRIES = 6
SKIP_NETS = ("ip_skip", "interp_skip", "skip")


class CycleProbe:
    """Per-cycle EB input and output, demapper input and output handshake, from the first cycle out of reset."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.skip = next((getattr(dut, name) for name in SKIP_NETS if hasattr(dut, name)), None)
        self.rows = {name: [] for name in ("cycle", "ip_valid", "ip_epoch", "ip_skip", "eb_valid", "eb_epoch",
                                           "pl_valid", "tvalid", "tready")}
        cocotb.start_soon(self._run())

    @staticmethod
    def _side(handle):
        value = handle.value
        if not value.is_resolvable:
            return 0, 0
        word = int(value)
        return (word >> 1) & 1, word & 1

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_n.value):
                for row in self.rows.values():
                    row.clear()
                continue
            ip_valid, ip_epoch = self._side(dut.ip_side)
            eb_valid, eb_epoch = self._side(dut.eb_side)
            pl_valid, _ = self._side(dut.pl_side)
            skip = self.skip.value if self.skip is not None else None
            row = self.rows
            row["cycle"].append(self.env.cycle)
            row["ip_valid"].append(ip_valid)
            row["ip_epoch"].append(ip_epoch)
            row["ip_skip"].append(int(skip) if skip is not None and skip.is_resolvable else 0)
            row["eb_valid"].append(eb_valid)
            row["eb_epoch"].append(eb_epoch)
            row["pl_valid"].append(pl_valid)
            row["tvalid"].append(int(dut.m_axis_tvalid_o.value))
            row["tready"].append(int(dut.m_axis_tready_i.value))

    def index(self, cycle):
        return int(np.searchsorted(self.rows["cycle"], cycle))

    def array(self, name):
        return np.asarray(self.rows[name])


# OUTPUT STALLS
async def stall(env, length):
    env.sink.pause = True
    await env.clocks(length)
    env.sink.pause = False


async def short_stalls_across_idle(env, chan_out, valid, s, log):
    """Stall bursts of 1 and 2 cycles in a window that holds an EB idle; the output equals the sent bits."""
    p = env.p
    idle_period = int(2 * p / (2 * p * s.ppm * 1e-6))
    window = idle_period + idle_period // 4
    start_beats = len(env.collect())
    start = env.cycle
    idles_before = valid.idles()
    for at, length in ((window // 5, 1), (2 * window // 5, 2), (3 * window // 5, 1), (4 * window // 5, 2)):
        await env.clocks(start + at - env.cycle)
        await stall(env, length)
        cover_stall(length)
    await env.clocks(start + window - env.cycle)
    beats = env.collect()[start_beats:]
    idles = valid.idles() - idles_before
    log.info("compared window of %d cycles: %d beats, %d EB idles", window, len(beats), idles)
    assert idles > 0, "no EB idle inside the compared window"
    cover_idle(True)
    check_qpsk_stream(env, chan_out, beats, s.spacing, log)


async def drop_burst(env, probe, chan_out, s, log, length=20):
    """A stall longer than the FIFO: the lost beats are those the FIFO model drops, and the rest is unbroken."""
    p = env.p
    await env.clocks(64)
    drops_before = (await env.snapshot())[regs.SNAP_DROP]
    await env.write(regs.IRQ_STATUS, 0xF)
    first_beat = len(env.collect())
    begin = env.cycle
    await stall(env, length)
    await env.clocks(64)
    end = env.cycle
    beats = env.collect()[first_beat:]
    drops = (await env.snapshot())[regs.SNAP_DROP] - drops_before

    # FIFO model on the recorded demapper input and tready. It starts in the cycle before one with
    # tvalid low, where the FIFO is known to be empty.
    cycles = probe.array("cycle")
    upto = probe.index(end)
    tvalid_seen = probe.array("tvalid")[:upto].astype(bool)
    quiet = np.flatnonzero(~tvalid_seen[:probe.index(begin)])
    quiet = quiet[quiet >= FIFO_STAGE + 1]
    assert quiet.size, "no cycle with an empty output register before the stall"
    first = int(quiet[-1]) - 1
    pl_valid = probe.array("pl_valid").astype(bool)
    in_fifo = pl_valid[first - FIFO_STAGE:upto - FIFO_STAGE]
    tready = probe.array("tready")[first:upto].astype(bool)
    written, drop_cycles, tvalid = fifo_cycles(in_fifo, tready)
    span = cycles[first + 1:upto]
    model_handshakes = span[(np.asarray(tvalid, dtype=bool) & tready)[1:]]
    seen = span[(tvalid_seen[first:upto] & tready)[1:]]
    assert np.array_equal(model_handshakes, seen), "accepted beats differ from the FIFO model"
    lost = [int(cycles[first + c]) for c in drop_cycles]
    assert len(lost) == drops, f"drop counter rose by {drops}, the FIFO model drops {len(lost)}"

    # Data: the beats on either side of the gap follow the sent stream, and the gap is the dropped blocks
    llr, flags, fmt = output_streams(env, beats)
    hard = (llr[:, :, :2] < 0).astype(np.int64).reshape(len(beats), p, 2, 2)
    positions = []
    for pol in range(2):
        sent = chan_out.bits[pol][:, :2]
        codes = (sent[:, 0] | sent[:, 1] << 1)
        windows = np.lib.stride_tricks.sliding_window_view(codes, p)
        starts = []
        for beat in range(len(beats)):
            out = hard[beat, :, pol, 0] | hard[beat, :, pol, 1] << 1
            low = 0 if not starts else starts[-1] + p
            high = len(windows) if not starts else min(len(windows), low + 64 * p)
            hits = low + np.nonzero((windows[low:high] == out).all(axis=1))[0]
            assert len(hits) >= 1, f"beat {beat} of polarization {pol} is not in the sent stream"
            starts.append(int(hits[0]))
        positions.append(np.asarray(starts))
    assert np.array_equal(positions[0], positions[1]), "X and Y beats come from different blocks"
    steps = np.diff(positions[0]) // p
    assert np.all(np.diff(positions[0]) % p == 0), "beats are not whole blocks apart"
    gaps = np.flatnonzero(steps != 1)
    assert np.all(steps >= 1), "a beat is repeated or out of order"
    missing = int((steps - 1).sum())
    log.info("stall of %d cycles: %d beats dropped (counter), %d blocks missing from the stream, gap after beat %s",
             length, drops, missing, gaps.tolist())
    assert missing == drops, f"{missing} blocks missing from the output, drop counter {drops}"
    assert len(gaps) <= 1, "the lost beats are not one run"
    status = await env.read(regs.IRQ_STATUS)
    assert status & 1, "DROP interrupt status not set"
    await env.write(regs.IRQ_STATUS, 1)


# COMMIT ON AN EB IDLE
async def apb_write_at(env, addr, data):
    """APB write driven from falling edges; returns the cycle of its access phase."""
    dut = env.dut
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = 1
    dut.paddr_i.value = addr
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF
    await FallingEdge(dut.clk_i)
    dut.penable_i.value = 1
    access = env.cycle
    await ReadOnly()
    ok = int(dut.pready_o.value) and not int(dut.pslverr_o.value)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    assert ok, "timed write refused"
    return access


def skips_since_idle(probe):
    """Cycles of the EB input skip blocks since the block written in the last idle decision cycle."""
    eb_valid = probe.array("eb_valid")
    idles = np.flatnonzero(eb_valid[1:] == 0) + 1
    emitted = np.flatnonzero(eb_valid)
    idles = idles[idles > emitted[0]] if emitted.size else idles[:0]
    if idles.size == 0:
        return None, None
    decision = idles[-1] - 1
    skip = probe.array("ip_skip")
    valid = probe.array("ip_valid")
    skips = decision + np.flatnonzero(skip[decision:] & valid[decision:])
    return decision, skips


async def commit_on_idle(env, probe, epochs, log):
    """Commit with a bank swap so that the first new-epoch block at the EB output directly follows an idle."""
    p = env.p
    assert probe.skip is not None, f"no interpolator skip net ({', '.join(SKIP_NETS)}) at the top"
    ip_delay = epochs.changes["interp"][-1] - epochs.changes["in"][-1]
    write_to_in = 1
    for attempt in range(LANDING_TRIES):
        # wait for a fresh idle, then follow the skips up to the one that will cause the next idle
        seen = probe.rows["eb_valid"].count(0)
        while probe.rows["eb_valid"].count(0) == seen:
            await env.clocks(16)
        while True:
            await RisingEdge(env.dut.clk_i)
            decision, skips = skips_since_idle(probe)
            if skips is None or len(skips) < 8:
                continue
            recent = skips[-8:]
            period = float(np.polyfit(np.arange(len(recent)), recent, 1)[0])
            left = 2 * p - len(skips)
            target = probe.rows["cycle"][int(skips[-1])] + left * period
            write_at = int(round(target)) - ip_delay - write_to_in
            if write_at - env.cycle <= 40:
                break
        if write_at - env.cycle < 3:
            continue
        while env.cycle < write_at - 1:
            await RisingEdge(env.dut.clk_i)
        await FallingEdge(env.dut.clk_i)
        access = await apb_write_at(env, regs.CTRL, regs.COMMIT | regs.SWAP)
        await env.clocks(ip_delay + 80)

        # where did the epoch change land at the EB input and output
        in_change = epochs.changes["in"][-1]
        write_to_in = in_change - access
        ip_epoch = probe.array("ip_epoch")
        eb_epoch = probe.array("eb_epoch")
        eb_valid = probe.array("eb_valid")
        first_ip = probe.index(epochs.changes["interp"][-1])
        new = ip_epoch[first_ip]
        after = np.flatnonzero(eb_valid[first_ip:] & (eb_epoch[first_ip:] == new))
        first_eb = first_ip + int(after[0])
        landed = eb_valid[first_eb - 1] == 0
        log.info("try %d: write in cycle %d, epoch in at %d, interpolator at %d, EB first new block at %d, "
                 "idle before it: %s", attempt, access, in_change, probe.rows["cycle"][first_ip],
                 probe.rows["cycle"][first_eb], bool(landed))
        while await env.read(regs.STATUS) & (regs.COMMIT_PENDING | regs.SWAP_PENDING):
            await env.clocks(8)
        if landed:
            return attempt
    raise AssertionError(f"no commit landed on an EB idle in {LANDING_TRIES} tries")


async def reset_and_restart(env, chan_out, s, log):
    """Reset in mid-traffic, an access in the first cycle after it, then program, relock and compare data."""
    dut = env.dut
    p = env.p
    await env.reset_in_traffic(RESET_CYCLES + 2)
    await env.falling_until(lambda: int(dut.rst_n.value) == 1)
    await env.first_access(regs.STATUS, 0)
    assert await env.read(regs.CD_CTRL) == 1, "CD bypass not restored by the reset"
    for k in (0, 1, regs.frame_len(p) // 2, regs.frame_len(p) - 1):
        assert await env.read(regs.COEF_BASE + 4 * k) == 0, f"coefficient {k} of the inactive bank survived the reset"
    await program(env, s)
    await relock_to_data(env, chan_out, s, log)


# TEST
@cocotb.test()
async def test_top_gaps(dut):
    """Stall bursts across an EB idle, a commit with swap on an EB idle, the drop path, mode change and reset."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=31, blocks=24000, ppm=500.0, snr_db=None)
    env, chan_out, epochs, valid = await bring_up(dut, s, log)
    probe = CycleProbe(env)
    locked_latency = await measure_latency(env, epochs, log)

    # mode change and back, latency unchanged
    await env.write(regs.MODE, 1)
    await env.commit()
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed with the mode"
    await env.write(regs.MODE, 0)
    await env.commit()

    # commit and bank swap on an EB idle, both banks holding the same set
    assert await env.read(regs.STATUS) & regs.ACTIVE_BANK, "the dispersion set is not in bank 1"
    await env.load_coefficients(channel.full_band_cd_coefficients(s.cd_t2, p, ppm=s.ppm))
    first = len(env.collect())
    tries = await commit_on_idle(env, probe, epochs, log)
    assert not await env.read(regs.STATUS) & regs.ACTIVE_BANK, "bank select did not follow the swap"
    await env.clocks(400)
    check_qpsk_stream(env, chan_out, env.collect()[first:], s.spacing, log)
    log.info("commit with swap landed on an EB idle after %d tries", tries + 1)
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed with the swap"

    # Short stalls with an EB idle in the compared window, then a stall that drops beats. The beats
    # they hold back leave only on EB idles, so no latency is measured until the reset empties the FIFO.
    await short_stalls_across_idle(env, chan_out, valid, s, log)
    await drop_burst(env, probe, chan_out, s, log)

    # reset in mid-traffic with the dispersion set in use
    await reset_and_restart(env, chan_out, s, log)
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed across the reset"
    export_coverage("top_gaps")
