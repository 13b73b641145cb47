from dataclasses import dataclass

import numpy as np

import cocotb

from chan import channel
from tb import check, regs
from tb.ber import MOD_16QAM, MOD_QPSK, QAM16_FOE_AVG_SHIFT, QAM16_FOE_WIN_LOG2, align, qam16_cpr_writes
from tb.scenario import locked_snapshot, program, top_p
from tb.top_env import EpochProbe, TopEnv

FOE_CTRL = {MOD_QPSK: regs.fields(en=(1, 0), win=(4, 8), avg=(3, 16)),
            MOD_16QAM: regs.fields(en=(1, 0), win=(QAM16_FOE_WIN_LOG2, 8), avg=(QAM16_FOE_AVG_SHIFT, 16))}
QAM16_FOE = FOE_CTRL[MOD_16QAM]

def eq_ctrl(p):
    # The reset steps are one shift finer at P = 96, because an update sums the errors of P symbols.
    return regs.reset_values(p)[0][regs.EQ_CTRL][0]


@dataclass
class QamSettings:
    seed: int = 5
    blocks: int = 6000
    mod: str = "16qam"
    mod_switch: tuple = ()
    cd_t2: float = 2.5  # its response over the whole ADC band still fits the 64-sample overlap
    ppm: float = 300.0
    dgd: float = 0.25
    freq_offset: float = 1e-3
    linewidth_t: float = 5e-6
    snr_db: float = 30.0
    spacing: int = 64
    cma_x: int = 128
    cma_xy: int = 128
    rde: int = 64
    lock_limit: int = 8000
    poll: int = 128
    settle: int = 128
    check_cycles: int = 600


def channel_config(p, s):
    return channel.ChannelConfig(p=p, mod=s.mod, mod_switch=s.mod_switch, spacing=s.spacing, cd_t2=s.cd_t2,
                                 ppm=s.ppm, rotation="random", psp="random", dgd=s.dgd,
                                 freq_offset=s.freq_offset, linewidth_t=s.linewidth_t, snr_db=s.snr_db)


async def configure(env, s):
    """Format and start-up settings, then the CD set, the commit and the relock; returns the commit cycle."""
    mod = MOD_QPSK if s.mod == "qpsk" else MOD_16QAM
    await env.write(regs.MODE, mod)
    await env.write(regs.EQ_CTRL, eq_ctrl(env.p))
    await env.write(regs.EQ_RDE_LEN, s.rde)
    if s.mod != "qpsk":
        await env.write(regs.EQ_CONV, 0)  # fixed-length X-only phase
        await env.write(regs.FOE_CTRL, QAM16_FOE)
        for addr, word in qam16_cpr_writes(env.p):
            await env.write(addr, word)
    return await program(env, s)


async def bring_up(dut, s, log):
    """Reset, program the format and the CD set, commit, relock and wait for timing, pilot and DD lock."""
    p = top_p(dut)
    env = TopEnv(dut, p, seed=s.seed)
    chan_out = channel.run(channel_config(p, s), s.blocks, seed=s.seed)
    epochs = EpochProbe(env)
    await env.start()
    env.load(chan_out)
    commit_cycle = await configure(env, s)
    while env.cycle < commit_cycle + s.lock_limit:
        await env.clocks(s.poll)
        snap = await env.snapshot()
        log.info("cycle %d: timing lock %d, pilot lock %s, EQ state %d", env.cycle, snap["tl_lock"],
                 snap["pilot_lock"], snap[regs.SNAP_EQ] & 7)
        if locked_snapshot(snap):
            break
    else:
        raise AssertionError(f"no lock within {s.lock_limit} cycles of the commit")
    log.info("locked at cycle %d, %d cycles after the commit", env.cycle, env.cycle - commit_cycle)
    await env.clocks(s.settle)
    return env, chan_out, epochs


# OUTPUT CHECKS
def decode(env, beats):
    """LLRs (symbol, pol, slot), pilot flags (symbol, pol), and format and lock bits per beat."""
    p = env.p
    llr = check.decode_llr([b.tdata for b in beats], p).reshape(-1, 2, 4)
    flags, fmt = check.decode_flags([b.tuser for b in beats], p)
    lock = np.array([(b.tuser >> (2 * p + 2)) & 3 for b in beats])
    return llr, flags.reshape(-1, 2), fmt, lock


def check_formats(env, beats):
    """Every beat holds one format: QPSK beats fill slots 0 and 1 only, 16QAM beats all four, none zero."""
    llr, _, fmt, _ = decode(env, beats)
    per_beat = llr.reshape(len(beats), env.p, 2, 4)
    for index, (values, kind) in enumerate(zip(per_beat, fmt)):
        assert kind in (MOD_QPSK, MOD_16QAM), f"beat {index}: format field {kind}"
        assert (values[..., :2] != 0).all(), f"beat {index}: zero LLR in a sign slot"
        if kind == MOD_QPSK:
            assert (values[..., 2:] == 0).all(), f"beat {index}: QPSK beat with 16QAM slots filled"
        else:
            assert (values[..., 2:] != 0).all(), f"beat {index}: 16QAM beat with an empty slot"


