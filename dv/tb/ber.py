import argparse
import time
from dataclasses import dataclass, replace

import numpy as np

from chan import channel
from model import float_chain
from model.chain import ChainModel, config_from_word
from tb import check, regs
from tb.bus import pack_struct, pkg_structs

COEF_W = 16
QAM16_FOE_WIN_LOG2 = 6  # 16QAM frequency estimate window and averaging
QAM16_FOE_AVG_SHIFT = 5
ROLLOFF = channel.ChannelConfig.rolloff  # the band-limited CD set follows the channel's pulse


@dataclass
class Setting:
    p: int = 32
    mod: str = "qpsk"
    seed: int = 1
    blocks: int = 4000  # ADC clocks
    cd_t2: float = 4.0  # 60 of the 64 overlap samples
    ppm: float = 300.0
    dgd: float = 0.25
    freq_offset: float = 1e-3
    linewidth_t: float = 2e-5
    spacing: int = 64
    snr_db: float = 12.0
    acq_snr_db: float = 16.0  # SNR while the loops acquire
    acq_blocks: int = 1500
    settle: int = 300  # blocks after the acquisition before errors count
    cma_x: int = 32
    cma_xy: int = 32
    rde: int = 64
    foe_win_log2: int = 4
    foe_avg_shift: int = 3
    ted_form: str = "trace"  # timing detector, "trace" or "det"


def qam16_setting(s):
    """16QAM needs a longer blind start, a smoother frequency estimate and a narrower linewidth."""
    return replace(s, mod="16qam", linewidth_t=5e-6, cma_x=128, cma_xy=128, foe_win_log2=QAM16_FOE_WIN_LOG2,
                   foe_avg_shift=QAM16_FOE_AVG_SHIFT, acq_snr_db=24.0, acq_blocks=2500)


def bring_up_setting(s):
    """The blind phases at their reset lengths, which the interface specification's bring-up keeps."""
    reset = regs.reset_values(s.p)[0]
    cma = reset[regs.EQ_CMA_LEN][0]
    return replace(s, cma_x=cma & 0xFFFF, cma_xy=cma >> 16, rde=reset[regs.EQ_RDE_LEN][0])


def channel_config(s):
    return channel.ChannelConfig(p=s.p, mod=s.mod, spacing=s.spacing, cd_t2=s.cd_t2, ppm=s.ppm,
                                 rotation="random", psp="random", dgd=s.dgd, freq_offset=s.freq_offset,
                                 linewidth_t=s.linewidth_t, snr_db=s.snr_db, acq_snr_db=s.acq_snr_db,
                                 acq_blocks=s.acq_blocks)


# REGISTER BLOCK OUTPUTS
MOD_QPSK, MOD_16QAM = 0, 1
DET_LOCK_ON, DET_LOCK_OFF = 24576, 28672  # lock thresholds that go with the determinant form

# The 16QAM detector reads a residual near a quarter turn per block at a fraction of its size, so the
# small build's 16QAM bring-up lowers the reopen threshold. It also halves the aid gain, because at the SNR
# of BER 1e-3 single wrapped lane differences move the frequency far enough through the aid to keep the gate
# open (interface specification, Bring-up).
QAM16_REOPEN_THRESH = 512
QAM16_AID_SHIFT = 4


def bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def reset_words(p):
    """Reset value of every register of build P, by address."""
    return {addr: value for addr, (value, _) in regs.reset_values(p)[0].items()}


