import cocotb
import numpy as np

from model import cd
from test_cd import Stimulus, build_p, coef_words, drive, qpsk_2sps, quantize, reset, scaled

TARGET_DB = 35.0
LOW_RMS = 32  # 12 dB under the AGC target, where 10-bit output rounding still allows 41 dB


@cocotb.test()
async def test_sqnr(dut):
    """SQNR of the unit against numpy.fft overlap-save with the same coefficients."""
    p = build_p(dut)
    ep = 2 * p
    n = ep + cd.OVERLAP
    rng = np.random.default_rng(101)
    per_class = 8 if p == 32 else 4
    classes = ("random", "low level", "dispersed")
    swap = n + 2
    start = swap + cd.MULT_STAGE + 1
    cycles = start + per_class * len(classes) + 2

    # stream: filler while the set loads, then one run of blocks per class
    parts = [rng.normal(0, 128, start * ep) + 1j * rng.normal(0, 128, start * ep)]
    count = per_class * ep
    parts.append(rng.normal(0, 128, count) + 1j * rng.normal(0, 128, count))
    parts.append(rng.normal(0, LOW_RMS, count) + 1j * rng.normal(0, LOW_RMS, count))
    parts.append(scaled(cd.apply_dispersion(qpsk_2sps(rng, count), -60), 128))
    parts.append(np.zeros(2 * ep))
    x = quantize(np.concatenate(parts))
    y = quantize(np.concatenate([np.conj(part) for part in parts]))

    stim = Stimulus(p, cycles)
    stim.set_stream(x, y)
    response = cd.dispersion_response(n, 60)
    re, im = coef_words(response)
    stim.write_set(0, 1, re, im)
    stim.commit(swap, 0, 1)

    await reset(dut)
    got = await drive(dut, stim, p)

    # float reference over the whole stream, compared class by class
    h = (re + 1j * im) / (1 << cd.COEF_FRAC)
    failed = []
    for pol, stream in (("x", x), ("y", y)):
        ref = cd.overlap_save(stream, h)
        for index, name in enumerate(classes):
            first = start + index * per_class
            blocks = range(first, first + per_class)
            meas = np.concatenate([got[pol][t + cd.LAT_CD] for t in blocks])
            expect = np.concatenate([ref[t * ep:(t + 1) * ep] for t in blocks])
            value = cd.sqnr_db(expect, meas)
            dut._log.info("P=%d %s %s: SQNR %.1f dB", p, pol, name, value)
            if value < TARGET_DB:
                failed.append(f"{pol} {name} {value:.1f} dB")
    assert not failed, "below 35 dB: " + ", ".join(failed)
