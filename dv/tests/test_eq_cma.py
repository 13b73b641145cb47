import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from tb.bus import (pack_cplx, pack_struct, pkg_int, pkg_structs, read_int, reset_before_clock,
                    unpack_cplx, unpack_struct)

SMP_W = 10
SYM_W = 12
STRUCTS = pkg_structs()


LAT_EQ = pkg_int("LAT_EQ")
D_RET = pkg_int("LAT_FOE") + pkg_int("LAT_CPR_ERR")
SYM_ONE = 512
CMA_RADIUS = 2 * SYM_ONE**2  # E|s|^4 / E|s|^2 for QPSK at the nominal level
MODE_DD = 3
PHASE_DD = 2

# Pass marks. Each output must pick one transmitted polarization and reject the
# other, the CMA dispersion must fall well below that of the mixed input, and
# DD-LMS must leave a decision SNR far above the 12 dB working point.
MIN_CORR = 0.95
MAX_CROSS = 0.2
MAX_DISPERSION = 0.05
MIN_SNR_DB = 18.0


def build_p(dut):
    return len(dut.x_i) // (2 * 2 * SMP_W)


def quantize(v, width):
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return (np.clip(np.round(v.real), lo, hi).astype(np.int64),
            np.clip(np.round(v.imag), lo, hi).astype(np.int64))


def channel(rng, p, blocks, angle_deg, noise):
    """DP-QPSK at 2 sps (symbol centres on even samples), rotated by a real Jones matrix."""
    count = blocks * p + 16
    sym = (rng.integers(0, 2, (2, count)) * 2 - 1 + 1j * (rng.integers(0, 2, (2, count)) * 2 - 1)) / np.sqrt(2)
    wave = np.zeros((2, 2 * count), complex)
    wave[:, 0::2] = sym
    wave[:, 1::2] = (sym + np.roll(sym, -1, axis=1)) / 2
    theta = np.deg2rad(angle_deg)
    jones = np.array([[np.cos(theta), -np.sin(theta)], [np.sin(theta), np.cos(theta)]])
    rx = jones @ wave
    rx *= 128 * np.sqrt(2) / np.sqrt(np.mean(np.abs(rx) ** 2))
    rx += rng.normal(0, noise, rx.shape) + 1j * rng.normal(0, noise, rx.shape)
    return sym, rx


def error(y, mode):
    """Error as the carrier recovery returns it, wanted minus actual."""
    if mode == MODE_DD:
        return SYM_ONE * (np.sign(y.real) + 1j * np.sign(y.imag)) - y
    return y * (CMA_RADIUS - np.abs(y) ** 2) / CMA_RADIUS


def best_match(out, sym, start):
    """Largest normalized correlation of an output stream with a symbol stream over small delays."""
    best = 0.0
    for delay in range(-2, 8):
        ref = sym[start - delay:start - delay + len(out)]
        value = abs(np.vdot(ref, out)) / np.sqrt(np.vdot(ref, ref).real * np.vdot(out, out).real)
        best = max(best, value)
    return best


@cocotb.test()
async def test_cma_then_dd(dut):
    """Closed loop with the errors formed here: CMA separates a 30 degree mix, DD-LMS follows."""
    p = build_p(dut)
    # The large build sums three times as many terms per update, so its step is
    # two binary orders smaller and its phases shorter to keep the run short.
    blocks, mu_shift, phase_len = (2000, 12, 150) if p == 32 else (1000, 14, 80)
    rng = np.random.default_rng(7)
    sym, rx = channel(rng, p, blocks, 30.0, 10.0)

    layout = pkg_structs()["cfg_eq_t"]
    dut.cfg_i.value = pack_struct(layout, dd_en=1, mu_cma_shift=mu_shift, mu_dd_shift=mu_shift + 1,
                                  cma_x_updates=phase_len, cma_xy_updates=phase_len)
    dut.mod_i.value = 0
    dut.restart_i.value = 0
    dut.side_i.value = 0
    dut.err_side_i.value = 0
    await reset_before_clock(dut)

    # One EB idle every 67 cycles; the error goes back D_RET cycles after the output.
    pending = {}
    outputs = []
    modes = []
    phase = 0
    index = 0
    for cycle in range(blocks + LAT_EQ):
        side = unpack_struct(STRUCTS["sym_side_t"], read_int(dut.side_o))
        if cycle >= LAT_EQ and side["valid"]:
            x_re, x_im = unpack_cplx(read_int(dut.x_o), SYM_W, p)
            y_re, y_im = unpack_cplx(read_int(dut.y_o), SYM_W, p)
            mode = side["mode"]
            out = (x_re + 1j * x_im, y_re + 1j * y_im)
            outputs.append(out)
            modes.append(mode)
            pending[cycle + D_RET] = [error(v, mode) for v in out]

        if cycle in pending:
            err_x, err_y = pending.pop(cycle)
            pick = 4 * np.arange(p // 4) + phase
            dut.err_x_i.value = pack_cplx(*quantize(err_x[pick], SYM_W), SYM_W)
            dut.err_y_i.value = pack_cplx(*quantize(err_y[pick], SYM_W), SYM_W)
            dut.err_phase_i.value = phase
            dut.err_side_i.value = 0b10
            phase = (phase + 1) % 4
        else:
            dut.err_side_i.value = 0

        valid = cycle < blocks and cycle % 67 != 20
        if valid:
            chunk = rx[:, 2 * p * index:2 * p * (index + 1)]
            index += 1
            dut.x_i.value = pack_cplx(*quantize(chunk[0], SMP_W), SMP_W)
            dut.y_i.value = pack_cplx(*quantize(chunk[1], SMP_W), SMP_W)
        dut.side_i.value = 0b10 if valid else 0
        await FallingEdge(dut.clk_i)

    phase = unpack_struct(pkg_structs()["stat_eq_t"], read_int(dut.stat_o))["phase"]
    assert phase == PHASE_DD, f"sequence phase {phase}, expected DD-LMS"
    assert modes[-1] == MODE_DD

    tail = outputs[-len(outputs) // 4:]
    start = (len(outputs) - len(tail)) * p
    failed = []
    matches = []
    for name, index in (("X", 0), ("Y", 1)):
        out = np.concatenate([o[index] for o in tail])
        corr = [best_match(out, sym[pol], start) for pol in range(2)]
        dispersion = np.mean((np.abs(out) ** 2 - CMA_RADIUS) ** 2) / CMA_RADIUS**2
        decision = SYM_ONE * (np.sign(out.real) + 1j * np.sign(out.imag))
        snr = 10 * np.log10(np.mean(np.abs(decision) ** 2) / np.mean(np.abs(out - decision) ** 2))
        dut._log.info("%s: correlation %.3f / %.3f, dispersion %.4f, SNR %.1f dB",
                      name, corr[0], corr[1], dispersion, snr)
        matches.append(int(np.argmax(corr)))
        if max(corr) < MIN_CORR or min(corr) > MAX_CROSS:
            failed.append(f"{name} not separated {corr}")
        if dispersion > MAX_DISPERSION:
            failed.append(f"{name} dispersion {dispersion:.4f}")
        if snr < MIN_SNR_DB:
            failed.append(f"{name} SNR {snr:.1f} dB")
    if matches[0] == matches[1]:
        failed.append("both outputs on one polarization")
    assert not failed, "; ".join(failed)
