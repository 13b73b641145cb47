import argparse
import time
from dataclasses import dataclass, replace

import numpy as np

from chan import channel
from model import demap
from model.chain import ChainModel
from model import tloop
from tb import ber, check, startup

SAMPLE_EVERY = 50  # cycles between two readings of the measured interval
NOISE_SHIFT = 6
SNR_MARGIN_DB = 0.75
FOE_BOUND = {"qpsk": 0.003, "16qam": 0.002}  # cycles per symbol
TL_BOUND_PPM = 10.0


@dataclass
class Point:
    mod: str
    p: int
    seed: int
    snr_db: float
    ppm: float
    offset: float  # cycles per symbol
    blocks: int


# The SNR of BER 1e-3 and the ends of the stated ranges, at both ends of the rate and offset ranges
POINTS = (
    Point("qpsk", 32, 5, 10.0, 100.0, -0.02, 4200),
    Point("qpsk", 32, 3, 11.4, 300.0, 0.001, 4200),
    Point("qpsk", 32, 7, 14.0, 500.0, 0.1, 4200),
    Point("qpsk", 32, 4, 16.0, 300.0, 0.001, 4200),
    Point("16qam", 32, 2, 19.4, 300.0, 0.001, 6000),
    Point("16qam", 32, 3, 24.0, 500.0, 0.01, 6000),
    Point("qpsk", 96, 6, 13.0, 500.0, 0.05, 4200),
)


# MONITOR ARITHMETIC
def log_code(v):
    v = max(int(v), 1)
    e = v.bit_length() - 1
    m = ((v << 5) >> e) & 31
    return 256 * e + int(np.floor(256 * np.log2(1 + m / 32) + 0.5))


