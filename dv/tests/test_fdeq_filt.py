import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import chain, fdeq
from tb.bus import pack_cplx, unpack, unpack_cplx

SMP_W = 10
SYM_W = 12
PERIOD_PS = 3125
LAT = fdeq.LAT_FDEQ
SPEC = fdeq.MULT_STAGE
TARGET_DB = 35.0


def build_p(dut):
    return len(dut.x_o) // (2 * SYM_W)


# STIMULUS
class Stimulus:
    """Per-cycle inputs of the filter and of the bank writer; rst holds the reset pin of each cycle."""

    def __init__(self, p, cycles):
        n = fdeq.frame_len(p)
        self.p = p
        self.n = n
        self.cycles = cycles
        self.x = np.zeros((cycles, 2 * p), dtype=complex)
        self.y = np.zeros((cycles, 2 * p), dtype=complex)
        self.valid = np.ones(cycles, dtype=bool)
        self.epoch = np.zeros(cycles, dtype=np.int64)
        self.we = np.zeros(cycles, dtype=np.int64)
        self.filt = np.zeros(cycles, dtype=np.int64)
        self.wre = np.zeros((cycles, n), dtype=np.int64)
        self.wim = np.zeros((cycles, n), dtype=np.int64)
        self.flip = np.zeros(cycles, dtype=np.int64)
        self.start = np.zeros(cycles, dtype=np.int64)
        self.rst = np.ones(cycles, dtype=np.int64)

    def set_stream(self, signal):
        ep = 2 * self.p
        self.x[:] = signal[0][:self.cycles * ep].reshape(self.cycles, ep)
        self.y[:] = signal[1][:self.cycles * ep].reshape(self.cycles, ep)

    def write_bank(self, first, bank_re, bank_im, flip_at=None, order=(0, 1, 2, 3)):
        """Write the four filters in `order`, one a cycle from `first`, and flip in cycle flip_at."""
        for k, f in enumerate(order):
            c = first + k
            self.we[c], self.filt[c] = 1, f
            self.wre[c], self.wim[c] = bank_re[f], bank_im[f]
        if flip_at is not None:
            self.flip[flip_at] = 1
        return first + len(order)

    def model(self, begin=0):
        """Model outputs for the run that starts in cycle `begin` (the first cycle after a reset)."""
        span = slice(begin, self.cycles)
        return fdeq.FiltModel(self.p).run(self.x[span], self.y[span], self.valid[span], self.epoch[span],
                                          self.we[span], self.filt[span], self.wre[span], self.wim[span],
                                          self.flip[span], self.start[span])


async def reset(dut, clock=True):
    """Hold reset for three clock edges; the next drive() starts in the first cycle after it."""
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, period_high=PERIOD_PS // 2, unit="ps").start())
    else:
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for name in ("x_i", "y_i", "side_i", "start_i", "we_i", "filter_i", "wdata_i", "flip_i"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)


