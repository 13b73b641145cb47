import os
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db

from chan import channel
from tb import check, regs
from tb.top_env import BOUNDARIES, LAT_DEMAP, EpochProbe, TopEnv


@dataclass
class TopSettings:
    seed: int = 1
    blocks: int = 5000  # ADC clocks of channel stream
    cd_t2: float = 1.5
    ppm: float = 300.0
    rotation_deg: float = 30.0
    freq_offset: float = 1e-3  # cycles per symbol
    linewidth_t: float = 2e-5
    snr_db: float = 16.0
    spacing: int = 64
    lock_limit: int = 6000  # cycles allowed from the commit to lock
    poll: int = 128  # cycles between lock polls
    check_cycles: int = 600  # cycles of output compared after lock
    settle: int = 128  # cycles between lock and the compared window
    cma_x: int = 32  # X-only CMA updates, shortened to keep the simulation short
    cma_xy: int = 32
    eq_fd: bool = False  # frequency-domain equalizer build, run with the determinant form
    dgd: float = 0.0  # symbols, between principal states at a random state of polarization
    fd_step: int = None  # FDEQ_CTRL step shift of CMA and DD-LMS, RDE one finer; reset values when None


def top_p(dut):
    return len(dut.adc_xi_i) // 16


def channel_config(p, s):
    if s.dgd:
        rotation, states = "random", "random"
    else:
        rotation, states = channel.rotation_matrix(np.deg2rad(s.rotation_deg)), None
    return channel.ChannelConfig(
        p=p, mod="qpsk", spacing=s.spacing, cd_t2=s.cd_t2, ppm=s.ppm, rotation=rotation, psp=states, dgd=s.dgd,
        freq_offset=s.freq_offset, linewidth_t=s.linewidth_t, snr_db=s.snr_db)


# COVER POINTS
@CoverPoint("top.stall_burst", bins=list(range(1, 5)))
def cover_stall(length):
    pass


@CoverPoint("top.eb_idle_in_window", bins=[True, False])
def cover_idle(seen):
    pass


@CoverPoint("top.pol_map", bins=["direct", "swapped"])
def cover_pol_map(kind):
    pass


def export_coverage(name):
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = os.path.dirname(results) if results else "."
    coverage_db.export_to_xml(os.path.join(folder, f"coverage_{name}.xml"))


