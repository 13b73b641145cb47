import cocotb
import numpy as np

from tb.bus import pack_cplx, pack_struct, pkg_structs, run_cycles, start_clock_reset, unpack, unpack_cplx, \
    unpack_struct

SYM_W = 12
SEEDS = (0x1FF, 0x130)
STRUCTS = pkg_structs()


def lat_pilot(p):
    return -(-256 // p) + 6


def lock_bound(lock_count):
    """Pilots allowed until lock: twice the undisturbed stage one plus stage two."""
    length = max(lock_count, 1)
    return 2 * ((10 + length) + (5 + max(length, 6)))


# TRANSMITTER
def prbs(seed, count):
    bits = [(seed >> i) & 1 for i in range(9)]
    while len(bits) < count:
        bits.append(bits[-4] ^ bits[-9])
    return np.array(bits[:count], dtype=np.int64)


def transmit(rng, count, spacing, start, content="pilots", qam=False):
    """Bits and pilot mask of both tributaries for symbols start .. start + count - 1.

    content "pilots" is the normal stream, "data" random bits without pilots and "constant"
    one repeated symbol.
    """
    index = start + np.arange(count)
    pilot = index % spacing == 0
    bits = rng.integers(0, 2, (2, count, 4 if qam else 2))
    if content == "constant":
        bits[:] = 0
    if content != "pilots":
        return bits, np.zeros(count, dtype=bool)
    for trib in range(2):
        sequence = prbs(SEEDS[trib], 511)
        pilot_number = index[pilot] // spacing
        bits[trib, pilot, 0] = sequence[(2 * pilot_number) % 511]
        bits[trib, pilot, 1] = sequence[(2 * pilot_number + 1) % 511]
        bits[trib, pilot, 2:] = 0  # 16QAM pilots on the outer corners
    return bits, pilot


def diff_encode(bits, pilot):
    """Differential encoding of the data symbols of each tributary: the sent quadrant bits."""
    sent = bits.copy()
    for trib in range(2):
        v = 0
        for n in np.flatnonzero(~pilot):
            u = (2 * bits[trib, n, 1] + (bits[trib, n, 0] ^ bits[trib, n, 1]) + v) % 4
            sent[trib, n] = (((u >> 1) ^ u) & 1, (u >> 1) & 1)
            v = u
    return sent


def channel(rng, bits, rotations, swap, slip_at, noise, slips=(), skew=0):
    """Received symbols of both inputs: tributary swap, quadrant rotation, uniform noise.

    slips lists (symbol, input, quarter turns) from that symbol on; skew delays input Y by
    that many symbols (negative: advances it).
    """
    count = bits.shape[1]
    received = []
    for pol in range(2):
        trib = 1 - pol if swap else pol
        index = np.clip(np.arange(count) - (skew if pol == 1 else 0), 0, count - 1)
        if bits.shape[2] == 4:
            level_re = 229 * np.where(bits[trib, index, 2] == 0, 3, 1)
            level_im = 229 * np.where(bits[trib, index, 3] == 0, 3, 1)
        else:
            level_re = level_im = 512
        re = level_re * (1 - 2 * bits[trib, index, 0]) + rng.integers(-noise, noise + 1, count)
        im = level_im * (1 - 2 * bits[trib, index, 1]) + rng.integers(-noise, noise + 1, count)
        quarter = np.full(count, rotations[pol])
        if slip_at is not None:
            quarter[slip_at:] += 1
        for at, which, turns in slips:
            if which == pol:
                quarter[at:] += turns
        quarter %= 4
        for _ in range(3):
            turn = quarter > 0
            re[turn], im[turn] = -im[turn], re[turn]
            quarter[turn] -= 1
        received.append((np.clip(re, -2048, 2047), np.clip(im, -2048, 2047)))
    return received


def idle_cycles(rng, cycles, p):
    """Single idle cycles, at least 2P cycles apart."""
    idle = np.zeros(cycles, dtype=bool)
    t = int(rng.integers(2 * p, 4 * p))
    while t < cycles:
        idle[t] = True
        t += int(rng.integers(2 * p + 1, 4 * p))
    return idle


# RUN
async def run(dut, spacing, start, rotations, swap, blocks, seed, lock_count=8, err_limit=4, slip_block=None,
              content="pilots", restart_block=None, cfg_spacing=None, slips=(), skew=0, diff=False, qam=False):
    p = len(dut.flag_x_o)
    lat = lat_pilot(p)
    rng = np.random.default_rng(seed)
    bits, pilot = transmit(rng, blocks * p, spacing, start, content, qam)
    slip_at = None if slip_block is None else slip_block * p + p // 2
    sent = diff_encode(bits, pilot) if diff else bits
    received = channel(rng, sent, rotations, swap, slip_at, 100, slips, skew)

    side_w = len(dut.side_i)
    cfg = pack_struct(STRUCTS["cfg_pilot_t"], spacing=cfg_spacing or spacing, lock_count=lock_count,
                      err_limit=err_limit, diff_en=int(diff))
    idle = idle_cycles(rng, blocks + blocks // p + 9, p)
    stimulus = []
    block_of_cycle = []
    block = 0
    for t in range(len(idle)):
        values = {"cfg_i": cfg, "restart_i": 0, "x_i": 0, "y_i": 0}
        if block == restart_block and not any(v.get("restart_i") for v in stimulus):
            values["restart_i"] = 1
            values["side_i"] = 0
            block_of_cycle.append(None)
        elif idle[t] or block >= blocks:
            values["side_i"] = 0
            block_of_cycle.append(None)
        else:
            span = slice(block * p, (block + 1) * p)
            values["x_i"] = pack_cplx(received[0][0][span], received[0][1][span], SYM_W)
            values["y_i"] = pack_cplx(received[1][0][span], received[1][1][span], SYM_W)
            values["side_i"] = 1 << (side_w - 1)
            block_of_cycle.append(block)
            block += 1
        stimulus.append(values)
    stimulus += [{"side_i": 0}] * (lat + 2)
    block_of_cycle += [None] * (lat + 2)
    assert block == blocks

    for name, value in stimulus[0].items():
        getattr(dut, name).value = 0 if name == "side_i" else value
    await start_clock_reset(dut)
    records = await run_cycles(dut, stimulus, ["x_o", "y_o", "flag_x_o", "flag_y_o", "lock_o", "side_o", "stat_o"])

    # Output blocks in order, checked for latency on the way.
    out = []
    for t, rec in enumerate(records):
        source = block_of_cycle[t - lat] if t >= lat else None
        valid = (rec["side_o"] >> 1) & 1
        assert valid == (source is not None), f"cycle {t}: valid {valid}, input block {source}"
        if source is None:
            assert rec["flag_x_o"] == 0 and rec["flag_y_o"] == 0, f"cycle {t}: flags on an idle cycle"
            continue
        assert source == len(out)
        out.append(rec)
    return p, bits, pilot, out, records[-1]["stat_o"]


def first_flag(out, port):
    return next((b for b, rec in enumerate(out) if rec[port]), None)


def check_locked(p, bits, pilot, out, first, last):
    """From block first to last: flags on the transmitted pilots and decisions equal to the bits."""
    for b in range(first, last):
        span = slice(b * p, (b + 1) * p)
        for trib, (data, flags) in enumerate((("x_o", "flag_x_o"), ("y_o", "flag_y_o"))):
            re, im = unpack_cplx(out[b][data], SYM_W, p)
            got_flags = unpack(out[b][flags], 1, p, signed=False).astype(bool)
            assert np.array_equal(got_flags, pilot[span]), \
                f"block {b} output {trib}: flags {np.flatnonzero(got_flags)}, pilots {np.flatnonzero(pilot[span])}"
            decided = np.stack([(re < 0), (im < 0)], axis=1).astype(np.int64)
            if bits.shape[2] == 4:
                decided = np.concatenate([decided, np.stack([abs(re) < 458, abs(im) < 458], axis=1)], axis=1)
            wrong = np.flatnonzero(np.any(decided != bits[trib, span], axis=1))
            assert wrong.size == 0, f"block {b} output {trib}: decisions differ from tributary {trib} at {wrong}"


def check_stat(stat, spacing, start, p):
    fields = unpack_struct(STRUCTS["stat_pilot_t"], stat)
    assert fields["lock"] == 3, f"lock bits {fields['lock']}"
    offset = (-start) % spacing
    assert fields["offset"] == offset | (offset << 8), f"offsets {fields['offset']:#06x}, expected {offset}"
    return fields


def lock_block(out, lock_count, spacing, p):
    bx, by = first_flag(out, "flag_x_o"), first_flag(out, "flag_y_o")
    assert bx is not None and by is not None, "no lock"
    locked = max(bx, by)
    bound = lock_bound(lock_count) * spacing // p + 1
    assert locked <= bound, f"lock at block {locked}, bound {bound}"
    return locked


@cocotb.test()
async def test_grid_and_quadrant(dut):
    """Different quadrant on each polarization, grid offset not on a block boundary.

    The run holds more than one 64-pilot error window after lock.
    """
    p = len(dut.flag_x_o)
    spacing, start = 64, 17
    blocks = (lock_bound(8) + 70) * spacing // p
    p, bits, pilot, out, stat = await run(dut, spacing, start, (1, 3), False, blocks, 1)
    locked = lock_block(out, 8, spacing, p)
    check_locked(p, bits, pilot, out, locked, blocks)
    check_stat(stat, spacing, start, p)


@cocotb.test()
async def test_swapped_tributaries(dut):
    """The equalizer delivered Y on output X: the unit must exchange them at unchanged latency."""
    p = len(dut.flag_x_o)
    spacing, start = 100, 211
    blocks = lock_bound(6) * spacing // p + 40
    p, bits, pilot, out, stat = await run(dut, spacing, start, (2, 0), True, blocks, 2, lock_count=6)
    locked = lock_block(out, 6, spacing, p)
    check_locked(p, bits, pilot, out, locked, blocks)
    check_stat(stat, spacing, start, p)


@cocotb.test()
async def test_relock_after_slip(dut):
    """A quadrant slip on both polarizations: lock drops on pilot errors and returns with the new quadrant."""
    p = len(dut.flag_x_o)
    spacing, start = 32, 5
    locked_by = lock_bound(8) * spacing // p + 1
    slip_block = locked_by + 20
    relock = lock_bound(8) * spacing // p + 1
    blocks = slip_block + relock + 30
    p, bits, pilot, out, stat = await run(dut, spacing, start, (0, 1), False, blocks, 3, err_limit=3,
                                          slip_block=slip_block)
    locked = lock_block(out, 8, spacing, p)
    check_locked(p, bits, pilot, out, locked, slip_block)
    check_locked(p, bits, pilot, out, slip_block + relock, blocks)
    fields = check_stat(stat, spacing, start, p)
    assert fields["err_count"] != 0, "the slip left no pilot error"


async def expect_no_lock(dut, content, seed):
    p = len(dut.flag_x_o)
    spacing = 64
    blocks = lock_bound(8) * spacing // p + 20
    p, bits, pilot, out, stat = await run(dut, spacing, 0, (0, 0), False, blocks, seed, content=content)
    assert first_flag(out, "flag_x_o") is None and first_flag(out, "flag_y_o") is None, f"{content}: flags"
    fields = unpack_struct(STRUCTS["stat_pilot_t"], stat)
    assert fields["lock"] == 0, f"{content}: lock bits {fields['lock']}"


@cocotb.test()
async def test_no_lock_on_data(dut):
    """Random data without pilots must never raise a flag."""
    await expect_no_lock(dut, "data", 4)


@cocotb.test()
async def test_no_lock_on_constant(dut):
    """One repeated symbol satisfies every parity check but must not lock on the all-zero PRBS state."""
    await expect_no_lock(dut, "constant", 5)


@cocotb.test()
async def test_restart_on_idle(dut):
    """A restart on an idle cycle drops lock at once; the grid is found again from the new origin.

    The spacing register holds 20, which the unit clamps to the minimum of 32.
    """
    p = len(dut.flag_x_o)
    spacing, start = 32, 9
    interval = lock_bound(8) * spacing // p + 1
    restart_block = interval + 10
    blocks = restart_block + interval + 20
    p, bits, pilot, out, stat = await run(dut, spacing, start, (3, 2), False, blocks, 6, restart_block=restart_block,
                                          cfg_spacing=20)
    locked = lock_block(out, 8, spacing, p)
    check_locked(p, bits, pilot, out, locked, restart_block)
    assert not out[restart_block]["flag_x_o"] and not out[restart_block]["flag_y_o"], "flags right after restart"
    relock = lock_block(out[restart_block:], 8, spacing, p) + restart_block
    check_locked(p, bits, pilot, out, relock, blocks)
    check_stat(stat, spacing, start + restart_block * p, p)


# SLIPS, REALIGNMENT AND DIFFERENTIAL DECODING
def streams(out, p):
    """Hard-decision bits (2, symbols, 2), flags (2, symbols) and lock_o (2, blocks) of the output."""
    bits, flags = [], []
    for data, flag in (("x_o", "flag_x_o"), ("y_o", "flag_y_o")):
        re = np.concatenate([unpack_cplx(rec[data], SYM_W, p)[0] for rec in out])
        im = np.concatenate([unpack_cplx(rec[data], SYM_W, p)[1] for rec in out])
        bits.append(np.stack([(re < 0), (im < 0)], axis=1).astype(np.int64))
        flags.append(np.concatenate([unpack(rec[flag], 1, p, signed=False) for rec in out]).astype(bool))
    lock = np.array([[(rec["lock_o"] >> o) & 1 for rec in out] for o in range(2)])
    return np.array(bits), np.array(flags), lock


def wrong_symbols(bits, sent_bits, flags, pilot, lag, first):
    """Output symbols from `first` on whose decisions or flags differ from the tributary `lag` symbols back."""
    wrong = []
    for o in range(2):
        n = np.arange(first, bits.shape[1])
        ref = np.clip(n - lag, 0, None)
        bad = np.any(bits[o, n] != sent_bits[o, ref], axis=1) | (flags[o, n] != pilot[ref])
        wrong.append(n[bad])
    return wrong


def next_pilot(pilot, at):
    return int(np.flatnonzero(pilot[at:])[0]) + at


async def slip_run(dut, slips, diff, seed):
    """Slips in both directions on each input after lock, S not a multiple of P.

    Each slip is given as (input, quarter turns, symbols after a pilot).
    """
    p = len(dut.flag_x_o)
    spacing, start = 80, 3
    locked_by = lock_bound(8) * spacing // p + 2
    gap = 6 * spacing
    grid = (-start) % spacing  # stream index of the first pilot
    base = [locked_by * p + 2 * spacing + k * gap for k in range(len(slips))]
    at = [b + (grid - b) % spacing + offset for b, (_, _, offset) in zip(base, slips)]
    plan = [(a, pol, turns) for a, (pol, turns, _) in zip(at, slips)]
    blocks = (at[-1] + gap) // p
    p, bits, pilot, out, stat = await run(dut, spacing, start, (1, 2), False, blocks, seed, slips=plan, diff=diff)
    decided, flags, lock = streams(out, p)
    first = lock_block(out, 8, spacing, p)
    assert lock[:, first:].all(), "lock_o dropped after lock"
    wrong = wrong_symbols(decided, bits, flags, pilot, 0, first * p)
    fields = check_stat(stat, spacing, start, p)
    for pol in range(2):
        count = sum(1 for _, which, _ in plan if which == pol)
        assert (fields["slip_count"] >> (16 * pol)) & 0xFFFF == count, f"input {pol}: slip count"
        assert (fields["err_count"] >> (16 * pol)) & 0xFFFF == count, f"input {pol}: one pilot error per slip"
    return plan, pilot, wrong


@cocotb.test()
async def test_slip_correction(dut):
    """Slips of +1 and -1 quadrant on each input: only the symbols from the slip to its first pilot are wrong."""
    plan, pilot, wrong = await slip_run(dut, ((0, 1, 11), (1, -1, 40), (0, -1, 79), (1, 1, 0)), False, 7)
    for o in range(2):
        allowed = set()
        for at, which, _ in plan:
            if which == o:
                allowed |= set(range(at, next_pilot(pilot, at)))
        extra = sorted(set(wrong[o].tolist()) - allowed)
        assert not extra, f"output {o}: wrong symbols outside the slip windows, first {extra[:4]}"
        missed = sorted(allowed - set(wrong[o].tolist()))
        assert not missed, f"output {o}: symbols before the first pilot already corrected: {missed[:4]}"
        dut._log.info("output %d: %d wrong symbols, all between a slip and its first pilot", o, len(wrong[o]))


@cocotb.test()
async def test_differential_slip(dut):
    """Differential decoding with slips of +1 and -1 quadrant on each input: one wrong symbol per slip."""
    plan, pilot, wrong = await slip_run(dut, ((0, 1, 11), (1, -1, 40), (0, -1, 79), (1, 1, 0)), True, 8)
    for o in range(2):
        expected = []
        for at, which, _ in plan:
            if which == o:
                data = at if not pilot[at] else at + 1
                expected.append(data)
        assert wrong[o].tolist() == expected, f"output {o}: wrong symbols {wrong[o].tolist()}, expected {expected}"
        dut._log.info("output %d: wrong symbols %s, one per slip", o, wrong[o].tolist())


@cocotb.test()
async def test_skew_realignment(dut):
    """Y late or early by one and two symbols, X and Y exchanged in half of the runs: pilots leave together."""
    p = len(dut.flag_x_o)
    spacing, start = 64, 21
    for index, skew in enumerate((2, -1, 1, -2)):
        swap = index % 2 == 1
        blocks = lock_bound(8) * spacing // p + 30
        p, bits, pilot, out, stat = await run(dut, spacing, start, (index % 4, 3 - index % 4), swap, blocks,
                                              20 + index, skew=skew)
        decided, flags, lock = streams(out, p)
        first = lock_block(out, 8, spacing, p) + 1
        wrong = wrong_symbols(decided, bits, flags, pilot, max(skew, 0), first * p)
        assert wrong[0].size == 0 and wrong[1].size == 0, \
            f"Y skew {skew}, swap {swap}: outputs differ from their tributaries at {wrong[0][:3]} / {wrong[1][:3]}"
        dut._log.info("Y skew %+d, swap %d: X and Y aligned, %d symbols checked", skew, swap,
                      decided.shape[1] - first * p)


@cocotb.test()
async def test_grid_and_quadrant_16qam(dut):
    """16QAM data with the pilots on the outer corners: the same grid, quadrant and lock as in QPSK.

    From the first flagged block on, lock_o is high for both outputs and all four bits of every symbol
    are right.
    """
    p = len(dut.flag_x_o)
    spacing, start = 64, 41
    blocks = (lock_bound(8) + 40) * spacing // p
    p, bits, pilot, out, stat = await run(dut, spacing, start, (2, 1), False, blocks, 6, qam=True)
    locked = lock_block(out, 8, spacing, p)
    check_locked(p, bits, pilot, out, locked, blocks)
    check_stat(stat, spacing, start, p)
    unlocked = [b for b in range(locked, blocks) if out[b]["lock_o"] != 3]
    assert not unlocked, f"lock_o low after lock in blocks {unlocked[:5]}"


# REALIGNMENT REACH
REACH = 7  # symbols, the 15-tap builds


def lagged_wrong(decided, sent_bits, flags, pilot, lags, first):
    """Output symbols whose decisions or flags differ from their own tributary `lags[o]` symbols back."""
    wrong = []
    count = decided.shape[1]
    for o in range(2):
        n = np.arange(max(first, lags[o]), min(count, count + lags[o]))
        bad = np.any(decided[o, n] != sent_bits[o, n - lags[o]], axis=1) | (flags[o, n] != pilot[n - lags[o]])
        wrong.append(n[bad])
    return wrong


async def skew_run(dut, spacing, skew, swap, index):
    """One stream with Y late by `skew` symbols (early when negative); decisions, flags and lock after lock."""
    p = len(dut.flag_x_o)
    start = 7 + 5 * index
    blocks = lock_bound(8) * spacing // p + 20
    p, bits, pilot, out, stat = await run(dut, spacing, start, (index % 4, (index + 3) % 4), swap, blocks,
                                          40 + index, skew=skew)
    decided, flags, lock = streams(out, p)
    first = lock_block(out, 8, spacing, p) + 1
    assert lock[:, first:].all(), f"S={spacing}, Y skew {skew:+d}: lock_o dropped after lock"
    return p, bits, pilot, decided, flags, first * p, stat


@cocotb.test()
async def test_skew_reach(dut):
    """Y late or early by every distance from one to seven symbols at S = 32 and 64, the tributaries exchanged in
    every other run: both outputs' pilots on the same lanes and each output on its own tributary."""
    failed = []
    index = 0
    for spacing in (32, 64):
        for distance in range(1, REACH + 1):
            for sign in (1, -1):
                skew = sign * distance
                swap = index % 2 == 1
                p, bits, pilot, decided, flags, first, stat = await skew_run(dut, spacing, skew, swap, index)
                index += 1
                lag = max(skew, 0)
                apart = np.flatnonzero(flags[0, first:] != flags[1, first:])
                wrong = lagged_wrong(decided, bits, flags, pilot, (lag, lag), first)
                fields = unpack_struct(STRUCTS["stat_pilot_t"], stat)
                offsets = fields["offset"] & 0xFF, fields["offset"] >> 8
                if apart.size or wrong[0].size or wrong[1].size:
                    failed.append(f"S={spacing} skew {skew:+d} swap {int(swap)}: flags apart at {apart.size} "
                                  f"symbols, wrong symbols {wrong[0].size} / {wrong[1].size}, "
                                  f"offsets X {offsets[0]} Y {offsets[1]}")
                    dut._log.info("%s", failed[-1])
                else:
                    dut._log.info("S=%d, Y skew %+d, swap %d: aligned, offsets X %d Y %d", spacing, skew, swap,
                                  *offsets)
    assert not failed, f"{len(failed)} of {index} runs not realigned: " + "; ".join(failed)


@cocotb.test()
async def test_skew_beyond_reach(dut):
    """Y late or early by eight symbols at S = 32 and 64: no realignment, each output on its own tributary with
    its own delay."""
    index = 30
    for spacing in (32, 64):
        for skew in (REACH + 1, -(REACH + 1)):
            p, bits, pilot, decided, flags, first, stat = await skew_run(dut, spacing, skew, False, index)
            index += 1
            lags = (0, skew)
            wrong = lagged_wrong(decided, bits, flags, pilot, lags, first)
            assert wrong[0].size == 0 and wrong[1].size == 0, \
                (f"S={spacing}, Y skew {skew:+d}: outputs differ from their tributaries {lags} symbols back at "
                 f"{wrong[0][:3]} / {wrong[1][:3]}")
            x_pilots = np.flatnonzero(flags[0, first:]) + first
            x_pilots = x_pilots[(x_pilots + skew >= 0) & (x_pilots + skew < flags.shape[1])]
            assert x_pilots.size >= 4 and flags[1, x_pilots + skew].all() and not flags[1, x_pilots].any(), \
                f"S={spacing}, Y skew {skew:+d}: Y pilots are not {skew} symbols from the X pilots"
            check_stat_apart(stat, spacing, skew)
            dut._log.info("S=%d, Y skew %+d: left %d symbols apart", spacing, skew, skew)


def check_stat_apart(stat, spacing, skew):
    fields = unpack_struct(STRUCTS["stat_pilot_t"], stat)
    assert fields["lock"] == 3, f"lock bits {fields['lock']}"
    offsets = fields["offset"] & 0xFF, fields["offset"] >> 8
    assert (offsets[1] - offsets[0]) % spacing == skew % spacing, \
        f"S={spacing}, Y skew {skew:+d}: offsets X {offsets[0]}, Y {offsets[1]}"
