import argparse

import numpy as np

from chan import channel
from model import fdeq_adapt
from model.chain import ChainModel, config_from_word
from tb import ber, regs
from tb.bus import pkg_structs
from tb.scenario import channel_config
from test_top_fd import fd_settings

LANES = ("xi", "xq", "yi", "yq")


def register_outputs(p, s, step, cycles):
    """Register block outputs of the FD bring-up with the CD set already in bank 1 and selected."""
    structs = pkg_structs()
    fields = ber.reset_fields(p)
    fields["cd"] = dict(bypass=0, bank=1)
    fields["tl"].update(ted_det=1, lock_on=regs.DET_LOCK_ON, lock_off=regs.DET_LOCK_OFF)
    reset = regs.fd_reset_values(p)
    ctrl, conv = reset[regs.FDEQ_CTRL][0], reset[regs.FDEQ_CONV][0]
    fields["fdeq"] = dict(freeze=0, dd_en=1, u_log2=(ctrl >> 4) & 15, mu_cma_shift=step, mu_dd_shift=step,
                          mu_rde_shift=step + 1, cma_x_updates=s.cma_x, cma_xy_updates=s.cma_xy,
                          rde_updates=reset[regs.FDEQ_RDE_LEN][0], conv_thresh=conv & 0xFFFF,
                          conv_count=(conv >> 16) & 0xFF, corr_thresh=reset[regs.FDEQ_CORR][0])
    cfg = config_from_word(ber.config_word(fields, structs), structs)
    n = regs.frame_len(p)
    coef = channel.full_band_cd_coefficients(s.cd_t2, p, ppm=s.ppm)
    writes = {key: np.zeros(cycles, dtype=np.int64) for key in ("coef_we", "coef_bank", "coef_addr", "coef_re",
                                                                "coef_im")}
    writes["coef_we"][:n] = 1
    writes["coef_bank"][:n] = 1
    writes["coef_addr"][:n] = np.arange(n)
    writes["coef_re"][:n] = [c[0] for c in coef]
    writes["coef_im"][:n] = [c[1] for c in coef]
    return [cfg] * cycles, writes


class DecisionLog:
    """Dispersion and phase of every update decision of the FD start-up sequence."""

    def __init__(self):
        self.rows = []
        self.decide = fdeq_adapt.Sequence.decide
        log = self

        def decide(sequence, cfg, disp, match, p):
            action = log.decide(sequence, cfg, disp, match, p)
            log.rows.append((sequence.phase, disp, action))
            return action

        fdeq_adapt.Sequence.decide = decide

    def close(self):
        fdeq_adapt.Sequence.decide = self.decide


def run(p, step, cycles, seed):
    s = fd_settings(p, seed=seed)
    chan_out = channel.run(channel_config(p, s), cycles, seed=s.seed)
    lanes = np.stack([chan_out.lanes[lane] for lane in LANES], axis=1)
    cfgs, writes = register_outputs(p, s, step, cycles)
    decisions = DecisionLog()
    trace = {}
    result = ChainModel(p, eq_fd=True).run(lanes, np.zeros(cycles, dtype=np.int64), cfgs,
                                           restart=np.zeros(cycles, dtype=bool), coef=writes, trace=trace)
    decisions.close()
    rows = decisions.rows
    x_only = [disp for phase, disp, _ in rows if phase == fdeq_adapt.PHASE_X]
    restarts = sum(action == "restart" for _, _, action in rows)
    dd = next((k for k, (phase, _, _) in enumerate(rows) if phase == fdeq_adapt.PHASE_DD), None)
    lock = [(b["tuser"] >> (2 * p + 2)) & 3 for b in result["beats"]]
    first_lock = next((b["cycle"] for b, v in zip(result["beats"], lock) if v == 3), None)
    tail = x_only[-16:] if x_only else [0]
    print(f"P = {p}, step shift {step}, seed {seed}: {len(rows)} updates, X-only dispersion first 8 mean "
          f"{np.mean(x_only[:8]) if x_only else 0:.0f}, last 16 mean {np.mean(tail):.0f} (min {min(tail)}), "
          f"X restarts {restarts}, DD-LMS from update {dd}, both pilots locked from cycle {first_lock}",
          flush=True)


def main():
    parser = argparse.ArgumentParser(description="FD start-up of the chain model against the step shift")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--cycles", type=int, default=5000)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--steps", type=int, nargs="+", default=[9, 10, 11, 12])
    args = parser.parse_args()
    for step in args.steps:
        run(args.p, step, args.cycles, args.seed)


if __name__ == "__main__":
    main()
