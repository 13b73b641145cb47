import cocotb
import numpy as np

from model import chain, foe
from tb.bus import (pack_cplx, pack_struct, pkg_structs, run_cycles, start_clock_reset, unpack_cplx,
                    unpack_struct)

SYM_W = 12
LAT = foe.LAT
STRUCTS = pkg_structs()


def build_p(dut):
    return len(dut.x_i) // (2 * SYM_W)


# STIMULUS
class Stream:
    def __init__(self, rng, p, cycles):
        self.rng = rng
        self.p = p
        self.cycles = cycles
        self.valid = chain.idle_pattern(rng, cycles, p)
        self.valid[:2] = False
        self.x = rng.integers(-2048, 2048, (2, cycles, p))
        self.y = rng.integers(-2048, 2048, (2, cycles, p))
        self.epoch = np.zeros(cycles, dtype=np.int64)
        self.usable = np.ones(cycles, dtype=np.int64)
        self.mode = rng.integers(0, 4, cycles)
        self.restart = np.zeros(cycles, dtype=np.int64)
        self.cfg = [None] * cycles
        self.offset = np.zeros(cycles)

    def fill(self, start, stop, offset, snr_db=12.0, jitter=0.0, jitter_freq=1e-4):
        """Symbols for the valid cycles in [start, stop) at a carrier offset in cycles per symbol."""
        slots = np.flatnonzero(self.valid[start:stop]) + start
        count = len(slots) * self.p
        sym, _, _ = chain.tx_stream(self.rng, count)
        phase = chain.carrier(count, self.rng, offset=offset, jitter_amp=jitter, jitter_freq=jitter_freq,
                              phase0=self.rng.uniform(-np.pi, np.pi))
        re, im = chain.to_fixed(chain.awgn(sym * np.exp(1j * phase), self.rng, snr_db))
        self.x[0, slots] = re[0].reshape(-1, self.p)
        self.x[1, slots] = im[0].reshape(-1, self.p)
        self.y[0, slots] = re[1].reshape(-1, self.p)
        self.y[1, slots] = im[1].reshape(-1, self.p)
        self.offset[start:stop] = offset

    def set_cfg(self, cycle, commit=True, **cfg):
        if commit:
            self.epoch[cycle:] ^= 1
        for t in range(cycle, self.cycles):
            self.cfg[t] = cfg

    def ports(self):
        side = STRUCTS["sym_side_t"]
        layout = STRUCTS["cfg_foe_t"]
        out = []
        for t in range(self.cycles + LAT + 2):
            c = min(t, self.cycles - 1)
            valid = int(self.valid[c]) if t < self.cycles else 0
            out.append({
                "x_i": pack_cplx(self.x[0, c], self.x[1, c], SYM_W),
                "y_i": pack_cplx(self.y[0, c], self.y[1, c], SYM_W),
                "side_i": pack_struct(side, valid=valid, epoch=int(self.epoch[c]), mode=int(self.mode[c]),
                                      usable=int(self.usable[c])),
                "cfg_i": pack_struct(layout, **self.cfg[c]),
                "restart_i": int(self.restart[c]) if t < self.cycles else 0,
            })
        return out

    def expected(self, model_class=foe.FoeModel):
        model = model_class(self.p)
        out = {}
        for t in range(self.cycles):
            result = model.cycle(bool(self.valid[t]), int(self.epoch[t]), bool(self.usable[t]),
                                 (self.x[0, t], self.x[1, t]), (self.y[0, t], self.y[1, t]), self.cfg[t],
                                 restart=bool(self.restart[t]))
            if result is not None:
                out[t] = result
        return out


async def run_stream(dut, stream):
    ports = stream.ports()
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    return await run_cycles(dut, ports, ["x_o", "y_o", "side_o", "ph0_o", "dw_o", "stat_o"])


