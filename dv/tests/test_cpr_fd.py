import cocotb
import numpy as np

from model import chain, cpr
from tb.bus import pack_struct, unpack_cplx, unpack_struct
from test_cpr import LAT, LAT_ERR, STRUCTS, SYM_W, Stream, build_p, cfg, run_stream

ERR_CYCLES = 4


# STIMULUS
class MarkedStream(Stream):
    """The CPR stream with the mark bit set on chosen valid blocks."""

    def __init__(self, rng, p, blocks, valid, marks, **kwargs):
        super().__init__(rng, p, blocks, valid, **kwargs)
        self.slots = np.flatnonzero(self.valid)
        self.mark = np.zeros(self.cycles, dtype=np.int64)
        self.mark[self.slots[list(marks)]] = 1
        gaps = np.diff(np.flatnonzero(self.mark))
        assert gaps.size == 0 or gaps.min() >= ERR_CYCLES, "marked blocks closer than four cycles"

    def ports(self, tail=LAT_ERR + 8):
        side = STRUCTS["sym_side_t"]
        out = super().ports(tail)
        for t, values in enumerate(out):
            if t < self.cycles and self.mark[t] and self.valid[t]:
                fields = unpack_struct(side, values["side_i"])
                fields["mark"] = 1
                values["side_i"] = pack_struct(side, **fields)
        return out

    def expected(self):
        """Model results per valid block (cycle, out, err); err holds all P lanes of a marked block."""
        model = cpr.CprModel(self.p, eq_fd=True)
        results = []
        working = None
        slots = self.slots
        for index, t in enumerate(slots[:-1]):
            if working is None or self.epoch[t] != working[0]:
                working = (self.epoch[t], dict(self.cfg[t], mod=int(self.mod[t])))
            nxt = slots[index + 1]
            next_mod = working[1]["mod"] if self.epoch[nxt] == working[0] else int(self.mod[nxt])
            out, err, _ = model.block(
                ((self.x[0, t], self.x[1, t]), (self.y[0, t], self.y[1, t])),
                ((self.x[0, nxt], self.x[1, nxt]), (self.y[0, nxt], self.y[1, nxt])),
                int(self.mode[t]), int(self.ph0[t]), int(self.dw[t]), working[1], next_mod, cycle=int(t),
                mark=bool(self.mark[t]))
            results.append((t, out, err))
        return results


def check(dut, stream, records):
    """Every symbol block, sideband and error cycle against the model; returns the errors per marked block."""
    p = stream.p
    quarter = p // 4
    side = STRUCTS["sym_side_t"]
    eside = STRUCTS["side_t"]
    ports = stream.ports()

    # SIDEBANDS
    error_cycles = {}
    for t in np.flatnonzero(stream.mark):
        for c in range(ERR_CYCLES):
            error_cycles[t + LAT_ERR + c] = (t, c)
    for t in range(len(ports) - LAT_ERR - ERR_CYCLES):
        assert records[t + LAT]["side_o"] == ports[t]["side_i"], \
            f"side_o in cycle {t + LAT}: {records[t + LAT]['side_o']} expected {ports[t]['side_i']}"
    for u in range(LAT_ERR, len(records)):
        got = unpack_struct(eside, records[u]["err_side_o"])
        if u in error_cycles:
            t, c = error_cycles[u]
            assert got == {"valid": 1, "epoch": int(stream.epoch[t])}, \
                f"err_side_o in cycle {u}, error cycle {c} of the block marked in cycle {t}: {got}"
            assert records[u]["err_phase_o"] == c, \
                f"err_phase_o in cycle {u}: {records[u]['err_phase_o']} expected {c}"
        else:
            assert got["valid"] == 0, f"err_side_o.valid high in cycle {u}, no marked block behind it"

    # SYMBOLS AND ERRORS
    errors = {}
    for block, (t, out, err) in enumerate(stream.expected()):
        rec = records[t + LAT]
        for name, (re, im) in zip(("x_o", "y_o"), out):
            got = unpack_cplx(rec[name], SYM_W, p)
            bad = np.flatnonzero((got[0] != re) | (got[1] != im))
            assert bad.size == 0, f"{name} block {block} (input cycle {t}) lane {bad[0]} differs from the model"
        if not stream.mark[t]:
            continue
        got_block = []
        for name, (re, im) in zip(("err_x_o", "err_y_o"), err):
            lanes = [unpack_cplx(records[t + LAT_ERR + c][name], SYM_W, quarter) for c in range(ERR_CYCLES)]
            got_re = np.concatenate([lane[0] for lane in lanes])
            got_im = np.concatenate([lane[1] for lane in lanes])
            bad = np.flatnonzero((got_re != re) | (got_im != im))
            assert bad.size == 0, (
                f"{name} of the block marked in cycle {t} (mode {stream.mode[t]}), lane {bad[0]} in error cycle "
                f"{bad[0] // quarter}: got ({got_re[bad[0]]}, {got_im[bad[0]]}) expected "
                f"({re[bad[0]]}, {im[bad[0]]})")
            got_block.append((got_re, got_im))
        errors[int(np.count_nonzero(stream.valid[:t]))] = got_block
    return errors


