import json
import os

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan import channel
from tb import regs
from tb.bus import unpack_cplx
from tb.check import find_alignment
from tb.scenario import check_qpsk_stream, locked_snapshot, top_p
from tb.top_env import TopEnv, field_bit
from test_top_fd import check_aligned
from test_top_offset import signed16

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases", "xy_reach.json")
SPACING = 64
REACH = 7  # symbols, the X/Y realignment of the 15-tap builds
TAPS = 15
FILTERS = ("xx", "xy", "yx", "yy")
SYM_W = 12
POLL = 128
SETTLE = 128
TAP_BLOCKS = 40  # pilot-unit input blocks kept for the lag measurement


def load_case(name):
    with open(CASES, encoding="utf-8") as handle:
        return json.load(handle)["cases"][name]


def channel_config(p, seed, skew, ppm=None):
    """DP-QPSK at 20 dB with DC, lane skew and a random rotation, offset and rate drawn from the seed."""
    rng = np.random.default_rng(1000 + seed)
    offset, drawn = float(rng.uniform(-0.01, 0.01)), float(rng.uniform(100.0, 500.0))
    return channel.ChannelConfig(
        p=p, mod="qpsk", spacing=SPACING, rotation="random", freq_offset=offset, linewidth_t=2e-6,
        ppm=drawn if ppm is None else ppm, snr_db=20.0, adc_rms=45.5,
        dc=tuple(float(v) for v in rng.uniform(-12.0, 12.0, 4)), skew=tuple(float(s) for s in skew))


def deskew_word(skew):
    """FE_DESKEW that delays every lane to the largest skew."""
    top = max(skew)
    return sum((top - s) << (8 * lane) for lane, s in enumerate(skew))


class InputTap:
    """The last valid blocks at the pilot unit's input, while armed."""

    def __init__(self, env):
        self.env = env
        self.armed = False
        self.blocks = []
        self.valid_bit = field_bit("sym_side_t", "valid")
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not self.armed:
                continue
            await ReadOnly()
            side = dut.cpr_side.value
            if not side.is_resolvable or not (int(side) >> self.valid_bit) & 1:
                continue
            self.blocks.append((int(dut.cpr_x.value), int(dut.cpr_y.value)))
            self.blocks = self.blocks[-TAP_BLOCKS:]


# LAG AT THE PILOT UNIT INPUT
def quadrants(re, im):
    negative_re, negative_im = np.asarray(re) < 0, np.asarray(im) < 0
    return 2 * negative_im + (negative_re ^ negative_im)


def steps(q):
    """Quarter turns from each symbol to the next, blind to a constant rotation."""
    return (np.diff(q) % 4).astype(np.int64)


def input_positions(blocks, chan_out, p):
    """Transmitted index of the first tapped symbol of each input, whichever tributary it carries."""
    sent = [steps(quadrants(1 - 2 * chan_out.bits[trib][:, 0], 1 - 2 * chan_out.bits[trib][:, 1]))
            for trib in range(2)]
    positions = []
    for pol in range(2):
        parts = [unpack_cplx(words[pol], SYM_W, p) for words in blocks]
        re = np.concatenate([part[0] for part in parts])
        im = np.concatenate([part[1] for part in parts])
        got = steps(quadrants(re, im))
        hits = [(trib, at) for trib in range(2) for at in find_alignment(got, sent[trib])]
        assert len(hits) == 1, f"pilot-unit input {pol}: {len(hits)} alignments with the transmitted streams"
        positions.append(hits[0][1])
    return positions


# TAPS
async def main_taps(env):
    """Filter and index of the largest tap feeding each output, such as "xy 4"."""
    await env.write(regs.CTRL, regs.TAP_SNAPSHOT)
    size = []
    for filt in range(4):
        words = [await env.read(regs.TAP_BASE + 4 * (filt * TAPS + t)) for t in range(TAPS)]
        size.append([abs(complex(signed16(w >> 16), signed16(w & 0xFFFF))) for w in words])
    peaks = []
    for names in (("xx", "xy"), ("yx", "yy")):
        rows = [size[FILTERS.index(name)] for name in names]
        filt, tap = np.unravel_index(int(np.argmax(rows)), (2, TAPS))
        peaks.append(f"{names[filt]} {tap}")
    return peaks


