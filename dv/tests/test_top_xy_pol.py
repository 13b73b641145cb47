import json
import os

import numpy as np

import cocotb

from chan import channel
from tb import regs
from tb.scenario import output_streams, top_p
from tb.top_env import TopEnv

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases", "xy_pol.json")
SPACING = 64
RESET_CYCLES = 4
MU_CMA_FIELD = 0x1F << 8
COMMIT_LIMIT = 2000
POLL = 256
WINDOW_BEATS = {32: 4, 96: 2}  # beats per window of the polarization map
SEARCH_BLOCKS = 8  # blocks of lag either side of the latency estimate
CARRY = 0.9  # normalized differential correlation at which an output carries a tributary
FIELD_CYCLES = 12000  # a shorter run takes the first part of the same channel
NAMES = ("X", "Y")

# STRETCH BOUND
# A merge that begins after the fourth update of a guard period can leave that period below the
# threshold, so the next full period of eight decides it. Its update reaches the filters at most
# LEAD valid blocks later, and PAIR <= 64 bounds LEAD by 72.
GUARD_UPDATES = 16
BLOCKS_PER_UPDATE = 4
LEAD_LIMIT = 72
IDLE_MARGIN = 2  # EB idles at 500 ppm, one in about 2,000 blocks


def stretch_bound(p):
    """Longest run in cycles with both outputs on one polarization and both lock bits set."""
    detection = 2 * WINDOW_BEATS[p]
    return GUARD_UPDATES * BLOCKS_PER_UPDATE + LEAD_LIMIT + IDLE_MARGIN + detection


def load_case(p):
    with open(CASES, encoding="utf-8") as handle:
        return json.load(handle)["cases"][f"P{p}"]


def channel_config(p, seed):
    """The field case: DP-QPSK at 20 dB, 500 ppm slow, an offset within 0.01/T and a random rotation."""
    rng = np.random.default_rng(2000 + seed)
    return channel.ChannelConfig(
        p=p, mod="qpsk", spacing=SPACING, rolloff=0.2, rotation="random", freq_offset=float(rng.uniform(-0.01, 0.01)),
        linewidth_t=2e-6, ppm=500.0, snr_db=20.0, adc_rms=32.0)


# POLARIZATION MAP
def differential(sym):
    """Product of each symbol with the conjugate of the one before, blind to the carrier phase and offset."""
    return sym[1:] * np.conj(sym[:-1])


def reference_streams(chan_out):
    """Differential products of each transmitted tributary from +-1 +-j symbols, zero where a pilot takes part."""
    pilot = chan_out.pilot[1:] | chan_out.pilot[:-1]
    streams = []
    for trib in range(2):
        bits = chan_out.bits[trib]
        sym = (1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])
        streams.append(np.where(pilot, 0, differential(sym)))
    return streams


def output_symbols(env, beats):
    llr, _, _ = output_streams(env, beats)
    negative = llr[:, :, :2] < 0
    return (1 - 2 * negative[:, :, 0]) + 1j * (1 - 2 * negative[:, :, 1])


def lock_bits(beats, p):
    return np.array([[(b.tuser >> (2 * p + 2 + pol)) & 1 for pol in range(2)] for b in beats], dtype=bool)


class Window:
    __slots__ = ("first", "last", "corr", "lag", "locked")

    def owner(self, pol):
        trib = int(np.argmax(self.corr[pol]))
        return trib if self.corr[pol][trib] >= CARRY else None

    def owners(self):
        return self.owner(0), self.owner(1)

    def same(self):
        first, second = self.owners()
        return first is not None and first == second