def schedule(rng, p, blocks, idle_after):
    """Valid flags with single idles 2P or more apart, and an idle in cycle 1, 2 or 3 after each block of
    idle_after (block: cycle offset), which must lie far enough apart for that."""
    valid = []
    block = 0
    since = 2 * p + 1
    gap = int(rng.integers(2 * p + 1, 3 * p + 1))
    wanted = {}
    while block < blocks:
        cycle = len(valid)
        due = wanted.pop(cycle, None) is not None
        upcoming = any(b >= block and b - block <= 2 * p + 4 for b in idle_after) or wanted
        if due or (since >= gap and not upcoming):
            assert since > 2 * p, "marked blocks with an idle behind them lie too close"
            valid.append(False)
            since, gap = 0, int(rng.integers(2 * p + 1, 3 * p + 1))
            continue
        valid.append(True)
        since += 1
        if block in idle_after:
            wanted[cycle + idle_after[block]] = block
        block += 1
    return np.array([False, False] + valid + [True] * 4)


def marks_for(p, blocks, spacing):
    """Marked blocks every `spacing` blocks with a pair four blocks apart, and the marks that get an idle
    behind them, cycling through the three error cycles."""
    marks = list(range(5, blocks - 8, spacing))
    marks.insert(1, marks[0] + ERR_CYCLES)
    idle_after = {}
    last = -4 * p
    for m in marks:
        if m - last > 2 * p + 8:
            idle_after[m] = 1 + len(idle_after) % 3
            last = m
    return marks, idle_after


async def run_marked(dut, seed, valid, marks, blocks, **kwargs):
    p = build_p(dut)
    stream = MarkedStream(np.random.default_rng(seed), p, blocks, valid, marks, **kwargs)
    stream.set_cfg(0, **cfg())
    records = await run_stream(dut, stream)
    return stream, check(dut, stream, records)


# TESTS
@cocotb.test()
async def test_error_return(dut):
    """Errors of marked blocks over four cycles in every mode, through commits, against the model."""
    p = build_p(dut)
    blocks = 420 if p == 32 else 240
    marks, idle_after = marks_for(p, blocks, 9 if p == 32 else 11)
    valid = schedule(np.random.default_rng(211), p, blocks, idle_after)
    stream = MarkedStream(np.random.default_rng(212), p, blocks, valid, marks, offset=0.0005,
                          linewidth_t=2e-5, snr_db=12)
    stream.set_cfg(0, **cfg())
    third = stream.cycles // 3
    stream.commit(third, mod=1, **cfg(vv_n=3, kp_shift=4))
    stream.commit(2 * third, mod=0, **cfg(vv_en=0, kp_shift=6))
    records = await run_stream(dut, stream)
    errors = check(dut, stream, records)
    behind = [c for c in range(1, ERR_CYCLES)
              if any(not stream.valid[t + c] for t in np.flatnonzero(stream.mark))]
    dut._log.info("P=%d: %d marked blocks matched the model, idles in error cycles %s", p, len(errors), behind)
    assert behind == [1, 2, 3][:len(idle_after)], f"idles fell only in error cycles {behind}"


@cocotb.test()
async def test_idles_after_mark(dut):
    """The same marked blocks return the same errors with and without idles in their four error cycles."""
    p = build_p(dut)
    blocks = 230 if p == 32 else 220
    marks, idle_after = marks_for(p, blocks, 9)
    dense = schedule(np.random.default_rng(221), p, blocks, idle_after)
    plain = np.zeros_like(dense)
    plain[2:blocks + 6] = True
    runs = []
    for valid in (plain, dense):
        _, errors = await run_marked(dut, 222, valid, marks, blocks, offset=0.001, snr_db=14)
        runs.append(errors)
    assert sorted(runs[0]) == sorted(runs[1]) == marks, "marked blocks differ between runs"
    for block in runs[0]:
        for pol in range(2):
            for part in range(2):
                assert np.array_equal(runs[0][block][pol][part], runs[1][block][pol][part]), \
                    f"errors of marked block {block} depend on the idles behind it"
    dut._log.info("%d marked blocks, %d with an idle in their error cycles: errors identical without the idles",
                  len(marks), len(idle_after))