class ValidProbe:
    """Cycles with a valid EB output block."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            try:
                if int(dut.rst_n.value) and (int(dut.eb_side.value) >> 1) & 1:
                    self.cycles.append(self.env.cycle)
            except ValueError:
                continue

    def idles(self):
        if not self.cycles:
            return 0
        return self.cycles[-1] - self.cycles[0] + 1 - len(self.cycles)

    def count_until(self, cycle):
        return int(np.searchsorted(self.cycles, cycle, side="right"))


class StallPlan:
    """Short tready bursts that stay within the output FIFO, at random cycles."""

    def __init__(self, env, rng, bursts, spread, max_len=4):
        self.env = env
        self.plan = sorted((int(rng.integers(spread)), int(rng.integers(1, max_len + 1))) for _ in range(bursts))

    def total(self):
        return sum(length for _, length in self.plan)

    async def run(self):
        start = self.env.cycle
        sink = self.env.sink
        for at, length in self.plan:
            while self.env.cycle < start + at:
                await RisingEdge(self.env.dut.clk_i)
            sink.pause = True
            await self.env.clocks(length)
            sink.pause = False
            cover_stall(length)


EQ_DD = 2  # equalizer sequence state of decision-directed tracking


def locked_snapshot(snap):
    """Timing locked, both pilot searches locked and the equalizer in DD-LMS."""
    return snap["tl_lock"] and all(snap["pilot_lock"]) and snap[regs.SNAP_EQ] & 7 == EQ_DD


async def program(env, s, coefficients=channel.full_band_cd_coefficients):
    """Load the CD set into the inactive bank, unless there is no dispersion, and commit.

    The whole-band set fits the overlap up to 2.5 T^2, where most scenarios run.
    """
    if s.cd_t2:
        await env.load_coefficients(coefficients(s.cd_t2, env.p, ppm=s.ppm))
        await env.write(regs.CD_CTRL, 0)
    await env.write(regs.PILOT_CTRL, (await env.read(regs.PILOT_CTRL) & ~0x1FF) | s.spacing)
    if getattr(s, "eq_fd", False):
        await env.write(regs.FDEQ_CMA_LEN, s.cma_x | s.cma_xy << 16)
        if s.fd_step is not None:
            ctrl = await env.read(regs.FDEQ_CTRL) & 0xFF
            await env.write(regs.FDEQ_CTRL, ctrl | regs.fields(cma=(s.fd_step, 8), dd=(s.fd_step, 16),
                                                                rde=(s.fd_step + 1, 24)))
        await env.write(regs.TL_CTRL, await env.read(regs.TL_CTRL) | regs.TED_DET)
        await env.write(regs.TL_LOCK, regs.fields(on=(regs.DET_LOCK_ON, 0), off=(regs.DET_LOCK_OFF, 16)))
    else:
        await env.write(regs.EQ_CMA_LEN, s.cma_x | s.cma_xy << 16)
    commit_cycle = env.cycle
    await env.commit(swap=bool(s.cd_t2))

    # The rate estimator works on the CD output, so acquisition restarts once the set is in use
    await env.write(regs.CTRL, regs.RELOCK)
    return commit_cycle


async def program_band_limited(env, s):
    """program with the band-limited set of the CD unit specification."""
    return await program(env, s, channel.cd_coefficients)


async def bring_up(dut, s, log, chan_out=None, chan_cfg=None, setup=None):
    """Reset, start the channel, load CD coefficients, commit, and wait for lock.

    chan_out replaces the channel that the settings describe, chan_cfg the channel's settings alone;
    setup(env, chan_out) runs before the first commit.
    """
    p = top_p(dut)
    env = TopEnv(dut, p, seed=s.seed)
    env.eq_fd = getattr(s, "eq_fd", False)
    if chan_out is None:
        chan_out = channel.run(chan_cfg or channel_config(p, s), s.blocks, seed=s.seed)
    epochs = EpochProbe(env)
    valid = ValidProbe(env)
    await env.start()
    env.load(chan_out)
    if setup is not None:
        await setup(env, chan_out)

    commit_cycle = await program(env, s)

    locked = None
    while env.cycle < commit_cycle + s.lock_limit:
        await env.clocks(s.poll)
        snap = await env.snapshot()
        log.info("cycle %d: timing lock %d, pilot lock %s, EQ state %d, EB fill %d", env.cycle, snap["tl_lock"],
                 snap["pilot_lock"], snap[regs.SNAP_EQ] & 7, snap[regs.SNAP_EB_FILL] & 0x3FF)
        if locked_snapshot(snap):
            locked = snap
            break
    if locked is None:
        snap = await env.snapshot()
        raise AssertionError(f"no lock within {s.lock_limit} cycles: timing {snap['tl_lock']}, "
                             f"pilot {snap['pilot_lock']}, EQ state {snap[regs.SNAP_EQ] & 7}")
    log.info("locked at cycle %d, %d cycles after the commit", env.cycle, env.cycle - commit_cycle)
    await env.clocks(s.settle)
    return env, chan_out, epochs, valid


def output_streams(env, beats):
    """Hard bits, LLRs and pilot flags per polarization, concatenated over the beats."""
    p = env.p
    llr = check.decode_llr([b.tdata for b in beats], p)
    flags, fmt = check.decode_flags([b.tuser for b in beats], p)
    llr = llr.reshape(-1, 2, 4)  # symbol, pol, slot
    flags = flags.reshape(-1, 2)
    return llr, flags, fmt


def check_qpsk_stream(env, chan_out, beats, spacing, log, exchanged=False):
    """Equality of hard decisions with the transmitted bits, LLR rules and pilot flags.

    exchanged tells that the channel delivers transmitted X on the Y lanes and the reverse.
    """
    llr, flags, fmt = output_streams(env, beats)
    assert (fmt == 0).all(), "beat format is not QPSK"
    used = llr[:, :, :2]
    assert (used != 0).all(), f"{int((used == 0).sum())} zero LLRs in slots 0 and 1"
    assert (llr[:, :, 2:] == 0).all(), "unused QPSK slots are not zero"

    hard = check.hard_bits(used)
    tx_codes = [check.symbol_codes(chan_out.bits[pol]) for pol in range(2)]
    offsets = []
    for pol in range(2):
        out_codes = check.symbol_codes(hard[:, pol])
        match = {src: check.find_alignment(out_codes, tx_codes[src]) for src in range(2)}
        src = 0 if match[0] else 1 if match[1] else None
        assert src is not None, f"output polarization {pol} matches no transmitted stream"
        assert len(match[src]) == 1, f"ambiguous alignment of polarization {pol}: {match[src]}"
        cover_pol_map("swapped" if exchanged else "direct")
        assert src == pol, f"output polarization {pol} carries transmitted polarization {src}"
        offset = match[src][0]
        errors, span = check.compare(hard[:, pol], chan_out.bits[src][:, :2], offset)
        assert span == len(hard), "channel stream shorter than the output"
        assert len(errors) == 0, (f"polarization {pol}: {len(errors)} symbol errors in {span}, "
                                  f"first at output symbol {errors[0]}")
        index = offset + np.arange(span)
        expect_flags = index % spacing == 0
        wrong = np.nonzero(flags[:, pol] != expect_flags)[0]
        assert len(wrong) == 0, f"polarization {pol}: pilot flag wrong at output symbol {wrong[0]}"
        offsets.append(offset)
        log.info("polarization %d aligned at transmitted symbol %d, %d symbols equal", pol, offset, span)
    return offsets


def check_unit_delays(p, delays, eq_fd=False):
    """Each unit's passage against its budget; the EB may add residency to its two cycles."""
    budget = {name: lat for name, _, _, lat in BOUNDARIES if lat is not None}
    if eq_fd:
        budget["eq"] = regs.LAT_FDEQ
    budget["pilot"] = regs.lat_pilot(p, eq_fd)
    budget["out"] = LAT_DEMAP
    wrong = {name: (delays[name], want) for name, want in budget.items()
             if delays[name] != want and not (name == "eb" and delays[name] > want)}
    assert not wrong, f"unit delays (measured, budget) differ: {wrong}"


async def measure_latency(env, epochs, log):
    """Commit without a change and measure the epoch's way through the chain."""
    # A commit returns once its epoch reaches the demapper, and its first beat can leave a few
    # cycles later. Wait for that beat, so a commit just before this one is not counted here.
    for _ in range(64):
        if len(epochs.changes["out"]) >= len(epochs.changes["pilot"]):
            break
        await env.clocks(1)
    before = {name: len(v) for name, v in epochs.changes.items()}
    await env.commit()
    await env.clocks(8)
    for name, count in before.items():
        assert len(epochs.changes[name]) == count + 1, f"epoch change seen {len(epochs.changes[name]) - count} times at {name}"
    measured = epochs.latency()
    register = await env.read(regs.LATENCY)
    delays = epochs.unit_delays()
    log.info("latency measured %d, register %d, per unit %s", measured, register, delays)
    eq_fd = getattr(env, "eq_fd", False)
    check_unit_delays(env.p, delays, eq_fd)
    assert measured == register == regs.latency(env.p, eq_fd), \
        f"latency measured {measured}, register {register}, budget {regs.latency(env.p, eq_fd)}"
    return measured