def polarization_map(env, beats, chan_out, loaded, latency):
    """Differential correlation of every window of each output with both tributaries at every lag near its latency."""
    p = env.p
    size = WINDOW_BEATS[p]
    length = size * p
    search = SEARCH_BLOCKS * p
    refs = reference_streams(chan_out)
    count = len(refs[0])
    sym = output_symbols(env, beats)
    locks = lock_bits(beats, p)
    windows = []
    for start in range(0, len(beats) - size + 1, size):
        block = beats[start].cycle - loaded - latency
        sample = min(max(block, 0) * 2 * p, len(chan_out.tau) - 1)
        centre = int(np.floor(chan_out.tau[sample]))
        low = max(centre - search, 0)
        high = min(centre + search + length, count)
        w = Window()
        w.first, w.last = beats[start].cycle, beats[start + size - 1].cycle
        w.locked = bool(locks[start:start + size].all())
        w.corr = np.zeros((2, 2))
        w.lag = np.zeros((2, 2), dtype=int)
        for pol in range(2):
            out = differential(sym[start * p:(start + size) * p, pol])
            for trib in range(2):
                c = np.abs(np.correlate(refs[trib][low:high], out, "valid")) / (4 * len(out))
                best = int(np.argmax(c))
                w.corr[pol, trib] = c[best]
                w.lag[pol, trib] = low + best - centre
        windows.append(w)
    return windows


def describe(owners):
    return " ".join(f"{NAMES[pol]}<-{'?' if t is None else NAMES[t]}" for pol, t in enumerate(owners))


def segments(windows):
    """Runs of windows with the same owners and lock bits, with the mean correlation of each output and tributary."""
    runs = []
    for w in windows:
        key = (w.owners(), w.locked)
        if runs and runs[-1][0] == key:
            runs[-1][2] = w.last
            runs[-1][3].append(w.corr)
        else:
            runs.append([key, w.first, w.last, [w.corr]])
    return [(key, first, last, np.mean(corr, axis=0)) for key, first, last, corr in runs]


def separated(w):
    first, second = w.owners()
    return first is not None and second is not None and first != second


def longest_same_locked(windows):
    """Longest stretch with both outputs on one tributary and both lock bits set, as (cycles, first, last).

    A window where either output carries no tributary clearly does not end a stretch, so that a merged pair
    whose decisions dip below CARRY now and then is still seen as one stretch. Lock lost or two tributaries
    carried end it.
    """
    best = (0, None, None)
    first = None
    for w in windows:
        if not w.locked or separated(w):
            first = None
        elif w.same():
            if first is None:
                first = w.first
            span = w.last - first + 1
            if span > best[0]:
                best = (span, first, w.last)
    return best


# STATUS TRACE
async def status(env):
    await env.write(regs.CTRL, regs.SNAPSHOT)
    cycle = env.cycle
    eq = await env.read(regs.SNAP_EQ)
    start = await env.read(regs.SNAP_EQ_START)
    pilot = await env.read(regs.SNAP_PILOT)
    timing = await env.read(regs.SNAP_TL)
    carrier = await env.read(regs.SNAP_CPR_LOCK)
    return {"cycle": cycle, "state": eq & 7, "updates": eq >> 16, "restarts": start & 0xFF,
            "reseeds": (start >> 8) & 0xFF, "locks": (pilot & 1, (pilot >> 1) & 1), "eq": eq, "start": start,
            "pilot": pilot, "timing": (timing >> 1) & 1, "carrier": (carrier & 1, (carrier >> 1) & 1)}


def trace_key(s):
    return s["state"], s["reseeds"], s["restarts"], s["locks"], s["timing"], s["carrier"]


