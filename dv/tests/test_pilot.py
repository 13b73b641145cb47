import cocotb
import numpy as np

from model import chain, pilot
from tb.bus import (pack_cplx, pack_struct, pkg_structs, run_cycles, start_clock_reset, unpack,
                    unpack_cplx, unpack_struct)

SYM_W = 12
STRUCTS = pkg_structs()


def build_p(dut):
    return len(dut.flag_x_o)


def lat_pilot(p):
    return (256 + p - 1) // p + 6


# STIMULUS
class Stream:
    """Valid blocks made of segments, each with its own spacing, rotation and X/Y order."""

    def __init__(self, rng, p):
        self.rng = rng
        self.p = p
        self.blocks_x = []
        self.blocks_y = []
        self.truth = []  # per block: pilot flags, transmitted X, transmitted Y
        self.cfg = []
        self.epoch = []
        self.restart = []
        self.segments = []

    def segment(self, blocks, spacing, rot=0, swap=False, snr_db=14.0, pilots=True, commit=False,
                restart=False, lock_count=8, err_limit=8, carry=False):
        """Append a segment; carry continues the previous segment's symbol stream."""
        p = self.p
        if carry and self.segments:
            first = self.segments[-1]["next"]
        else:
            first = int(self.rng.integers(0, spacing * 511))
        count = blocks * p
        sym, _, flags = chain.tx_stream(self.rng, count, spacing=spacing if pilots else None, first=first)
        tx = sym[::-1] if swap else sym
        rx = chain.awgn(tx * np.exp(1j * np.pi / 2 * rot), self.rng, snr_db)
        re, im = chain.to_fixed(rx)
        ref_re, ref_im = chain.to_fixed(sym)
        epoch = (self.epoch[-1] if self.epoch else 0) ^ int(commit)
        cfg = dict(spacing=spacing, lock_count=lock_count, err_limit=err_limit, diff_en=0)
        for b in range(blocks):
            sl = slice(b * p, (b + 1) * p)
            self.blocks_x.append((re[0, sl], im[0, sl]))
            self.blocks_y.append((re[1, sl], im[1, sl]))
            self.truth.append((flags[sl], (ref_re[0, sl], ref_im[0, sl]), (ref_re[1, sl], ref_im[1, sl])))
            self.cfg.append(cfg)
            self.epoch.append(epoch)
            self.restart.append(bool(restart and b == 0))
        self.segments.append(dict(start=len(self.truth) - blocks, blocks=blocks, spacing=spacing, rot=rot,
                                  swap=swap, pilots=pilots, next=first + count))

    def schedule(self, valid_rng, idle_before=()):
        """Spread the blocks over cycles; a restart pulse lands on the idle cycle before its block if any.

        idle_before names blocks that get an idle cycle just ahead of them, where the EB allows one.
        """
        p = self.p
        blocks = len(self.truth)
        if idle_before:
            valid = [False, False]
            since, gap, b = 2 * p + 1, int(valid_rng.integers(2 * p + 1, 3 * p + 1)), 0
            while b < blocks:
                wanted = b in idle_before
                soon = any(b < later <= b + 2 * p + 1 for later in idle_before)
                if since > 2 * p and (wanted or (since >= gap and not soon)):
                    valid.append(False)
                    since, gap = 0, int(valid_rng.integers(2 * p + 1, 3 * p + 1))
                else:
                    valid.append(True)
                    since, b = since + 1, b + 1
            valid = np.array(valid + [True] * 8)
        else:
            valid = chain.idle_pattern(valid_rng, blocks + blocks // (2 * p) + 8, p)
        valid[:2] = False
        self.slots = np.flatnonzero(valid)[:blocks]
        self.cycles = int(self.slots[-1]) + 1
        self.valid = valid[:self.cycles]
        self.restart_cycle = np.zeros(self.cycles, dtype=bool)
        for b, flag in enumerate(self.restart):
            if flag:
                self.restart_cycle[self.slots[b] - (1 if self.slots[b] - 1 > self.slots[b - 1] else 0)] = True

    def ports(self):
        p = self.p
        side = STRUCTS["sym_side_t"]
        layout = STRUCTS["cfg_pilot_t"]
        block_at = np.full(self.cycles, -1)
        block_at[self.slots] = np.arange(len(self.slots))
        out = []
        current = 0
        junk = np.random.default_rng(5)
        for t in range(self.cycles + lat_pilot(p) + 2):
            b = int(block_at[t]) if t < self.cycles else -1
            if b >= 0:
                current = b
                x, y = self.blocks_x[b], self.blocks_y[b]
            else:
                x = (junk.integers(-2048, 2048, p), junk.integers(-2048, 2048, p))
                y = (junk.integers(-2048, 2048, p), junk.integers(-2048, 2048, p))
            out.append({
                "x_i": pack_cplx(x[0], x[1], SYM_W),
                "y_i": pack_cplx(y[0], y[1], SYM_W),
                "side_i": pack_struct(side, valid=int(b >= 0), epoch=self.epoch[current], mode=3, usable=1),
                "cfg_i": pack_struct(layout, **self.cfg[current]),
                "restart_i": int(self.restart_cycle[t]) if t < self.cycles else 0,
            })
        return out

    def expected(self):
        model = pilot.PilotModel(self.p)
        released = []
        for b, t in enumerate(self.slots):
            restart = bool(self.restart_cycle[(self.slots[b - 1] + 1 if b else 0):t + 1].any())
            released += model.block(self.blocks_x[b], self.blocks_y[b], self.epoch[b], self.cfg[b], restart)
        released += model.flush()
        self.locks = [out["lock"] for out in released]
        return [(tuple(out["sym"]), tuple(out["flags"])) for out in released], model


async def run_stream(dut, stream):
    ports = stream.ports()
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    return await run_cycles(dut, ports, ["x_o", "y_o", "flag_x_o", "flag_y_o", "lock_o", "side_o", "stat_o"])


def compare(dut, stream, records):
    p = stream.p
    lat = lat_pilot(p)
    ports = stream.ports()
    eside = STRUCTS["side_t"]
    for t in range(stream.cycles):
        fields = unpack_struct(STRUCTS["sym_side_t"], ports[t]["side_i"])
        want = pack_struct(eside, valid=fields["valid"], epoch=fields["epoch"])
        rec = records[t + lat]
        assert rec["side_o"] == want, f"side_o in cycle {t + lat}: {rec['side_o']} expected {want}"
        if not fields["valid"]:
            assert rec["flag_x_o"] == 0 and rec["flag_y_o"] == 0, f"flags set on idle cycle {t + lat}"
            assert rec["lock_o"] == 0, f"lock_o set on idle cycle {t + lat}"

    results, model = stream.expected()
    for b, (t, ((ox, oy), (fx, fy))) in enumerate(zip(stream.slots, results)):
        rec = records[t + lat]
        want_lock = stream.locks[b][0] | stream.locks[b][1] << 1
        assert rec["lock_o"] == want_lock, f"lock_o block {b} (cycle {t}): {rec['lock_o']} expected {want_lock}"
        for name, flags in (("flag_x_o", fx), ("flag_y_o", fy)):
            got = unpack(rec[name], 1, p, signed=False)
            assert np.array_equal(got, flags), (f"{name} block {b} (cycle {t}): got lanes "
                                                f"{np.flatnonzero(got).tolist()} expected "
                                                f"{np.flatnonzero(flags).tolist()}")
        for name, (re, im) in (("x_o", ox), ("y_o", oy)):
            got = unpack_cplx(rec[name], SYM_W, p)
            bad = np.flatnonzero((got[0] != re) | (got[1] != im))
            assert bad.size == 0, (f"{name} block {b} (cycle {t}) lane {bad[0]}: got "
                                   f"({got[0][bad[0]]}, {got[1][bad[0]]}) expected ({re[bad[0]]}, {im[bad[0]]})")

    stat = unpack_struct(STRUCTS["stat_pilot_t"], records[-1]["stat_o"])
    want = model.status()
    for pol in range(2):
        assert (stat["lock"] >> pol) & 1 == want["lock"][pol], f"stat lock pol {pol}"
        assert (stat["err_count"] >> (16 * pol)) & 0xFFFF == want["err_count"][pol], f"stat err_count pol {pol}"
        assert (stat["slip_count"] >> (16 * pol)) & 0xFFFF == want["slip_count"][pol], f"stat slip_count pol {pol}"
        assert (stat["offset"] >> (8 * pol)) & 0xFF == want["offset"][pol] & 0xFF, f"stat offset pol {pol}"
    return results


def lock_blocks(stream, results, segment):
    """First block of a segment from which every later block is flagged and corrected exactly."""
    first = None
    for b in range(segment["start"], segment["start"] + segment["blocks"]):
        (ox, oy), (fx, fy) = results[b]
        flags, ref_x, ref_y = stream.truth[b]
        if not flags.any() and not fx.any() and not fy.any():
            continue
        good = (np.array_equal(fx, flags) and np.array_equal(fy, flags)
                and np.mean(np.sign(ox[0]) == np.sign(ref_x[0])) > 0.9
                and np.mean(np.sign(oy[1]) == np.sign(ref_y[1])) > 0.9)
        if good and first is None:
            first = b
        elif not good:
            first = None
    return first


# TESTS
@cocotb.test()
async def test_search(dut):
    """Search from random offsets with S = 32, 64 and 256, every rotation, X/Y swapped and not."""
    p = build_p(dut)
    rng = np.random.default_rng(31)
    stream = Stream(rng, p)
    cases = [(32, 0, False), (32, 1, True), (64, 2, False), (64, 3, True), (32, 2, True), (32, 3, False),
             (64, 0, True), (64, 1, False), (256, 1, False), (256, 3, True)]
    if p == 96:
        cases = cases[1::2]
    for index, (spacing, rot, swap) in enumerate(cases):
        pilots = 10 + 8 + 5 + 8 + 12
        blocks = -(-pilots * spacing // p)
        stream.segment(blocks, spacing, rot=rot, swap=swap, commit=index > 0,
                       restart=index > 0 and cases[index - 1][0] == spacing)
    stream.schedule(np.random.default_rng(32))
    records = await run_stream(dut, stream)
    results = compare(dut, stream, records)
    for seg in stream.segments:
        first = lock_blocks(stream, results, seg)
        assert first is not None, f"no lock in segment S={seg['spacing']} rot={seg['rot']} swap={seg['swap']}"
        pilots = (first - seg["start"]) * p // seg["spacing"]
        dut._log.info("S=%d rot=%d swap=%d: locked and corrected after %d pilots", seg["spacing"], seg["rot"],
                      seg["swap"], pilots)


@cocotb.test()
async def test_false_lock_and_relock(dut):
    """Pilot-free data never locks; a quadrant slip is corrected from its first pilot without losing lock."""
    p = build_p(dut)
    rng = np.random.default_rng(41)
    stream = Stream(rng, p)
    periods = 800 if p == 32 else 900
    stream.segment(periods * 32 // p, 32, pilots=False, lock_count=4)
    stream.segment(60 * 32 // p, 32, rot=0, lock_count=4)
    stream.segment(60 * 32 // p, 32, rot=1, lock_count=4, carry=True)
    stream.segment(30 * 32 // p, 32, pilots=False, lock_count=4)
    stream.schedule(np.random.default_rng(42))
    records = await run_stream(dut, stream)
    results = compare(dut, stream, records)

    noise, locked, slipped, gone = stream.segments
    flagged = [b for b in range(noise["start"], noise["start"] + noise["blocks"])
               if results[b][1][0].any() or results[b][1][1].any()]
    assert not flagged, f"false lock on pilot-free data in block {flagged[0]}"
    dut._log.info("no false lock in %d pilot periods of pilot-free data (S = 32, lock count 4)", periods)

    assert lock_blocks(stream, results, locked) is not None, "no lock before the slip"
    first = lock_blocks(stream, results, slipped)
    start = slipped["start"]
    assert first is not None, "the quadrant slip was not corrected"
    lost = [b for b in range(start, first) if not (results[b][1][0].any() or results[b][1][1].any())
            and stream.truth[b][0].any()]
    assert not lost, f"lock was dropped in block {lost[0]} after the slip"
    assert first <= start + 1, f"slip corrected only from block {first}, it took effect in block {start}"
    dut._log.info("slip: corrected from block %d, the slip took effect in block %d", first, start)

    tail = range(gone["start"] + gone["blocks"] // 2, gone["start"] + gone["blocks"])
    assert not any(results[b][1][0].any() for b in tail), "lock held without pilots"


@cocotb.test()
async def test_slip_reach(dut):
    """Slips of +1 and -1 quadrant at S = 256 and S = 200, an idle cycle between the confirming pilots of the first.

    The change point lies up to ceil(256/P) blocks before the confirming pilot. Besides the bit-true
    comparison, every symbol from lock on must be decided right except those from a slip to its first pilot.
    """
    p = build_p(dut)
    rng = np.random.default_rng(51)
    stream = Stream(rng, p)
    slip_segments = []
    idle_before = set()
    for index, spacing in enumerate((256, 200)):
        pilots = 10 + 8 + 5 + 8 + 12
        stream.segment(-(-pilots * spacing // p), spacing, rot=index, snr_db=20.0, commit=index > 0)
        for turns in (1, -1):
            stream.segment(-(-6 * spacing // p), spacing, rot=(index + max(turns, 0)) % 4, snr_db=20.0,
                           carry=True)
            seg = stream.segments[-1]
            slip_segments.append(seg)
            change = seg["start"] + int(np.flatnonzero(np.concatenate(
                [stream.truth[b][0] for b in range(seg["start"], seg["start"] + seg["blocks"])]))[0]) // p
            # The EB keeps idles more than 2P cycles apart, so not every slip can get one.
            if all(abs(change + 2 - other) > 2 * p + 1 for other in idle_before):
                idle_before.add(change + 2)
    stream.schedule(np.random.default_rng(52), idle_before)
    assert min(idle_before) < slip_segments[0]["start"] + slip_segments[0]["blocks"]
    for b in idle_before:
        assert stream.slots[b] - stream.slots[b - 1] == 2, f"no idle cycle ahead of block {b}"
    records = await run_stream(dut, stream)
    results = compare(dut, stream, records)

    for index in range(2):
        locked, first_slip, second_slip = stream.segments[3 * index:3 * index + 3]
        first = lock_blocks(stream, results, locked)
        assert first is not None, f"S={locked['spacing']}: no lock before the slips"
        end = second_slip["start"] + second_slip["blocks"]
        truth_flags = np.concatenate([stream.truth[b][0] for b in range(first, end)]).astype(bool)
        allowed = np.zeros(truth_flags.size, dtype=bool)
        for seg in (first_slip, second_slip):
            at = (seg["start"] - first) * p
            allowed[at:at + int(np.flatnonzero(truth_flags[at:])[0])] = True
        for o in range(2):
            got_re = np.concatenate([results[b][0][o][0] for b in range(first, end)])
            got_im = np.concatenate([results[b][0][o][1] for b in range(first, end)])
            got_flags = np.concatenate([results[b][1][o] for b in range(first, end)]).astype(bool)
            ref_re = np.concatenate([stream.truth[b][1 + o][0] for b in range(first, end)])
            ref_im = np.concatenate([stream.truth[b][1 + o][1] for b in range(first, end)])
            assert np.array_equal(got_flags, truth_flags), f"S={locked['spacing']} output {o}: flags off the pilots"
            wrong = ((got_re < 0) != (ref_re < 0)) | ((got_im < 0) != (ref_im < 0))
            extra = np.flatnonzero(wrong & ~allowed)
            assert extra.size == 0, (f"S={locked['spacing']} output {o}: {extra.size} wrong symbols beyond the "
                                     f"slip windows, first at symbol {extra[0] + first * p}")
            missed = np.flatnonzero(allowed & ~wrong)
            assert missed.size == 0, f"S={locked['spacing']} output {o}: symbols before the first pilot corrected"
            dut._log.info("S=%d output %d: %d wrong symbols, all between a slip and its first pilot",
                          locked["spacing"], o, int(wrong.sum()))
