import cocotb
import numpy as np

from model import chain, cpr
from tb.bus import (pack_cplx, pack_struct, pkg_structs, run_cycles, start_clock_reset, unpack_cplx,
                    unpack_struct)

SYM_W = 12
LAT = 37
LAT_ERR = 38
STRUCTS = pkg_structs()
ERR_NONE, ERR_CMA, ERR_RDE, ERR_DD = range(4)


def build_p(dut):
    return len(dut.x_i) // (2 * SYM_W)


# STIMULUS
class Stream:
    """Valid blocks of a symbol stream spread over cycles with idles, commits and restarts."""

    def __init__(self, rng, p, blocks, valid, offset=0.0, linewidth_t=0.0, snr_db=14.0, scale=1.0, burst=None,
                 fmt="qpsk"):
        self.p = p
        self.valid = valid
        self.cycles = len(valid)
        assert valid.sum() >= blocks
        count = blocks * p
        sym, self.bits, _ = chain.tx_stream(rng, count, mod=fmt)
        carrier = chain.carrier(count, rng, offset=offset, linewidth_t=linewidth_t,
                                phase0=rng.uniform(-np.pi, np.pi))
        if burst is not None:
            start, length, turn = burst
            carrier[start:] += turn * np.clip((np.arange(count - start)) / length, 0, 1)
        rx = chain.awgn(sym * np.exp(1j * carrier), rng, snr_db) * scale
        re, im = chain.to_fixed(rx)
        self.x = np.zeros((2, self.cycles, p), dtype=np.int64)
        self.y = np.zeros((2, self.cycles, p), dtype=np.int64)
        self.x[:] = rng.integers(-2048, 2048, self.x.shape)
        self.y[:] = rng.integers(-2048, 2048, self.y.shape)
        slots = np.flatnonzero(valid)[:blocks]
        self.x[0, slots] = re[0].reshape(blocks, p)
        self.x[1, slots] = im[0].reshape(blocks, p)
        self.y[0, slots] = re[1].reshape(blocks, p)
        self.y[1, slots] = im[1].reshape(blocks, p)
        self.valid = valid.copy()
        self.valid[slots[-1] + 1:] = False
        self.mode = rng.choice([ERR_NONE, ERR_CMA, ERR_RDE, ERR_DD], size=self.cycles)
        self.usable = rng.integers(0, 2, self.cycles)
        self.ph0 = rng.integers(0, 1 << 16, self.cycles)
        self.dw = rng.integers(0, 1 << 16, self.cycles)
        block_rng = np.random.default_rng(rng.integers(1 << 30))
        self.mode[slots] = block_rng.choice([ERR_CMA, ERR_CMA, ERR_DD, ERR_DD, ERR_NONE, ERR_RDE], size=blocks)
        self.ph0[slots] = block_rng.integers(0, 1 << 16, blocks)
        self.dw[slots] = block_rng.integers(0, 1 << 16, blocks)
        self.epoch = np.zeros(self.cycles, dtype=np.int64)
        self.restart = np.zeros(self.cycles, dtype=np.int64)
        self.cfg = [None] * self.cycles
        self.mod = np.zeros(self.cycles, dtype=np.int64)
        self.pilot_lock = np.zeros((self.cycles, 2), dtype=np.int64)

    def set_cfg(self, cycle, mod=None, **cfg):
        for t in range(cycle, self.cycles):
            self.cfg[t] = cfg
        if mod is not None:
            self.mod[cycle:] = mod

    def commit(self, cycle, mod=None, **cfg):
        self.epoch[cycle:] ^= 1
        self.set_cfg(cycle, mod, **cfg)

    def ports(self, tail=LAT_ERR + 4):
        side = STRUCTS["sym_side_t"]
        layout = STRUCTS["cfg_cpr_t"]
        out = []
        for t in range(self.cycles + tail):
            c = min(t, self.cycles - 1)
            valid = int(self.valid[c]) if t < self.cycles else 0
            out.append({
                "x_i": pack_cplx(self.x[0, c], self.x[1, c], SYM_W),
                "y_i": pack_cplx(self.y[0, c], self.y[1, c], SYM_W),
                "side_i": pack_struct(side, valid=valid, epoch=int(self.epoch[c]),
                                      mode=int(self.mode[c]) if valid else ERR_NONE,
                                      usable=int(self.usable[c])),
                "cfg_i": pack_struct(layout, **self.cfg[c]),
                "mod_i": int(self.mod[c]),
                "foe_ph0_i": int(self.ph0[c]),
                "foe_dw_i": int(self.dw[c]),
                "restart_i": int(self.restart[c]) if t < self.cycles else 0,
                "pilot_lock_i": int(self.pilot_lock[c, 0] | self.pilot_lock[c, 1] << 1),
            })
        return out

    def expected(self, include_last=False, model=None):
        """Model results per valid block: (cycle, out, err, phase).

        The last block has no lookahead, so it is left out unless V&V is off.
        """
        model = cpr.CprModel(self.p) if model is None else model
        for t, pol in zip(*np.nonzero(self.pilot_lock[:-1] > self.pilot_lock[1:])):
            model.pilot_loss(int(pol), int(t) + 1)
        slots = np.flatnonzero(self.valid)
        results = []
        working = None
        pending = False
        last = -1
        for index, t in enumerate(slots if include_last else slots[:-1]):
            pending |= bool(self.restart[last + 1:t].any())
            last = t
            if pending:
                model.restart()
                pending = False
            pending = bool(self.restart[t])
            if working is None or self.epoch[t] != working[0]:
                working = (self.epoch[t], dict(self.cfg[t], mod=int(self.mod[t])))
            nxt = slots[min(index + 1, len(slots) - 1)]
            next_mod = working[1]["mod"] if self.epoch[nxt] == working[0] else int(self.mod[nxt])
            out, err, phase = model.block(
                ((self.x[0, t], self.x[1, t]), (self.y[0, t], self.y[1, t])),
                ((self.x[0, nxt], self.x[1, nxt]), (self.y[0, nxt], self.y[1, nxt])),
                int(self.mode[t]), int(self.ph0[t]), int(self.dw[t]), working[1], next_mod, cycle=int(t))
            results.append((t, out, err, phase))
        return results, model


