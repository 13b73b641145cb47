import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import cd
from tb.bus import pack_cplx, unpack_cplx

SMP_W = 10
PERIOD_PS = 3125


def build_p(dut):
    return len(dut.x_i) // (2 * 2 * SMP_W)


def quantize(z, width=SMP_W):
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(np.round(z.real), lo, hi) + 1j * np.clip(np.round(z.imag), lo, hi)


def rrc(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * beta * t) - 1) < 1e-9
    rest = ~(centre | edge)
    out[centre] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    tr = t[rest]
    out[rest] = ((np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta)))
                 / (np.pi * tr * (1 - (4 * beta * tr) ** 2)))
    return out


def qpsk_2sps(rng, samples, beta=0.2, span=12):
    symbols = (1 - 2 * rng.integers(0, 2, samples // 2 + 2 * span)) \
        + 1j * (1 - 2 * rng.integers(0, 2, samples // 2 + 2 * span))
    up = np.zeros(2 * len(symbols), dtype=complex)
    up[::2] = symbols
    taps = rrc(np.arange(-2 * span, 2 * span + 1) / 2, beta)
    return np.convolve(up, taps, mode="same")[2 * span:2 * span + samples]


def scaled(z, rms):
    return z * rms / np.sqrt(np.mean(z.real ** 2 + z.imag ** 2) / 2)


def coef_words(response):
    q = np.round(response * (1 << cd.COEF_FRAC))
    return q.real.astype(np.int64), q.imag.astype(np.int64)


class Stimulus:
    def __init__(self, p, cycles):
        ep = 2 * p
        self.cycles = cycles
        self.x = np.zeros((cycles, ep), dtype=complex)
        self.y = np.zeros((cycles, ep), dtype=complex)
        self.valid = np.ones(cycles, dtype=bool)
        self.epoch = np.zeros(cycles, dtype=np.int64)
        self.bypass = np.zeros(cycles, dtype=np.int64)
        self.bank = np.zeros(cycles, dtype=np.int64)
        self.we = np.zeros(cycles, dtype=np.int64)
        self.wbank = np.zeros(cycles, dtype=np.int64)
        self.addr = np.zeros(cycles, dtype=np.int64)
        self.wre = np.zeros(cycles, dtype=np.int64)
        self.wim = np.zeros(cycles, dtype=np.int64)

    def set_stream(self, x, y):
        ep = self.x.shape[1]
        self.x[:] = x[:self.cycles * ep].reshape(self.cycles, ep)
        self.y[:] = y[:self.cycles * ep].reshape(self.cycles, ep)

    def write_set(self, start, bank, re, im):
        """Coefficient writes, one per cycle from `start`; returns the cycle after the last."""
        for k in range(len(re)):
            c = start + k
            self.we[c], self.wbank[c], self.addr[c] = 1, bank, k
            self.wre[c], self.wim[c] = re[k], im[k]
        return start + len(re)

    def commit(self, cycle, bypass, bank):
        """Toggle the epoch at `cycle` with the new configuration from then on."""
        self.epoch[cycle:] ^= 1
        self.bypass[cycle:] = bypass
        self.bank[cycle:] = bank

    def model(self, p):
        return cd.CdModel(p).run(self.x, self.y, self.valid, self.epoch, self.bypass, self.bank,
                                 self.we, self.wbank, self.addr, self.wre, self.wim)


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, period_high=PERIOD_PS // 2, unit="ps").start())
    dut.rst_ni.value = 0
    dut.cfg_i.value = 0
    dut.x_i.value = 0
    dut.y_i.value = 0
    dut.side_i.value = 0
    dut.coef_we_i.value = 0
    dut.coef_bank_i.value = 0
    dut.coef_addr_i.value = 0
    dut.coef_wdata_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)


async def drive(dut, stim, p):
    """Run the stimulus from the first cycle after reset; raw outputs per cycle."""
    ep = 2 * p
    tail = cd.LAT_CD + 2
    raw = {"x": [], "y": [], "side": [], "bank_use": [], "rdata": []}
    for c in range(stim.cycles + tail):
        await FallingEdge(dut.clk_i)
        if c == 0:
            dut.rst_ni.value = 1
        if c < stim.cycles:
            dut.x_i.value = pack_cplx(stim.x[c].real, stim.x[c].imag, SMP_W)
            dut.y_i.value = pack_cplx(stim.y[c].real, stim.y[c].imag, SMP_W)
            dut.side_i.value = (int(stim.valid[c]) << 1) | int(stim.epoch[c])
            dut.cfg_i.value = (int(stim.bypass[c]) << 1) | int(stim.bank[c])
            dut.coef_we_i.value = int(stim.we[c])
            dut.coef_bank_i.value = int(stim.wbank[c])
            dut.coef_addr_i.value = int(stim.addr[c])
            dut.coef_wdata_i.value = ((int(stim.wre[c]) & 0xFFFF) << 16) | (int(stim.wim[c]) & 0xFFFF)
        else:
            dut.side_i.value = 0
            dut.coef_we_i.value = 0
        await ReadOnly()
        side = int(dut.side_o.value)
        raw["side"].append(side)
        raw["bank_use"].append(int(dut.bank_use_o.value))
        raw["rdata"].append(int(dut.coef_rdata_o.value))
        if side >> 1:
            raw["x"].append(int(dut.x_o.value))
            raw["y"].append(int(dut.y_o.value))
        else:
            raw["x"].append(None)
            raw["y"].append(None)

    out = {"valid": np.array([s >> 1 for s in raw["side"]], dtype=bool),
           "epoch": np.array([s & 1 for s in raw["side"]], dtype=np.int64),
           "bank_use": np.array(raw["bank_use"], dtype=np.int64),
           "x": np.zeros((len(raw["x"]), ep), dtype=complex),
           "y": np.zeros((len(raw["y"]), ep), dtype=complex)}
    for c, (wx, wy) in enumerate(zip(raw["x"], raw["y"])):
        if wx is not None:
            re, im = unpack_cplx(wx, SMP_W, ep)
            out["x"][c] = re + 1j * im
            re, im = unpack_cplx(wy, SMP_W, ep)
            out["y"][c] = re + 1j * im
    rd = np.array(raw["rdata"], dtype=np.int64)
    out["rdata"] = np.stack([((rd >> 16) & 0xFFFF), rd & 0xFFFF], axis=1)
    out["rdata"] = np.where(out["rdata"] >= 0x8000, out["rdata"] - 0x10000, out["rdata"])
    return out


def compare(dut, got, want, cycles):
    """Bit-exact comparison of every valid output block and of the sideband."""
    span = slice(0, cycles + cd.LAT_CD)
    assert np.array_equal(got["valid"][span], want["valid"][span]), "side_o.valid differs from model"
    valid = np.flatnonzero(want["valid"][span])
    assert np.array_equal(got["epoch"][valid], want["epoch"][valid]), "side_o.epoch differs from model"
    assert np.array_equal(got["bank_use"][span], want["bank_use"][span]), "bank_use_o differs from model"
    bad = 0
    for c in valid:
        for pol in ("x", "y"):
            diff = np.flatnonzero(got[pol][c] != want[pol][c])
            if diff.size:
                if bad < 5:
                    i = diff[0]
                    dut._log.error("cycle %d block %d %s[%d]: expected %s got %s (%d samples differ)",
                                   c, c - cd.LAT_CD, pol, i, want[pol][c][i], got[pol][c][i], diff.size)
                bad += 1
    assert bad == 0, f"{bad} output blocks differ from the model"
    return len(valid)


def block_sqnr(stim, got, responses, blocks):
    """Per-block SQNR against numpy.fft overlap-save with each block's own coefficients."""
    ep = stim.x.shape[1]
    n = ep + cd.OVERLAP
    history = np.zeros((2, cd.OVERLAP), dtype=complex)
    result = []
    for t in range(stim.cycles):
        frame = np.concatenate([history, np.stack([stim.x[t], stim.y[t]])], axis=1)
        if stim.valid[t]:
            history = frame[:, -cd.OVERLAP:]
        if t not in blocks:
            continue
        ref = np.fft.ifft(np.fft.fft(frame, axis=1) * responses[t][None, :], axis=1)[:, cd.OVERLAP:]
        c = t + cd.LAT_CD
        meas = np.stack([got["x"][c], got["y"][c]])
        result.append(cd.sqnr_db(ref, meas))
    return np.array(result)


# TESTS

def mixed_stream(rng, p, blocks, phase):
    """Random full scale, low level and dispersed QPSK in turns of `phase` blocks."""
    ep = 2 * p
    parts = []
    for index in range(0, blocks, phase):
        count = phase * ep
        kind = (index // phase) % 3
        if kind == 1:
            z = rng.normal(0, 32, count) + 1j * rng.normal(0, 32, count)
        elif kind == 2:
            z = scaled(cd.apply_dispersion(qpsk_2sps(rng, count), -60), 128)
        else:
            z = rng.integers(-512, 512, count) + 1j * rng.integers(-512, 512, count)
        parts.append(z)
    return quantize(np.concatenate(parts)[:blocks * ep])


def bank_responses(stim, n):
    """Coefficients of every block, replayed from the stimulus: writes, epochs and config."""
    bypass = cd.bypass_coefficients(n)
    banks = [np.zeros(n, dtype=complex), np.zeros(n, dtype=complex)]
    config = None
    responses = []
    write = 0
    for t in range(stim.cycles):
        while write < min(t + cd.MULT_STAGE, stim.cycles):
            if stim.we[write] and stim.addr[write] < n:
                banks[stim.wbank[write]][stim.addr[write]] = stim.wre[write] + 1j * stim.wim[write]
            write += 1
        if stim.valid[t] and (config is None or stim.epoch[t] != config[0]):
            config = (stim.epoch[t], stim.bypass[t], stim.bank[t])
        h = bypass[0] + 1j * bypass[1] if config[1] else banks[config[2]].copy()
        responses.append(h / (1 << cd.COEF_FRAC))
    return responses


@cocotb.test()
async def test_random_bittrue(dut):
    """Random, low-level and dispersed input in bypass and through a dispersion set."""
    p = build_p(dut)
    ep = 2 * p
    n = ep + cd.OVERLAP
    rng = np.random.default_rng(11)
    phase = 6 if p == 32 else 3
    swap = n + 4
    cycles = swap + 6 * phase + 4
    stim = Stimulus(p, cycles)
    stim.set_stream(mixed_stream(rng, p, cycles, phase), mixed_stream(rng, p, cycles, phase))

    # bypass while bank 1 is loaded, then the dispersion set in bank 1
    re, im = coef_words(cd.dispersion_response(n, 60))
    stim.write_set(0, 1, re, im)
    stim.bypass[:] = 1
    stim.commit(swap, 0, 1)

    await reset(dut)
    got = await drive(dut, stim, p)
    want = stim.model(p)
    blocks = compare(dut, got, want, cycles)
    dut._log.info("P=%d: %d blocks bit-exact", p, blocks)

    # bypass blocks equal the input stream delayed by 32 samples, within one LSB
    first = np.flatnonzero(got["valid"])[0]
    assert first == cd.LAT_CD, f"first valid output in cycle {first}"
    span = slice(1, swap)
    for pol, stream in (("x", stim.x), ("y", stim.y)):
        flat = stream.reshape(-1)
        out = got[pol][cd.LAT_CD:cd.LAT_CD + cycles][span].reshape(-1)
        ref = flat[ep - cd.BULK_DELAY:ep - cd.BULK_DELAY + out.size]
        worst = max(np.max(np.abs(out.real - ref.real)), np.max(np.abs(out.imag - ref.imag)))
        assert worst <= 1, f"{pol}: bypass output is off the 32-sample delayed input by {worst}"


@cocotb.test()
async def test_swap_under_traffic(dut):
    """Bank swaps and bypass toggles mid-stream, with writes racing the swap."""
    p = build_p(dut)
    ep = 2 * p
    n = ep + cd.OVERLAP
    rng = np.random.default_rng(23)
    spacing = cd.MULT_STAGE + 3  # configuration stays stable while the unit switches

    # bank 1 loaded with set A while the unit runs in bypass on bank 0
    set_a = coef_words(cd.dispersion_response(n, 50))
    set_b = coef_words(cd.dispersion_response(n, -30))
    swap1 = n + 2
    flip1 = swap1 + cd.MULT_STAGE
    swap2 = flip1 + n + 3
    swap3 = swap2 + spacing
    swap4 = swap3 + spacing
    cycles = swap4 + spacing + 10
    stim = Stimulus(p, cycles)
    z = scaled(cd.apply_dispersion(qpsk_2sps(rng, cycles * ep), -50), 128)
    stim.set_stream(quantize(z), quantize(np.conj(z) * 1j))

    stim.bypass[:] = 1
    stim.write_set(0, 1, *set_a)
    stim.commit(swap1, 0, 1)
    # last word of the new bank lands in the cycle before the bank is first read
    stim.we[flip1 - 1], stim.wbank[flip1 - 1], stim.addr[flip1 - 1] = 1, 1, 5
    stim.wre[flip1 - 1], stim.wim[flip1 - 1] = set_a[0][5] + 3, set_a[1][5]
    # the old bank is rewritten from the very cycle the swap shows on bank_use_o
    stim.write_set(flip1, 0, *set_b)
    stim.commit(swap2, 0, 0)
    stim.commit(swap3, 1, 0)
    stim.commit(swap4, 0, 1)

    await reset(dut)
    got = await drive(dut, stim, p)
    want = stim.model(p)
    compare(dut, got, want, cycles)

    # expected switch points on the ports
    for swap, bank in ((swap1, 1), (swap2, 0), (swap4, 1)):
        assert got["bank_use"][swap + cd.MULT_STAGE - 1] != bank, f"bank_use_o early at swap {swap}"
        assert got["bank_use"][swap + cd.MULT_STAGE] == bank, f"bank_use_o late at swap {swap}"
    assert np.array_equal(got["valid"][cd.LAT_CD:cd.LAT_CD + cycles], stim.valid), \
        "side_o.valid is not side_i.valid delayed by 40 cycles"
    assert np.array_equal(got["epoch"][cd.LAT_CD:cd.LAT_CD + cycles], stim.epoch), \
        "side_o.epoch is not side_i.epoch delayed by 40 cycles"

    # every block against numpy.fft with its own set: a lost or repeated sample fails here
    sqnr = block_sqnr(stim, got, bank_responses(stim, n), set(range(1, cycles)))
    dut._log.info("per-block SQNR across swaps: min %.1f dB, mean %.1f dB", sqnr.min(), sqnr.mean())
    assert sqnr.min() >= 35, f"a block falls to {sqnr.min():.1f} dB around a swap"


@cocotb.test()
async def test_invalid_blocks(dut):
    """Invalid blocks leave the history and the configuration untouched."""
    p = build_p(dut)
    ep = 2 * p
    rng = np.random.default_rng(5)
    cycles = 70 if p == 32 else 50
    stim = Stimulus(p, cycles)
    z = rng.integers(-400, 400, cycles * ep) + 1j * rng.integers(-400, 400, cycles * ep)
    stim.set_stream(z, -z)
    stim.valid[:] = rng.random(cycles) > 0.3
    stim.valid[0] = False
    stim.bypass[:] = 1
    # a commit whose first block is invalid switches on the next valid one
    first = 30
    stim.valid[first] = False
    stim.commit(first, 0, 0)

    await reset(dut)
    got = await drive(dut, stim, p)
    want = stim.model(p)
    blocks = compare(dut, got, want, cycles)
    dut._log.info("%d valid blocks bit-exact around invalid ones", blocks)


@cocotb.test()
async def test_coefficient_port(dut):
    """Banks zero after reset, write and read-back timing, out-of-range addresses."""
    p = build_p(dut)
    n = 2 * p + cd.OVERLAP
    rng = np.random.default_rng(7)
    cycles = 3 * n + 20
    stim = Stimulus(p, cycles)
    stim.bypass[:] = 1

    # read both banks after reset, then random writes and reads on the inactive bank 1
    for c in range(2 * n):
        stim.wbank[c], stim.addr[c] = c // n, c % n
    for c in range(2 * n, cycles):
        stim.wbank[c] = 1
        stim.addr[c] = rng.integers(0, 256)
        stim.we[c] = rng.random() < 0.5
        stim.wre[c], stim.wim[c] = rng.integers(-32768, 32768, 2)
    if n < 256:
        stim.addr[2 * n + 3] = n  # out of range write and read, only the small build has them
        stim.we[2 * n + 3] = 1

    await reset(dut)
    got = await drive(dut, stim, p)
    want = stim.model(p)
    assert not want["rdata"][1:2 * n + 1].any()
    mismatch = np.flatnonzero(np.any(got["rdata"][1:cycles + 1] != want["rdata"][1:cycles + 1], axis=1))
    for c in mismatch[:12]:
        dut._log.error("read in cycle %d (bank %d addr %d, write %d): expected %s got %s", c,
                       stim.wbank[c], stim.addr[c], stim.we[c], want["rdata"][c + 1],
                       got["rdata"][c + 1])
    assert mismatch.size == 0, f"{mismatch.size} read-backs differ"
    assert np.all(got["bank_use"][:cycles] == 0)


@cocotb.test()
async def test_readback_after_reset(dut):
    """Both banks are zero after reset, so every read-back returns zero until a write.

    The first sample is taken in the cycle after reset, before any clock edge, where the
    read-back still shows the word of the reset cycle.
    """
    from cocotb.triggers import FallingEdge
    await reset(dut)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    seen = []
    for cycle in range(6):
        dut.coef_bank_i.value = cycle & 1
        dut.coef_addr_i.value = 5 * cycle
        await ReadOnly()
        seen.append(int(dut.coef_rdata_o.value))
        await FallingEdge(dut.clk_i)
    await ReadOnly()
    seen.append(int(dut.coef_rdata_o.value))
    assert not any(seen), f"read-back after reset returned {[hex(v) for v in seen]}"