def snr_code(signal, noise):
    d = log_code(signal) - log_code(noise)
    return min(max((3082 * d + 32768) // 65536, 0), 255)


def signed16(v):
    return v - (1 << 16) if v >> 15 else v


# ONE POINT
def measure(point, window):
    """Readings of SNAP_SNR, SNAP_FOE and SNAP_TL_FREQ over the last window cycles, and the true values.

    The loops acquire at 16 dB (QPSK) or 24 dB (16QAM) for the first half of the run, so the readings
    are taken on an established link at the point's SNR.
    """
    p = point.p
    mod = startup.MOD_QPSK if point.mod == "qpsk" else startup.MOD_16QAM
    s = ber.Setting(p=p, mod=point.mod, seed=point.seed, blocks=point.blocks, ppm=point.ppm,
                    freq_offset=point.offset, snr_db=point.snr_db)
    if mod == startup.MOD_16QAM:
        s = ber.qam16_setting(s)
    s = replace(s, acq_snr_db=max(point.snr_db, 16.0 if mod == startup.MOD_QPSK else 24.0),
                acq_blocks=point.blocks // 2)
    chan_out = channel.run(ber.channel_config(s), s.blocks, seed=s.seed)
    lanes = np.stack([chan_out.lanes[name] for name in channel.LANES], axis=1)
    epoch, cfgs, restart, coef = startup.register_outputs(p, s.cd_t2, s.ppm, startup.bring_up_fields(p, mod),
                                                          s.blocks)

    # the timing loop's integrator and lock, cycle by cycle
    loop = []
    step = tloop.TimingGroup.step

    def recorded(group, *args, **kwargs):
        out = step(group, *args, **kwargs)
        loop.append((out[0]["lock"], out[0]["freq"]))
        return out

    tloop.TimingGroup.step = recorded
    try:
        trace = {}
        beats = ChainModel(p).run(lanes, epoch, cfgs, restart=restart, coef=coef, trace=trace)["beats"]
    finally:
        tloop.TimingGroup.step = step

    # signal and noise estimates of the demapper, as the monitor takes them
    records = trace["pilot"]
    first = len(records) - window
    noise, signal = [demap.N0, demap.N0], [demap.G0, demap.G0]
    readings = []
    for k, rec in enumerate(records):
        for pol, name in enumerate(("x", "y")):
            re, im = np.asarray(rec[name][0]), np.asarray(rec[name][1])
            noise[pol] = demap.noise_update(noise[pol], re, im, NOISE_SHIFT, mod)
            signal[pol] = demap.signal_update(signal[pol], re, im, NOISE_SHIFT)
        if k >= first and (k - first) % SAMPLE_EVERY == 0:
            readings.append([snr_code(min(signal[q] >> 8, 65535), min(noise[q] >> 12, 65535)) / 4 for q in range(2)])

    # decision-point SNR against the transmitted symbols, one complex gain per polarization
    slots = 2 if mod == startup.MOD_QPSK else 4
    lock = np.array([(b["tuser"] >> (2 * p + 2)) & 3 for b in beats[first:]])
    llr = check.decode_llr([b["tdata"] for b in beats[first:]], p).reshape(-1, 2, 4)[:, :, :slots]
    hard = check.hard_bits(llr)
    true_snr = []
    for pol, name in enumerate(("x", "y")):
        offset = ber.align(check.symbol_codes(hard[:, pol], slots),
                           check.symbol_codes(chan_out.bits[pol][:, :slots], slots))
        if offset is None:
            true_snr.append(None)
            continue
        z = np.concatenate([np.asarray(r[name][0]) + 1j * np.asarray(r[name][1]) for r in records[first:]])
        count = min(len(z), chan_out.sym.shape[1] - offset)
        z, sent = z[:count], chan_out.sym[pol][offset:offset + count]
        gain = np.vdot(sent, z) / np.vdot(sent, sent)
        error = z - gain * sent
        true_snr.append(10 * np.log10(abs(gain) ** 2 * np.mean(abs(sent) ** 2) / np.mean(abs(error) ** 2)))

    steps = [r["dw"] for r in trace["foe"] if r.get("valid")][-window:]
    offsets = np.array([signed16(int(v)) for v in steps]) / 65536
    rates = np.array([f for _, f in loop[-window:]], dtype=float) * 1e6 / 2 ** 32
    return {"locked": bool((lock == 3).all()) and all(l for l, _ in loop[-window:]),
            "true_snr": true_snr, "readings": np.array(readings), "offsets": offsets, "rates": rates}


def judge(point, got):
    """Worst deviations and the failed bounds of one point."""
    failed = []
    if not got["locked"]:
        failed.append("not locked throughout")
    worst = {"snr": []}
    for pol in range(2):
        r = got["true_snr"][pol]
        if r is None:
            failed.append(f"polarization {pol} not aligned")
            continue
        low = r - SNR_MARGIN_DB
        high = 10 * np.log10(1 + 10 ** (r / 10)) + SNR_MARGIN_DB
        values = got["readings"][:, pol]
        worst["snr"] += [float(values.min() - r), float(values.max() - r)]
        if values.min() < low or values.max() > high:
            failed.append(f"SNR reading of polarization {pol} outside {low:.2f} to {high:.2f} dB")
    worst["foe"] = float(np.max(np.abs(got["offsets"] - point.offset)))
    worst["tl"] = float(np.max(np.abs(got["rates"] - point.ppm)))
    if worst["foe"] > FOE_BOUND[point.mod]:
        failed.append(f"offset error {worst['foe']:.5f}/T")
    if worst["tl"] > TL_BOUND_PPM:
        failed.append(f"rate error {worst['tl']:.1f} ppm")
    return worst, failed


def main():
    parser = argparse.ArgumentParser(description="monitor readings against the channel on the bit-true chain model")
    parser.add_argument("--window", type=int, default=1500, help="cycles at the end of each run that are read")
    args = parser.parse_args()
    failures = 0
    print(" format  P   seed  SNR    rate     offset   decision SNR X/Y  reading minus decision SNR"
          "  offset error  rate error")
    for point in POINTS:
        start = time.time()
        got = measure(point, args.window)
        worst, failed = judge(point, got)
        failures += bool(failed)
        true = "/".join("-" if v is None else f"{v:.2f}" for v in got["true_snr"])
        spans = f"{min(worst['snr'], default=0):+.2f} to {max(worst['snr'], default=0):+.2f} dB"
        print(f" {point.mod:6s} {point.p:3d} {point.seed:4d}  {point.snr_db:5.1f}  {point.ppm:5.0f}  {point.offset:+.4f}"
              f"  {true:>16}  {spans:>26}  {worst['foe']:.5f}/T      {worst['tl']:5.2f} ppm"
              f"  {'; '.join(failed) or 'within bounds'} ({time.time() - start:.0f} s)", flush=True)
    if failures:
        raise SystemExit(f"{failures} points outside the stated bounds")


if __name__ == "__main__":
    main()
