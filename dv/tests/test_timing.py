import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from chan.channel import ChannelConfig, principal_states
from chan.channel import run as channel_run
from model.ebuf import Ebuf
from model.interp import LAT_INTERP, Interp, lagrange_float
from model.tloop import Tloop, TloopConfig, TimingGroup
from tb.bus import pack_cplx, pkg_structs, unpack_cplx, unpack_struct

SMP_W = 10
PERIOD_PS = 3125
RMS_TARGET_UI = 0.02
LOCK_TARGET_SYMBOLS = 20000
LOCK_RMS_UI = 0.05  # RMS over about 512 symbols below which the loop counts as locked
TL_STAT = pkg_structs()["stat_tl_t"]


def build_p(dut):
    return len(dut.x_i) // (2 * 2 * SMP_W)


# STIMULUS

class Stimulus:
    def __init__(self, p, cycles, cfg=None):
        ep = 2 * p
        self.p = p
        self.cycles = cycles
        self.x = np.zeros((cycles, ep), dtype=complex)
        self.y = np.zeros((cycles, ep), dtype=complex)
        self.valid = np.ones(cycles, dtype=bool)
        self.epoch = np.zeros(cycles, dtype=np.int64)
        self.force = np.zeros(cycles, dtype=bool)
        self.delta = np.zeros(cycles, dtype=np.int64)
        self.load = np.zeros(cycles, dtype=bool)
        self.phase = np.zeros(cycles, dtype=np.int64)
        self.restart = np.zeros(cycles, dtype=bool)
        self.centroid = np.zeros(cycles, dtype=np.int64)
        self.centroid_valid = np.zeros(cycles, dtype=bool)
        self.centroid_y = np.zeros(cycles, dtype=np.int64)
        self.centroid_joint = np.zeros(cycles, dtype=bool)
        self.reset = np.zeros(cycles, dtype=bool)  # rst_ni low in the cycle
        self.cfg = [cfg or TloopConfig.recommended(p)] * cycles
        self.tau = None  # channel symbol time of every input sample
        self.symbols = None
        self.mixed = False  # polarizations mixed or split by DGD, so raw samples carry no decisions
        self.either_parity = False  # symbol centres may sit on the odd EB positions

    def set_stream(self, x, y):
        ep = self.x.shape[1]
        self.x[:] = x[:self.cycles * ep].reshape(self.cycles, ep)
        self.y[:] = y[:self.cycles * ep].reshape(self.cycles, ep)

    def bus(self, c):
        return np.stack([self.x[c].real, self.x[c].imag, self.y[c].real, self.y[c].imag]).astype(np.int64)


def channel_stimulus(p, cycles, ppm, seed, snr_db=12.0, tjit_amp=0.0, tjit_freq=0.0, cfg=None, noisy_snr_db=None,
                     noisy_cycles=0, dgd=0.0, psp=None):
    """CD output stream from the channel model: no dispersion, FE at unity gain (4 x ADC code).

    psp is the angle of the principal states in degrees, "random", or None for X and Y.
    """
    states = principal_states(psp) if isinstance(psp, (int, float)) else psp
    chan = channel_run(ChannelConfig(p=p, spacing=None, ppm=ppm, snr_db=snr_db, tjit_amp=tjit_amp,
                                     tjit_freq=tjit_freq, acq_snr_db=noisy_snr_db, acq_blocks=noisy_cycles,
                                     dgd=dgd, psp=states),
                       cycles, seed)
    stim = Stimulus(p, cycles, cfg)
    stim.mixed = bool(dgd) or psp is not None
    stim.either_parity = bool(stim.cfg[0].ted_det)
    x = 4 * (chan.lanes["xi"] + 1j * chan.lanes["xq"])
    y = 4 * (chan.lanes["yi"] + 1j * chan.lanes["yq"])
    stim.set_stream(x.reshape(-1), y.reshape(-1))
    stim.tau = chan.tau
    stim.symbols = chan.sym
    return stim


# RTL RUN

async def reset(dut):
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, period_high=PERIOD_PS // 2, unit="ps").start())
    dut.rst_ni.value = 0
    for name in ("restart_i", "cfg_i", "x_i", "y_i", "side_i", "nco_force_i", "nco_delta_i",
                 "nco_load_i", "nco_phase_i", "centroid_i", "centroid_valid_i", "centroid_y_i", "centroid_joint_i"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)


