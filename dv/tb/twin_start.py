import argparse
from dataclasses import replace

import numpy as np

from chan import channel
from model import float_chain
from tb import ber

MEASURE = 1000  # last ADC clocks of a run that are measured, as the start-up and acquisition runs do
TWIN_P = 32  # the twin's loops are tuned for the small build, so a large-build channel runs at P = 32


def setting(args, seed):
    s = ber.Setting(p=args.p, mod=args.mod, blocks=args.blocks, cd_t2=args.cd, snr_db=args.snr, acq_snr_db=None,
                    acq_blocks=0, seed=seed)
    if args.mod != "qpsk":
        s = replace(ber.qam16_setting(s), acq_snr_db=None, acq_blocks=0)
    return ber.bring_up_setting(s)


def twin_run(s):
    """Decision SNR and bit errors of the floating-point receiver over the last MEASURE clocks."""
    chan_out = channel.run(ber.channel_config(s), s.blocks, seed=s.seed)
    cfg = ber.float_config(replace(s, acq_blocks=s.blocks - MEASURE, settle=0))
    cfg.p = TWIN_P
    if s.p != TWIN_P:
        lanes = {name: chan_out.lanes[name].reshape(-1, 2 * TWIN_P) for name in channel.LANES}
        chan_out = replace(chan_out, lanes=lanes)
        cfg.skip_blocks = (cfg.skip_blocks + cfg.tl_settle) * s.p // TWIN_P - cfg.tl_settle
    z = float_chain.recover(chan_out, cfg)[:, cfg.skip_blocks * TWIN_P:]
    snr, counted = [], []
    for pol in range(2):
        snr.append(ber.decision_snr(z[pol] / np.sqrt(np.mean(np.abs(z[pol]) ** 2)), s.mod, np.sqrt(0.5)))
        source, offset = float_chain.align(z[pol], chan_out.sym)
        sent = chan_out.sym[source][offset:offset + len(z[pol])]
        stream = z[pol][:len(sent)]
        pilot = chan_out.pilot[offset:offset + len(stream)]
        fixed = float_chain.resolve_quadrant(stream, sent[pilot], offset, s.spacing)
        bits = float_chain.hard_bits(fixed, s.mod)
        data = ~pilot
        data[:2 * s.spacing] = False
        ref = chan_out.bits[source, offset:offset + len(fixed), :bits.shape[1]]
        counted.append((int((bits[data] != ref[data]).sum()), int(data.sum()) * bits.shape[1], source))
    return snr, counted

def main():
    parser = argparse.ArgumentParser(description="floating-point receiver on the channel of start-up runs")
    parser.add_argument("--mod", default="qpsk")
    parser.add_argument("--p", type=int, default=32)
    parser.add_argument("--snr", type=float, required=True)
    parser.add_argument("--seeds", type=int, nargs="+", required=True)
    parser.add_argument("--blocks", type=int, default=5000)
    parser.add_argument("--cd", type=float, default=4.0, help="dispersion beta2*L in T^2")
    args = parser.parse_args()

    print(f"twin, {args.mod} channel of P = {args.p}, {args.snr} dB from reset, last {MEASURE} of {args.blocks} clocks")
    for seed in args.seeds:
        snr, counted = twin_run(setting(args, seed))
        rates = ", ".join(f"{errors / bits:.2e}" + ("" if source == pol else " (polarizations exchanged)")
                          for pol, (errors, bits, source) in enumerate(counted))
        acquired = all(errors <= ber.ACQ_BER_LIMIT * bits for errors, bits, _ in counted)
        print(f"  seed {seed}: {'acquired' if acquired else 'FAILED  '}  decision SNR {snr[0]:.2f} and {snr[1]:.2f} dB, "
              f"BER {rates}", flush=True)


if __name__ == "__main__":
    main()