def compare(dut, stream, records):
    p = stream.p
    ports = stream.ports()
    for t in range(stream.cycles):
        assert records[t + LAT]["side_o"] == ports[t]["side_i"], f"side_o in cycle {t + LAT}"
    expected = stream.expected()
    for t, (out_x, out_y, ph0, dw) in expected.items():
        rec = records[t + LAT]
        assert (rec["ph0_o"], rec["dw_o"]) == (ph0, dw), \
            f"block of cycle {t}: ph0/dw ({rec['ph0_o']}, {rec['dw_o']}) expected ({ph0}, {dw})"
        for name, (re, im) in (("x_o", out_x), ("y_o", out_y)):
            got = unpack_cplx(rec[name], SYM_W, p)
            bad = np.flatnonzero((got[0] != re) | (got[1] != im))
            assert bad.size == 0, (f"{name} block of cycle {t} lane {bad[0]}: got ({got[0][bad[0]]}, "
                                   f"{got[1][bad[0]]}) expected ({re[bad[0]]}, {im[bad[0]]})")
    last = max(expected)
    stat = unpack_struct(STRUCTS["stat_foe_t"], records[-1]["stat_o"])
    assert stat["dw"] == expected[last][3], f"stat dw {stat['dw']} expected {expected[last][3]}"
    return expected


def signed16(v):
    return v - (1 << 16) if v >= 1 << 15 else v


class UnwrappedFoeModel(foe.FoeModel):
    """The estimate in 34 bits, never brought back into one turn, so dw can leave +/-1/(8T)."""

    @staticmethod
    def _hold(est):
        return est % (1 << 34)


