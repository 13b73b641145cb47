import cocotb
import numpy as np

from chan import channel
from model import cd
from test_cd import Stimulus, build_p, drive, quantize, reset

CD_T2 = 4.0  # BER setting, the signal band's response fills 60 of the 64 overlap samples
SNR_DB = 12.0
PPM = 300.0
SEED = 7
GAIN = 2  # 8-bit ADC codes at RMS 32 to RMS 64 on the 10-bit input
ROLLOFF = channel.ChannelConfig.rolloff

# An output position may carry at most a quarter of the channel noise as wrap error, which costs it 1 dB of SNR
LIMIT_DB = -SNR_DB - 10 * np.log10(4)

MEASURE = 150  # blocks per set
TAIL = 8  # blocks past the end for the whole-stream reference


def schedule(p):
    """Commit of the whole-band set, start of the band-limited writes, their commit and the end."""
    n = cd.frame_len(p)
    first = n + 2
    writes = first + cd.MULT_STAGE + 2  # bank 1 has taken over at the multiplier
    second = max(writes + n + 2, first + MEASURE)
    return first, writes, second, second + MEASURE


def channel_stream(p, snr_db, blocks):
    cfg = channel.ChannelConfig(p=p, cd_t2=CD_T2, ppm=PPM, snr_db=snr_db)
    out = channel.run(cfg, blocks + TAIL, seed=SEED)
    x = (out.lanes["xi"] + 1j * out.lanes["xq"]).reshape(-1) * GAIN
    y = (out.lanes["yi"] + 1j * out.lanes["yq"]).reshape(-1) * GAIN
    return quantize(x), quantize(y)


def ideal(stream, rolloff):
    """The set's response applied to the whole stream in one transform, so nothing wraps."""
    nu = np.fft.fftfreq(len(stream))
    return np.fft.ifft(np.fft.fft(stream) * channel.cd_response(CD_T2, nu, PPM, cd.BULK_DELAY, rolloff))


def lane_error_db(got, streams, blocks, rolloff, reference_power):
    """Error power of every output position of the block, both polarizations, relative to the signal."""
    ep = got["x"].shape[1]
    power = []
    for pol, stream in zip(("x", "y"), streams):
        want = ideal(stream, rolloff).reshape(-1, ep)
        meas = np.stack([got[pol][t + cd.LAT_CD] for t in blocks])
        power.append(np.mean(np.abs(meas - want[blocks]) ** 2, axis=0))
    return 10 * np.log10(np.stack(power) / reference_power)


@cocotb.test()
async def test_wrap(dut):
    """Out-of-band noise at 4.0 T^2: the whole-band set wraps it into some output positions, the band-limited
    set of the specification keeps every position within the limit."""
    p = build_p(dut)
    log = dut._log
    first, writes, second, end = schedule(p)
    x, y = channel_stream(p, SNR_DB, end)
    clean = channel_stream(p, None, end)
    reference_power = np.mean([np.mean(np.abs(ideal(s, ROLLOFF)) ** 2) for s in clean])

    # Whole-band set first, then the band-limited one
    stim = Stimulus(p, end)
    stim.set_stream(x, y)
    full = channel.full_band_cd_coefficients(CD_T2, p, ppm=PPM)
    band = channel.cd_coefficients(CD_T2, p, ppm=PPM, rolloff=ROLLOFF)
    stim.write_set(0, 1, [c[0] for c in full], [c[1] for c in full])
    stim.commit(first, 0, 1)
    stim.write_set(writes, 0, [c[0] for c in band], [c[1] for c in band])
    stim.commit(second, 0, 0)

    await reset(dut)
    got = await drive(dut, stim, p)

    # Per-position error against the ideal compensator of each set
    full_db = lane_error_db(got, (x, y), np.arange(first, second), None, reference_power)
    band_db = lane_error_db(got, (x, y), np.arange(second, end), ROLLOFF, reference_power)
    for name, value in (("whole band", full_db), ("band-limited", band_db)):
        worst = value.max(axis=0)
        over = np.flatnonzero(worst > LIMIT_DB)
        log.info("P=%d %s: worst position %d at %.1f dB, median %.1f dB, %d positions above %.1f dB: %s",
                 p, name, int(np.argmax(worst)), worst.max(), np.median(value), over.size, LIMIT_DB, over.tolist())

    assert (full_db.max(axis=0) > LIMIT_DB).any(), "no wrap error seen with the whole-band set"
    bad = np.flatnonzero(band_db.max(axis=0) > LIMIT_DB)
    assert bad.size == 0, f"band-limited set above {LIMIT_DB:.1f} dB at positions {bad.tolist()}"