async def drive(dut, stim):
    """Run the stimulus from the first cycle after reset; raw outputs of every cycle."""
    p, n = stim.p, stim.n
    raw = {"x": [], "y": [], "side": [], "sel": [], "spec": []}
    for c in range(stim.cycles + LAT + 2):
        await FallingEdge(dut.clk_i)
        if c < stim.cycles:
            dut.rst_ni.value = int(stim.rst[c])
            dut.x_i.value = pack_cplx(stim.x[c].real, stim.x[c].imag, SMP_W)
            dut.y_i.value = pack_cplx(stim.y[c].real, stim.y[c].imag, SMP_W)
            dut.side_i.value = (int(stim.valid[c]) << 1) | int(stim.epoch[c])
            dut.start_i.value = int(stim.start[c])
            dut.we_i.value = int(stim.we[c])
            dut.filter_i.value = int(stim.filt[c])
            dut.wdata_i.value = pack_cplx(stim.wre[c], stim.wim[c], 16) if stim.we[c] else 0
            dut.flip_i.value = int(stim.flip[c])
        else:
            dut.rst_ni.value = 1
            for name in ("side_i", "start_i", "we_i", "flip_i"):
                getattr(dut, name).value = 0
        await ReadOnly()
        side = int(dut.side_o.value)
        raw["side"].append(side)
        raw["sel"].append(int(dut.sel_o.value))
        raw["x"].append(int(dut.x_o.value) if side >> 1 else None)
        raw["y"].append(int(dut.y_o.value) if side >> 1 else None)
        spec_side = int(dut.spec_side_o.value)
        if spec_side >> 1:
            raw["spec"].append((spec_side, int(dut.spec_x_o.value), int(dut.spec_y_o.value),
                                int(dut.spec_exp_x_o.value), int(dut.spec_exp_y_o.value)))
        else:
            raw["spec"].append((spec_side, None, None, None, None))

    out = {"valid": np.array([s >> 1 for s in raw["side"]], dtype=bool),
           "epoch": np.array([s & 1 for s in raw["side"]], dtype=np.int64),
           "sel": np.array(raw["sel"], dtype=np.int64),
           "x": np.zeros((len(raw["x"]), p), dtype=complex),
           "y": np.zeros((len(raw["y"]), p), dtype=complex),
           "spec": raw["spec"]}
    for c, (wx, wy) in enumerate(zip(raw["x"], raw["y"])):
        if wx is not None:
            out["x"][c] = complex_of(unpack_cplx(wx, SYM_W, p))
            out["y"][c] = complex_of(unpack_cplx(wy, SYM_W, p))
    return out


def complex_of(pair):
    return pair[0] + 1j * pair[1]


def spectrum_of(word, n):
    """Bins of a spectrum port (coef_t per bin)."""
    flat = unpack(word, 16, 2 * n)
    return flat[1::2], flat[0::2]


# CHECKS
def compare(dut, got, want, stim, begin=0, check_spectra=True):
    """Bit-exact comparison of every valid output block, the sideband, the select and the spectra."""
    p, n = stim.p, stim.n
    cycles = stim.cycles - begin
    span = slice(begin, begin + cycles + LAT)
    valid = np.flatnonzero(want["valid"][:cycles + LAT])
    assert np.array_equal(got["valid"][span], want["valid"][:cycles + LAT]), \
        f"side_o.valid differs from the model in cycles {np.flatnonzero(got['valid'][span] != want['valid'][:cycles + LAT])[:6] + begin}"
    assert np.array_equal(got["epoch"][span][valid], want["epoch"][valid]), "side_o.epoch differs from the model"
    sel_span = slice(begin, begin + cycles + 1)
    assert np.array_equal(got["sel"][sel_span], want["sel"][:cycles + 1]), \
        f"sel_o differs from the model in cycles {np.flatnonzero(got['sel'][sel_span] != want['sel'][:cycles + 1])[:6] + begin}"
    bad = 0
    for c in valid:
        for pol in ("x", "y"):
            diff = np.flatnonzero(got[pol][begin + c] != want[pol][c])
            if diff.size:
                if bad < 4:
                    i = diff[0]
                    dut._log.error("block of cycle %d, %s[%d]: expected %s got %s (%d symbols differ)",
                                   begin + c - LAT, pol, i, want[pol][c][i], got[pol][begin + c][i], diff.size)
                bad += 1
    assert bad == 0, f"{bad} output blocks differ from the model"

    if check_spectra:
        bins_re, bins_im, exponent = want["spectra"]
        for t in np.flatnonzero(stim.valid[begin:]):
            side, wx, wy, ex, ey = got["spec"][begin + t + SPEC]
            assert side == (2 | int(stim.epoch[begin + t])), f"spec_side_o for the block of cycle {begin + t}"
            for pol, word, exp in ((0, wx, ex), (1, wy, ey)):
                re, im = spectrum_of(word, n)
                ok = np.array_equal(re, bins_re[t, pol]) and np.array_equal(im, bins_im[t, pol])
                assert ok and exp == exponent[t, pol], \
                    f"spectrum {'xy'[pol]} of the block of cycle {begin + t} differs from the model"
    return len(valid)