def reset_fields(p):
    """Unit fields at the register reset values of build P, decoded from the register map."""
    word = reset_words(p)
    fe, tl, eq = word[regs.FE_CTRL], word[regs.TL_CTRL], word[regs.EQ_CTRL]
    los, lock, cent = word[regs.FE_LOS], word[regs.TL_LOCK], word[regs.TL_CENT]
    cma, conv, foe = word[regs.EQ_CMA_LEN], word[regs.EQ_CONV], word[regs.FOE_CTRL]
    cpr, pilot, aid = word[regs.CPR_CTRL], word[regs.PILOT_CTRL], word[regs.CPR_AID]
    reopen = word[regs.CPR_REOPEN]
    return {
        "fe": dict(dc_en=bits(fe, 0, 1), dc_shift=bits(fe, 4, 4), agc_en=bits(fe, 8, 1), agc_shift=bits(fe, 12, 4),
                   agc_target=word[regs.FE_AGC_TARGET], iq_shift=bits(fe, 24, 4), los_low=bits(los, 0, 16),
                   los_high=bits(los, 16, 16), los_hold=word[regs.FE_LOS_HOLD]),
        "cd": dict(bypass=word[regs.CD_CTRL] & 1, bank=0),
        "tl": dict(acq_en=bits(tl, 0, 1), acq_log2=bits(tl, 4, 4), kp_shift=bits(tl, 8, 5), ki_shift=bits(tl, 16, 5),
                   lock_win_log2=bits(tl, 24, 4), lock_on=bits(lock, 0, 16), lock_off=bits(lock, 16, 16),
                   cent_shift=bits(cent, 8, 5), cent_dead=bits(cent, 16, 8),
                   acq_timeout=bits(word[regs.TL_ACQ], 0, 16)),
        "eq": dict(freeze=bits(eq, 0, 1), dd_en=bits(eq, 1, 1), mu_cma_shift=bits(eq, 8, 5),
                   mu_dd_shift=bits(eq, 16, 5), mu_rde_shift=bits(eq, 24, 5), cma_x_updates=bits(cma, 0, 16),
                   cma_xy_updates=bits(cma, 16, 16), rde_updates=word[regs.EQ_RDE_LEN],
                   conv_thresh=bits(conv, 0, 16), conv_count=bits(conv, 16, 8), corr_thresh=word[regs.EQ_CORR]),
        "foe": dict(en=bits(foe, 0, 1), win_log2=bits(foe, 8, 4), avg_shift=bits(foe, 16, 4)),
        "cpr": dict(vv_en=bits(cpr, 0, 1), dpll_en=bits(cpr, 1, 1), l2=bits(cpr, 2, 1), vv_n=bits(cpr, 8, 5),
                    kp_shift=bits(cpr, 16, 4), ki_shift=bits(cpr, 24, 5), aid_en=bits(aid, 0, 1),
                    aid_shift=bits(aid, 4, 4), aid_count=bits(aid, 8, 8), aid_thresh=bits(aid, 16, 16),
                    nolock_blocks=bits(word[regs.CPR_NOLOCK], 0, 16), reopen_thresh=bits(reopen, 0, 16),
                    reopen_shift=bits(reopen, 16, 4), reopen_count=bits(reopen, 20, 12)),
        "pilot": dict(spacing=bits(pilot, 0, 9), lock_count=bits(pilot, 12, 4), err_limit=bits(pilot, 16, 6),
                      diff_en=bits(pilot, 24, 1)),
        "demap": dict(noise_shift=word[regs.DEMAP_CTRL]),
        "mod": word[regs.MODE],
    }


def bring_up_fields(p, mod, spacing=64):
    """The fields after the bring-up writes of the interface specification, before the commit.

    16QAM ends the X-only phase after its fixed length, because its dispersion at the BER setting's SNR
    does not separate a converged output from the saddle reliably.
    """
    fields = reset_fields(p)
    fields["cd"] = dict(bypass=0, bank=1)
    fields["pilot"]["spacing"] = spacing
    if mod == MOD_16QAM:
        fields["mod"] = MOD_16QAM
        fields["eq"]["conv_count"] = 0
        fields["foe"].update(win_log2=QAM16_FOE_WIN_LOG2, avg_shift=QAM16_FOE_AVG_SHIFT)
        if p == 32:
            fields["cpr"]["reopen_thresh"] = QAM16_REOPEN_THRESH
            fields["cpr"]["aid_shift"] = QAM16_AID_SHIFT
    return fields