async def run_stream(dut, stream):
    ports = stream.ports()
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    return await run_cycles(dut, ports, ["x_o", "y_o", "side_o", "err_x_o", "err_y_o", "err_side_o",
                                         "err_phase_o", "stat_o"])


def compare(dut, stream, records, include_last=False):
    """Check every valid block and every sideband cycle against the model; return the model."""
    p = stream.p
    side = STRUCTS["sym_side_t"]
    eside = STRUCTS["side_t"]
    ports = stream.ports()
    for t in range(len(ports) - LAT_ERR):
        want = ports[t]["side_i"]
        assert records[t + LAT]["side_o"] == want, \
            f"side_o in cycle {t + LAT}: {records[t + LAT]['side_o']} expected {want} " \
            f"(neighbours {[records[t + LAT + d]['side_o'] for d in (-2, -1, 1, 2)]}, " \
            f"inputs {[ports[t + d]['side_i'] for d in (0, 1, 2, 3)]})"
        got_err = records[t + LAT_ERR]["err_side_o"]
        fields = unpack_struct(side, want)
        assert got_err == pack_struct(eside, valid=fields["valid"], epoch=fields["epoch"]), \
            f"err_side_o in cycle {t + LAT_ERR}"

    results, model = stream.expected(include_last)
    for block, (t, out, err, phase) in enumerate(results):
        rec = records[t + LAT]
        for name, (re, im) in zip(("x_o", "y_o"), out):
            assert rec[name] is not None, f"{name} unknown for block {block}"
            got = unpack_cplx(rec[name], SYM_W, p)
            bad = np.flatnonzero((got[0] != re) | (got[1] != im))
            assert bad.size == 0, (f"{name} block {block} (input cycle {t}) lane {bad[0]}: "
                                   f"got ({got[0][bad[0]]}, {got[1][bad[0]]}) "
                                   f"expected ({re[bad[0]]}, {im[bad[0]]})")
        rec = records[t + LAT_ERR]
        assert rec["err_phase_o"] == phase, f"err_phase_o block {block}: {rec['err_phase_o']} expected {phase}"
        for name, (re, im) in zip(("err_x_o", "err_y_o"), err):
            got = unpack_cplx(rec[name], SYM_W, p // 4)
            bad = np.flatnonzero((got[0] != re) | (got[1] != im))
            assert bad.size == 0, (f"{name} block {block} (input cycle {t}, mode "
                                   f"{stream.mode[t]}) lane {bad[0]}: got ({got[0][bad[0]]}, "
                                   f"{got[1][bad[0]]}) expected ({re[bad[0]]}, {im[bad[0]]})")
    return results, model


def cfg(**overrides):
    base = dict(vv_en=1, vv_n=8, dpll_en=1, kp_shift=5, ki_shift=7, l2=0, aid_en=1, aid_shift=4, aid_count=8,
                aid_thresh=1024, nolock_blocks=0)
    base.update(overrides)
    return base


async def bit_true(dut, l2, seed):
    p = build_p(dut)
    rng = np.random.default_rng(seed)
    blocks = 240 if p == 32 else 90
    valid = chain.idle_pattern(rng, blocks + blocks // 8 + 20, p)
    valid[:2] = False
    burst = (blocks * p // 6, 3 * p, 0.6 * np.pi)  # phase-noise burst worth a quadrant slip
    stream = Stream(rng, p, blocks, valid, offset=0.0005, linewidth_t=2e-5, snr_db=12, burst=burst)
    stream.set_cfg(0, **cfg(l2=l2))
    third = stream.cycles // 3
    stream.commit(third, **cfg(l2=l2, vv_n=3, kp_shift=4, ki_shift=6, aid_count=2, aid_thresh=4000,
                               nolock_blocks=12))
    stream.restart[third + 17] = 1
    stream.commit(2 * third, **cfg(l2=l2, vv_en=0, vv_n=20, kp_shift=6, ki_shift=9))
    stream.commit(2 * third + 30, **cfg(l2=l2, dpll_en=0, vv_n=0))
    stream.commit(2 * third + 45, **cfg(l2=l2, vv_n=16))
    records = await run_stream(dut, stream)
    results, _ = compare(dut, stream, records)
    dut._log.info("%d valid blocks matched the model", len(results))


# TESTS
@cocotb.test()
async def test_bit_true_l1(dut):
    """V&V and DPLL with l = 1 against the model, with idles, commits and a restart."""
    await bit_true(dut, 0, 101)


@cocotb.test()
async def test_bit_true_l2(dut):
    """V&V and DPLL with l = 2 against the model, with idles, commits and a restart."""
    await bit_true(dut, 1, 102)


@cocotb.test()
async def test_idle_invariance(dut):
    """The same valid blocks without idles and with dense idles give identical outputs."""
    p = build_p(dut)
    blocks = 400 if p == 32 else 150
    runs = []
    for dense in (False, True):
        rng = np.random.default_rng(7)
        valid = np.ones(blocks + blocks // 4 + 4, dtype=bool)
        if dense:
            valid = chain.idle_pattern(np.random.default_rng(8), len(valid), p)
            valid[0] = True
        stream = Stream(rng, p, blocks, valid, offset=0.001, snr_db=12)
        stream.set_cfg(0, **cfg())
        records = await run_stream(dut, stream)
        compare(dut, stream, records)
        slots = np.flatnonzero(stream.valid)
        idles = int((~stream.valid[slots[0]:slots[-1]]).sum())
        assert idles >= (blocks // (3 * p) if dense else 0)
        dut._log.info("%d valid blocks, %d idle cycles among them", blocks, idles)
        runs.append([(records[t + LAT]["x_o"], records[t + LAT]["y_o"], records[t + LAT_ERR]["err_x_o"],
                      records[t + LAT_ERR]["err_y_o"]) for t in slots[:blocks - 1]])
    assert runs[0] == runs[1], "results depend on the idle pattern"


async def capture_run(dut, kp_shift, offset, blocks, seed):
    """Bit-true run at a carrier offset with V&V off; returns the per-block frequency of both loops."""
    p = build_p(dut)
    rng = np.random.default_rng(seed)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid, offset=offset, snr_db=12.0)
    stream.ph0[:] = 0
    stream.dw[:] = 0
    stream.mode[stream.valid] = ERR_DD
    stream.set_cfg(0, **cfg(vv_en=0, kp_shift=kp_shift, ki_shift=7, l2=0))
    records = await run_stream(dut, stream)
    results, model = compare(dut, stream, records, include_last=True)
    stat = unpack_struct(STRUCTS["stat_cpr_t"], records[-1]["stat_o"])
    freq = [int(cpr.signed((stat["freq"] >> (16 * pol)) & 0xFFFF, 16)) for pol in range(2)]
    assert freq == [pol.freq for pol in model.pols], f"stat_o.freq {freq}"
    return freq


@cocotb.test()
async def test_capture(dut):
    """Offset 0.1/T with the estimator and V&V off at Ki = 2^-7 and L = P.

    The small build must capture it at Kp = 2^-4 and is also measured at Kp = 2^-5. The large
    build runs at its own Kp = 2^-6 and 2^-5 and is only measured.
    """
    p = build_p(dut)
    offset = 0.1
    blocks = 400 if p == 32 else 150
    target = offset * (1 << 16)
    settings = (4, 5) if p == 32 else (6, 5)
    captured = {}
    for kp_shift in settings:
        freq = await capture_run(dut, kp_shift, offset, blocks, 91)
        error = max(abs(f - target) for f in freq) / (1 << 16)
        captured[kp_shift] = error < 0.002
        dut._log.info("Kp = 2^-%d: integral frequency %s, offset %d, residual %.4f/T, %s",
                      kp_shift, freq, round(target), error,
                      "captured" if captured[kp_shift] else "not captured")
    for kp_shift in settings:
        found = [off for off in (0.002, 0.005, 0.01, 0.02, 0.05) if model_captures(p, kp_shift, off, blocks)]
        dut._log.info("Kp = 2^-%d, bit-true model without noise: captured %s cycles per symbol", kp_shift, found)
    if p == 32:
        assert captured[4], "offset 0.1/T not captured at Kp = 2^-4, Ki = 2^-7"


def model_captures(p, kp_shift, offset, blocks, seed=92):
    """Capture at one offset on the bit-true model alone, noise-free."""
    rng = np.random.default_rng(seed)
    count = blocks * p
    sym, _, _ = chain.tx_stream(rng, count)
    re, im = chain.to_fixed(sym * np.exp(1j * chain.carrier(count, rng, offset=offset)))
    state = cpr.CprPolarization(p)
    setting = cfg(vv_en=0, kp_shift=kp_shift, ki_shift=7, l2=0)
    for b in range(blocks):
        lanes = slice(b * p, (b + 1) * p)
        state.block(re[0, lanes], im[0, lanes], re[0, lanes], im[0, lanes], setting)
    return abs(state.freq - offset * (1 << 16)) < 0.002 * (1 << 16)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while blocks flow, released with a valid block on the port; the new run is exact."""
    p = build_p(dut)
    blocks = 120 if p == 32 else 60
    rng = np.random.default_rng(103)
    first = Stream(rng, p, blocks, np.ones(blocks + 4, dtype=bool), offset=0.001)
    first.set_cfg(0, **cfg())
    ports = first.ports()
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    await run_cycles(dut, ports[:blocks // 2], [])

    valid = chain.idle_pattern(rng, blocks + blocks // 8 + 4, p)
    valid[0] = True
    second = Stream(rng, p, blocks, valid, offset=-0.001, linewidth_t=2e-5)
    second.set_cfg(0, **cfg(l2=1, kp_shift=4))
    records = await run_stream(dut, second)
    results, _ = compare(dut, second, records)
    dut._log.info("%d valid blocks after a reset in mid-traffic matched the model", len(results))


# 16QAM
MOD_QPSK, MOD_16QAM = 0, 1
RING_EDGES = ((321, 460), (359, 431), (94, 553), (240, 507), (81, 853), (164, 841), (38, 856))
SLICER_EDGES = (-2048, -687, -459, -458, -457, -229, -1, 0, 1, 229, 457, 458, 459, 687, 2047)


async def qam16_bit_true(dut, l2, seed):
    p = build_p(dut)
    rng = np.random.default_rng(seed)
    blocks = 240 if p == 32 else 90
    valid = chain.idle_pattern(rng, blocks + blocks // 8 + 20, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid, offset=0.0004, linewidth_t=1e-5, snr_db=22, fmt="16qam")
    stream.set_cfg(0, MOD_16QAM, **cfg(l2=l2))
    third = stream.cycles // 3
    stream.commit(third, MOD_QPSK, **cfg(l2=l2, vv_n=5, kp_shift=4, ki_shift=6))
    stream.commit(third + 9, MOD_16QAM, **cfg(l2=l2, vv_n=12, kp_shift=6, ki_shift=8))
    stream.restart[third + 30] = 1
    stream.commit(2 * third, MOD_16QAM, **cfg(l2=l2, vv_en=0, kp_shift=5, ki_shift=9))
    stream.commit(2 * third + 40, MOD_16QAM, **cfg(l2=l2, dpll_en=0, vv_n=2))
    records = await run_stream(dut, stream)
    results, model = compare(dut, stream, records)
    rings = np.bincount(cpr.rings(stream.x[0][valid], stream.x[1][valid], MOD_16QAM).ravel(), minlength=3)
    dut._log.info("%d valid blocks matched the model; X symbols per ring %s", len(results), rings.tolist())


@cocotb.test()
async def test_qam16_bit_true_l1(dut):
    """16QAM V&V ring selection, nearest-point DPLL and every error mode, l = 1, with QPSK commits between."""
    await qam16_bit_true(dut, 0, 111)


@cocotb.test()
async def test_qam16_bit_true_l2(dut):
    """As above with l = 2 and another seed."""
    await qam16_bit_true(dut, 1, 112)


@cocotb.test()
async def test_qam16_edges(dut):
    """Ring thresholds and slicer edges with both stages off, so the output symbol is the input.

    Every block carries symbols at the exact ring powers around 6d^2 and 14d^2, components on the
    16QAM slicer edges and the 12-bit extremes, in CMA, RDE and DD modes.
    """
    p = build_p(dut)
    rng = np.random.default_rng(113)
    blocks = 60
    valid = np.ones(blocks + 4, dtype=bool)
    stream = Stream(rng, p, blocks, valid, snr_db=30, fmt="16qam")
    edges = [(re * sr, im * si) for re, im in RING_EDGES for sr in (1, -1) for si in (1, -1)]
    edges += [(im, re) for re, im in edges]
    edges += [(a, b) for a in SLICER_EDGES for b in SLICER_EDGES]
    edges = np.array(edges)
    slots = np.flatnonzero(stream.valid)
    for pol, data in ((0, stream.x), (1, stream.y)):
        for t in slots:
            pick = edges[rng.integers(0, len(edges), p)]
            data[0, t], data[1, t] = pick[:, 0], pick[:, 1]
    stream.mode[slots] = rng.choice([ERR_CMA, ERR_RDE, ERR_DD], size=len(slots))
    stream.ph0[slots[::2]] = 0
    stream.dw[slots[::2]] = 0
    stream.set_cfg(0, MOD_16QAM, **cfg(vv_en=0, dpll_en=0))
    records = await run_stream(dut, stream)
    results, _ = compare(dut, stream, records, include_last=True)
    for t, out, _, _ in results:
        for (re, im), pol_data in zip(out, (stream.x, stream.y)):
            assert np.array_equal(re, pol_data[0, t]) and np.array_equal(im, pol_data[1, t]), \
                "output differs from the input with both stages off"
    dut._log.info("%d edge blocks matched the model", len(results))
