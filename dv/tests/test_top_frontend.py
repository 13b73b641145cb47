import dataclasses

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan import channel
from model.fe import fractional_taps
from tb import regs
from tb.bus import unpack_cplx
from tb.monitor import snr_code
from tb.scenario import TopSettings, bring_up, channel_config, check_qpsk_stream, measure_latency, top_p
from tb.top_env import pack_lane_blocks, LANES
from test_top_reset import relock_to_data

SKEW = (0.3, -0.4, 0.45, -0.25)  # lane delay in ADC samples
IQ_GAIN = (1.1, 0.92)
IQ_PHASE = (0.12, -0.08)  # radians
LOS_START = 3000  # channel block where the signal goes
LOS_BLOCKS = 200
# Monitor accuracy on an established link, from the interface specification (QPSK)
MONITOR_SETTLE = 1000  # cycles after the link is up
SNR_BELOW_DB = 2.5  # SNAP_SNR against Es/N0
SNR_ABOVE_DB = 0.75
SNR_MARGIN_DB = 0.75  # SNAP_SNR against the decision-point SNR R
SNR_WINDOW = 64  # pilot-unit blocks before the snapshot over which R is fitted
SYM_W = 12
OFFSET_BOUND = 0.003  # cycles per symbol
PPM_BOUND = 10.0
# Loss interrupts
IRQ_PILOT_LOSS = 1 << 1  # IRQ_STATUS and IRQ_ENABLE bits of the register document
IRQ_TL_LOSS = 1 << 2
IRQ_ALL = 0x1F
ARM_WAIT = 200  # cycles after the settle; the pilot-loss source arms after 255 cycles of DD-LMS with lock held
PILOT_FALL_LIMIT = 800  # cycles allowed from the last pilot to both tuser lock bits low
CPR_FALL_WAIT = 64  # carrier lock falls 35 or 36 cycles after the pilot search leaves lock
QUIET_BLOCKS = 120
LOS_WAIT = 80  # cycles from the first quiet block; LOS rises 25 cycles after it at the reset hold of 16


def halves(word):
    return [word & 0xFFFF, word >> 16]


def signed16(v):
    return v - (1 << 16) if v >> 15 else v


class PilotTap:
    """Valid pilot-unit output blocks, numbered from reset as the beats they become."""

    def __init__(self, env):
        self.env = env
        self.count = 0
        self.blocks = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            side = dut.pl_side.value
            if not side.is_resolvable or not (int(side) >> 1) & 1:
                continue
            self.blocks.append((self.count, int(dut.pl_x.value), int(dut.pl_y.value)))
            self.blocks = self.blocks[-SNR_WINDOW:]
            self.count += 1


def decision_snr_db(blocks, chan_out, offsets, first_beat, p):
    """R per polarization over the tapped blocks, with one least-squares complex gain against the sent symbols.

    offsets are the sent symbol indices of the first output symbol of beat first_beat.
    """
    result = []
    for pol in range(2):
        got, sent = [], []
        for number, word_x, word_y in blocks:
            re, im = unpack_cplx((word_x, word_y)[pol], SYM_W, p)
            got.append(np.asarray(re) + 1j * np.asarray(im))
            first = offsets[pol] + (number - first_beat) * p
            sent.append(chan_out.sym[pol, first:first + p])
        z, x = np.concatenate(got), np.concatenate(sent)
        gain = np.vdot(x, z) / np.vdot(x, x)
        error = z - gain * x
        result.append(10 * np.log10(abs(gain) ** 2 * np.mean(abs(x) ** 2) / np.mean(abs(error) ** 2)))
    return result


class IrqProbe:
    """Cycles in which irq_o rises."""

    def __init__(self, env):
        self.env = env
        self.rises = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        last = 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            value = int(dut.irq_o.value) if dut.irq_o.value.is_resolvable else 0
            if value and not last:
                self.rises.append(self.env.cycle)
            last = value