class Record:
    """Per-cycle port values of the timing group, from the RTL or the closed-loop model."""

    def __init__(self, p, cycles):
        ep = 2 * p
        self.ip_data = np.zeros((cycles, 4, ep), dtype=np.int64)
        self.ip_skip = np.zeros(cycles, dtype=bool)
        self.ip_valid = np.zeros(cycles, dtype=bool)
        self.ip_epoch = np.zeros(cycles, dtype=np.int64)
        self.eb_data = np.zeros((cycles, 4, ep), dtype=np.int64)
        self.eb_valid = np.zeros(cycles, dtype=bool)
        self.eb_epoch = np.zeros(cycles, dtype=np.int64)
        self.parity = np.zeros(cycles, dtype=np.int64)
        self.fill = np.zeros(cycles, dtype=np.int64)
        self.wr = np.zeros(cycles, dtype=np.int64)
        self.rd = np.zeros(cycles, dtype=np.int64)
        self.delta = np.zeros(cycles, dtype=np.int64)
        self.load = np.zeros(cycles, dtype=bool)
        self.phase = np.zeros(cycles, dtype=np.int64)
        self.acq_done = np.zeros(cycles, dtype=bool)
        self.acq_restart = np.zeros(cycles, dtype=bool)
        self.lock = np.zeros(cycles, dtype=bool)
        self.metric = np.zeros(cycles, dtype=np.int64)
        self.freq = np.zeros(cycles, dtype=np.int64)
        self.acq_restart = np.zeros(cycles, dtype=bool)
        self.eb_position = np.full((cycles, ep), np.nan)

    def used_controls(self, stim, c):
        if stim.force[c]:
            return stim.delta[c], stim.load[c], stim.phase[c]
        return self.delta[c], self.load[c], self.phase[c]


def unpack_block(word_x, word_y, ep):
    xr, xi = unpack_cplx(word_x, SMP_W, ep)
    yr, yi = unpack_cplx(word_y, SMP_W, ep)
    return np.stack([xr, xi, yr, yi])


async def drive(dut, stim):
    p = stim.p
    ep = 2 * p
    cycles = stim.cycles
    rec = Record(p, cycles)
    raw = []
    for c in range(cycles):
        await FallingEdge(dut.clk_i)
        if c == 0 or stim.reset[c] != stim.reset[c - 1]:
            dut.rst_ni.value = int(not stim.reset[c])
        dut.x_i.value = pack_cplx(stim.x[c].real, stim.x[c].imag, SMP_W)
        dut.y_i.value = pack_cplx(stim.y[c].real, stim.y[c].imag, SMP_W)
        dut.side_i.value = (int(stim.valid[c]) << 1) | int(stim.epoch[c])
        dut.nco_force_i.value = int(stim.force[c])
        dut.nco_delta_i.value = int(stim.delta[c])
        dut.nco_load_i.value = int(stim.load[c])
        dut.nco_phase_i.value = int(stim.phase[c])
        dut.restart_i.value = int(stim.restart[c])
        dut.centroid_i.value = int(stim.centroid[c]) & 0xFFFF
        dut.centroid_valid_i.value = int(stim.centroid_valid[c])
        dut.centroid_y_i.value = int(stim.centroid_y[c]) & 0xFFFF
        dut.centroid_joint_i.value = int(stim.centroid_joint[c])
        dut.cfg_i.value = stim.cfg[c].pack()
        await ReadOnly()
        ip_side = int(dut.ip_side_o.value)
        eb_side = int(dut.eb_side_o.value)
        raw.append((
            ip_side, int(dut.ip_skip_o.value),
            (int(dut.ip_x_o.value), int(dut.ip_y_o.value)) if ip_side >> 1 else None,
            eb_side, int(dut.eb_parity_o.value), int(dut.eb_stat_o.value),
            (int(dut.eb_x_o.value), int(dut.eb_y_o.value)) if eb_side >> 1 else None,
            int(dut.tl_delta_o.value), int(dut.tl_load_o.value), int(dut.tl_phase_o.value),
            int(dut.tl_stat_o.value)))

    for c, r in enumerate(raw):
        ip_side, skip, ip_words, eb_side, parity, eb_stat, eb_words, delta, load, phase, tl_stat = r
        rec.ip_valid[c], rec.ip_epoch[c], rec.ip_skip[c] = ip_side >> 1, ip_side & 1, skip
        if ip_words:
            rec.ip_data[c] = unpack_block(*ip_words, ep)
        rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c] = eb_side >> 1, eb_side & 1, parity
        if eb_words:
            rec.eb_data[c] = unpack_block(*eb_words, ep)
        mask = (1 << 48) - 1
        rec.rd[c], rec.wr[c], rec.fill[c] = eb_stat & mask, (eb_stat >> 48) & mask, eb_stat >> 96
        rec.delta[c], rec.load[c], rec.phase[c] = delta, load, phase
        tl = unpack_struct(TL_STAT, tl_stat)
        rec.freq[c] = tl["freq"] - (1 << 32) if tl["freq"] >> 31 else tl["freq"]
        rec.lock[c], rec.acq_done[c], rec.metric[c] = tl["lock"], tl["acq_done"], tl["lock_metric"]
        rec.acq_restart[c] = tl["acq_restart"]
    return rec


