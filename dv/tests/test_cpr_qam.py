"""svl_cpr on 16QAM: bit for bit against the model, lock and the size of every equalizer error.

The port checks need no model of the unit. The output symbols must lie on the
16QAM grid after lock, and each error must have the size that its definition
gives from the port values, because every rotation in it keeps the modulus.
"""
import cocotb
import numpy as np

from model import chain, cpr
from tb.bus import pack_cplx, pack_struct, pkg_structs, run_cycles, start_clock_reset, unpack_cplx

SYM_W = 12
LAT = 37
LAT_ERR = 38
QAM_D = 229
STRUCTS = pkg_structs()
ERR_NONE, ERR_CMA, ERR_RDE, ERR_DD = range(4)
MOD_16QAM = 1

EVM_LIMIT = 0.11  # at 22 dB, where the noise alone gives about 0.08
SIZE_TOL = 3.5  # rounding of y, of the table and of the error itself, in symbol units
# The decision error is rotated back by beta from the table, while z and y were
# rotated by the total and the FOE phase from the table, each rounded to a step
# of 2*pi/1024. Their sum can differ from beta by 1.5 steps, which moves the
# error by that angle times the symbol size.
ANGLE_SLACK = 1.5 * 2 * np.pi / 1024


def slice16(v):
    """Nearest 16QAM level, in symbol units, of each component."""
    level = np.clip(2 * np.floor(v / (2 * QAM_D)) + 1, -3, 3)
    return level * QAM_D


def ring_radius(power):
    return np.where(power < 6 * QAM_D ** 2, 2 * QAM_D ** 2,
                    np.where(power < 14 * QAM_D ** 2, 10 * QAM_D ** 2, 18 * QAM_D ** 2))


async def run_qam(dut, blocks, vv_en, seed):
    p = len(dut.x_i) // (2 * SYM_W)
    rng = np.random.default_rng(seed)
    cycles = blocks + blocks // 60 + 4
    valid = np.ones(cycles, dtype=bool)
    valid[5::67] = False
    slots = np.flatnonzero(valid)[:blocks]
    valid[slots[-1] + 1:] = False
    count = blocks * p
    sym, _, _ = chain.tx_stream(rng, count, mod="16qam")
    carrier = chain.carrier(count, rng, offset=0.0004, phase0=rng.uniform(-np.pi, np.pi))
    re, im = chain.to_fixed(chain.awgn(sym * np.exp(1j * carrier), rng, 22.0))
    x = rng.integers(-2048, 2048, (2, 2, cycles, p))
    for pol in range(2):
        x[pol, 0, slots] = re[pol].reshape(blocks, p)
        x[pol, 1, slots] = im[pol].reshape(blocks, p)
    mode = rng.choice([ERR_NONE, ERR_CMA, ERR_RDE, ERR_DD], size=cycles)
    ph0 = rng.integers(0, 1 << 16, cycles)
    dw = rng.integers(0, 1 << 16, cycles)
    fields = dict(vv_en=vv_en, vv_n=8, dpll_en=1, kp_shift=5 if p == 32 else 7, ki_shift=7, l2=0, aid_en=1,
                  aid_shift=cpr.AID_SHIFT_DEFAULT, aid_count=cpr.AID_COUNT_DEFAULT,
                  aid_thresh=cpr.AID_THRESH_DEFAULT, nolock_blocks=cpr.NOLOCK_DEFAULT)
    cfg = pack_struct(STRUCTS["cfg_cpr_t"], **fields)
    ports = []
    for t in range(cycles + LAT_ERR + 4):
        c = min(t, cycles - 1)
        ports.append({
            "x_i": pack_cplx(x[0, 0, c], x[0, 1, c], SYM_W),
            "y_i": pack_cplx(x[1, 0, c], x[1, 1, c], SYM_W),
            "side_i": pack_struct(STRUCTS["sym_side_t"], valid=int(valid[c]) if t < cycles else 0, epoch=0,
                                  mode=int(mode[c]), usable=1),
            "cfg_i": cfg, "mod_i": MOD_16QAM, "foe_ph0_i": int(ph0[c]), "foe_dw_i": int(dw[c]), "restart_i": 0,
            "pilot_lock_i": 0,
        })
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    records = await run_cycles(dut, ports, ["x_o", "y_o", "err_x_o", "err_y_o", "err_phase_o"])
    bit_exact(p, x, slots, mode, ph0, dw, dict(fields, mod=MOD_16QAM), records)
    return p, x, slots, mode, records


