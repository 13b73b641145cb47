import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import chain, cpr, eq
from tb.bus import (pack_cplx, pack_struct, pkg_structs, read_int, run_cycles, start_clock_reset,
                    unpack_cplx, unpack_struct)

SMP_W = 10
SYM_W = 12
STRUCTS = pkg_structs()
OUTPUTS = ["x_o", "y_o", "side_o", "stat_o", "centroid_o", "centroid_valid_o", "tap_rdata_o"]


def build_p(dut):
    return len(dut.x_o) // (2 * SYM_W)


def eq_cfg(**overrides):
    cfg = dict(freeze=0, dd_en=1, mu_cma_shift=11, mu_dd_shift=12, cma_x_updates=6, cma_xy_updates=6,
               mu_rde_shift=12, rde_updates=6, conv_thresh=0, conv_count=0, corr_thresh=0)
    cfg.update(overrides)
    return cfg


# STIMULUS
class Stream:
    """Input blocks per valid slot and a scripted error return paired by the D_RET rule."""

    def __init__(self, rng, p, blocks, valid, samples=None, errors=None):
        self.p = p
        ep = 2 * p
        self.valid = valid.copy()
        slots = np.flatnonzero(valid)[:blocks]
        self.valid[slots[-1] + 1:] = False
        self.slots = slots
        self.cycles = len(valid)
        self.x = rng.integers(-512, 512, (2, self.cycles, ep))
        self.y = rng.integers(-512, 512, (2, self.cycles, ep))
        if samples is None:
            samples = np.clip(np.round(rng.normal(0, 128, (4, blocks, ep))), -512, 511).astype(np.int64)
            wild = rng.random(samples.shape) < 0.01
            samples[wild] = rng.choice([-512, 511], size=wild.sum())
        for k, target in enumerate((self.x[0], self.x[1], self.y[0], self.y[1])):
            target[slots] = samples[k][:blocks]
        self.epoch = np.zeros(self.cycles, dtype=np.int64)
        self.restart = np.zeros(self.cycles, dtype=np.int64)
        self.tap_snap = np.zeros(self.cycles, dtype=np.int64)
        self.tap_addr = np.zeros(self.cycles, dtype=np.int64)
        self.cfg = [eq_cfg()] * self.cycles
        self.mod = np.zeros(self.cycles, dtype=np.int64)
        if errors is None:
            errors = rng.integers(-300, 301, (4, blocks, p // 4))
        self.errors = errors

    def commit(self, cycle, mod=0, **cfg):
        self.epoch[cycle:] ^= 1
        self.mod[cycle:] = mod
        self.cfg[cycle:] = [eq_cfg(**cfg)] * (self.cycles - cycle)

    def error_block(self, cycle):
        """Error port values in cycle E: the block of input cycle E - 56, phase = its valid index mod 4."""
        src = cycle - eq.PAIR_DELAY
        if src < 0 or src >= self.cycles:
            return None
        index = np.searchsorted(self.slots, src)
        valid = bool(self.valid[src])
        errs = self.errors[:, index] if valid else np.zeros((4, self.p // 4), dtype=np.int64)
        return {"valid": valid, "epoch": int(self.epoch[src]), "x": (errs[0], errs[1]), "y": (errs[2], errs[3]),
                "phase": int(index % 4)}

    def ports(self, tail=eq.PAIR_DELAY + 12):
        side = STRUCTS["side_t"]
        layout = STRUCTS["cfg_eq_t"]
        out = []
        for t in range(self.cycles + tail):
            c = min(t, self.cycles - 1)
            err = self.error_block(t)
            port = {
                "x_i": pack_cplx(self.x[0, c], self.x[1, c], SMP_W),
                "y_i": pack_cplx(self.y[0, c], self.y[1, c], SMP_W),
                "side_i": pack_struct(side, valid=int(self.valid[c]) if t < self.cycles else 0,
                                      epoch=int(self.epoch[c])),
                "cfg_i": pack_struct(layout, **self.cfg[c]),
                "mod_i": int(self.mod[c]),
                "restart_i": int(self.restart[c]) if t < self.cycles else 0,
                "tap_snap_i": int(self.tap_snap[c]) if t < self.cycles else 0,
                "tap_addr_i": int(self.tap_addr[c]),
                "err_side_i": 0, "err_phase_i": 0, "err_x_i": 0, "err_y_i": 0,
            }
            if err is not None:
                port.update({
                    "err_side_i": pack_struct(side, valid=int(err["valid"]), epoch=err["epoch"]),
                    "err_phase_i": err["phase"],
                    "err_x_i": pack_cplx(err["x"][0], err["x"][1], SYM_W),
                    "err_y_i": pack_cplx(err["y"][0], err["y"][1], SYM_W),
                })
            out.append(port)
        return out

    def expected(self, total, model_class=eq.EqModel):
        """Model records per input cycle, the model, and per-cycle port values of the slow outputs.

        ports["rdata"][t] is tap_rdata_o in cycle t, None where the read met a snapshot pulse;
        ports["stat"][t] holds restarts and reseeds in cycle t.
        """
        model = model_class(self.p)
        records = []
        rdata = [0] * (total + 1)
        stat = [model.status()] * (total + 1)
        for t in range(total):
            c = min(t, self.cycles - 1)
            valid = bool(self.valid[c]) if t < self.cycles else False
            inp = {"valid": valid, "epoch": int(self.epoch[c]), "x": (self.x[0, c], self.x[1, c]),
                   "y": (self.y[0, c], self.y[1, c])}
            err = self.error_block(t - eq.ACC_STAGE)
            cfg = dict(self.cfg[c], mod=int(self.mod[c]))
            snap = bool(self.tap_snap[c]) and t < self.cycles
            addr = int(self.tap_addr[c])
            rdata[t + 1] = None if snap else (model.snapshot[addr] if addr < eq.TAP_WORDS else 0)
            records.append(model.cycle(t, inp, err, cfg, restart=bool(self.restart[c]) and t < self.cycles,
                                       tap_snap=snap))
            stat[t + 1] = model.status()
        centroid, pulse = model.centroid_ports(total + 1)
        return records, model, {"rdata": rdata, "stat": stat, "centroid": centroid, "pulse": pulse}


async def run_stream(dut, stream):
    ports = stream.ports()
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    return await run_cycles(dut, ports, OUTPUTS)


def compare(dut, stream, records):
    p = stream.p
    expected, model, ports = stream.expected(len(records) - eq.LAT)
    side = STRUCTS["sym_side_t"]
    for t, want in enumerate(expected):
        rec = records[t + eq.LAT]
        assert rec["side_o"] is not None, f"side_o unknown in cycle {t + eq.LAT}"
        got = unpack_struct(side, rec["side_o"])
        for field in ("valid", "epoch", "mode", "usable"):
            assert got[field] == want[field], \
                f"side_o.{field} of input cycle {t}: {got[field]} expected {want[field]}"
        if not want["valid"]:
            continue
        for name, (re, im) in zip(("x_o", "y_o"), want["out"]):
            assert rec[name] is not None, f"{name} unknown for input cycle {t}"
            got = unpack_cplx(rec[name], SYM_W, p)
            bad = np.flatnonzero((got[0] != re) | (got[1] != im))
            assert bad.size == 0, (f"{name} of input cycle {t} (phase {want['usable']}) symbol {bad[0]}: got "
                                   f"({got[0][bad[0]]}, {got[1][bad[0]]}) expected ({re[bad[0]]}, {im[bad[0]]})")
    check_side_ports(records, ports)
    stream.side_ports = ports
    stat = unpack_struct(STRUCTS["stat_eq_t"], records[-1]["stat_o"])
    want = model.status()
    for field in ("phase", "updates", "restarts", "reseeds"):
        assert stat[field] == want[field], f"stat {field} {stat[field]} expected {want[field]}"
    return expected, model


def check_side_ports(records, ports):
    """Centroid port, tap read data and status counters, cycle by cycle."""
    layout = STRUCTS["stat_eq_t"]
    for t in range(1, len(ports["stat"])):
        rec = records[t]
        value = rec["centroid_o"]
        value = None if value is None else value - (1 << 16) * (value >> 15)
        assert (value, rec["centroid_valid_o"]) == (ports["centroid"][t], int(ports["pulse"][t])), \
            (f"cycle {t}: centroid_o {value} valid {rec['centroid_valid_o']}, expected {ports['centroid'][t]} "
             f"valid {int(ports['pulse'][t])}")
        if ports["rdata"][t] is not None:
            assert rec["tap_rdata_o"] == ports["rdata"][t], \
                f"cycle {t}: tap_rdata_o {rec['tap_rdata_o']:#010x}, expected {ports['rdata'][t]:#010x}"
        stat = unpack_struct(layout, rec["stat_o"])
        centroid = stat["centroid"] - (1 << 16) * (stat["centroid"] >> 15)
        want = ports["stat"][t]
        assert (stat["restarts"], stat["reseeds"], centroid) == (want["restarts"], want["reseeds"],
                                                                 ports["centroid"][t]), \
            (f"cycle {t}: stat restarts/reseeds/centroid {stat['restarts']}/{stat['reseeds']}/{centroid}, "
             f"expected {want['restarts']}/{want['reseeds']}/{ports['centroid'][t]}")


# TESTS
@cocotb.test()
async def test_bit_true(dut):
    """Filter, gradient, updates and the start-up sequence against the model with scripted errors."""
    p = build_p(dut)
    rng = np.random.default_rng(61)
    blocks = 520 if p == 32 else 300
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid)
    cycles = stream.cycles
    stream.commit(cycles * 25 // 100, mu_cma_shift=9, cma_x_updates=3, cma_xy_updates=2)
    stream.commit(cycles * 40 // 100, mod=1, mu_dd_shift=0)
    stream.commit(cycles * 52 // 100, mod=0, mu_cma_shift=5, mu_dd_shift=10)
    stream.restart[cycles * 62 // 100] = 1
    stream.commit(cycles - 80, mu_cma_shift=10, cma_x_updates=0, cma_xy_updates=0)
    records = await run_stream(dut, stream)
    expected, model = compare(dut, stream, records)
    modes = {(rec["usable"], rec["mode"]) for rec in expected if rec["valid"]}
    dut._log.info("%d cycles matched, %d updates after the restart, final phase %d", len(expected),
                  model.live["updates"], model.live["phase"])
    assert {(0, eq.ERR_CMA), (1, eq.ERR_CMA)} <= modes and modes & {(1, eq.ERR_DD), (1, eq.ERR_RDE)}, \
        "start-up sequence not covered"


def start_up_stream(p):
    rng = np.random.default_rng(67)
    blocks = 1600
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid)
    cycles = stream.cycles

    # Never passing the dispersion test, so X restarts every three updates
    stream.cfg = [eq_cfg(mu_cma_shift=9, cma_x_updates=3, conv_count=3, conv_thresh=0)] * cycles

    # Always passing it, then re-seeding Y at every guard test
    stream.commit(cycles * 28 // 100, mu_cma_shift=9, conv_count=2, conv_thresh=65535, cma_xy_updates=2,
                  corr_thresh=1)

    # 16QAM: RDE and DD-LMS, then frozen, then DD-LMS off and back to QPSK
    stream.commit(cycles * 55 // 100, mod=1, mu_rde_shift=10, cma_xy_updates=2, corr_thresh=65535, rde_updates=2)
    stream.commit(cycles * 68 // 100, mod=1, freeze=1, mu_dd_shift=8)
    stream.commit(cycles * 75 // 100, mod=1, dd_en=0, mu_rde_shift=9)
    stream.commit(cycles * 80 // 100, mod=0, dd_en=0, mu_cma_shift=10)
    stream.restart[cycles * 85 // 100] = 1
    stream.commit(cycles * 88 // 100, mu_cma_shift=9, conv_count=1, conv_thresh=65535, cma_xy_updates=3,
                  corr_thresh=40000)

    # Snapshots now and then, and a read address every cycle, past the last word too
    stream.tap_snap[rng.integers(0, cycles, cycles // 30)] = 1
    stream.tap_addr[:] = rng.integers(0, 64, cycles)
    return stream


@cocotb.test()
async def test_start_up_rules(dut):
    """Dispersion test, time-out restarts, correlation re-seeds, RDE, freeze, tap snapshots and the centroid."""
    p = build_p(dut)
    stream = start_up_stream(p)
    cycles = stream.cycles

    records = await run_stream(dut, stream)
    expected, model = compare(dut, stream, records)
    ports = stream.side_ports
    modes = {rec["mode"] for rec in expected if rec["valid"]}
    restarts = max(st["restarts"] for st in ports["stat"][:cycles * 28 // 100])
    reseeds = max(st["reseeds"] for st in ports["stat"][:cycles * 55 // 100])
    pulses = int(ports["pulse"].sum())
    dut._log.info("modes %s, %d X restarts, %d Y re-seeds, %d centroid pulses, %d snapshots", sorted(modes),
                  restarts, reseeds, pulses, int(stream.tap_snap.sum()))
    assert modes == {eq.ERR_CMA, eq.ERR_RDE, eq.ERR_DD}, "not every error mode was used"
    assert restarts >= 2 and reseeds >= 2, "time-out restarts or re-seeds not exercised"


# CORRELATION GUARD
def lag_samples(rng, p, lags):
    """Gaussian X samples at RMS 128, and the Y input of block b the X input delayed by lags[b] symbols."""
    blocks, width = len(lags), 2 * p
    margin = 32
    wave = np.clip(np.round(rng.normal(0, 128, (2, blocks * width + 2 * margin))), -512, 511).astype(np.int64)
    start = margin + width * np.arange(blocks)[:, None] + np.arange(width)[None, :]
    x = wave[:, start]
    y = wave[:, start - 2 * np.asarray(lags)[:, None]]
    return np.concatenate([x, y])


def guard_stream(seed, p, lags, **settings):
    """Idle pattern of the EB, Y a delayed copy of X and all errors zero, so the taps keep their start."""
    rng = np.random.default_rng(seed)
    blocks = len(lags)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    stream = Stream(rng, p, blocks, valid, samples=lag_samples(rng, p, lags),
                    errors=np.zeros((4, blocks, p // 4), dtype=np.int64))
    stream.cfg = [eq_cfg(**settings)] * stream.cycles
    return stream


def block_modes(stream, records):
    """side_o.mode and usable of every valid input block, by valid index."""
    side = STRUCTS["sym_side_t"]
    fields = [unpack_struct(side, records[t + eq.LAT]["side_o"]) for t in stream.slots]
    return np.array([f["mode"] for f in fields]), np.array([f["usable"] for f in fields])


def reseed_blocks(stream, records=None, counts=None):
    """Valid index of the completing block of every re-seed that stat_o.reseeds (or counts) shows.

    The count changes at the end of cycle E + 6 of an error block that left the unit as input
    block E - PAIR.
    """
    if counts is None:
        layout = STRUCTS["stat_eq_t"]
        counts = [unpack_struct(layout, rec["stat_o"])["reseeds"] for rec in records]
    index = np.cumsum(stream.valid) - 1
    events = []
    for t in range(1, len(counts)):
        if counts[t] == 0 and t <= stream.cycles and stream.restart[t - 1]:
            continue
        if counts[t] != counts[t - 1]:
            assert counts[t] == (counts[t - 1] + 1) % 256, f"cycle {t}: reseeds {counts[t - 1]} to {counts[t]}"
            source = t - eq.ACC_STAGE - 1 - eq.PAIR_DELAY
            assert stream.valid[source], f"cycle {t}: re-seed without a valid completing block"
            events.append(int(index[source]))
    return events


def guard_cadence(first, frozen, last):
    """Completing blocks of the re-seeds when every guard test is correlated.

    Windows are four participating blocks from the first block filtered with the seed's taps, and
    the eighth window that is not frozen re-seeds.
    """
    events, skipped, start = [], 0, first
    while True:
        counted, k = 0, start - 1
        while counted < eq.GUARD_UPDATES:
            k += 4
            if k > last:
                return events, skipped
            counted += not frozen[k]
            skipped += bool(frozen[k])
        events.append(k)
        start = k + eq.LEAD


def model_guard_order(model):
    """Every re-seed of the model is its eighth decision outside X-only CMA since the last seed."""
    since = 0
    for decision in model.decisions:
        if decision["phase"] != eq.PHASE_X:
            since += 1
        if decision["action"] == "reseed":
            assert since == eq.GUARD_UPDATES and decision["guard"] is not None, \
                f"re-seed at cycle {decision['cycle']} after {since} guard updates"
        if decision["action"] is not None:
            since = 0
        since %= eq.GUARD_UPDATES


@cocotb.test()
async def test_guard_joint(dut):
    """Y a copy of X: re-seeded every eight joint updates, long before cma_xy_updates; freeze and restart."""
    p = build_p(dut)
    blocks = 800
    settings = dict(mu_cma_shift=9, cma_x_updates=4, cma_xy_updates=60, corr_thresh=32768)
    stream = guard_stream(91, p, [0] * blocks, **settings)
    stream.commit(stream.slots[250], freeze=1, **settings)
    stream.commit(stream.slots[330], **settings)
    restart = stream.slots[600]
    stream.restart[restart] = 1

    records = await run_stream(dut, stream)
    compare(dut, stream, records)
    modes, usable = block_modes(stream, records)
    events = reseed_blocks(stream, records)
    frozen = np.array([stream.cfg[t]["freeze"] for t in stream.slots], dtype=bool)

    # Guard runs before and after the restart
    decided = np.searchsorted(stream.slots, restart - eq.PAIR_DELAY - eq.ACC_STAGE) - 1
    first = int(np.argmax(usable))
    second = 600 + int(np.argmax(usable[600:]))
    want, skipped = guard_cadence(first, frozen, decided)
    after, _ = guard_cadence(second, frozen, blocks - 1)
    pending = (decided - want[-1] - eq.LEAD + 1) // 4 if want else 0
    dut._log.info("joint CMA from blocks %d and %d, re-seeds at blocks %s, %d frozen windows, %d windows in the "
                  "guard at the restart", first, second, events, skipped, pending)
    assert events == want + after, f"re-seeds at blocks {events}, expected {want + after}"
    assert len(want) >= 4 and skipped and after and 0 < pending < eq.GUARD_UPDATES, \
        "guard cadence, freeze or restart not exercised"
    for begin, end in ((first, 600), (second, blocks)):
        assert np.all(modes[begin:end] == eq.ERR_CMA) and np.all(usable[begin:end]), \
            "left joint CMA with both outputs on one polarization"


@cocotb.test()
async def test_guard_lags(dut):
    """Y = X delayed by 4 to 7 symbols of either sign is caught at the strictest threshold, 8 symbols is not."""
    p = build_p(dut)
    lags = (4, -4, 5, -5, 6, -6, 7, -7, 8)
    span = 130
    settings = dict(mu_cma_shift=9, cma_x_updates=4, cma_xy_updates=1000, corr_thresh=65535)
    stream = guard_stream(93, p, np.repeat(lags, span), **settings)

    records = await run_stream(dut, stream)
    expected, model = compare(dut, stream, records)
    events = np.array(reseed_blocks(stream, records))
    found = {d: int(np.sum(events // span == k)) for k, d in enumerate(lags)}
    dut._log.info("re-seeds per lag: %s", found)
    model_guard_order(model)
    missed = [d for d in lags if abs(d) <= 7 and found[d] == 0]
    assert not missed, f"lags {missed} not caught"
    assert found[8] == 0, "a lag of 8 symbols re-seeded"


def check_reseed_phases(modes, events, first, blocks):
    """Re-seeds from `first` on in DD-LMS and RDE, each keeping its phase, one per correlated guard."""
    stage = {eq.ERR_DD: [], eq.ERR_RDE: []}
    steady = np.zeros(blocks, dtype=bool)
    for k in events:
        if k + eq.LEAD >= blocks:
            continue
        assert k >= first, f"re-seed at block {k} with corr_thresh 0"
        assert modes[k] in stage and np.all(modes[k:k + eq.LEAD + 1] == modes[k]), \
            f"re-seed at block {k} in mode {modes[k]}, mode {modes[k + eq.LEAD]} LEAD blocks later"
        stage[modes[k]].append(k)

    # Each further guard in the phase re-seeds again
    for found in stage.values():
        for a, b in zip(found, found[1:]):
            want, _ = guard_cadence(a + eq.LEAD, steady, blocks - 1)
            assert want and b == want[0], f"re-seeds at blocks {a} and {b}, expected the next at {want[:1]}"
            assert np.all(modes[a:b + 1] == modes[a]), f"mode left {modes[a]} between re-seeds at {a} and {b}"
    assert len(stage[eq.ERR_DD]) >= 2 and len(stage[eq.ERR_RDE]) >= 2, f"re-seeds by phase: {stage}"
    return stage


class ReseedToJoint(eq.EqModel):
    """The model with a re-seed that goes back to joint CMA from every phase."""

    def _decide(self, cfg):
        action = super()._decide(cfg)
        if action == "reseed":
            self.phase = eq.PHASE_JOINT
        return action


@cocotb.test()
async def test_guard_dd_rde(dut):
    """Y a copy of X: no re-seed with corr_thresh 0, then re-seeds in DD-LMS and in RDE that keep the phase."""
    p = build_p(dut)
    blocks = 1050
    quiet = dict(mu_cma_shift=9, cma_x_updates=4, cma_xy_updates=2, rde_updates=200, corr_thresh=0)
    stream = guard_stream(95, p, [0] * blocks, **quiet)
    stream.commit(stream.slots[350], **dict(quiet, corr_thresh=32768))
    stream.commit(stream.slots[650], mod=1, dd_en=0, **dict(quiet, corr_thresh=32768))

    records = await run_stream(dut, stream)
    expected, model = compare(dut, stream, records)
    modes, usable = block_modes(stream, records)
    events = reseed_blocks(stream, records)
    model_guard_order(model)
    dd_blocks = int(np.sum(modes[:350] == eq.ERR_DD))
    tests_off = sum(d["guard"] is not None for d in model.decisions if d["thresh"] == 0)
    dut._log.info("%d DD-LMS blocks and %d guard tests with corr_thresh 0, re-seeds at blocks %s", dd_blocks,
                  tests_off, events)
    assert dd_blocks >= 100 and tests_off >= 2, "DD-LMS with corr_thresh 0 not exercised"
    stage = check_reseed_phases(modes, events, 350, blocks)
    dut._log.info("re-seeds in DD-LMS at %s, in RDE at %s", stage[eq.ERR_DD], stage[eq.ERR_RDE])

    # The same checks fail on the model that re-seeds into joint CMA
    old, _, old_ports = stream.expected(len(records) - eq.LAT, model_class=ReseedToJoint)
    old_modes = np.array([old[t]["mode"] for t in stream.slots])
    old_events = reseed_blocks(stream, counts=[st["reseeds"] for st in old_ports["stat"]])
    try:
        check_reseed_phases(old_modes, old_events, 350, blocks)
    except AssertionError as error:
        dut._log.info("re-seed into joint CMA fails: %s", error)
    else:
        raise AssertionError("the checks pass on a model that re-seeds into joint CMA")


# CLOSED LOOP
def cpr_error(record, c, p):
    """Error block as the CPR returns it with no carrier phase, from the EQ output record of a block."""
    lanes = np.arange(c, p, 4)
    zero = np.zeros(p // 4, dtype=np.int64)
    out = []
    for re, im in record["out"]:
        out.append(cpr.equalizer_error(re[lanes], im[lanes], zero, zero, record["mode"]))
    return out


class Channel:
    """DP-QPSK at two samples per symbol through a random Jones matrix, placed on valid cycles."""

    def __init__(self, rng, p, blocks, valid, noise=6.0, theta=None):
        self.p = p
        self.sym, _, _ = chain.tx_stream(rng, blocks * p + 16)
        self.angles = (rng.uniform(0, np.pi / 2), rng.uniform(-np.pi, np.pi), rng.uniform(-np.pi, np.pi))
        if theta is not None:
            self.angles = (theta,) + self.angles[1:]
        rx = chain.jones(*self.angles) @ chain.two_sps(self.sym)
        xr, xi = chain.quantize(rx[0], 128, SMP_W, rng, noise)
        yr, yi = chain.quantize(rx[1], 128, SMP_W, rng, noise)
        samples = np.stack([v[:blocks * 2 * p].reshape(blocks, 2 * p) for v in (xr, xi, yr, yi)])
        self.stream = Stream(rng, p, blocks, valid, samples=samples,
                             errors=np.zeros((4, blocks, p // 4), dtype=np.int64))

    def quality(self, outputs, first):
        """Correlation of each output with each transmitted polarization and decision SNR, best lag.

        outputs hold consecutive output symbols starting with symbol `first` of the stream.
        """
        result = []
        for out in outputs:
            best = None
            for pol in range(2):
                for lag in range(-8, 9):
                    start = first + lag
                    tx = self.sym[pol, start:start + len(out)]
                    rx = out[:len(tx)]
                    gain = np.vdot(tx, rx) / np.vdot(tx, tx)
                    corr = abs(np.vdot(tx, rx)) / np.sqrt(np.vdot(tx, tx).real * np.vdot(rx, rx).real)
                    snr = 10 * np.log10(np.mean(np.abs(gain * tx) ** 2) / np.mean(np.abs(rx - gain * tx) ** 2))
                    if best is None or corr > best[1]:
                        best = (pol, corr, snr, lag)
            result.append(best)
        return result


def dispersion(outputs):
    mod = np.concatenate([np.abs(out) ** 2 for out in outputs]) / (2 * 512 ** 2)
    return float(np.mean((mod - 1) ** 2))


async def closed_loop(dut, channel, cfg_values):
    stream = channel.stream
    p = stream.p
    stream.cfg = [eq_cfg(**cfg_values)] * stream.cycles
    side = STRUCTS["side_t"]
    ports = stream.ports(tail=12)
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    handles = {name: getattr(dut, name) for name in OUTPUTS}
    valid_index = np.cumsum(stream.valid) - 1
    records, driven = [], []
    for t, port in enumerate(ports):
        rec = {name: read_int(h) for name, h in handles.items()}
        records.append(rec)
        src = t - eq.PAIR_DELAY
        port = dict(port, err_side_i=0, err_x_i=0, err_y_i=0, err_phase_i=0)
        err = None
        if 0 <= src < stream.cycles and stream.valid[src]:
            out = records[src + eq.LAT]
            fields = unpack_struct(STRUCTS["sym_side_t"], out["side_o"])
            decoded = {"mode": fields["mode"], "out": [unpack_cplx(out[n], SYM_W, p) for n in ("x_o", "y_o")]}
            c = int(valid_index[src] % 4)
            (exr, exi), (eyr, eyi) = cpr_error(decoded, c, p)
            err = {"valid": True, "epoch": int(stream.epoch[src]), "x": (exr, exi), "y": (eyr, eyi), "phase": c}
            port.update(err_side_i=pack_struct(side, valid=1, epoch=err["epoch"]), err_phase_i=c,
                        err_x_i=pack_cplx(exr, exi, SYM_W), err_y_i=pack_cplx(eyr, eyi, SYM_W))
        driven.append(err)
        for name in ("x_i", "y_i", "side_i", "cfg_i", "mod_i", "restart_i", "tap_snap_i", "tap_addr_i",
                     "err_side_i", "err_phase_i", "err_x_i", "err_y_i"):
            getattr(dut, name).value = port[name]
        await FallingEdge(dut.clk_i)
    return records, driven


def replay(stream, driven, total):
    """The model fed with the same inputs and the error blocks that were driven."""
    model = eq.EqModel(stream.p)
    out = []
    for t in range(total):
        c = min(t, stream.cycles - 1)
        valid = bool(stream.valid[c]) if t < stream.cycles else False
        inp = {"valid": valid, "epoch": int(stream.epoch[c]), "x": (stream.x[0, c], stream.x[1, c]),
               "y": (stream.y[0, c], stream.y[1, c])}
        err = driven[t - eq.ACC_STAGE] if t >= eq.ACC_STAGE else None
        out.append(model.cycle(t, inp, err, dict(stream.cfg[c], mod=0)))
    return out, model


def loop_settings(p):
    # Every update sums the errors of P symbols, so the large build steps two bits finer. At one
    # bit finer the X-only CMA rings through the 16-update gradient delay.
    mu = (11, 12) if p == 32 else (13, 14)
    lengths = (40, 60) if p == 32 else (20, 30)
    return dict(mu_cma_shift=mu[0], mu_dd_shift=mu[1], cma_x_updates=lengths[0], cma_xy_updates=lengths[1])


async def converge(dut, p, seed, blocks=1100, settings=None, theta=None):
    """One closed-loop run on the RTL, bit-true against the model and checked on the symbols."""
    rng = np.random.default_rng(seed)
    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 8, p)
    valid[:2] = False
    channel = Channel(rng, p, blocks, valid, theta=theta)
    records, driven = await closed_loop(dut, channel, settings or loop_settings(p))
    stream = channel.stream
    expected, model = replay(stream, driven, len(records) - eq.LAT)
    for t, want in enumerate(expected):
        if want["valid"]:
            for name, (re, im) in zip(("x_o", "y_o"), want["out"]):
                got = unpack_cplx(records[t + eq.LAT][name], SYM_W, p)
                assert np.array_equal(got[0], re) and np.array_equal(got[1], im), \
                    f"seed {seed}: {name} of input cycle {t} differs from the model"

    slots = np.flatnonzero(stream.valid)
    tail = slots[-blocks // 4:]
    outputs = [np.concatenate([expected[t]["out"][k][0] + 1j * expected[t]["out"][k][1] for t in tail])
               for k in range(2)]
    (pol_x, corr_x, snr_x, _), (pol_y, corr_y, snr_y, _) = channel.quality(outputs, (len(slots) - len(tail)) * p)
    disp = dispersion(outputs)
    dut._log.info("seed %d, rotation %.2f rad: X <- pol %d corr %.3f SNR %.1f dB, Y <- pol %d corr %.3f "
                  "SNR %.1f dB, dispersion %.4f, phase %d", seed, channel.angles[0], pol_x, corr_x, snr_x,
                  pol_y, corr_y, snr_y, disp, model.live["phase"])
    assert pol_x != pol_y, "both outputs carry the same polarization"
    assert min(corr_x, corr_y) >= 0.95 and min(snr_x, snr_y) >= 18.0 and disp <= 0.05
    assert model.live["phase"] == eq.PHASE_DD, "DD-LMS not reached"


@cocotb.test()
async def test_convergence(dut):
    """Closed loop with CPR-style errors through a random polarization rotation, checked on the symbols."""
    p = build_p(dut)
    for seed in (71, 72) if p == 32 else (73,):
        await converge(dut, p, seed)


@cocotb.test()
async def test_idle_invariance(dut):
    """The same valid blocks and errors per block, without idles and with idles, give identical outputs."""
    p = build_p(dut)
    blocks = 400 if p == 32 else 200
    runs = []
    for dense in (False, True):
        rng = np.random.default_rng(81)
        valid = np.ones(blocks + blocks // (2 * p) + 8, dtype=bool)
        if dense:
            valid = chain.idle_pattern(np.random.default_rng(82), len(valid), p)
        valid[:2] = False
        stream = Stream(rng, p, blocks, valid)
        stream.cfg = [eq_cfg(mu_cma_shift=9, mu_dd_shift=10, cma_x_updates=8, cma_xy_updates=8)] * stream.cycles
        records = await run_stream(dut, stream)
        compare(dut, stream, records)
        slots = np.flatnonzero(stream.valid)
        runs.append([(records[t + eq.LAT]["x_o"], records[t + eq.LAT]["y_o"]) for t in slots])
        dut._log.info("%s: %d valid blocks, %d idle cycles among them", "idles" if dense else "no idles",
                      len(slots), int((~stream.valid[slots[0]:slots[-1]]).sum()))
    differ = [b for b, (a, c) in enumerate(zip(*runs)) if a != c]
    assert not differ, f"{len(differ)} of {blocks} blocks depend on the idle pattern, first block {differ[0]}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while blocks and errors flow, released with a valid block on the port; the new run is exact."""
    p = build_p(dut)
    blocks = 200
    rng = np.random.default_rng(83)
    first = Stream(rng, p, blocks, np.ones(blocks + 4, dtype=bool))
    first.cfg = [eq_cfg(mu_cma_shift=9, cma_x_updates=2, cma_xy_updates=2)] * first.cycles
    ports = first.ports()
    for name, value in ports[0].items():
        getattr(dut, name).value = value
    await start_clock_reset(dut)
    await run_cycles(dut, ports[:blocks * 3 // 4], [])

    valid = chain.idle_pattern(rng, blocks + blocks // (2 * p) + 4, p)
    valid[0] = True
    second = Stream(rng, p, blocks, valid)
    second.cfg = [eq_cfg(mu_cma_shift=9, cma_x_updates=3, cma_xy_updates=3)] * second.cycles
    records = await run_stream(dut, second)
    expected, model = compare(dut, second, records)
    dut._log.info("%d cycles after a reset in mid-traffic matched the model, %d updates", len(expected),
                  model.live["updates"])