# CLOSED-LOOP MODEL

def model_group(stim):
    """The three unit models connected as in the design, cycle by cycle."""
    rec = Record(stim.p, stim.cycles)
    group = TimingGroup(stim.p)
    for c in range(stim.cycles):
        force = (stim.delta[c], stim.load[c], stim.phase[c]) if stim.force[c] else None
        out, block, eb = group.step(stim.bus(c), stim.valid[c], stim.epoch[c], stim.restart[c],
                                    stim.cfg[c], force, int(stim.centroid[c]), bool(stim.centroid_valid[c]),
                                    int(stim.centroid_y[c]), bool(stim.centroid_joint[c]))
        rec.delta[c], rec.load[c], rec.phase[c] = out["delta"], out["load"], out["phase"] or 0
        rec.freq[c], rec.acq_done[c], rec.lock[c] = out["freq"], out["acq_done"], out["lock"]
        rec.metric[c], rec.acq_restart[c] = out["lock_metric"], out["acq_restart"]
        if block is not None:
            rec.ip_valid[c], rec.ip_epoch[c], rec.ip_skip[c] = block.valid, block.epoch, block.skip
            rec.ip_data[c] = block.data
        rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c] = eb.valid, eb.epoch, eb.parity
        rec.eb_data[c], rec.eb_position[c] = eb.data, eb.position
        rec.fill[c], rec.wr[c], rec.rd[c] = eb.fill, eb.wr, eb.rd
    return rec


def eb_complex(data, pol):
    return data[2 * pol] + 1j * data[2 * pol + 1]


# UNIT CHECKS AGAINST THE MODELS

def check_interp(dut, stim, rec):
    """Interpolator model on the recorded NCO controls; returns output positions per port cycle."""
    p = stim.p
    cycles = stim.cycles
    interp = Interp(p)
    positions = {}
    bad = []
    for c in range(cycles):
        delta, load, phase = rec.used_controls(stim, c)
        block = interp.step(stim.bus(c), stim.valid[c], stim.epoch[c], delta, load, phase)
        if block is None or block.cycle + LAT_INTERP >= cycles:
            continue
        port = block.cycle + LAT_INTERP
        positions[port] = block.position
        if rec.ip_valid[port] != block.valid or rec.ip_epoch[port] != block.epoch:
            bad.append(f"cycle {port}: side_o {rec.ip_valid[port]}/{rec.ip_epoch[port]}, "
                       f"expected {block.valid}/{block.epoch}")
            continue
        if not block.valid:
            if rec.ip_skip[port]:
                bad.append(f"cycle {port}: skip_o high on an invalid block")
            continue
        if rec.ip_skip[port] != block.skip:
            bad.append(f"cycle {port} (block {block.cycle}): skip_o {rec.ip_skip[port]}, expected "
                       f"{block.skip}")
            continue
        n = block.count
        diff = np.argwhere(rec.ip_data[port][:, :n] != block.data[:, :n])
        if diff.size:
            comp, k = diff[0]
            bad.append(f"cycle {port} (block {block.cycle}) output {k} component {comp}: expected "
                       f"{block.data[comp, k]} got {rec.ip_data[port][comp, k]} ({len(diff)} differ)")
    for line in bad[:6]:
        dut._log.error("interp: %s", line)
    assert not bad, f"interpolator differs from the model in {len(bad)} cycles"
    for c in range(LAT_INTERP):
        assert not rec.ip_valid[c], "interpolator output valid before its latency"
    return positions


