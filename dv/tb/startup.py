import argparse
import time
from dataclasses import replace

import numpy as np

from chan import channel
from model.chain import ChainModel
from tb import ber, check, regs

MOD_QPSK, MOD_16QAM = 0, 1
MEASURE = 1000  # cycles at the end of a run that must be pilot locked and are measured
EQ_FINAL = 3  # ERR_DD on the equalizer sideband


# REGISTER FIELDS
def bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def reset_fields(p):
    """Unit fields at the register reset values of build P, decoded from the register map."""
    word = {addr: value for addr, (value, _) in regs.reset_values(p)[0].items()}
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
    """The fields after the bring-up writes of the interface specification, before the commit."""
    fields = reset_fields(p)
    fields["cd"] = dict(bypass=0, bank=1)
    fields["pilot"]["spacing"] = spacing
    if mod == MOD_16QAM:
        fields["mod"] = MOD_16QAM
        fields["eq"]["conv_count"] = 0
        fields["foe"].update(win_log2=6, avg_shift=5)
        if p == 32:
            fields["cpr"]["reopen_thresh"] = ber.QAM16_REOPEN_THRESH
            fields["cpr"]["aid_shift"] = ber.QAM16_AID_SHIFT
    return fields


def register_outputs(p, cd_t2, ppm, fields, cycles):
    """Epoch, configuration, restart and coefficient writes per cycle, as the register block gives them.

    The CD set goes into bank 1 from cycle 0, one coefficient a cycle, then the commit with swap and
    the relock follow.
    """
    return ber.programmed_outputs(p, cd_t2, ppm, reset_fields(p), fields, cycles)


# ONE START
def run_seed(s, fields):
    """Start from reset at the setting's SNR throughout and judge the last MEASURE cycles."""
    p = s.p
    chan_out = channel.run(ber.channel_config(s), s.blocks, seed=s.seed)
    lanes = np.stack([chan_out.lanes[name] for name in channel.LANES], axis=1)
    epoch, cfgs, restart, coef = register_outputs(p, s.cd_t2, s.ppm, fields, s.blocks)
    trace = {}
    beats = ChainModel(p).run(lanes, epoch, cfgs, restart=restart, coef=coef, trace=trace)["beats"]

    lock = np.array([(b["tuser"] >> (2 * p + 2)) & 3 for b in beats]) == 3
    cycle = np.array([b["cycle"] for b in beats])
    final = [n for n, r in enumerate(trace["eq"]) if r["valid"] and r["mode"] == EQ_FINAL]
    last = cycle >= s.blocks - MEASURE
    result = {"seed": s.seed, "first_lock": int(cycle[lock][0]) if lock.any() else None,
              "final_mode": final[0] if final else None, "held": bool(lock[last].all()),
              "drops": int(np.sum(lock[:-1] & ~lock[1:])), "snr": None, "ber": None}
    if not result["held"]:
        return result

    first = int(np.flatnonzero(last)[0])
    z = np.concatenate([np.asarray(r[pol][0]) + 1j * np.asarray(r[pol][1])
                        for r in trace["pilot"][first:] for pol in ("x", "y")])
    result["snr"] = ber.decision_snr(z, s.mod, 512.0)
    measured = replace(s, acq_blocks=s.blocks - MEASURE, settle=0)
    got = ber.count_errors(beats, chan_out, measured, 2 if s.mod == "qpsk" else 4)
    if got is not None:
        result["ber"] = got[0] / got[1]
    return result


def usable(result, min_snr, max_ber):
    return (result["held"] and result["snr"] is not None and result["snr"] >= min_snr
            and result["ber"] is not None and result["ber"] <= max_ber)


def main():
    parser = argparse.ArgumentParser(description="start-up from reset on the bit-true chain model, one run per seed")
    parser.add_argument("--mod", default="16qam")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--snr", type=float, required=True, help="channel SNR from the first block on")
    parser.add_argument("--seeds", type=int, nargs=2, default=(1, 20), metavar=("FIRST", "LAST"))
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--cd", type=float, default=4.0, help="dispersion beta2*L in T^2")
    parser.add_argument("--min-snr", type=float, required=True, help="decision SNR a usable start reaches, dB")
    parser.add_argument("--max-ber", type=float, required=True, help="BER a usable start stays below")
    args = parser.parse_args()

    mod = MOD_QPSK if args.mod == "qpsk" else MOD_16QAM
    s = ber.Setting(p=args.p, mod=args.mod, blocks=args.blocks, cd_t2=args.cd, snr_db=args.snr,
                    acq_snr_db=None, acq_blocks=0)
    if mod == MOD_16QAM:
        s = replace(ber.qam16_setting(s), acq_snr_db=None, acq_blocks=0)
    fields = bring_up_fields(args.p, mod, s.spacing)
    failed = []
    print(f"{args.mod} P = {args.p}, {args.snr} dB from reset, {args.blocks} cycles per seed")
    print(" seed  first lock  final mode  drops  decision SNR  BER       usable")
    for seed in range(args.seeds[0], args.seeds[1] + 1):
        start = time.time()
        result = run_seed(replace(s, seed=seed), fields)
        ok = usable(result, args.min_snr, args.max_ber)
        failed += [] if ok else [seed]
        snr = "-" if result["snr"] is None else f"{result['snr']:.2f} dB"
        rate = "-" if result["ber"] is None else f"{result['ber']:.2e}"
        print(f" {seed:4d}  {str(result['first_lock']):>10}  {str(result['final_mode']):>10}  {result['drops']:5d}"
              f"  {snr:>12}  {rate:>8}  {'yes' if ok else 'NO'}   ({time.time() - start:.0f} s)", flush=True)
    if failed:
        raise SystemExit(f"no usable equalizer on seeds {failed}")
    print("every seed usable")


if __name__ == "__main__":
    main()
