"""svl_cpr against the floating-point loops of dv/model/dpll_float.py.

The carrier phase applied by the unit is read back from its ports as
angle(x_i) - angle(x_o) and compared with the float model run on the angles of
the same quantized input symbols.
"""
import cocotb
import numpy as np

from model import cpr, dpll_float
from tb.bus import pack_cplx, pack_struct, pkg_structs, run_cycles, start_clock_reset, unpack_cplx

SYM_W = 12
LAT = 37
AMPLITUDE = 512
STRUCTS = pkg_structs()

# Agreement needed after the first blocks, in radians. The unit quantizes the
# angles to 2*pi/2^16 and the rotation table to 2*pi/1024, and rounds the output
# symbols to 12 bits, which gives about 0.002 RMS. In the float model under this
# stimulus, Ki twice too large moves the phase by 0.04 RMS, l = 2 instead of 1 by
# 0.026 and the paper's exact ramp by 0.014.
RMS_TOL = 0.006
MAX_TOL = 0.03


def make_symbols(rng, count, offset, jitter_amp, jitter_period, noise=0.0):
    """QPSK at the nominal amplitude under a carrier offset and a sinusoidal phase, quantized."""
    n = np.arange(count)
    bits = rng.integers(0, 2, (2, count))
    sym = AMPLITUDE * ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1]))
    carrier = 2 * np.pi * offset * n + jitter_amp * np.sin(2 * np.pi * n / jitter_period) + 0.3
    rx = sym * np.exp(1j * carrier) + noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    re = np.clip(np.round(rx.real), -2048, 2047).astype(np.int64)
    im = np.clip(np.round(rx.imag), -2048, 2047).astype(np.int64)
    return re, im


async def run_unit(dut, p, pols, cfg):
    """Drive valid blocks back to back and return the output symbols of both polarizations."""
    blocks = len(pols[0][0]) // p
    side = STRUCTS["sym_side_t"]
    cfg_word = pack_struct(STRUCTS["cfg_cpr_t"], **cfg)
    idle = {"side_i": pack_struct(side, valid=0), "cfg_i": cfg_word, "mod_i": 0, "restart_i": 0, "pilot_lock_i": 0,
            "foe_ph0_i": 0, "foe_dw_i": 0, "x_i": 0, "y_i": 0}
    for name, value in idle.items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    ports = []
    for b in range(blocks):
        lane = slice(b * p, (b + 1) * p)
        ports.append(dict(idle, side_i=pack_struct(side, valid=1, mode=1),
                          x_i=pack_cplx(pols[0][0][lane], pols[0][1][lane], SYM_W),
                          y_i=pack_cplx(pols[1][0][lane], pols[1][1][lane], SYM_W)))
    ports += [idle] * (LAT + 2)
    records = await run_cycles(dut, ports, ["x_o", "y_o"])
    out = []
    for name in ("x_o", "y_o"):
        re, im = [], []
        for b in range(blocks):
            word = records[b + LAT][name]
            assert word is not None, f"{name} unknown for block {b}"
            r, i = unpack_cplx(word, SYM_W, p)
            re.append(r)
            im.append(i)
        out.append((np.concatenate(re), np.concatenate(im)))
    return out


def loop_settings(p):
    """kp_shift, ki_shift and the float gains: P*Kp = 1 in the small build, 0.75 in the large."""
    kp_shift = 5 if p == 32 else 7
    ki_shift = 7
    # the unit scales the block sum by 2^-ceil(log2(P)), the float model by 1/P
    ki = 2.0**-ki_shift * p / 2**int(np.ceil(np.log2(p)))
    return kp_shift, ki_shift, 2.0**-kp_shift, ki


def phase_error(x_re, x_im, z_re, z_im, model_phase):
    applied = np.angle(x_re + 1j * x_im) - np.angle(z_re + 1j * z_im)
    return np.angle(np.exp(1j * (applied - model_phase)))


@cocotb.test()
async def test_dpll_float(dut):
    """DPLL alone (V&V off), l = 1 and 2, against the float parallel loop."""
    p = len(dut.x_i) // (2 * SYM_W)
    kp_shift, ki_shift, kp, ki = loop_settings(p)
    blocks = 300
    settle = 10 * p
    rng = np.random.default_rng(11)
    for l2 in (0, 1):
        # the large build tracks more slowly, so its phase moves more slowly
        if p == 32:
            pols = [make_symbols(rng, blocks * p, 0.001, 0.5, 400),
                    make_symbols(rng, blocks * p, -0.0008, 0.4, 500)]
        else:
            pols = [make_symbols(rng, blocks * p, 0.0002, 0.3, 2000),
                    make_symbols(rng, blocks * p, -0.0002, 0.2, 2500)]
        cfg = dict(vv_en=0, vv_n=0, dpll_en=1, kp_shift=kp_shift, ki_shift=ki_shift, l2=l2)
        out = await run_unit(dut, p, pols, cfg)
        for pol, ((re, im), (zr, zi)) in enumerate(zip(pols, out)):
            theta = np.angle(re + 1j * im)
            model = dpll_float.parallel_dpll(theta, p, kp, ki, l=1 + l2, ramp_lag=3)
            err = phase_error(re, im, zr, zi, model)[settle:]
            rms, worst = float(np.sqrt(np.mean(err**2))), float(np.max(np.abs(err)))
            dut._log.info("l = %d pol %d: RMS %.4f rad, max %.4f rad", 1 + l2, pol, rms, worst)
            assert rms < RMS_TOL and worst < MAX_TOL, f"l = {1 + l2} pol {pol}: RMS {rms}, max {worst}"


