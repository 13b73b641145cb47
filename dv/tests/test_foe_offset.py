import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from tb.bus import (pack_cplx, pack_struct, pkg_int, pkg_structs, read_int, reset_before_clock,
                    unpack_struct)

SYM_W = 12
LAT_FOE = pkg_int("LAT_FOE")
PHASE_ONE = 1 << 16
SYM_ONE = 512
SNR_DB = 12.0
EDGE = 0.125 - 0.002  # offsets tested next to the +/-1/(8T) range limit
TOLERANCE = 0.002  # allowed estimate error in cycles per symbol, the margin to the limit
JITTER = 0.0003  # sinusoidal frequency jitter, cycles per symbol
JITTER_PERIOD = 12800  # symbols
SETTLE = 400  # cycles before the estimate is judged
STRUCTS = pkg_structs()


def build_p(dut):
    return len(dut.x_i) // (2 * 2 * SYM_W)


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


async def run_offset(dut, offset, seed):
    """Drive DP-QPSK at the given offset and return the worst dw error after settling."""
    p = build_p(dut)
    cycles = 900
    rng = np.random.default_rng(seed)
    layout = pkg_structs()["cfg_foe_t"]
    dut.cfg_i.value = pack_struct(layout, en=1, win_log2=4, avg_shift=4, dw_manual=0)
    dut.restart_i.value = 0
    dut.side_i.value = 0
    await reset_before_clock(dut)

    count = cycles * p
    n = np.arange(count)
    freq = offset + JITTER * np.sin(2 * np.pi * n / JITTER_PERIOD)
    phase = 2 * np.pi * np.cumsum(freq)
    sigma = SYM_ONE / np.sqrt(10 ** (SNR_DB / 10))
    streams = []
    for _ in range(2):
        sym = SYM_ONE * (rng.integers(0, 2, count) * 2 - 1 + 1j * (rng.integers(0, 2, count) * 2 - 1))
        z = sym * np.exp(1j * phase) + rng.normal(0, sigma, count) + 1j * rng.normal(0, sigma, count)
        streams.append(z)

    lo, hi = -(1 << (SYM_W - 1)), (1 << (SYM_W - 1)) - 1
    index = 0
    worst = 0.0
    for cycle in range(cycles + LAT_FOE):
        side = unpack_struct(STRUCTS["sym_side_t"], read_int(dut.side_o))
        if cycle >= LAT_FOE + SETTLE and side["valid"]:
            dw = to_signed(read_int(dut.dw_o), 16) / PHASE_ONE
            ph0 = read_int(dut.ph0_o)
            assert 0 <= ph0 < PHASE_ONE
            true = freq[min(index, count - 1)]
            worst = max(worst, abs(dw - true))
        valid = cycle < cycles and cycle % 67 != 30
        if valid:
            words = []
            for z in streams:
                chunk = z[index:index + p]
                words.append(pack_cplx(np.clip(np.round(chunk.real), lo, hi).astype(int),
                                       np.clip(np.round(chunk.imag), lo, hi).astype(int), SYM_W))
            dut.x_i.value, dut.y_i.value = words
            index += p
        dut.side_i.value = pack_struct(STRUCTS["sym_side_t"], valid=int(valid), usable=1)
        await FallingEdge(dut.clk_i)
    return worst


@cocotb.test()
async def test_offset_near_limit_positive(dut):
    """Offset just inside +1/(8T) at 12 dB with jitter: the estimate stays on the right side."""
    worst = await run_offset(dut, EDGE, 11)
    dut._log.info("offset %+.4f: worst dw error %.5f", EDGE, worst)
    assert worst < TOLERANCE


@cocotb.test()
async def test_offset_near_limit_negative(dut):
    """Offset just inside -1/(8T)."""
    worst = await run_offset(dut, -EDGE, 12)
    dut._log.info("offset %+.4f: worst dw error %.5f", -EDGE, worst)
    assert worst < TOLERANCE


@cocotb.test()
async def test_offset_mid_range(dut):
    """Offset of 0.05/T."""
    worst = await run_offset(dut, 0.05, 13)
    dut._log.info("offset %+.4f: worst dw error %.5f", 0.05, worst)
    assert worst < TOLERANCE


@cocotb.test()
async def test_offset_zero(dut):
    """No offset: the estimate stays near zero."""
    worst = await run_offset(dut, 0.0, 14)
    dut._log.info("offset %+.4f: worst dw error %.5f", 0.0, worst)
    assert worst < TOLERANCE