def qam16_cpr_writes(p):
    """The small build's 16QAM carrier writes of the bring-up, as (address, word) pairs."""
    if p != 32:
        return []
    word = reset_words(p)
    reopen = (word[regs.CPR_REOPEN] & ~0xFFFF) | QAM16_REOPEN_THRESH
    aid = (word[regs.CPR_AID] & ~0xF0) | (QAM16_AID_SHIFT << 4)
    return [(regs.CPR_REOPEN, reopen), (regs.CPR_AID, aid)]


def unit_fields(s, mod):
    """Bring-up fields with the setting's blind phase lengths and frequency estimate."""
    fields = bring_up_fields(s.p, mod, s.spacing)
    fields["eq"].update(cma_x_updates=s.cma_x, cma_xy_updates=s.cma_xy, rde_updates=s.rde)
    fields["foe"].update(win_log2=s.foe_win_log2, avg_shift=s.foe_avg_shift)
    if s.ted_form == "det":
        fields["tl"].update(ted_det=1, lock_on=DET_LOCK_ON, lock_off=DET_LOCK_OFF)
    return fields


def config_word(fields, structs):
    top = {name: pack_struct(structs[f"cfg_{name}_t"], **values) for name, values in fields.items() if name != "mod"}
    return pack_struct(structs["cfg_t"], mod=fields["mod"], **top)


def programmed_outputs(p, cd_t2, ppm, before, after, cycles):
    """Epoch, configuration, restart and coefficient writes per cycle, as the register block gives them.

    The CD set goes into bank 1 from cycle 0, one coefficient a cycle, and the commit that selects it
    follows, then the relock, as the top-level tests program it. before and after are the unit fields
    on either side of the commit.
    """
    structs = pkg_structs()
    n = 2 * p + 64
    commit, relock = n + 8, n + 40
    cfgs = [config_from_word(config_word(fields, structs), structs) for fields in (before, after)]
    epoch = (np.arange(cycles) >= commit).astype(np.int64)
    restart = np.arange(cycles) == relock
    coef = channel.cd_coefficients(cd_t2, p, ppm=ppm, rolloff=ROLLOFF)
    writes = {key: np.zeros(cycles, dtype=np.int64) for key in ("coef_we", "coef_bank", "coef_addr", "coef_re",
                                                                "coef_im")}
    writes["coef_we"][:n] = 1
    writes["coef_bank"][:n] = 1
    writes["coef_addr"][:n] = np.arange(n)
    writes["coef_re"][:n] = [c[0] for c in coef]
    writes["coef_im"][:n] = [c[1] for c in coef]
    return epoch, [cfgs[int(e)] for e in epoch], restart, writes


def register_outputs(s, cycles):
    """The register outputs of a sweep point: reset CD bypass and blind phases, then its own fields."""
    mod = MOD_QPSK if s.mod == "qpsk" else MOD_16QAM
    before = unit_fields(s, mod)
    before["cd"] = dict(bypass=1, bank=0)
    before["eq"] = dict(before["eq"], cma_x_updates=256, cma_xy_updates=256)
    return programmed_outputs(s.p, s.cd_t2, s.ppm, before, unit_fields(s, mod), cycles)


# BIT ERRORS
def align(out_codes, tx_codes, probe=512):
    """Offset with the most equal symbols over the probe, when they are at least 90 % of it."""
    if len(out_codes) < probe:
        return None
    windows = np.lib.stride_tricks.sliding_window_view(tx_codes, probe)
    hits = (windows == out_codes[:probe]).sum(axis=1)
    best = int(np.argmax(hits))
    return best if hits[best] >= 0.9 * probe else None


def count_errors(beats, chan_out, s, slots):
    """Bit errors and bits of both polarizations in the data symbols of the measured part.

    The measured part starts settle blocks after the acquisition and must be pilot locked throughout.
    """
    p = s.p
    used = [b for b in beats if b["cycle"] >= s.acq_blocks + s.settle]
    lock = np.array([(b["tuser"] >> (2 * p + 2)) & 3 for b in used])
    if len(used) < 16 or not (lock == 3).all():
        return None
    llr = check.decode_llr([b["tdata"] for b in used], p).reshape(-1, 2, 4)[:, :, :slots]
    flags, _ = check.decode_flags([b["tuser"] for b in used], p)
    flags = flags.reshape(-1, 2)
    hard = check.hard_bits(llr)
    errors, bits = 0, 0
    for pol in range(2):
        tx = chan_out.bits[pol][:, :slots]
        offset = align(check.symbol_codes(hard[:, pol], slots), check.symbol_codes(tx, slots))
        if offset is None:
            return None
        span = min(len(hard), len(tx) - offset)
        data = ~flags[:span, pol]
        wrong = hard[:span, pol] != tx[offset:offset + span]
        errors += int(wrong[data].sum())
        bits += int(data.sum()) * slots
    return errors, bits