def bit_exact(p, x, slots, mode, ph0, dw, fields, records):
    """Every output symbol and error equals the model's; the last block has no lookahead and is left out."""
    model = cpr.CprModel(p)
    for t, nxt in zip(slots[:-1], slots[1:]):
        pols = tuple((x[pol, 0, t], x[pol, 1, t]) for pol in range(2))
        following = tuple((x[pol, 0, nxt], x[pol, 1, nxt]) for pol in range(2))
        out, err, phase = model.block(pols, following, int(mode[t]), int(ph0[t]), int(dw[t]), fields)
        assert records[t + LAT_ERR]["err_phase_o"] == phase, f"err_phase_o of the block at cycle {t}"
        for pol in range(2):
            got = unpack_cplx(records[t + LAT][("x_o", "y_o")[pol]], SYM_W, p)
            assert np.array_equal(got[0], out[pol][0]) and np.array_equal(got[1], out[pol][1]), \
                f"pol {pol} output of the block at cycle {t} differs from the model"
            got = unpack_cplx(records[t + LAT_ERR][("err_x_o", "err_y_o")[pol]], SYM_W, p // 4)
            assert np.array_equal(got[0], err[pol][0]) and np.array_equal(got[1], err[pol][1]), \
                f"pol {pol} error of the block at cycle {t} (mode {mode[t]}) differs from the model"


def check(dut, p, x, slots, mode, records):
    settled = slots[len(slots) // 3:-2]
    evm_num, evm_den = 0.0, 0.0
    worst = {ERR_CMA: 0.0, ERR_RDE: 0.0, ERR_DD: 0.0}
    for t in settled:
        for pol, (out, err) in enumerate((("x_o", "err_x_o"), ("y_o", "err_y_o"))):
            zr, zi = unpack_cplx(records[t + LAT][out], SYM_W, p)
            er, ei = unpack_cplx(records[t + LAT_ERR][err], SYM_W, p // 4)
            dr, di = slice16(zr), slice16(zi)
            evm_num += np.sum((zr - dr) ** 2 + (zi - di) ** 2)
            evm_den += p * 10 * QAM_D ** 2
            lanes = 4 * np.arange(p // 4) + int(records[t + LAT_ERR]["err_phase_o"])
            size = np.hypot(er, ei)
            xr, xi = x[pol, 0, t, lanes], x[pol, 1, t, lanes]
            power = xr * xr + xi * xi
            kind = int(mode[t])
            if kind == ERR_NONE:
                assert not size.any(), f"ERR_NONE block at cycle {t} gave a nonzero error"
                continue
            if kind == ERR_DD:
                want = np.hypot(dr[lanes] - zr[lanes], di[lanes] - zi[lanes])
            else:
                radius = 692221 if kind == ERR_CMA else ring_radius(power)
                want = np.sqrt(power) * np.abs(radius - power) / 2 ** 19
            fits = want < 2000
            slack = ANGLE_SLACK * np.sqrt(power) if kind == ERR_DD else 0.0
            gap = (np.abs(size - want) - slack)[fits]
            if gap.size:
                worst[kind] = max(worst[kind], float(gap.max()))
    evm = np.sqrt(evm_num / evm_den)
    dut._log.info(f"EVM {evm:.4f}, largest error size gaps {worst}")
    assert evm < EVM_LIMIT, f"EVM {evm:.4f} after lock"
    for kind, gap in worst.items():
        assert gap < SIZE_TOL, f"error mode {kind}: size off by {gap:.1f}"


@cocotb.test()
async def test_qam_dpll(dut):
    """DPLL alone on 16QAM under a small offset, random error modes."""
    blocks = 240 if len(dut.x_i) // (2 * SYM_W) == 32 else 120
    check(dut, *await run_qam(dut, blocks, vv_en=0, seed=31))


@cocotb.test()
async def test_qam_vv(dut):
    """V&V with ring selection in front of the DPLL."""
    blocks = 240 if len(dut.x_i) // (2 * SYM_W) == 32 else 120
    check(dut, *await run_qam(dut, blocks, vv_en=1, seed=32))
