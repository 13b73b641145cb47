import argparse
import dataclasses

import numpy as np

from chan import channel
from model import chain, cpr
from tb.slip import mid_period

SNR_DB = {"qpsk": 16.0, "16qam": 30.0}
SETTLE_BLOCKS = 300  # blocks the model tracks before the burst
AFTER_BLOCKS = 60


def walk(out, cfg, start, length):
    """Carrier turn over the burst with the offset ramp taken out, radians."""
    first, last = np.searchsorted(out.tau, start), np.searchsorted(out.tau, start + length)
    return out.phase[last] - out.phase[first] - 2 * np.pi * cfg.freq_offset * (out.tau[last] - out.tau[first])


def model_slips(out, cfg, start, length, rng):
    """Quarter turns that the bit-true DPLL of each polarization slips over the burst.

    The symbols are the transmitted ones under the channel's carrier at symbol times, less the offset ramp that
    the estimator removes, with fresh noise at the test's SNR. Equalizer and timing loop are left out.
    """
    p, mod = cfg.p, cfg.mod
    index = np.arange(int(start) - SETTLE_BLOCKS * p, int(start + length) + AFTER_BLOCKS * p)
    phase = np.interp(index, out.tau, out.phase) - 2 * np.pi * cfg.freq_offset * index
    sigma = np.sqrt(10 ** (-SNR_DB[mod] / 10))
    setting = dict(vv_en=0, vv_n=8, dpll_en=1, kp_shift=5 if p == 32 else 6, ki_shift=10, l2=0,
                   mod=0 if mod == "qpsk" else 1)
    slips = []
    for pol in range(2):
        noise = (rng.standard_normal(index.size) + 1j * rng.standard_normal(index.size)) / np.sqrt(2)
        rx = out.sym[pol, index] * np.exp(1j * phase) + sigma * noise
        if mod == "qpsk":
            re, im = chain.to_fixed(rx)
        else:
            scaled = rx * np.sqrt(10) * cpr.QAM_D
            re = np.clip(np.floor(scaled.real + 0.5), -2048, 2047).astype(np.int64)
            im = np.clip(np.floor(scaled.imag + 0.5), -2048, 2047).astype(np.int64)
        state = cpr.CprPolarization(p)
        estimate = []
        for block in range(index.size // p):
            lanes = slice(block * p, (block + 1) * p)
            estimate.append(state.block(re[lanes], im[lanes], re[lanes], im[lanes], setting))
        estimate = np.concatenate(estimate) * 2 * np.pi / 65536
        error = np.unwrap(phase[:estimate.size] - estimate)
        before = error[SETTLE_BLOCKS * p - 200:SETTLE_BLOCKS * p - 50].mean()
        slips.append(int(np.round((error[-600:].mean() - before) / (np.pi / 2))))
    return slips


def scan(base, blocks, seed, first, periods, length, linewidth, spacing=64):
    """Burst positions one pilot period apart, each with its walk and, near a quarter turn, the model's slips."""
    rng = np.random.default_rng(seed)
    for k in range(periods):
        start = mid_period(first + spacing * k, spacing, margin=16)
        cfg = dataclasses.replace(base, pn_bursts=((float(start), length, linewidth),))
        out = channel.run(cfg, blocks, seed=seed)
        turn = walk(out, cfg, start, length)
        line = f"start {start}: walk {np.degrees(turn):7.1f} degrees"
        if 0.6 < abs(turn) / (np.pi / 2) < 1.4:
            line += f", model slips {model_slips(out, cfg, start, length, rng)}"
        print(line, flush=True)


def main():
    parser = argparse.ArgumentParser(description="Scan phase-noise burst positions of a top-level burst test.")
    parser.add_argument("--case", choices=("qpsk", "qpsk96", "16qam"), default="qpsk")
    parser.add_argument("--first", type=int, required=True, help="stream index of the first position")
    parser.add_argument("--periods", type=int, default=14)
    parser.add_argument("--length", type=float, default=16.0)
    parser.add_argument("--linewidth", type=float, default=0.03)
    args = parser.parse_args()

    import test_top_pn_burst as burst
    import test_top_qam
    if args.case == "16qam":
        s = test_top_qam.QamSettings(seed=burst.QAM_BURST.seed, blocks=burst.QAM_BLOCKS)
        base = test_top_qam.channel_config(32, s)
    else:
        from tb.scenario import channel_config
        p = 32 if args.case == "qpsk" else 96
        s, _ = burst.qpsk_settings(p)
        base = channel_config(p, s)
    scan(base, s.blocks, s.seed, args.first, args.periods, args.length, args.linewidth)


if __name__ == "__main__":
    main()
