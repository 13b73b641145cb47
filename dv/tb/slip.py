import numpy as np

from tb import check, regs
from tb.top_env import LANES, pack_lane_blocks

ADC_MAX = 127
PILOT_SPACING = 0x1FF
PILOT_DIFF_EN = 1 << 24
SLIP_EDGE = 2  # symbols before a step that the pulse and the equalizer may smear


# ADC LANES UNDER TEST CONTROL
class LaneStream:
    """The ADC blocks still to be driven, rebuilt from channel runs with carrier quarter turns added at run time.

    A quarter turn of both polarizations' lanes is a carrier phase step of 90 degrees in the channel, because
    the carrier phase multiplies the field after the polarization rotation.
    """

    def __init__(self, env, chan_out):
        self.env = env
        self.p = env.p
        self.codes = {lane: chan_out.lanes[lane].copy() for lane in LANES}
        self.tau = chan_out.tau
        self.turns = np.zeros(self.tau.size, dtype=np.int64)

    def switch(self, block, chan_out):
        """Lanes of another run of the same seed from ADC block `block` on."""
        for lane in LANES:
            self.codes[lane][block:] = chan_out.lanes[lane][block:]
        self._rebuild(block)

    def turn(self, sample, turns):
        """Turn the carrier by `turns` quarter turns from ADC sample `sample` on."""
        self.turns[sample:] += turns
        self._rebuild(sample // (2 * self.p))

    def step_at(self, symbol, turns):
        """Phase step half a symbol before `symbol`; returns its ADC sample."""
        sample = int(np.searchsorted(self.tau, symbol - 0.5))
        self.turn(sample, turns)
        return sample

    def block_of(self, symbol):
        """ADC block whose first sample lies at or after symbol time `symbol`."""
        return int(np.searchsorted(self.tau[::2 * self.p], symbol))

    def symbol_now(self, ahead=0):
        """Stream index of the ADC block that will be driven `ahead` cycles from now."""
        return int(np.ceil(self.tau[2 * self.p * (self.env.block_index + ahead)]))

    def _rebuild(self, first):
        env = self.env
        assert first > env.block_index, f"ADC block {first} already driven (next is {env.block_index})"
        width = 2 * self.p
        turns = self.turns.reshape(-1, width)[first:] % 4
        packed = []
        for pol in range(2):
            re = self.codes[LANES[2 * pol]][first:]
            im = self.codes[LANES[2 * pol + 1]][first:]
            out_re = np.choose(turns, (re, -im, -re, im))
            out_im = np.choose(turns, (im, re, -im, -re))
            packed.append(pack_lane_blocks(np.minimum(out_re, ADC_MAX)))
            packed.append(pack_lane_blocks(np.minimum(out_im, ADC_MAX)))
        env.blocks[first:] = list(zip(*packed))


def mid_period(symbol, spacing, margin=8):
    """The first stream index at or after `symbol` that lies at least `margin` symbols from every pilot."""
    phase = symbol % spacing
    if phase < margin:
        return symbol + margin - phase
    if phase > spacing - margin:
        return symbol + spacing - phase + margin
    return symbol


def first_pilot(symbol, spacing):
    """Stream index of the first pilot at or after `symbol`."""
    return symbol + (-symbol) % spacing


# OUTPUT AGAINST THE SENT STREAM
class Sent:
    """Transmitted bits and pilot positions, possibly joined from runs that differ in pilot spacing."""

    def __init__(self, chan_out):
        self.bits = chan_out.bits.copy()
        self.pilot = chan_out.pilot.copy()

    def join(self, symbol, chan_out):
        self.bits[:, symbol:] = chan_out.bits[:, symbol:]
        self.pilot[symbol:] = chan_out.pilot[symbol:]


def decode(env, beats, slots):
    """Hard bits (symbol, pol, slot), pilot flags (symbol, pol) and pilot lock bits per beat."""
    p = env.p
    llr = check.decode_llr([b.tdata for b in beats], p).reshape(-1, 2, 4)[:, :, :slots]
    flags, _ = check.decode_flags([b.tuser for b in beats], p)
    lock = np.array([(b.tuser >> (2 * p + 2)) & 3 for b in beats])
    return check.hard_bits(llr), flags.reshape(-1, 2), lock


def compare(env, beats, sent, slots, probe=64):
    """Per polarization the stream index of the first output symbol, the wrong symbols and the wrong flags.

    The alignment is taken from the first `probe` symbols and then held, so a symbol lost or repeated
    anywhere in the window shows as a run of errors.
    """
    hard, flags, lock = decode(env, beats, slots)
    assert (lock == 3).all(), f"pilot lock bit low in {int((lock != 3).sum())} beats of the window"
    result = []
    for pol in range(2):
        out = check.symbol_codes(hard[:, pol], slots)
        tx = check.symbol_codes(sent.bits[pol], slots)
        offsets = check.find_alignment(out, tx, probe)
        assert len(offsets) == 1, f"polarization {pol}: {len(offsets)} alignments of the window's start"
        index = offsets[0] + np.arange(len(out))
        assert index[-1] < tx.size, "channel stream shorter than the output"
        wrong = index[out != tx[index]]
        bad_flags = index[flags[:, pol] != sent.pilot[index]]
        result.append((offsets[0], wrong, bad_flags))
    return result


async def beat_origin(env, start, sent, slots):
    """Stream index of the first symbol of beat 0, from the alignment of beats start and start + 1."""
    while len(env.collect()) < start + 2:
        await env.clocks(4)
    offset = compare(env, env.collect()[start:start + 2], sent, slots)[0][0]
    return offset - start * env.p


async def output_until(env, symbol, origin):
    """Wait until the output has passed stream index `symbol`."""
    while origin + len(env.collect()) * env.p <= symbol:
        await env.clocks(16)


def check_slips(log, results, steps, spacing, name="", edge=SLIP_EDGE):
    """Wrong decisions only from `edge` symbols before each step up to its first pilot, none elsewhere.

    Every symbol from `edge` after the step to that pilot must be wrong, which proves the step took effect
    where the testbench put it. A step is a stream index that turns both polarizations, or a pair of the
    stream index and the output polarizations it turns.
    """
    problems = []
    steps = [step if isinstance(step, tuple) else (step, (0, 1)) for step in steps]
    for pol, (_, wrong, bad_flags) in enumerate(results):
        if bad_flags.size:
            problems.append(f"{name}polarization {pol}: pilot flags wrong at stream index {bad_flags[:4].tolist()}")
        allowed = np.zeros(0, dtype=np.int64)
        for step in (at for at, pols in steps if pol in pols):
            stop = first_pilot(step, spacing)
            allowed = np.concatenate((allowed, np.arange(step - edge, stop)))
            missed = np.setdiff1d(np.arange(step + edge, stop), wrong)
            if missed.size:
                problems.append(f"{name}polarization {pol}: the step at {step} did not turn {missed[:4].tolist()}")
        outside = np.setdiff1d(wrong, allowed)
        log.info("%spolarization %d: %d wrong symbols, %d outside the slip windows %s", name, pol, wrong.size,
                 outside.size, outside[:6].tolist())
        if outside.size:
            problems.append(f"{name}polarization {pol}: {outside.size} wrong symbols outside the slip windows, "
                            f"first at stream index {outside[:4].tolist()}")
    return problems


# MONITOR COUNTS
async def pilot_counts(env):
    """Slip and pilot error counts of both inputs, and the pilot-lock losses, from one snapshot."""
    snap = await env.snapshot()
    slip = snap[regs.SNAP_PILOT_SLIP]
    errors = snap[regs.SNAP_PILOT_ERR]
    events = await env.read(regs.SNAP_EVENTS)
    return {"slip": (slip & 0xFFFF, slip >> 16), "err": (errors & 0xFFFF, errors >> 16),
            "losses": (events >> 16) & 0xFF, "lock": snap["pilot_lock"]}


def count_problems(before, after, slips, name=""):
    """Each input counts exactly its slips and as many pilot errors, and pilot lock is never lost.

    slips is one count for both inputs or a count per input.
    """
    slips = list(slips) if isinstance(slips, tuple) else [slips, slips]
    problems = []
    for field in ("slip", "err"):
        rise = [b - a for a, b in zip(before[field], after[field])]
        if rise != slips:
            problems.append(f"{name}{field} counts rose by {rise} for {slips} slips per input")
    if after["losses"] != before["losses"] or not all(after["lock"]):
        problems.append(f"{name}pilot lock lost ({before['losses']} to {after['losses']} losses)")
    return problems