def check_interp_float(dut, stim, rec, positions):
    """Interpolator output against a float cubic Lagrange of the input stream at the same positions."""
    p = stim.p
    ep = 2 * p
    streams = [stim.x.real.reshape(-1), stim.x.imag.reshape(-1), stim.y.real.reshape(-1),
               stim.y.imag.reshape(-1)]
    worst = 0.0
    for port, position in positions.items():
        if not rec.ip_valid[port]:
            continue
        count = ep - 1 if rec.ip_skip[port] else ep
        where = position[:count]
        inside = (where >= 1) & (where < len(streams[0]) - 3)
        for comp, stream in enumerate(streams):
            ideal = np.clip(np.round(lagrange_float(stream, where[inside])), -512, 511)
            worst = max(worst, np.max(np.abs(rec.ip_data[port][comp, :count][inside] - ideal)))
    dut._log.info("interpolator against float Lagrange: worst %d LSB", worst)
    assert worst <= 2, f"interpolator output {worst} LSB off a float cubic Lagrange"


def check_ebuf(dut, stim, rec, positions):
    """EB model on the recorded interpolator output; fills in the sample positions."""
    ebuf = Ebuf(stim.p)
    bad = []
    for c in range(stim.cycles):
        out = ebuf.step(rec.ip_data[c], rec.ip_skip[c], rec.ip_valid[c], rec.ip_epoch[c],
                        positions.get(c))
        rec.eb_position[c] = out.position
        got = (rec.eb_valid[c], rec.parity[c], rec.fill[c], rec.wr[c], rec.rd[c])
        want = (out.valid, out.parity, out.fill, out.wr, out.rd)
        if got != want:
            bad.append(f"cycle {c}: valid/parity/fill/wr/rd {got}, expected {want}")
        elif rec.eb_epoch[c] != out.epoch and c > 0:
            bad.append(f"cycle {c}: epoch {rec.eb_epoch[c]}, expected {out.epoch}")
        elif out.valid and not np.array_equal(rec.eb_data[c], out.data):
            k = np.argwhere(rec.eb_data[c] != out.data)[0]
            bad.append(f"cycle {c}: sample {k[1]} component {k[0]} expected {out.data[k[0], k[1]]} "
                       f"got {rec.eb_data[c][k[0], k[1]]}")
    for line in bad[:6]:
        dut._log.error("ebuf: %s", line)
    assert not bad, f"elastic buffer differs from the model in {len(bad)} cycles"


def check_tloop(dut, stim, rec):
    p = stim.p
    tloop = Tloop(p)
    bad = []
    freq_model = []
    done_model = []
    for c in range(stim.cycles):
        out = tloop.output()
        got = (rec.delta[c], bool(rec.load[c]))
        want = (out["delta"], out["load"])
        if got != want:
            extra = f", nco_phase_o {rec.phase[c]:#x} expected {out['phase']:#x}" if out["load"] else ""
            bad.append(f"cycle {c}: nco_delta_o/nco_load_o {got}, expected {want}{extra}")
        elif out["load"] and rec.phase[c] != out["phase"]:
            bad.append(f"cycle {c}: nco_phase_o {rec.phase[c]:#x}, expected {out['phase']:#x}")
        freq_model.append(out["freq"])
        done_model.append(out["acq_done"])
        tloop.step(stim.x[c], stim.y[c], stim.valid[c], stim.epoch[c], eb_complex(rec.eb_data[c], 0),
                   eb_complex(rec.eb_data[c], 1), rec.eb_valid[c], rec.eb_epoch[c], rec.parity[c],
                   stim.restart[c], stim.cfg[c], int(stim.centroid[c]), bool(stim.centroid_valid[c]),
                   int(stim.centroid_y[c]), bool(stim.centroid_joint[c]))
    for line in bad[:6]:
        dut._log.error("tloop: %s", line)
    if bad:
        changes = np.flatnonzero(np.diff(rec.delta) != 0)[:12] + 1
        dut._log.error("tloop: nco_delta_o changes at cycles %s to %s", changes.tolist(),
                       rec.delta[changes].tolist())
        dut._log.error("tloop: nco_load_o in cycles %s, nco_phase_o there %s",
                       np.flatnonzero(rec.load).tolist(), rec.phase[rec.load].tolist())
    assert not bad, f"timing loop differs from the model in {len(bad)} cycles"

    wrong = np.flatnonzero(rec.freq != np.asarray(freq_model))
    for c in wrong[:4]:
        dut._log.error("tloop: stat_o.freq in cycle %d is %d, expected %d", c, rec.freq[c], freq_model[c])
    assert wrong.size == 0, f"stat_o.freq differs from the model in {wrong.size} cycles"
    wrong = np.flatnonzero(rec.acq_done != np.asarray(done_model))
    assert wrong.size == 0, f"stat_o.acq_done differs from the model from cycle {wrong[:1]} on"