# TESTS
@cocotb.test()
async def test_bit_true(dut):
    """Estimator states, windows, manual step, restart and commits against the cycle model."""
    p = build_p(dut)
    rng = np.random.default_rng(51)
    cycles = 700 if p == 32 else 400
    stream = Stream(rng, p, cycles)
    stream.fill(0, cycles // 2, 0.03)
    stream.fill(cycles // 2, cycles, -0.11)
    stream.set_cfg(0, commit=False, en=1, win_log2=1, avg_shift=1, dw_manual=0)
    stream.usable[:20] = 0
    stream.usable[200:203] = 0
    stream.set_cfg(120, en=1, win_log2=2, avg_shift=0, dw_manual=1234)
    stream.set_cfg(260, en=0, win_log2=2, avg_shift=2, dw_manual=0xF123)
    stream.set_cfg(300, en=1, win_log2=0, avg_shift=3, dw_manual=77)
    stream.restart[cycles // 2 + 5] = 1
    stream.set_cfg(cycles // 2 + 80, en=1, win_log2=3, avg_shift=2, dw_manual=0)
    records = await run_stream(dut, stream)
    expected = compare(dut, stream, records)
    dut._log.info("%d valid blocks matched the model", len(expected))


@cocotb.test()
async def test_range(dut):
    """Offsets across +/-1/(8T), the ends at (1/8 - 0.002)/T, with sinusoidal frequency jitter."""
    p = build_p(dut)
    rng = np.random.default_rng(52)
    offsets = [0.123, -0.123, 0.1, -0.06, 0.0, 0.02, -0.115] if p == 32 else [0.123, -0.123, 0.05]
    span = 150 if p == 32 else 100
    stream = Stream(rng, p, span * len(offsets))
    stream.set_cfg(0, commit=False, en=1, win_log2=3, avg_shift=2, dw_manual=0)
    for index, offset in enumerate(offsets):
        stream.fill(index * span, (index + 1) * span, offset, snr_db=12.0, jitter=0.001)
        if index:
            stream.restart[index * span] = 1
    records = await run_stream(dut, stream)
    expected = compare(dut, stream, records)

    worst = []
    for index, offset in enumerate(offsets):
        settled = [signed16(expected[t][3]) for t in expected
                   if index * span + span * 2 // 3 <= t < (index + 1) * span]
        error = max(abs(dw - offset * 65536) for dw in settled) / 65536
        worst.append(error)
        dut._log.info("offset %+.3f/T: residual up to %.4f/T", offset, error)
    assert max(worst) < 0.004, f"estimate off by {max(worst):.4f}/T"


@cocotb.test()
async def test_idle_invariance(dut):
    """The same valid blocks without idles and with idles give identical outputs, ph0 and dw."""
    p = build_p(dut)
    blocks = 300 if p == 32 else 150
    rng = np.random.default_rng(53)
    source = Stream(rng, p, blocks + 2)
    source.valid[:] = True
    source.fill(0, blocks + 2, -0.07, snr_db=12.0, jitter=0.001)
    runs = []
    for dense in (False, True):
        valid = np.ones(blocks + blocks // (2 * p) + 4, dtype=bool)
        if dense:
            valid = chain.idle_pattern(np.random.default_rng(54), len(valid), p)
        valid[:2] = False
        stream = Stream(np.random.default_rng(55), p, len(valid))
        stream.valid = valid
        slots = np.flatnonzero(valid)[:blocks]
        stream.valid[slots[-1] + 1:] = False
        stream.x[:, slots] = source.x[:, 2:blocks + 2]
        stream.y[:, slots] = source.y[:, 2:blocks + 2]
        stream.usable[:] = 1
        stream.usable[slots[:5]] = 0
        stream.set_cfg(0, commit=False, en=1, win_log2=2, avg_shift=2, dw_manual=0)
        records = await run_stream(dut, stream)
        compare(dut, stream, records)
        runs.append([(records[t + LAT]["x_o"], records[t + LAT]["y_o"], records[t + LAT]["ph0_o"],
                      records[t + LAT]["dw_o"]) for t in slots])
        dut._log.info("%d valid blocks, %d idle cycles among them", blocks,
                      int((~stream.valid[slots[0]:slots[-1]]).sum()))
    differ = [b for b, (a, c) in enumerate(zip(*runs)) if a != c]
    assert not differ, f"{len(differ)} of {blocks} blocks depend on the idle pattern, first block {differ[0]}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while the estimator tracks, released with a valid block on the port; the new run is exact."""
    p = build_p(dut)
    cycles = 200 if p == 32 else 120
    rng = np.random.default_rng(56)
    first = Stream(rng, p, cycles)
    first.fill(0, cycles, 0.05)
    first.set_cfg(0, commit=False, en=1, win_log2=1, avg_shift=1, dw_manual=0)
    ports = first.ports()
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    await run_cycles(dut, ports[:cycles * 3 // 4], [])

    second = Stream(rng, p, cycles)
    second.valid[0] = True
    second.fill(0, cycles, -0.03)
    second.set_cfg(0, commit=False, en=1, win_log2=1, avg_shift=2, dw_manual=0)
    records = await run_stream(dut, second)
    expected = compare(dut, second, records)
    dut._log.info("%d valid blocks after a reset in mid-traffic matched the model", len(expected))


@cocotb.test()
async def test_wrap(dut):
    """Offsets swinging across +/-1/(8T): the window angles cross +/-pi and the estimate follows them across
    and back within one turn."""
    p = build_p(dut)
    rng = np.random.default_rng(57)
    span = 400 if p == 32 else 160
    offsets = (0.1245, -0.1245)
    stream = Stream(rng, p, span * len(offsets))
    stream.set_cfg(0, commit=False, en=1, win_log2=2, avg_shift=2, dw_manual=0)
    for index, offset in enumerate(offsets):

        # three swings of +/-0.002/T per segment
        stream.fill(index * span, (index + 1) * span, offset, snr_db=12.0, jitter=0.002,
                    jitter_freq=3 / (span * p))
        if index:
            stream.restart[index * span] = 1

    # stimulus check on the model alone
    expected = stream.expected()
    unwrapped = stream.expected(UnwrappedFoeModel)
    for index, offset in enumerate(offsets):
        blocks = [t for t in expected if index * span <= t < (index + 1) * span]
        steps = [signed16(expected[t][3]) for t in blocks]
        assert all(-(1 << 13) <= dw <= 1 << 13 for dw in steps), \
            f"model dw outside +/-2^13 at {offset:+.4f}/T: {min(steps)} to {max(steps)}"
        differ = [t for t in blocks if expected[t][3] != unwrapped[t][3]]
        assert len(differ) >= 10, f"at {offset:+.4f}/T the 34-bit estimate differs in {len(differ)} blocks only"
        quarter = {(unwrapped[t][3] - expected[t][3]) % (1 << 16) for t in differ}
        dut._log.info("%+.4f/T: the 34-bit estimate differs in %d of %d blocks, by %s", offset, len(differ),
                      len(blocks), sorted(quarter))

    records = await run_stream(dut, stream)
    compare(dut, stream, records)
