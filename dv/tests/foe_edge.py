import json
import os

import numpy as np
from scipy.special import erfc

from chan import channel
from model.pilot import qpsk
from tb import check, regs
from tb.scenario import locked_snapshot
from tb.top_env import TopEnv
from test_top_offset import lock_snapshot, pilot_lock_bits, signed16

EDGE = 1 / 8 - 0.002  # cycles per symbol, the last offset of the accuracy row
SNR_DB = 10.0  # lowest SNR of the accuracy row (QPSK)
FOE_BOUND = 0.003  # cycles per symbol
MARGIN_DB = 1.0  # implementation penalty allowed against the ideal receiver
PROGRESSION_LIMIT = 0.5
SPACING = 64
RUN_CYCLES = 8000  # from reset; the channel's noise depends on the length, so the seeds do too
LOCK_LIMIT = 6000  # cycles from reset to lock
ESTABLISHED = 1000  # cycles from lock to the first judged cycle
POLL = 128
FOE_POLL = 500
CASES = os.path.join(os.path.dirname(__file__), "cases", "top_foe_edge.json")


def ser_qpsk(snr_db):
    """Symbol error ratio of ideal coherent QPSK at Es/N0."""
    q = 0.5 * erfc(np.sqrt(10 ** (snr_db / 10) / 2))
    return 2 * q - q * q


SER_LIMIT = ser_qpsk(SNR_DB - MARGIN_DB)


def case(name):
    with open(CASES) as f:
        return json.load(f)[name]


def sweep_seeds(default):
    """Seeds of the sweep from FOE_EDGE_SEEDS, as a list (3,5,9) or a range (1-16)."""
    text = os.environ.get("FOE_EDGE_SEEDS", default)
    if "-" in text:
        first, last = text.split("-")
        return list(range(int(first), int(last) + 1))
    return [int(s) for s in text.split(",")]


# CHANNEL
def edge_channel(p, seed, sign, snr_db=SNR_DB):
    """DP-QPSK with pilots, RRC 0.2 at two samples per symbol, the far end 100 to 500 ppm slow, Wiener phase noise
    of 2e-6/T, a random rotation and 32 codes RMS per lane; the rate and start phase come from the seed."""
    rng = np.random.default_rng((seed, 0xF0E))
    return channel.ChannelConfig(
        p=p, mod="qpsk", spacing=SPACING, cd_t2=0.0, ppm=float(rng.uniform(100, 500)), rotation="random",
        freq_offset=sign * EDGE, linewidth_t=2e-6, phase0=float(rng.uniform(-np.pi, np.pi)), snr_db=snr_db,
        adc_rms=32.0)


# DECISIONS
def quadrant_codes(bits):
    return channel.quadrants(qpsk(bits[..., 0], bits[..., 1]))


def turn_share(turn, index):
    """Largest share of symbols whose quadrant turn is a constant, or a constant plus or minus the index."""
    return max(np.bincount((turn - step * index) % 4, minlength=4).max() / len(turn) for step in (0, 1, -1))


def align(hard, marks, tx_bits, probe=2048):
    """Transmitted polarization and stream index of output symbol 0.

    The pilot sequence repeats every 511 pilots, so the pilots give candidates only. The data pick one among
    them by the share of their quadrant turns that is constant or advances a quarter turn per symbol, which
    holds at the right index whether the data are right or carry the estimator's quarter-turn alias.
    """
    out_codes = check.symbol_codes(hard)
    out_turn = quadrant_codes(hard[:probe])
    pilots = marks[:256]
    found = []
    for src, bits in enumerate(tx_bits):
        tx_codes = check.symbol_codes(bits)
        first = (-int(pilots[0])) % SPACING
        starts = np.arange(first, len(tx_codes) - len(hard) + 1, SPACING)
        equal = (tx_codes[starts[:, None] + pilots[None, :]] == out_codes[pilots][None, :]).mean(axis=1)
        for start in starts[equal >= 0.9]:
            index = start + np.arange(probe)
            data = index % SPACING != 0
            turn = (out_turn - quadrant_codes(bits[index]))[data] % 4
            found.append((turn_share(turn, index[data]), src, int(start)))
    found.sort(reverse=True)
    assert found and found[0][0] >= 0.9, f"no alignment: best share {found[0][0] if found else None}"
    assert len(found) == 1 or found[1][0] < 0.5, f"ambiguous alignment: {found[:2]}"
    return found[0][1], found[0][2]