async def read_status(env):
    await env.write(regs.CTRL, regs.SNAPSHOT)
    names = ("SNAP_FE_AGC", "SNAP_FE", "SNAP_TL_FREQ", "SNAP_FOE", "SNAP_NOISE", "SNAP_SIGNAL", "SNAP_SNR",
             "SNAP_EVENTS", "SNAP_FE_POWER")
    return {name: await env.read(getattr(regs, name)) for name in names}


@cocotb.test()
async def test_top_frontend(dut):
    """Fractional lane skew and IQ imbalance at the top, monitor readings, and a loss of signal mid-traffic."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=51, blocks=LOS_START + LOS_BLOCKS + 5000, snr_db=16.0)
    chan_cfg = channel_config(p, s)
    chan_cfg.skew = SKEW
    chan_cfg.iq_gain = IQ_GAIN
    chan_cfg.iq_phase = IQ_PHASE
    state = {}

    async def setup(env, chan_out):
        quiet = np.random.default_rng(5).integers(-1, 2, (LOS_BLOCKS, 2 * p))
        silent = pack_lane_blocks(quiet)
        for k in range(LOS_BLOCKS):
            env.blocks[LOS_START + k] = tuple(silent[k] for _ in LANES)
        state["load_cycle"] = env.cycle - env.block_index
        for addr, skew in zip((regs.FE_FRAC_XI, regs.FE_FRAC_XQ, regs.FE_FRAC_YI, regs.FE_FRAC_YQ), SKEW):
            taps = fractional_taps(skew)
            await env.write(addr, sum((t & 0xFF) << (8 * k) for k, t in enumerate(taps)))
        ctrl = await env.read(regs.FE_CTRL)
        await env.write(regs.FE_CTRL, ctrl | 1 << 16 | 1 << 20)
        await env.write(regs.IRQ_ENABLE, 1 << 3)
        state["tap"] = PilotTap(env)

    env, chan_out, epochs, _ = await bring_up(dut, s, log, chan_cfg=chan_cfg, setup=setup)
    linked = env.cycle - s.settle
    irq = IrqProbe(env)
    locked_latency = await measure_latency(env, epochs, log)

    # skew and IQ imbalance removed well enough for error-free decisions at 16 dB
    await env.clocks(max(linked + MONITOR_SETTLE - s.check_cycles - env.cycle, 0))
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    offsets = check_qpsk_stream(env, chan_out, env.collect()[start:], s.spacing, log)

    # monitor against the channel and against the decision-point SNR of the blocks just before
    blocks = list(state["tap"].blocks)
    snap = await read_status(env)
    ratio = decision_snr_db(blocks, chan_out, offsets, start, p)
    signal, noise, snr = halves(snap["SNAP_SIGNAL"]), halves(snap["SNAP_NOISE"]), snap["SNAP_SNR"]
    for pol in range(2):
        code = (snr >> (8 * pol)) & 0xFF
        assert code == snr_code(signal[pol], noise[pol]), \
            f"SNR code {code} of polarization {pol} does not follow signal {signal[pol]} and noise {noise[pol]}"
        r_db = ratio[pol]
        log.info("polarization %d: SNR %.2f dB, R %.2f dB, channel %.1f dB", pol, code / 4, r_db, s.snr_db)
        low, high = r_db - SNR_MARGIN_DB, 10 * np.log10(1 + 10 ** (r_db / 10)) + SNR_MARGIN_DB
        assert low <= code / 4 <= high, f"SNR reading {code / 4} dB outside {low:.2f} to {high:.2f} dB from R"
        assert s.snr_db - SNR_BELOW_DB <= code / 4 <= s.snr_db + SNR_ABOVE_DB, \
            f"SNR reading {code / 4} dB, channel {s.snr_db} dB"
    offset = signed16(snap["SNAP_FOE"] & 0xFFFF) / 65536
    ppm = snap["SNAP_TL_FREQ"] / 256 / 2 ** 24 * 1e6
    log.info("offset %.5f (channel %.5f) cycles per symbol, rate %.1f ppm (channel %.1f)", offset, s.freq_offset,
             ppm, s.ppm)
    assert abs(offset - s.freq_offset) <= OFFSET_BOUND, f"offset reading {offset:.5f}"
    assert abs(ppm - s.ppm) <= PPM_BOUND, f"timing-loop reading {ppm:.1f} ppm"

    # loss of signal: wait for the quiet blocks
    gone = state["load_cycle"] + LOS_START
    assert env.cycle < gone - 200, f"lock took too long to reach the loss of signal at cycle {gone}"
    await env.clocks(gone + 40 - env.cycle)
    during = await read_status(env)
    status = await env.read(regs.STATUS)
    assert status & regs.LOS, "STATUS.LOS low during the loss of signal"
    assert during["SNAP_FE"] & 1, "SNAP_FE.LOS low during the loss of signal"
    assert await env.read(regs.IRQ_STATUS) & 1 << 3, "IRQ_STATUS.LOS not set"
    rise = [c for c in irq.rises if c >= gone]
    expected = gone + 15 + 10
    assert rise and expected - 1 <= rise[0] <= expected + 4, f"irq_o rose at {rise[:1]}, LOS expected near {expected}"
    await env.clocks(100)
    later = await read_status(env)
    assert later["SNAP_FE_AGC"] == during["SNAP_FE_AGC"], "AGC gains moved during the loss of signal"

    # signal back: LOS clears, the loops acquire again on their own, data and latency as before
    back = gone + LOS_BLOCKS
    await env.clocks(back + 40 - env.cycle)
    assert not await env.read(regs.STATUS) & regs.LOS, "STATUS.LOS still high after the signal returned"
    await env.write(regs.IRQ_STATUS, 1 << 3)
    await relock_to_data(env, chan_out, s, log)
    events = (await read_status(env))["SNAP_EVENTS"]
    assert events & 0xFF == 1, f"SNAP_EVENTS counts {events & 0xFF} LOS entries"
    assert await measure_latency(env, epochs, log) == locked_latency, "latency changed across the loss of signal"


# LOSS INTERRUPTS
def event_counts(snap):
    events, cpr = snap[regs.SNAP_EVENTS], snap[regs.SNAP_CPR_LOCK]
    return {"los": events & 0xFF, "tl": events >> 8 & 0xFF, "pilot": events >> 16 & 0xFF, "cpr": cpr >> 8 & 0xFF}


async def loss_snapshot(env):
    snap = await env.snapshot()
    snap[regs.SNAP_EVENTS] = await env.read(regs.SNAP_EVENTS)
    snap[regs.SNAP_CPR_LOCK] = await env.read(regs.SNAP_CPR_LOCK)
    snap["counts"] = event_counts(snap)
    return snap


async def wait_pilot_falls(env, first_beat, limit):
    """First beat from first_beat on whose tuser pilot lock bit is low, per polarization."""
    shift = 2 * env.p + 2
    start = env.cycle
    fell = [None, None]
    while None in fell:
        assert env.cycle < start + limit, f"pilot lock bits still high {limit} cycles after the pilots ended: {fell}"
        await env.clocks(8)
        beats = env.collect()
        for index in range(first_beat, len(beats)):
            for pol in range(2):
                if fell[pol] is None and not beats[index].tuser >> (shift + pol) & 1:
                    fell[pol] = index
    return fell


@cocotb.test()
async def test_top_loss_interrupts(dut):
    """The far end stops sending pilots, then the signal goes: PILOT_LOSS, CPR_LOSS and TL_LOSS with their counts."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=53, cd_t2=0.0, blocks=4000, snr_db=16.0)
    cfg = channel_config(p, s)
    chan_out = channel.run(cfg, s.blocks, seed=s.seed)
    # The same seed draws the same bits, noise and phases, so only the pilot symbols change
    no_pilots = channel.run(dataclasses.replace(cfg, spacing=None), s.blocks, seed=s.seed)
    assert not no_pilots.pilot.any(), "the channel still sends pilots"

    async def setup(env, _):
        await env.write(regs.IRQ_ENABLE, IRQ_PILOT_LOSS | IRQ_TL_LOSS)

    env, _, _, _ = await bring_up(dut, s, log, chan_out=chan_out, setup=setup)
    await env.clocks(ARM_WAIT)
    before = await loss_snapshot(env)
    status = await env.read(regs.STATUS)
    assert before["tl_lock"] and all(before["pilot_lock"]), "timing or pilot lock lost before the pilots end"
    assert status & (regs.CPR_LOCK_X | regs.CPR_LOCK_Y) == regs.CPR_LOCK_X | regs.CPR_LOCK_Y, \
        f"carrier lock not held before the pilots end (STATUS 0x{status:02X})"
    await env.write(regs.IRQ_STATUS, IRQ_ALL)
    assert await env.sample(dut.irq_o) == 0, "irq_o high after every status bit was cleared"

    # PILOTS END
    first = env.block_index + 4
    packed = list(zip(*[pack_lane_blocks(no_pilots.lanes[lane]) for lane in LANES]))
    env.blocks[first:] = packed[first:]
    first_beat = len(env.collect())
    fell = await wait_pilot_falls(env, first_beat, PILOT_FALL_LIMIT)
    await env.clocks(CPR_FALL_WAIT)
    after = await loss_snapshot(env)
    irq_status = await env.read(regs.IRQ_STATUS)
    irq_line = await env.sample(dut.irq_o)
    log.info("pilot lock low from beats %s, IRQ_STATUS 0x%02X, irq_o %d, counts %s to %s", fell, irq_status,
             irq_line, before["counts"], after["counts"])
    assert irq_status & IRQ_PILOT_LOSS, f"IRQ_STATUS.PILOT_LOSS not set after both pilot locks fell ({irq_status:#04x})"
    assert after["counts"]["pilot"] == before["counts"]["pilot"] + 2, \
        f"pilot-lock losses {before['counts']['pilot']} to {after['counts']['pilot']} for two falls"
    assert irq_status & regs.IRQ_CPR_LOSS, "IRQ_STATUS.CPR_LOSS not set when pilot lock fell under carrier lock"
    assert after["counts"]["cpr"] >= before["counts"]["cpr"] + 2, \
        f"carrier-lock losses {before['counts']['cpr']} to {after['counts']['cpr']}"
    assert after["tl_lock"] and not irq_status & IRQ_TL_LOSS, "timing lock lost when only the pilots ended"
    assert after["counts"]["tl"] == before["counts"]["tl"], "timing-lock loss counted when only the pilots ended"
    assert irq_line == 1, "irq_o low with PILOT_LOSS set and enabled"

    # SIGNAL GOES
    await env.write(regs.IRQ_STATUS, IRQ_ALL)
    quiet = pack_lane_blocks(np.random.default_rng(7).integers(-1, 2, (QUIET_BLOCKS, 2 * p)))
    gone = env.block_index + 4
    for k in range(QUIET_BLOCKS):
        env.blocks[gone + k] = tuple(quiet[k] for _ in LANES)
    await env.clocks(gone - env.block_index + LOS_WAIT)
    status = await env.read(regs.STATUS)
    irq_status = await env.read(regs.IRQ_STATUS)
    lost = await loss_snapshot(env)
    log.info("STATUS 0x%02X, IRQ_STATUS 0x%02X, counts %s", status, irq_status, lost["counts"])
    assert status & regs.LOS, "STATUS.LOS low in the quiet blocks"
    assert irq_status & regs.IRQ_LOS, "IRQ_STATUS.LOS not set"
    assert irq_status & IRQ_TL_LOSS, \
        f"IRQ_STATUS.TL_LOSS not set when LOS restarted a locked timing loop ({irq_status:#04x})"
    assert not lost["tl_lock"], "timing lock still reported during LOS"
    assert lost["counts"]["tl"] == after["counts"]["tl"] + 1, \
        f"timing-lock losses {after['counts']['tl']} to {lost['counts']['tl']} for one loss"
    assert lost["counts"]["los"] == after["counts"]["los"] + 1, "LOS entry not counted"
    assert await env.sample(dut.irq_o) == 1, "irq_o low with TL_LOSS set and enabled"