def slice_levels(v, mod, one):
    """Nearest component level for a QPSK amplitude of one (16QAM levels one / sqrt 5 and 3 one / sqrt 5)."""
    sign = np.where(v >= 0, 1.0, -1.0)
    if mod == "qpsk":
        return sign * one
    d = one / np.sqrt(5)
    return sign * np.where(np.abs(v) >= 2 * d, 3 * d, d)


def decision_snr(z, mod, one):
    d = slice_levels(z.real, mod, one) + 1j * slice_levels(z.imag, mod, one)
    return 10 * np.log10(np.mean(np.abs(d) ** 2) / np.mean(np.abs(z - d) ** 2))


def run_bit_true(s):
    chan_out = channel.run(channel_config(s), s.blocks, seed=s.seed)
    lanes = np.stack([chan_out.lanes[name] for name in channel.LANES], axis=1)
    epoch, cfgs, restart, coef = register_outputs(s, s.blocks)
    trace = {}
    result = ChainModel(s.p).run(lanes, epoch, cfgs, restart=restart, coef=coef, trace=trace)
    return chan_out, result["beats"], trace


def bit_true_ber(s):
    chan_out, beats, _ = run_bit_true(s)
    return count_errors(beats, chan_out, s, 2 if s.mod == "qpsk" else 4)


ACQ_BER_LIMIT = 1e-2  # above this a run that keeps pilot lock has locked onto the wrong signal
ACQ_MEASURE = 1000  # cycles at least in the measured part of an acquisition run
ACQ_TAIL = 300  # pilot-unit blocks at the end whose decision SNR is reported
EQ_DD_MODE = 3  # DD-LMS error on the equalizer sideband


def held_lock(beats, chan_out, s):
    """Cycle from which both pilot searches hold lock to the end, and the bit errors that follow it.

    The errors are counted from settle cycles after that cycle, or after acq_blocks if later, and
    only when at least ACQ_MEASURE cycles remain.
    """
    lock = np.array([(b["tuser"] >> (2 * s.p + 2)) & 3 == 3 for b in beats], dtype=bool)
    dropped = np.flatnonzero(~lock)
    held = dropped[-1] + 1 if dropped.size else 0
    pilot = beats[held]["cycle"] if held < len(beats) else None
    if pilot is None or pilot + s.settle + ACQ_MEASURE > beats[-1]["cycle"]:
        return pilot, None
    measured = replace(s, acq_blocks=max(s.acq_blocks, pilot))
    return pilot, count_errors(beats, chan_out, measured, 2 if s.mod == "qpsk" else 4)


def bit_true_ber_held(s):
    chan_out, beats, _ = run_bit_true(s)
    return held_lock(beats, chan_out, s)[1]


def acquisition(s):
    """Timing and pilot lock cycles and the measured part's bit errors of one run of the bit-true chain.

    A run acquires when both pilot searches hold lock to the end and, in the measured part, both
    outputs align with their own transmitted polarization at a BER below ACQ_BER_LIMIT.
    """
    chan_out, beats, trace = run_bit_true(s)
    tl = np.flatnonzero(trace["tl"]["lock"])
    pilot, counted = held_lock(beats, chan_out, s)
    acquired = counted is not None and counted[0] <= ACQ_BER_LIMIT * counted[1]
    dd = [c for c, r in enumerate(trace.get("eq", [])) if r["valid"] and r["mode"] == EQ_DD_MODE]
    tail = trace.get("pilot", [])[-ACQ_TAIL:]
    snr = [decision_snr(np.concatenate([np.asarray(r[pol][0]) + 1j * np.asarray(r[pol][1]) for r in tail]),
                        s.mod, 512.0) if tail else None for pol in ("x", "y")]
    return {"acquired": acquired, "tl_lock": int(tl[0]) if tl.size else None, "pilot_lock": pilot,
            "errors": counted, "restarts": int(trace["tl"]["restarts"]), "dd": dd[0] if dd else None,
            "snr": snr}