def judge_decisions(env, chan_out, beats, log):
    """Symbol errors of data and pilots and the quarter-turn progression of each polarization."""
    llr = check.decode_llr([b.tdata for b in beats], env.p).reshape(-1, 2, 4)
    flags, fmt = check.decode_flags([b.tuser for b in beats], env.p)
    flags = flags.reshape(-1, 2)
    assert (fmt == 0).all(), "beat format is not QPSK"
    hard = check.hard_bits(llr[:, :, :2])
    tx_bits = [chan_out.bits[pol][:, :2] for pol in range(2)]
    results = []
    for pol in range(2):
        marks = np.flatnonzero(flags[:, pol])
        assert marks.size > 16, f"polarization {pol}: {marks.size} pilot flags in {len(hard)} symbols"
        assert (np.diff(marks) == SPACING).all(), f"polarization {pol}: pilot flags not {SPACING} apart"
        src, start = align(hard[:, pol], marks, tx_bits)
        assert src == pol, f"output polarization {pol} carries transmitted polarization {src}"

        span = len(hard)
        index = start + np.arange(span)
        pilot = index % SPACING == 0
        assert (flags[:, pol] == pilot).all(), f"polarization {pol}: pilot flag wrong"
        sent = tx_bits[src][index]
        wrong = (hard[:, pol] != sent).any(axis=1)

        # quarter-turn progression
        data = ~pilot
        turn = (quadrant_codes(hard[:, pol]) - quadrant_codes(sent))[data] % 4
        progression = max(np.bincount((turn - step * index[data]) % 4, minlength=4).max() / data.sum()
                          for step in (1, -1))
        result = {"symbols": span, "errors": int(wrong.sum()), "data_errors": int(wrong[data].sum()),
                  "pilot_errors": int(wrong[pilot].sum()), "ser": wrong.sum() / span, "progression": progression}
        log.info("polarization %d from stream index %d: %d symbol errors in %d (%.2e), %d of %d pilots wrong, "
                 "progression %.2f", pol, start, result["errors"], span, result["ser"], result["pilot_errors"],
                 int(pilot.sum()), progression)
        results.append(result)
    return results


# RUN
async def run_edge(dut, p, seed, sign, snr_db=SNR_DB, run_cycles=RUN_CYCLES):
    """From reset with no setting written: lock, then SNAP_FOE and the decisions over the rest of the run."""
    log = dut._log
    offset = sign * EDGE
    cfg = edge_channel(p, seed, sign, snr_db)
    chan_out = channel.run(cfg, run_cycles + 200, seed=seed)
    log.info("seed %d: offset %+.4f/T, far end %.0f ppm slow, %.1f dB", seed, offset, cfg.ppm, snr_db)

    env = TopEnv(dut, p, seed=seed)
    await env.start(reset_cycles=3)
    env.load(chan_out)

    locked = None
    while env.cycle < LOCK_LIMIT:
        await env.clocks(POLL)
        snap = await lock_snapshot(env)
        carrier = snap["status"] & (regs.CPR_LOCK_X | regs.CPR_LOCK_Y) == regs.CPR_LOCK_X | regs.CPR_LOCK_Y
        if locked_snapshot(snap) and carrier:
            locked = env.cycle
            break
    assert locked is not None, f"no lock within {LOCK_LIMIT} cycles of reset"
    log.info("locked at cycle %d", locked)

    await env.clocks(ESTABLISHED)
    start = len(env.collect())
    readings = []
    while env.cycle < run_cycles - FOE_POLL:
        await env.clocks(FOE_POLL)
        snap = await lock_snapshot(env)
        readings.append(signed16(snap[regs.SNAP_FOE] & 0xFFFF) / 65536)
    assert readings, f"lock at cycle {locked} leaves no SNAP_FOE reading before cycle {run_cycles}"
    beats = env.collect()[start:]
    lock = pilot_lock_bits(env, beats)
    log.info("SNAP_FOE %.5f to %.5f cycles per symbol over %d readings, %d beats judged, pilot lock low in %d",
             min(readings), max(readings), len(readings), len(beats), int((lock != 3).sum()))
    return {"seed": seed, "offset": offset, "ppm": cfg.ppm, "locked": locked, "readings": readings,
            "decisions": judge_decisions(env, chan_out, beats, log), "pilot_lock_low": int((lock != 3).sum()),
            "beats": len(beats)}


def faults(result):
    """Every way in which a run misses the accuracy row, as messages."""
    found = []
    worst = max(abs(r - result["offset"]) for r in result["readings"])
    if worst > FOE_BOUND:
        found.append(f"SNAP_FOE off by up to {worst:.4f}/T at {result['offset']:+.4f}/T")
    for pol, d in enumerate(result["decisions"]):
        if d["ser"] > SER_LIMIT:
            found.append(f"polarization {pol}: symbol error ratio {d['ser']:.2e} above {SER_LIMIT:.2e} "
                         f"({d['errors']} in {d['symbols']})")
        if d["progression"] > PROGRESSION_LIMIT:
            found.append(f"polarization {pol}: quadrants advance a quarter turn per symbol "
                         f"({d['progression']:.2f} of data symbols)")
    if result["pilot_lock_low"]:
        found.append(f"pilot lock low in {result['pilot_lock_low']} of {result['beats']} beats")
    return found
