import cocotb
import numpy as np

from model import pilot
from tb.bus import pack_cplx, pack_struct, run_cycles, start_clock_reset, unpack, unpack_cplx
from test_pilot_sync import (STRUCTS, SYM_W, channel, idle_cycles, lock_block, lock_bound, streams, transmit,
                             wrong_symbols)

REACH = 15


async def run_skew(dut, spacing, start, rotations, swap, skew, blocks, seed):
    """One stream with Y delayed by `skew` symbols; every output block checked against the model.

    Returns the transmitted bits and pilots and the output records in block order.
    """
    p = len(dut.flag_x_o)
    lat = pilot.lat_pilot(p, eq_fd=True)
    rng = np.random.default_rng(seed)
    bits, pilots = transmit(rng, blocks * p, spacing, start)
    received = channel(rng, bits, rotations, swap, None, 100, (), skew)
    settings = dict(spacing=spacing, lock_count=8, err_limit=4, diff_en=0)
    cfg = pack_struct(STRUCTS["cfg_pilot_t"], **settings)
    side = STRUCTS["sym_side_t"]

    # STIMULUS
    idle = idle_cycles(rng, blocks + blocks // p + 9, p)
    stimulus, source, inputs = [], [], []
    block = 0
    for t in range(len(idle)):
        values = {"cfg_i": cfg, "restart_i": 0, "x_i": 0, "y_i": 0, "side_i": 0}
        if idle[t] or block >= blocks:
            source.append(None)
        else:
            span = slice(block * p, (block + 1) * p)
            x = (received[0][0][span], received[0][1][span])
            y = (received[1][0][span], received[1][1][span])
            values["x_i"] = pack_cplx(*x, SYM_W)
            values["y_i"] = pack_cplx(*y, SYM_W)
            values["side_i"] = pack_struct(side, valid=1, mode=3, usable=1)
            inputs.append((x, y))
            source.append(block)
            block += 1
        stimulus.append(values)
    stimulus += [{"side_i": 0}] * (lat + 2)
    source += [None] * (lat + 2)
    assert block == blocks

    for name, value in stimulus[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    records = await run_cycles(dut, stimulus, ["x_o", "y_o", "flag_x_o", "flag_y_o", "lock_o", "side_o"])

    # MODEL
    model = pilot.PilotModel(p, eq_fd=True)
    want = []
    for x, y in inputs:
        want += model.block(x, y, 0, settings)
    want += model.flush()

    # OUTPUT BLOCKS
    out = []
    for t, rec in enumerate(records):
        origin = source[t - lat] if t >= lat else None
        valid = (rec["side_o"] >> 1) & 1
        assert valid == (origin is not None), f"cycle {t}: valid {valid}, input block {origin}"
        if origin is None:
            continue
        expect = want[origin]
        lock = expect["lock"][0] | expect["lock"][1] << 1
        assert rec["lock_o"] == lock, f"block {origin}: lock_o {rec['lock_o']} expected {lock}"
        for o, (data, flags) in enumerate((("x_o", "flag_x_o"), ("y_o", "flag_y_o"))):
            got_flags = unpack(rec[flags], 1, p, signed=False)
            assert np.array_equal(got_flags, expect["flags"][o]), \
                (f"Y skew {skew}, block {origin}, {flags}: lanes {np.flatnonzero(got_flags).tolist()} expected "
                 f"{np.flatnonzero(expect['flags'][o]).tolist()}")
            re, im = unpack_cplx(rec[data], SYM_W, p)
            bad = np.flatnonzero((re != expect["sym"][o][0]) | (im != expect["sym"][o][1]))
            assert bad.size == 0, f"Y skew {skew}, block {origin}, {data} lane {bad[0]} differs from the model"
        out.append(rec)
    return p, bits, pilots, out


def reach_cases():
    """Every distance from 1 to 15 once at S = 32, 48 or 64 with the sign and exchange alternating, and both signs
    of the largest distances at S = 32, where they come closest to S/2."""
    cases = [((-1) ** distance * distance, distance % 3 == 0, (32, 48, 64)[distance % 3])
             for distance in range(1, REACH + 1)]
    return cases + [(REACH, True, 32), (-(REACH - 1), False, 32), (REACH - 1, True, 64)]


@cocotb.test()
async def test_skew_realignment(dut):
    """Y late or early by every distance up to 15 symbols, tributaries exchanged in a third of the runs: outputs
    realigned."""
    p = len(dut.flag_x_o)
    for index, (skew, swap, spacing) in enumerate(reach_cases()):
        start = 5 + 3 * index
        blocks = lock_bound(8) * spacing // p + 30
        p, bits, pilots, out = await run_skew(dut, spacing, start, (index % 4, 3 - index % 4), swap, skew,
                                              blocks, 50 + index)
        decided, flags, lock = streams(out, p)
        first = lock_block(out, 8, spacing, p) + 1
        assert lock[:, first:].all(), f"Y skew {skew}: lock_o dropped after lock"
        assert np.array_equal(flags[0, first * p:], flags[1, first * p:]), f"Y skew {skew}: pilots not aligned"
        wrong = wrong_symbols(decided, bits, flags, pilots, max(skew, 0), first * p)
        assert wrong[0].size == 0 and wrong[1].size == 0, \
            f"Y skew {skew}, swap {swap}: outputs differ from their tributaries at {wrong[0][:3]} / {wrong[1][:3]}"
        dut._log.info("S=%d, Y skew %+d, swap %d: model-exact, X and Y aligned over %d symbols", spacing, skew,
                      swap, decided.shape[1] - first * p)


@cocotb.test()
async def test_skew_beyond_reach(dut):
    """A skew of 16 symbols is beyond the reach: X and Y leave unaligned, as the model has it."""
    p = len(dut.flag_x_o)
    spacing = 64
    for index, skew in enumerate((REACH + 1, -(REACH + 1))):
        blocks = lock_bound(8) * spacing // p + 30
        p, bits, pilots, out = await run_skew(dut, spacing, 9, (1, 2), False, skew, blocks, 70 + index)
        _, flags, _ = streams(out, p)
        first = (lock_block(out, 8, spacing, p) + 1) * p
        x_lanes = np.flatnonzero(flags[0])
        inside = x_lanes[(x_lanes >= first + REACH + 1) & (x_lanes < flags.shape[1] - REACH - 1)]
        assert inside.size >= 4, f"Y skew {skew}: too few pilots after lock"
        assert flags[1, inside + skew].all() and not flags[1, inside].any(), \
            f"Y skew {skew}: Y pilots are not {skew} symbols from the X pilots"
        dut._log.info("Y skew %+d: outputs model-exact and left %d symbols apart", skew, skew)