def vv_float(sym, half):
    """Float V&V: quarter angle of the windowed fourth power, unwrapped across the stream."""
    z4 = sym.astype(complex) ** 4
    padded = np.concatenate((np.zeros(half), z4, np.zeros(half)))
    window = np.convolve(padded, np.ones(2 * half + 1), mode="valid")
    raw = (np.angle(-window)) / 4
    return np.unwrap(raw, period=np.pi / 2)


@cocotb.test()
async def test_vv_float(dut):
    """V&V alone (DPLL off) with N = 8 against a float V&V on the same noisy symbols."""
    p = len(dut.x_i) // (2 * SYM_W)
    blocks = 120
    rng = np.random.default_rng(12)
    # at this noise the estimate with N = 7 or 9 differs by several times the tolerance
    pols = [make_symbols(rng, blocks * p, 0.0002, 0.5, 2000, noise=80.0),
            make_symbols(rng, blocks * p, -0.0003, 0.4, 3000, noise=80.0)]
    cfg = dict(vv_en=1, vv_n=8, dpll_en=0, kp_shift=5, ki_shift=7, l2=0)
    out = await run_unit(dut, p, pols, cfg)
    for pol, ((re, im), (zr, zi)) in enumerate(zip(pols, out)):
        model = vv_float(re + 1j * im, 8)
        # the first symbols see zeros before the stream in both, and the last block has no lookahead
        err = phase_error(re, im, zr, zi, model)[8:-p]
        rms, worst = float(np.sqrt(np.mean(err**2))), float(np.max(np.abs(err)))
        dut._log.info("V&V pol %d: RMS %.4f rad, max %.4f rad", pol, rms, worst)
        assert rms < RMS_TOL and worst < MAX_TOL, f"V&V pol {pol}: RMS {rms}, max {worst}"


@cocotb.test()
async def test_pull_in(dut):
    """Pull-in with V&V off, l = 1 and the aid at its reset settings: 0.02 cycles per symbol in the small
    build, 0.005 in the large."""
    p = len(dut.x_i) // (2 * SYM_W)
    kp_shift, ki_shift, kp, ki = loop_settings(p)
    blocks = 400
    offset = 0.02 if p == 32 else 0.005
    rng = np.random.default_rng(13)
    pols = [make_symbols(rng, blocks * p, offset, 0.0, 1000), make_symbols(rng, blocks * p, -offset, 0.0, 1000)]
    cfg = dict(vv_en=0, vv_n=0, dpll_en=1, kp_shift=kp_shift, ki_shift=ki_shift, l2=0, aid_en=1,
               aid_shift=cpr.AID_SHIFT_DEFAULT, aid_count=cpr.AID_COUNT_DEFAULT, aid_thresh=cpr.AID_THRESH_DEFAULT,
               nolock_blocks=0)
    aid = dpll_float.Aid(shift=cpr.AID_SHIFT_DEFAULT, thresh=cpr.AID_THRESH_DEFAULT * 2.0 ** -20,
                         count=cpr.AID_COUNT_DEFAULT)
    out = await run_unit(dut, p, pols, cfg)
    stat = STRUCTS["stat_cpr_t"]
    word = int(dut.stat_o.value)
    width = sum(w for _, w in stat)
    for pol, (sign, (re, im), (zr, zi)) in enumerate(zip((1, -1), pols, out)):
        freqs = []
        theta = np.angle(re + 1j * im)
        model = dpll_float.parallel_dpll(theta, p, kp, ki, l=1, ramp_lag=3, aid=aid, freqs_out=freqs)
        assert abs(freqs[-1] / (2 * np.pi) - sign * offset) < 0.01 * offset, "float model did not pull in"
        field = (word >> (width - 16 * (2 - pol))) & 0xFFFF
        rtl_freq = (field - (1 << 16) if field >> 15 else field) / 65536
        dut._log.info("pol %d: frequency %.5f cycles per symbol", pol, rtl_freq)
        assert abs(rtl_freq - sign * offset) < 0.01 * offset, f"pol {pol}: frequency {rtl_freq}"
        # both have locked by block 300; a quadrant apart is a correct lock as well
        err = phase_error(re, im, zr, zi, model)[300 * p:]
        err = np.angle(np.exp(4j * err)) / 4
        rms = float(np.sqrt(np.mean(err**2)))
        dut._log.info("pol %d after lock: RMS %.4f rad", pol, rms)
        assert rms < RMS_TOL, f"pol {pol}: RMS {rms} after lock"