def check_eb_invariants(dut, stim, rec, armed_from=None):
    """Conservation against the recorded streams, and the idle pattern while input is continuous."""
    p = stim.p
    ep = 2 * p
    written = np.where(rec.ip_valid, np.where(rec.ip_skip, ep - 1, ep), 0)
    written_before = np.concatenate([[0], np.cumsum(written)[:-1]])
    read = np.cumsum(np.where(rec.eb_valid, ep, 0))
    assert np.array_equal(rec.wr, written_before), "wr count is not the samples written"
    assert np.array_equal(rec.rd, read), "rd count is not the samples read"
    assert np.array_equal(rec.wr - rec.rd, rec.fill), "samples in differ from samples out plus fill"
    assert rec.fill.max() < 4 * p, f"fill reached {rec.fill.max()}"

    # idle pattern from the first emission, while every input block is valid
    emitted = np.flatnonzero(rec.eb_valid)
    if emitted.size == 0:
        return 0
    start = emitted[0] if armed_from is None else max(emitted[0], armed_from)
    idles = start + np.flatnonzero(~rec.eb_valid[start:])
    if idles.size:
        gaps = np.diff(idles)
        assert np.all(gaps >= ep), f"idles {idles[np.argmin(gaps)]} and +{gaps.min()} closer than 2P"
    return idles.size


# TIMING PERFORMANCE AGAINST THE CHANNEL'S TRUE PHASE