def block_sqnr(stim, got, taps, blocks):
    """SQNR of the given blocks against numpy.fft overlap-save with float taps, per polarization."""
    frames = fdeq.frames(stim.x, stim.y, stim.valid)
    ref = fdeq.overlap_save(frames[blocks], taps)
    meas = np.stack([got["x"][np.asarray(blocks) + LAT], got["y"][np.asarray(blocks) + LAT]], axis=1)
    return [fdeq.sqnr_db(ref[:, pol], meas[:, pol]) for pol in range(2)]


def mixed_signal(rng, p, blocks, phase):
    """Runs of `phase` blocks of Gaussian, full-scale uniform, low-level and QPSK input, some with X and Y
    at very different levels, so that their exponents differ by up to the whole range."""
    kinds = ((("gauss", 128.0), ("gauss", 128.0)), (("uniform", 0.0), ("uniform", 0.0)),
             (("gauss", 24.0), ("gauss", 24.0)), (("qpsk", 128.0), None), (("uniform", 0.0), ("gauss", 0.3)),
             (("gauss", 300.0), ("gauss", 300.0)), (("gauss", 0.4), ("gauss", 200.0)),
             (("tone", 0.0), ("gauss", 0.3)), (("gauss", 1.0), ("tone", 0.0)))
    parts = []
    for index in range(0, blocks, phase):
        kind_x, kind_y = kinds[(index // phase) % len(kinds)]
        both = signal(rng, p, phase, *kind_x)
        if kind_y is not None:
            both[1] = signal(rng, p, phase, *kind_y)[1]
        parts.append(both)
    return np.concatenate(parts, axis=1)[:, :blocks * 2 * p]


def signal(rng, p, blocks, kind, rms):
    """EQ input test signal; kind "tone" is a full-scale complex tone on a bin of the frame."""
    if kind != "tone":
        return fdeq.random_signal(rng, p, blocks, kind, rms=rms or 128.0)
    count = blocks * 2 * p
    turn = rng.integers(0, fdeq.frame_len(p)) / fdeq.frame_len(p)
    z = 511 * np.exp(2j * np.pi * turn * np.arange(count))
    tone = np.clip(np.floor(z.real + 0.5), -512, 511) + 1j * np.clip(np.floor(z.imag + 0.5), -512, 511)
    return np.stack([tone, tone])


def random_words(rng, n, scale):
    """Four filters of raw bank words, uniform within +/-scale."""
    return rng.integers(-scale, scale, (4, n)), rng.integers(-scale, scale, (4, n))


# TESTS
@cocotb.test()
async def test_random_bittrue(dut):
    """Random data and banks, flips under traffic and forced idles: every block, spectrum and select exact."""
    p = build_p(dut)
    n = fdeq.frame_len(p)
    rng = np.random.default_rng(301)
    cycles = 150 if p == 32 else 80
    stim = Stimulus(p, cycles)
    stim.set_stream(mixed_signal(rng, p, cycles, 6 if p == 32 else 4))
    stim.valid = rng.random(cycles) > 0.2
    stim.valid[:3] = [True, False, True]
    stim.epoch[cycles // 2:] = 1

    # a filter set, raw words at full scale, a filter set at high gain, then a quiet one
    sets = [fdeq.bank_words(fdeq.random_taps(rng, "random", gain=3.0), n), random_words(rng, n, 1 << 15),
            fdeq.bank_words(fdeq.random_taps(rng, "channel", gain=7.0), n), random_words(rng, n, 1 << 9)]
    at = 2
    for index, (re, im) in enumerate(sets):
        order = tuple(rng.permutation(4))
        end = stim.write_bank(at, re, im, order=order)
        stim.flip[end - 1 + index % 2] = 1  # with the last write, or in the cycle after it
        at = end + int(rng.integers(8, 24))
        if index == 1:
            stim.we[at], stim.filt[at] = 1, 2  # lone write, overwritten by the next set
            stim.wre[at], stim.wim[at] = random_words(rng, n, 1 << 15)[0][0], 0
            at += 3

    await reset(dut)
    got = await drive(dut, stim)
    want = stim.model()
    blocks = compare(dut, got, want, stim)
    idles = int((~stim.valid[1:]).sum())
    dut._log.info("P=%d: %d blocks with %d idles, 4 flips, bit-exact with spectra and select", p, blocks, idles)


@cocotb.test()
async def test_idle_invariance(dut):
    """The same valid blocks with and without idles give bit-identical outputs."""
    p = build_p(dut)
    n = fdeq.frame_len(p)
    blocks = 100 if p == 32 else 40
    taps = fdeq.random_taps(np.random.default_rng(311), "random", gain=4.0)
    re, im = fdeq.bank_words(taps, n)
    signal = fdeq.random_signal(np.random.default_rng(312), p, blocks, "gauss", rms=128.0)
    lead = 24  # the set is in force before the first block of the stream
    runs = []
    for dense in (False, True):
        valid = np.random.default_rng(313).random(blocks + blocks // 2) > 0.25 if dense \
            else np.ones(blocks, dtype=bool)
        valid = np.concatenate([np.zeros(lead, dtype=bool), valid])
        slots = np.flatnonzero(valid)[:blocks]
        cycles = int(slots[-1]) + 1
        stim = Stimulus(p, cycles)
        stim.valid = valid[:cycles]
        ep = 2 * p
        stim.x[slots] = signal[0].reshape(blocks, ep)
        stim.y[slots] = signal[1].reshape(blocks, ep)
        junk = np.random.default_rng(314)
        idle = np.flatnonzero(~stim.valid)
        stim.x[idle] = junk.integers(-512, 512, (idle.size, ep)) + 1j * junk.integers(-512, 512, (idle.size, ep))
        stim.write_bank(1, re, im, flip_at=4)
        await reset(dut, clock=not runs)
        got = await drive(dut, stim)
        compare(dut, got, stim.model(), stim)
        runs.append(np.stack([got["x"][slots + LAT], got["y"][slots + LAT]], axis=1))
        if dense:
            dut._log.info("%d blocks with %d idles among them", blocks, int((~stim.valid[lead:]).sum()))
    assert np.array_equal(runs[0], runs[1]), "outputs depend on the idle pattern"


@cocotb.test()
async def test_sqnr(dut):
    """SQNR against numpy.fft overlap-save with a random 65-tap 2x2 filter."""
    p = build_p(dut)
    n = fdeq.frame_len(p)
    rng = np.random.default_rng(321)
    per_class = 10 if p == 32 else 5
    classes = (("random filter, Gaussian RMS 128", "random", "gauss", 128.0),
               ("random filter, QPSK with DGD", "random", "qpsk", 128.0),
               ("DGD filter, QPSK with DGD", "channel", "qpsk", 128.0),
               ("random filter, Gaussian RMS 32", "random", "gauss", 32.0))
    lead = 8
    results = []
    for name, filter_kind, signal_kind, rms in classes:
        taps = fdeq.random_taps(rng, filter_kind, gain=3.0, dgd=15.0)
        re, im = fdeq.bank_words(taps, n)
        cycles = lead + per_class
        stim = Stimulus(p, cycles)
        stim.set_stream(fdeq.random_signal(rng, p, cycles, signal_kind, rms=rms, dgd=15.0))
        stim.write_bank(0, re, im, flip_at=3)
        await reset(dut, clock=not results)
        got = await drive(dut, stim)
        compare(dut, got, stim.model(), stim, check_spectra=False)
        value = block_sqnr(stim, got, taps, list(range(lead, cycles)))
        dut._log.info("P=%d %s: SQNR X %.1f dB, Y %.1f dB", p, name, *value)
        results.append((name, min(value)))
    low = [f"{name} {value:.1f} dB" for name, value in results if value < TARGET_DB]
    assert not low, "below 35 dB: " + ", ".join(low)


@cocotb.test()
async def test_flip_after_writes(dut):
    """Writes reach the filter only with the flip after all four, and each block uses one whole set."""
    p = build_p(dut)
    n = fdeq.frame_len(p)
    rng = np.random.default_rng(331)
    taps = [fdeq.random_taps(rng, "random", gain=3.0) for _ in range(3)]
    words = [fdeq.bank_words(t, n) for t in taps]
    cycles = 90 if p == 32 else 70
    stim = Stimulus(p, cycles)
    stim.set_stream(fdeq.random_signal(rng, p, cycles, "gauss", rms=128.0))

    # set A written and flipped in with its last write; set B written slowly with gaps and a
    # rewrite, flipped 9 cycles after its last write; set C flipped 1 cycle after its last write
    flip_a = stim.write_bank(2, *words[0], flip_at=5) - 1
    for k, f in enumerate((3, 1, 0, 1, 2)):
        c = 12 + 3 * k
        stim.we[c], stim.filt[c] = 1, f
        stim.wre[c], stim.wim[c] = words[1][0][f], words[1][1][f]
    stim.wre[15] ^= 0x55  # filter 1 is written twice, the second word wins
    flip_b = 12 + 3 * 4 + 9
    stim.flip[flip_b] = 1
    flip_c = stim.write_bank(flip_b + 6, *words[2])
    stim.flip[flip_c] = 1
    in_force = np.zeros(cycles, dtype=np.int64) - 1  # set multiplied with each block
    for index, flip in enumerate((flip_a, flip_b, flip_c)):
        in_force[max(flip + 1 - SPEC, 0):] = index

    await reset(dut)
    got = await drive(dut, stim)
    compare(dut, got, stim.model(), stim, check_spectra=False)

    for index, flip in enumerate((flip_a, flip_b, flip_c)):
        assert got["sel"][flip] == index % 2 and got["sel"][flip + 1] == (index + 1) % 2, \
            f"sel_o does not toggle at the end of cycle {flip}"
    for index in range(3):
        blocks = np.flatnonzero(in_force == index)
        edge = blocks[:2]
        value = block_sqnr(stim, got, taps[index], blocks)
        first = block_sqnr(stim, got, taps[index], edge)
        dut._log.info("set %d: %d blocks at %.1f dB, the first two at %.1f dB", index, len(blocks), min(value),
                      min(first))
        assert min(value) >= TARGET_DB and min(first) >= TARGET_DB, f"blocks of set {index} are not filtered by it"


@cocotb.test()
async def test_start_spike(dut):
    """The start load gives the spike on tap 32: output 4 times the input's even samples 32 samples back."""
    p = build_p(dut)
    n = fdeq.frame_len(p)
    rng = np.random.default_rng(341)
    cycles = 70
    stim = Stimulus(p, cycles)
    stim.set_stream(fdeq.random_signal(rng, p, cycles, "gauss", rms=100.0))
    stim.valid[[8, 20, 40]] = False

    # from reset, then a random set, then start with a write and a flip in the same cycle, which are
    # ignored, then a flip to the other bank, which holds the start transform as well
    re, im = fdeq.bank_words(fdeq.random_taps(rng, "random", gain=3.0), n)
    set_flip = 30
    stim.write_bank(set_flip - 3, re, im, flip_at=set_flip)
    start = 45
    stim.start[start] = 1
    stim.we[start], stim.filt[start], stim.flip[start] = 1, 0, 1
    stim.wre[start], stim.wim[start] = re[0], im[0]
    stim.flip[start + 8] = 1

    await reset(dut)
    got = await drive(dut, stim)
    compare(dut, got, stim.model(), stim, check_spectra=False)
    assert got["sel"][start] == 1 and got["sel"][start + 1] == 0 and got["sel"][start + 9] == 1, \
        "select around the start load"

    frames = fdeq.frames(stim.x, stim.y, stim.valid)
    spike = [t for t in range(cycles) if stim.valid[t] and (t + SPEC <= set_flip or t + SPEC > start)]
    worst = 0.0
    for t in spike:
        for pol, port in ((0, "x"), (1, "y")):
            expect = 4 * frames[t, pol, 32:32 + 2 * p:2]
            worst = max(worst, np.max(np.abs(got[port][t + LAT] - expect)))
    dut._log.info("P=%d: %d blocks on the start transform, worst deviation from the delayed input %.2f LSB",
                  p, len(spike), worst)
    assert worst <= 2, f"start-transform output is {worst:.2f} LSB off the input's even samples"
    assert len(spike) >= cycles // 2 and min(spike) == 0


@cocotb.test()
async def test_reset_alone(dut):
    """A reset with no traffic returns select, banks and history to their start values."""
    p = build_p(dut)
    n = fdeq.frame_len(p)
    rng = np.random.default_rng(351)
    cycles = 30
    stim = Stimulus(p, cycles)
    stim.set_stream(fdeq.random_signal(rng, p, cycles, "gauss", rms=128.0))
    stim.write_bank(2, *fdeq.bank_words(fdeq.random_taps(rng, "random", gain=3.0), n), flip_at=5)
    await reset(dut)
    got = await drive(dut, stim)
    compare(dut, got, stim.model(), stim, check_spectra=False)
    assert got["sel"][cycles] == 1

    # reset alone, then blocks from the first cycle after it
    after = Stimulus(p, 40)
    after.set_stream(fdeq.random_signal(rng, p, 40, "gauss", rms=128.0))
    await reset(dut, clock=False)
    got = await drive(dut, after)
    assert got["sel"][0] == 0, "select not 0 after reset"
    compare(dut, got, after.model(), after)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while blocks and bank writes flow; the run after it starts from the start state."""
    p = build_p(dut)
    n = fdeq.frame_len(p)
    rng = np.random.default_rng(361)
    cycles = 110 if p == 32 else 100
    stim = Stimulus(p, cycles)
    stim.set_stream(fdeq.random_signal(rng, p, cycles, "gauss", rms=128.0))
    stim.valid = chain.idle_pattern(rng, cycles, p)
    stim.write_bank(2, *fdeq.bank_words(fdeq.random_taps(rng, "random", gain=3.0), n), flip_at=5)
    hit = 50
    stim.write_bank(hit - 2, *fdeq.bank_words(fdeq.random_taps(rng, "random", gain=3.0), n), flip_at=hit + 1)
    stim.rst[hit:hit + 3] = 0
    begin = hit + 3

    # accesses in the first cycle after reset: a block, a write of xy and a flip
    stim.valid[begin] = True
    re, im = fdeq.bank_words(fdeq.random_taps(rng, "random", gain=3.0), n)
    stim.we[begin:begin + 4] = 0
    stim.flip[begin:begin + 4] = 0
    stim.we[begin], stim.filt[begin], stim.flip[begin] = 1, 1, 1
    stim.wre[begin], stim.wim[begin] = re[1], im[1]

    await reset(dut)
    got = await drive(dut, stim)
    before = Stimulus(p, hit)
    for name in ("x", "y", "valid", "epoch", "we", "filt", "wre", "wim", "flip", "start"):
        setattr(before, name, getattr(stim, name)[:hit])
    want = before.model()
    settled = [t for t in np.flatnonzero(before.valid) if t + LAT < hit]
    for t in settled:
        for pol in ("x", "y"):
            assert np.array_equal(got[pol][t + LAT], want[pol][t + LAT]), f"block of cycle {t} before the reset"
    stale = np.flatnonzero(got["valid"][hit:begin + LAT])
    assert stale.size == 0, f"side_o.valid high in cycle {hit + stale[0]}, for a block from before the reset"
    assert got["sel"][begin] == 0 and got["sel"][begin + 1] == 1, "select around the first cycle after reset"
    blocks = compare(dut, got, stim.model(begin), stim, begin=begin)
    dut._log.info("%d blocks before and %d after a reset in mid-traffic match the model", len(settled), blocks)