def bit_true_snr(s):
    """Decision SNR of the pilot-unit output in the measured part, both polarizations."""
    _, beats, trace = run_bit_true(s)
    first = sum(1 for b in beats if b["cycle"] < s.acq_blocks + s.settle)
    z = np.concatenate([np.asarray(r[pol][0]) + 1j * np.asarray(r[pol][1])
                        for r in trace["pilot"][first:] for pol in ("x", "y")])
    return decision_snr(z, s.mod, 512.0)


def float_config(s):
    return float_chain.FloatConfig(p=s.p, mod=s.mod, spacing=s.spacing, cd_t2=s.cd_t2, ppm=s.ppm, cd_rolloff=ROLLOFF,
                                   cma_x=s.cma_x, cma_xy=s.cma_xy, rde=s.rde,
                                   foe_win=1 << s.foe_win_log2, foe_avg=2.0 ** -s.foe_avg_shift, ted_form=s.ted_form,
                                   skip_blocks=s.acq_blocks + s.settle - float_chain.FloatConfig.tl_settle)


def float_ber(s):
    chan_out = channel.run(channel_config(s), s.blocks, seed=s.seed)
    result = float_chain.run(chan_out, float_config(s))
    return sum(e for e, _ in result), sum(b for _, b in result)


def float_snr(s):
    chan_out = channel.run(channel_config(s), s.blocks, seed=s.seed)
    cfg = float_config(s)
    z = float_chain.recover(chan_out, cfg)[:, cfg.skip_blocks * s.p:].ravel()
    return decision_snr(z / np.sqrt(np.mean(np.abs(z) ** 2)), s.mod, np.sqrt(0.5))


# SNR AT THE TARGET BER
def snr_at(points, target=1e-3):
    """SNR where log BER crosses the target, linear between the two points around it."""
    points = sorted((snr, errors / bits) for snr, (errors, bits) in points if bits)
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= target >= b1 and b0 > 0 and b1 > 0:
            return s0 + (np.log10(b0) - np.log10(target)) / (np.log10(b0) - np.log10(b1)) * (s1 - s0)
    return None


def sweep(s, snrs, seeds, runner):
    """BER points over the seeds; a seed that does not lock or align is left out and listed."""
    points, lost = [], []
    for snr in snrs:
        errors, bits = 0, 0
        for seed in seeds:
            got = runner(replace(s, snr_db=snr, seed=seed))
            if got is None:
                lost.append((snr, seed))
                print(f"  {snr:5.2f} dB seed {seed}: no lock or alignment", flush=True)
                continue
            errors, bits = errors + got[0], bits + got[1]
        points.append((snr, (errors, bits)))
        print(f"  {snr:5.2f} dB  {errors:6d} errors in {bits:8d} bits  BER {errors / max(bits, 1):.3e}", flush=True)
    return points, lost