def centre_parity(stim, rec, valid):
    """EB position (0 or 1) of the symbol centres: 0, or in the determinant form the one nearer the
    channel's symbol times over the second half of the run, where the loop has settled.
    """
    if not stim.either_parity or len(valid) < 2:
        return 0
    index = np.arange(len(stim.tau))
    late = rec.eb_position[valid[len(valid) // 2:]]
    spread = []
    for parity in (0, 1):
        tau = np.interp(late[:, parity::2], index, stim.tau)
        spread.append(np.mean((tau - np.round(tau)) ** 2))
    return int(np.argmin(spread))


def timing_report(stim, rec, start_cycle=0):
    """Lock time, RMS timing error after lock and symbol continuity of the EB output."""
    p = stim.p
    index = np.arange(len(stim.tau))
    valid = np.flatnonzero(rec.eb_valid & ~np.isnan(rec.eb_position[:, 0]))
    parity = centre_parity(stim, rec, valid)
    centres = rec.eb_position[valid][:, parity::2]
    tau = np.interp(centres, index, stim.tau)
    error = tau - np.round(tau)

    # locked from the first block whose trailing window RMS stays under the bound for good
    window = max(512 // p, 4)
    power = np.convolve(np.mean(error ** 2, axis=1), np.ones(window) / window, mode="valid")
    above = np.flatnonzero(np.sqrt(power) >= LOCK_RMS_UI)
    lock_block = 0 if above.size == 0 else above[-1] + window
    result = {"blocks": len(valid), "lock_block": lock_block, "parity": parity}
    if lock_block >= len(valid) - 8:
        result["locked"] = False
        return result
    result["locked"] = True
    result["lock_symbols"] = float(tau[lock_block, 0] - stim.tau[start_cycle * 2 * p])
    after = error[lock_block:]
    result["rms_ui"] = float(np.sqrt(np.mean(after ** 2)))
    result["mean_ui"] = float(np.mean(after))
    symbol = np.round(tau[lock_block:]).astype(np.int64).reshape(-1)
    steps = np.diff(symbol)
    result["symbols_after_lock"] = len(symbol)
    result["lost_or_repeated"] = int(np.count_nonzero(steps != 1))

    # the decisions agree with what was sent at those symbol indices
    if stim.mixed:
        result["decisions_agree"] = None
        return result
    data = rec.eb_data[valid][lock_block:]
    agree = []
    for pol in range(2):
        sent = stim.symbols[pol, symbol]
        re = data[:, 2 * pol, parity::2].reshape(-1)
        im = data[:, 2 * pol + 1, parity::2].reshape(-1)
        agree.append(np.mean((np.sign(re) == np.sign(sent.real)) & (np.sign(im) == np.sign(sent.imag))))
    result["decisions_agree"] = float(min(agree))
    return result


def check_timing(dut, stim, rec, label, start_cycle=0):
    report = timing_report(stim, rec, start_cycle)
    if not report["locked"]:
        dut._log.error("%s: no lock in %d EB blocks", label, report["blocks"])
        raise AssertionError(f"{label}: timing error never settled below {LOCK_RMS_UI} UI")
    agree = report["decisions_agree"]
    dut._log.info("%s: lock after %.0f symbols, RMS %.4f UI (mean %+.4f) over %d symbols, "
                  "%d lost or repeated, centres on %s EB positions, decisions agree %s", label,
                  report["lock_symbols"], report["rms_ui"], report["mean_ui"], report["symbols_after_lock"],
                  report["lost_or_repeated"], "odd" if report["parity"] else "even",
                  "(mixed channel)" if agree is None else f"{agree:.3f}")
    assert report["lost_or_repeated"] == 0, f"{label}: symbol sequence broken after lock"
    assert agree is None or agree > 0.95, f"{label}: EB centres do not carry the sent symbols"
    assert report["lock_symbols"] <= LOCK_TARGET_SYMBOLS, f"{label}: lock took too long"
    assert report["rms_ui"] <= RMS_TARGET_UI, f"{label}: RMS timing error {report['rms_ui']:.4f} UI"
    return report


# TESTS

def random_stream(rng, p, cycles):
    z = rng.normal(0, 128, (2, cycles * 2 * p)) + 1j * rng.normal(0, 128, (2, cycles * 2 * p))
    return np.clip(np.round(z.real), -512, 511) + 1j * np.clip(np.round(z.imag), -512, 511)


@cocotb.test()
async def test_forced_skips(dut):
    """NCO driven by the testbench: clamp, skip bursts, loads at the range ends."""
    p = build_p(dut)
    rng = np.random.default_rng(41)
    cycles = 700 if p == 32 else 160
    stim = Stimulus(p, cycles)
    stim.set_stream(*random_stream(rng, p, cycles))
    stim.force[:] = True

    # step pattern: maximum, above the clamp, random, zero, random small
    seg = cycles // 8
    stim.delta[:] = 1 << 16
    stim.delta[seg:2 * seg] = rng.integers(1 << 16, 1 << 24, seg)
    stim.delta[2 * seg:3 * seg] = rng.integers(0, 1 << 16, seg)
    stim.delta[3 * seg:4 * seg] = 0
    stim.delta[4 * seg:5 * seg] = rng.integers(0, 3000, seg)
    for c, phase in ((5, 0), (seg + 3, (1 << 24) - 1), (2 * seg + 7, 1 << 24), (3 * seg + 1, (1 << 25) - 1),
                     (4 * seg + 2, 12345), (4 * seg + 3, (1 << 24) + 999)):
        stim.load[c], stim.phase[c] = True, phase

    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_interp_float(dut, stim, rec, positions)
    check_ebuf(dut, stim, rec, positions)
    idles = check_eb_invariants(dut, stim, rec)
    skips = int(np.count_nonzero(rec.ip_skip))
    dut._log.info("P=%d: %d skip blocks, %d EB idles, fill %d..%d", p, skips, idles,
                  rec.fill[20:].min(), rec.fill.max())
    assert skips > 50, "pattern produced too few skips"
    if p == 32:
        assert idles >= 2, "pattern produced fewer than two EB idles"


@cocotb.test()
async def test_invalid_input(dut):
    """Invalid input blocks hold the NCO and write nothing into the EB."""
    p = build_p(dut)
    rng = np.random.default_rng(43)
    cycles = 200 if p == 32 else 80
    stim = Stimulus(p, cycles)
    stim.set_stream(*random_stream(rng, p, cycles))
    stim.force[:] = True
    stim.valid[:] = rng.random(cycles) > 0.25
    stim.delta[:] = rng.integers(40000, 1 << 16, cycles)
    stim.epoch[cycles // 2:] = 1
    loads = [30, 31, cycles - 40]
    stim.load[loads] = True
    stim.phase[loads] = [(1 << 24) + 5, 77, (1 << 25) - 3]

    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_eb_invariants(dut, stim, rec, armed_from=stim.cycles)


@cocotb.test()
async def test_loop_bittrue(dut):
    """Timing loop on random input with invalid blocks, gain epochs, restarts and acq_en off."""
    p = build_p(dut)
    rng = np.random.default_rng(47)
    cycles = 420 if p == 32 else 300
    stim = Stimulus(p, cycles)
    stim.set_stream(*random_stream(rng, p, cycles))
    stim.valid[:] = rng.random(cycles) > 0.1
    stim.force[:] = True
    stim.delta[:] = rng.integers(0, 1 << 16, cycles)

    # three configuration epochs and two restarts
    first, second, third = cycles // 3, cycles // 2, 3 * cycles // 4
    stim.cfg = ([TloopConfig(1, 3, 6, 4)] * first + [TloopConfig(1, 4, 9, 7)] * (third - first)
                + [TloopConfig(0, 2, 5, 3)] * (cycles - third))
    stim.epoch[first:third] = 1
    stim.restart[[second, third + 10]] = True

    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    pulses = np.flatnonzero(rec.load)
    dut._log.info("pulses in cycles %s", pulses.tolist())
    assert pulses.size == 2, "expected one preload per acquisition with acq_en high"


async def closed_loop(dut, ppm, seed, cycles, restart_at=None, tjit_amp=0.0, tjit_freq=0.0, form="trace", dgd=0.0,
                      psp=None):
    p = build_p(dut)
    cfg = TloopConfig.recommended(p, form)
    stim = channel_stimulus(p, cycles, ppm, seed, tjit_amp=tjit_amp, tjit_freq=tjit_freq, cfg=cfg, dgd=dgd, psp=psp)
    if restart_at is not None:
        stim.restart[restart_at] = True
    await reset(dut)
    rec = await drive(dut, stim)
    positions = check_interp(dut, stim, rec)
    check_ebuf(dut, stim, rec, positions)
    check_tloop(dut, stim, rec)
    pulses = np.flatnonzero(rec.load)
    dut._log.info("%d ppm: pulses in cycles %s, acq_done from %s, lock from %s", ppm, pulses.tolist(),
                  np.flatnonzero(rec.acq_done)[:1].tolist(), np.flatnonzero(rec.lock)[:1].tolist())
    assert rec.acq_done[-1] and rec.lock[-1], "acq_done and lock must be high at the end"
    armed = pulses[-1] + 40 if pulses.size else None
    idles = check_eb_invariants(dut, stim, rec, armed_from=armed)
    dut._log.info("%d ppm: %d EB idles after the preload", ppm, idles)
    return stim, rec


@cocotb.test()
async def test_lock_100ppm(dut):
    stim, rec = await closed_loop(dut, 100, 1, 900 if build_p(dut) == 32 else 500)
    check_timing(dut, stim, rec, "100 ppm")


@cocotb.test()
async def test_lock_300ppm(dut):
    stim, rec = await closed_loop(dut, 300, 2, 900 if build_p(dut) == 32 else 500)
    check_timing(dut, stim, rec, "300 ppm")


@cocotb.test()
async def test_lock_500ppm(dut):
    stim, rec = await closed_loop(dut, 500, 3, 900 if build_p(dut) == 32 else 500)
    check_timing(dut, stim, rec, "500 ppm")


@cocotb.test()
async def test_restart_relock(dut):
    """A restart after lock: the loop acquires again and the stream stays continuous."""
    p = build_p(dut)
    restart = 600 if p == 32 else 350
    stim, rec = await closed_loop(dut, 300, 4, restart + 700 if p == 32 else restart + 350, restart)
    pulses = np.flatnonzero(rec.load)
    assert pulses.size == 2 and pulses[1] > restart, f"expected a second preload, saw {pulses}"
    check_timing(dut, stim, rec, "after restart", start_cycle=restart)


@cocotb.test()
async def test_status_after_reset(dut):
    """Lock and acquisition status stay low after reset and after a restart, until acquisition."""
    p = build_p(dut)
    rng = np.random.default_rng(53)
    cycles = 100
    stim = Stimulus(p, cycles)
    stim.set_stream(*random_stream(rng, p, cycles))
    stim.force[:] = True
    stim.restart[50] = True
    await reset(dut)
    rec = await drive(dut, stim)
    assert not rec.acq_done.any(), f"acq_done high in cycle {int(np.argmax(rec.acq_done))}, before acquisition"
    assert not rec.lock.any(), f"lock high in cycle {int(np.argmax(rec.lock))}, before any tracked block"