def check_bits(env, chan_out, beats, spacing, log, skip=()):
    """Hard decisions of all four slots equal to the transmitted bits, pilot flags on the pilots.

    skip holds (first, last) beat ranges, relative to beats, that are left out of the comparison.
    """
    p = env.p
    llr, flags, _, lock = decode(env, beats)
    assert (lock == 3).all(), "pilot lock bit low in the compared window"
    hard = check.hard_bits(llr)
    keep = np.ones(len(hard), dtype=bool)
    for first, last in skip:
        keep[first * p:(last + 1) * p] = False
    for pol in range(2):
        codes = check.symbol_codes(hard[:, pol], 4)
        tx = chan_out.bits[pol]
        offset = align(codes[keep], check.symbol_codes(tx, 4))
        assert offset is not None, f"polarization {pol}: no alignment with transmitted polarization {pol}"
        index = np.arange(len(hard))
        start = int(np.flatnonzero(keep)[0])
        where = offset - start + index
        wrong = (hard[:, pol] != tx[where]).any(axis=1) & keep
        if wrong.any():
            for k in np.flatnonzero(wrong)[:4]:
                log.info("polarization %d, output symbol %d (beat %d, stream index %d): bits %s, sent %s, LLRs %s",
                         pol, k, k // p, where[k], hard[k, pol].tolist(), tx[where[k]].tolist(), llr[k, pol].tolist())
        assert not wrong.any(), (f"polarization {pol}: {int(wrong.sum())} symbol errors in {int(keep.sum())}, "
                                 f"first at output symbol {int(np.flatnonzero(wrong)[0])}")
        bad_flags = (flags[:, pol] != (where % spacing == 0)) & keep
        assert not bad_flags.any(), f"polarization {pol}: pilot flag wrong at output symbol {np.flatnonzero(bad_flags)[0]}"
        log.info("polarization %d: %d symbols equal to the transmitted ones", pol, int(keep.sum()))


# TESTS
@cocotb.test()
async def test_top_16qam(dut):
    """16QAM end to end: dispersion, 300 ppm, random rotation and PSP, T/4 DGD, offset and Wiener phase noise;
    hard decisions equal to the transmitted bits after lock."""
    await run_16qam(dut)


async def run_16qam(dut, s=None):
    log = dut._log
    p = top_p(dut)
    if s is None:
        s = QamSettings() if p == 32 else QamSettings(blocks=9000, check_cycles=200)
    env, chan_out, _ = await bring_up(dut, s, log)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    check_formats(env, beats)
    llr, _, fmt, _ = decode(env, beats)
    assert (fmt == MOD_16QAM).all(), "beat format is not 16QAM"
    check_bits(env, chan_out, beats, s.spacing, log)


@cocotb.test()
async def test_top_mode_switch(dut):
    """QPSK to 16QAM and back under traffic, each commit landing where the far end changes format.

    The latency stays constant to the cycle, no beat mixes formats, the first beat of each epoch
    carries the new format in tuser, and the decisions away from the changes equal the transmitted bits.
    """
    await run_mode_switch(dut)


async def run_mode_switch(dut):
    log = dut._log
    p = top_p(dut)
    first, second = 60000 * p // 32, 90000 * p // 32  # stream indices of the far end's changes, after lock
    s = QamSettings(mod="qpsk", mod_switch=((first, "16qam"), (second, "qpsk")), blocks=3800, seed=6, cma_x=32,
                    cma_xy=32)
    env, chan_out, epochs = await bring_up(dut, s, log)
    start = len(env.collect())
    commits = len(epochs.changes["out"])

    for change, mod in ((first, MOD_16QAM), (second, MOD_QPSK)):
        # ADC block whose first sample lies at the change, then the commit on that block
        target = int(np.searchsorted(chan_out.tau[::2 * p], change))
        assert env.block_index < target, "the stream passed the format change before the commit"
        await env.write(regs.EQ_CTRL, eq_ctrl(p))
        while env.block_index < target - 2:
            await env.clocks(1)
        await env.write(regs.MODE, mod)
        await env.write(regs.FOE_CTRL, FOE_CTRL[mod])
        await env.commit()
    await env.clocks(600)
    beats = env.collect()[start:]

    # Latency and format of every new epoch
    assert len(epochs.changes["out"]) == commits + 2, "an epoch change did not reach the output"
    for index in (commits, commits + 1):
        latency = epochs.latency(index)
        log.info("commit %d: latency %d cycles", index, latency)
        assert latency == regs.latency(p), f"latency {latency} after a mode change, budget {regs.latency(p)}"
    check_formats(env, beats)
    _, _, fmt, _ = decode(env, beats)
    block_of = {id(b): n for n, b in enumerate(env.beats)}
    skip = []
    for index, mod in ((commits, MOD_16QAM), (commits + 1, MOD_QPSK)):
        first_new = epochs.new_epoch_block[index] - 1 - block_of[id(beats[0])]
        assert 0 < first_new < len(beats), "first beat of the new epoch outside the window"
        assert fmt[first_new] == mod and fmt[first_new - 1] != mod, \
            f"format bits {fmt[first_new - 1]} then {fmt[first_new]} at the first beat of the new epoch"
        skip.append((first_new - 12, first_new + 12))
    check_bits(env, chan_out, beats, s.spacing, log, skip)