# RUN
async def run_seed(dut, seed, cycles, final_cycles, field_word=None):
    """Reset, EQ_CTRL with MU_CMA_SHIFT two below reset, a commit and relock in one write, then cycles of traffic.

    Returns the problems found, empty when both outputs end on their own tributary and no locked stretch on one
    polarization outlasts the bound.
    """
    log = dut._log
    p = top_p(dut)
    cfg = channel_config(p, seed)
    chan_out = channel.run(cfg, max(cycles, FIELD_CYCLES) + 800, seed=seed)
    log.info("seed %d: offset %.5f/T, 500 ppm, %d cycles after the write, last %d checked", seed, cfg.freq_offset,
             cycles, final_cycles)

    env = TopEnv(dut, p, seed=seed)
    await env.start(reset_cycles=RESET_CYCLES - 1)
    env.load(chan_out)
    loaded = env.cycle

    reset_word = await env.read(regs.EQ_CTRL)
    word = (reset_word & ~MU_CMA_FIELD) | ((((reset_word & MU_CMA_FIELD) >> 8) - 2) << 8)
    if field_word is not None:
        assert word == field_word, f"EQ_CTRL 0x{word:08X} from the reset value, the case has 0x{field_word:08X}"
    await env.write(regs.EQ_CTRL, word)
    await env.write(regs.CTRL, regs.COMMIT | regs.RELOCK)
    written = env.cycle
    while await env.read(regs.STATUS) & regs.COMMIT_PENDING:
        assert env.cycle < written + COMMIT_LIMIT, "commit still pending"
    latency = await env.read(regs.LATENCY)
    log.info("EQ_CTRL 0x%08X, commit done %d cycles after the write, LATENCY %d", word, env.cycle - written, latency)

    trace = []
    while env.cycle < written + cycles:
        await env.clocks(min(POLL, written + cycles - env.cycle))
        s = await status(env)
        if not trace or trace_key(s) != trace_key(trace[-1]):
            log.info("cycle %d after the write: EQ state %d, %d tap updates, restarts %d, re-seeds %d, pilot lock %s, "
                     "timing lock %d, carrier lock %s", s["cycle"] - written, s["state"], s["updates"], s["restarts"],
                     s["reseeds"], s["locks"], s["timing"], s["carrier"])
        trace.append(s)
    last = trace[-1]

    beats = env.collect()
    windows = polarization_map(env, beats, chan_out, loaded, latency)
    for (owners, locked), first, end, corr in segments(windows):
        log.info("cycles %d to %d after the write: %s, both locks %s, mean correlation X %.2f/%.2f, Y %.2f/%.2f",
                 first - written, end - written, describe(owners), "set" if locked else "not set", *corr.ravel())
    lags = [int(w.lag[pol, w.owner(pol)]) for w in windows for pol in range(2) if w.owner(pol) is not None]
    if lags:
        log.info("carried tributaries found %d to %d symbols from the latency estimate, search %d either side",
                 min(lags), max(lags), SEARCH_BLOCKS * p)

    # checks
    problems = []
    tail = [w for w in windows if w.first >= written + cycles - final_cycles]
    if not tail:
        problems.append(f"no output window in the last {final_cycles} cycles")
    for pol in range(2):
        wrong = [w for w in tail if w.owner(pol) != pol]
        if wrong:
            problems.append(f"output {NAMES[pol]} does not carry transmitted {NAMES[pol]} in {len(wrong)} of "
                            f"{len(tail)} windows of the last {final_cycles} cycles, first {describe(wrong[0].owners())}")
    unlocked = [w for w in tail if not w.locked]
    if unlocked:
        problems.append(f"pilot lock bits not both set in {len(unlocked)} of {len(tail)} windows of the last "
                        f"{final_cycles} cycles")
    span, first, end = longest_same_locked(windows)
    bound = stretch_bound(p)
    if span > bound:
        problems.append(f"both outputs on one polarization with both locks set for {span} cycles (from "
                        f"{first - written} to {end - written} after the write), bound {bound}")

    end_owners = describe(tail[-1].owners()) if tail else "no window"
    log.info("seed %d: end %s, longest locked stretch on one polarization %d cycles (bound %d), SNAP_EQ 0x%08X "
             "(state %d), SNAP_EQ_START 0x%08X (re-seeds %d), SNAP_PILOT 0x%08X", seed, end_owners, span, bound,
             last["eq"], last["state"], last["start"], last["reseeds"], last["pilot"])
    return [f"seed {seed}: {text}" for text in problems]


@cocotb.test()
async def test_top_xy_pol(dut):
    """After the start-up of the field case each output ends on its own tributary, and no locked stretch with both
    outputs on one polarization outlasts the correlation guard. XY_POL_SEED and XY_POL_CYCLES replace the case's
    seed and length."""
    p = top_p(dut)
    case = load_case(p)
    seed = os.environ.get("XY_POL_SEED")
    if seed:
        cycles = int(os.environ.get("XY_POL_CYCLES") or case["sweep_cycles"])
        seed = int(seed)
    else:
        seed, cycles = case["seed"], case["cycles"]
    problems = await run_seed(dut, seed, cycles, case["final_cycles"], int(case["eq_ctrl"], 16))
    assert not problems, "; ".join(problems)