# RUN
async def run_case(dut, seed, skew, lock_limit, check_cycles, least_lag=0, ppm=None, acq_log2=None, mu_cma=None):
    """Reset values but for TL_CTRL.ACQ_LOG2 and EQ_CTRL.MU_CMA_SHIFT when given, FE_DESKEW, then a commit and a
    relock in one write; the window after lock is checked."""
    log = dut._log
    p = top_p(dut)
    cfg = channel_config(p, seed, skew, ppm)
    blocks = lock_limit + SETTLE + check_cycles + 600
    chan_out = channel.run(cfg, blocks, seed=seed)
    log.info("seed %d: offset %.5f/T, %.1f ppm, DC %s, lane skew %s", seed, cfg.freq_offset, cfg.ppm,
             np.round(cfg.dc, 1).tolist(), list(skew))

    env = TopEnv(dut, p, seed=seed)
    tap = InputTap(env)
    await env.start()
    env.load(chan_out)
    if acq_log2 is not None:
        await env.write(regs.TL_CTRL, (await env.read(regs.TL_CTRL) & ~0xF0) | acq_log2 << 4)
    if mu_cma is not None:
        await env.write(regs.EQ_CTRL, (await env.read(regs.EQ_CTRL) & ~0x1F00) | mu_cma << 8)
    await env.write(regs.FE_DESKEW, deskew_word(skew))
    await env.write(regs.CTRL, regs.COMMIT | regs.RELOCK)
    written = env.cycle

    while True:
        await env.clocks(POLL)
        snap = await env.snapshot()
        if locked_snapshot(snap):
            break
        if env.cycle >= written + lock_limit:
            peaks = await main_taps(env)
            raise AssertionError(f"no lock within {lock_limit} cycles: timing {snap['tl_lock']}, pilot "
                                 f"{snap['pilot_lock']}, EQ state {snap[regs.SNAP_EQ] & 7}, largest taps {peaks[0]} "
                                 f"(X) and {peaks[1]} (Y)")
    log.info("locked %d cycles after the write", env.cycle - written)
    await env.clocks(SETTLE)

    # window
    tap.armed = True
    start = len(env.collect())
    await env.clocks(check_cycles)
    beats = env.collect()[start:]
    tap.armed = False
    snap = await env.snapshot()
    peaks = await main_taps(env)

    position = input_positions(tap.blocks, chan_out, p)
    lag = position[0] - position[1]
    word = snap[regs.SNAP_PILOT]
    offsets = (word >> 8) & 0xFF, (word >> 16) & 0xFF
    log.info("largest taps %s (X) and %s (Y); X enters the pilot unit %+d symbols ahead of Y; SNAP_PILOT "
             "offsets X %d, Y %d", peaks[0], peaks[1], lag, *offsets)

    assert all(snap["pilot_lock"]), f"pilot lock {snap['pilot_lock']} at the end of the window"
    assert abs(lag) >= least_lag, f"X and Y enter the pilot unit {lag:+d} symbols apart, the case needs {least_lag}"
    assert abs(lag) <= REACH, f"X and Y enter the pilot unit {lag:+d} symbols apart, beyond the reach of {REACH}"
    assert (offsets[1] - offsets[0]) % SPACING == lag % SPACING, \
        f"SNAP_PILOT offsets X {offsets[0]}, Y {offsets[1]} for X {lag:+d} symbols ahead"
    aligned = check_qpsk_stream(env, chan_out, beats, SPACING, log)
    check_aligned(env, beats, aligned, log)
    return lag


@cocotb.test()
async def test_top_xy_reach(dut):
    """X and Y leave the equalizer more than two symbols apart and leave the pilot unit aligned."""
    case = load_case(f"P{top_p(dut)}")
    await run_case(dut, case["seed"], case["skew"], case["lock_limit"], case["check_cycles"],
                   least_lag=case["least_lag"], ppm=case.get("ppm"), acq_log2=case.get("acq_log2"),
                   mu_cma=case.get("mu_cma"))