def acquisition_sweep(s, snrs, seeds, target):
    """Every seed from reset at each SNR; the lowest SNR at which all of them acquire."""
    lowest = None
    for snr in snrs:
        good = 0
        for seed in seeds:
            got = acquisition(replace(s, snr_db=snr, acq_snr_db=None, seed=seed))
            errors = got["errors"]
            ber = f"{errors[0] / errors[1]:.2e}" if errors else "-"
            tail = ", ".join("-" if v is None else f"{v:.1f}" for v in got["snr"])
            print(f"  {snr:5.2f} dB seed {seed}: {'acquired' if got['acquired'] else 'FAILED  '}  timing lock "
                  f"{got['tl_lock']}, restarts {got['restarts']}, DD-LMS from {got['dd']}, pilot lock held from "
                  f"{got['pilot_lock']}, BER {ber}, final decision SNR {tail} dB", flush=True)
            good += got["acquired"]
        print(f"  {snr:5.2f} dB: {good} of {len(seeds)} seeds acquired", flush=True)
        if good == len(seeds) and lowest is None:
            lowest = snr
    print(f"lowest SNR at which every seed acquired: {lowest}")
    if lowest is None or lowest > target:
        raise SystemExit(f"not every seed acquired at {target} dB")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mod", default="qpsk")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--blocks", type=int, default=4000)
    parser.add_argument("--dgd", type=float, help="DGD in symbols (default: the setting's quarter symbol)")
    parser.add_argument("--form", choices=("trace", "det"), default="trace", help="timing detector form")
    parser.add_argument("--seeds", type=int, default=2)
    parser.add_argument("--snr", type=float, nargs="+", required=True)
    parser.add_argument("--twin-snr", type=float, nargs="+", help="SNR points of the float twin, if not --snr")
    parser.add_argument("--acq-snr", type=float, help="SNR of the first acq_blocks clocks (default: the point's own)")
    parser.add_argument("--limit", type=float, help="penalty limit in dB (required for the BER sweep)")
    parser.add_argument("--decision", action="store_true", help="decision SNR of both chains at each SNR")
    parser.add_argument("--acquire", type=float, metavar="TARGET",
                        help="acquisition from reset at each SNR alone; fail unless every seed acquires at TARGET")
    args = parser.parse_args()
    s = Setting(p=args.p, mod=args.mod, blocks=args.blocks, ted_form=args.form)
    if args.dgd is not None:
        s = replace(s, dgd=args.dgd)
    if args.mod != "qpsk":
        s = qam16_setting(s)
    seeds = range(1, args.seeds + 1)
    start = time.time()
    if args.acquire is not None:
        acquisition_sweep(bring_up_setting(s), sorted(args.snr), seeds, args.acquire)
        print(f"({time.time() - start:.0f} s)")
        return
    if args.decision:
        worst = 0.0
        for snr in args.snr:
            for seed in seeds:
                point = replace(s, snr_db=snr, seed=seed)
                twin, chain = float_snr(point), bit_true_snr(point)
                worst = max(worst, twin - chain)
                print(f"  {snr:5.2f} dB seed {seed}: decision SNR twin {twin:.2f} dB, bit-true {chain:.2f} dB, "
                      f"difference {twin - chain:+.2f} dB", flush=True)
        print(f"largest shortfall of the bit-true chain {worst:.2f} dB ({time.time() - start:.0f} s)")
        if args.limit is not None and worst > args.limit:
            raise SystemExit("bit-true decision SNR below the twin's by more than the limit")
        return
    if args.limit is None:
        raise SystemExit("--limit is required for the BER sweep")
    s = replace(bring_up_setting(s), acq_snr_db=args.acq_snr)
    acq = "the point's own SNR" if s.acq_snr_db is None else f"{s.acq_snr_db} dB"
    print(f"floating-point twin, acquisition at {acq}")
    points, twin_lost = sweep(s, args.twin_snr or args.snr, seeds, float_ber)
    twin = snr_at(points)
    print(f"bit-true chain model, acquisition at {acq}")
    points, lost = sweep(s, args.snr, seeds, bit_true_ber if s.acq_snr_db else bit_true_ber_held)
    chain = snr_at(points)
    print(f"SNR at BER 1e-3: twin {twin}, bit-true {chain} ({time.time() - start:.0f} s)")
    if lost or twin_lost:
        print(f"left out for no lock or alignment (dB, seed): bit-true {lost}, twin {twin_lost}")
    if twin is None or chain is None:
        raise SystemExit("BER 1e-3 not bracketed by the sweep")
    print(f"penalty {chain - twin:.2f} dB, limit {args.limit} dB")
    if chain - twin > args.limit:
        raise SystemExit("penalty above the limit")
    if lost or twin_lost:
        raise SystemExit("some seeds did not lock")


if __name__ == "__main__":
    main()
