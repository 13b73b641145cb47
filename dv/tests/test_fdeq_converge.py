import cocotb
import numpy as np

from model import chain, fdeq
from model import fdeq_adapt as fa
from test_fdeq import Scenario, bit_true, build_p, check_start_filter, fdeq_cfg

SMP_W = 10

# Pass marks of the svl_eq convergence test
MIN_CORR = 0.95
MIN_SNR_DB = 18.0


def dgd_scenario(p, cycles, dgd, angle, seed):
    """DP-QPSK at 2 sps with `dgd` samples between the principal states, rotated by `angle`."""
    rng = np.random.default_rng(seed)
    sc = Scenario(rng, p, cycles, idle_every=200)
    count = int(sc.valid.sum())
    sym, _, _ = chain.tx_stream(rng, count * p + 64)
    wave = chain.two_sps(sym)
    wave = np.stack([np.convolve(wave[0], fdeq.fractional_delay(dgd / 2), mode="same"),
                     np.convolve(wave[1], fdeq.fractional_delay(-dgd / 2), mode="same")])
    rx = chain.jones(angle, 0.4, -1.1) @ wave
    xr, xi = chain.quantize(rx[0], 128, SMP_W, rng, 4.0)
    yr, yi = chain.quantize(rx[1], 128, SMP_W, rng, 4.0)
    slots = np.flatnonzero(sc.valid)
    ep = 2 * p
    for target, source in ((sc.x[0], xr), (sc.x[1], xi), (sc.y[0], yr), (sc.y[1], yi)):
        target[slots] = source[:count * ep].reshape(count, ep)
    sc.cfg = [fdeq_cfg(mu_cma_shift=10, mu_dd_shift=11, cma_x_updates=40, cma_xy_updates=40)] * cycles
    return sc, sym


def quality(want, sym, p, blocks=300):
    """Best correlation, polarization and decision SNR of each output over its last blocks."""
    outs = [w for w in want if w is not None and w["valid"]]
    first = (len(outs) - blocks) * p - fa.CENTRE // 2
    result = []
    for key in ("x", "y"):
        out = np.concatenate([w[key][0] + 1j * w[key][1] for w in outs[-blocks:]])
        best = (0.0, None, None, None)
        for pol in range(2):
            for lag in range(-40, 41):
                tx = sym[pol, first + lag:first + lag + out.size]
                corr = abs(np.vdot(tx, out)) / np.sqrt(np.vdot(tx, tx).real * np.vdot(out, out).real)
                if corr > best[0]:
                    gain = np.vdot(tx, out) / np.vdot(tx, tx)
                    snr = 10 * np.log10(np.mean(np.abs(gain * tx) ** 2) / np.mean(np.abs(out - gain * tx) ** 2))
                    best = (corr, pol, lag, snr)
        result.append(best)
    return result


async def converge(dut, dgd, angle, seed):
    """Converge for 8000 cycles, then relock and run on from the spike."""
    p = build_p(dut)
    relock = 8000
    sc, sym = dgd_scenario(p, relock + 400, dgd, angle, seed)
    sc.restart[relock] = 1
    got, want, models = await bit_true(dut, sc)
    model = models[-1]
    (cx, px, lx, sx), (cy, py, ly, sy) = quality(want[:relock], sym, p)
    phase = max(w["mode"] for w in want[relock - 200:relock] if w is not None and w["valid"])
    dut._log.info("DGD %.1f samples, rotation %.2f rad: X %.4f pol %d lag %d %.1f dB, Y %.4f pol %d lag %d %.1f dB",
                  dgd, angle, cx, px, lx, sx, cy, py, ly, sy)
    assert phase == fa.ERR_DD, "sequence did not reach DD-LMS"
    assert min(cx, cy) >= MIN_CORR and px != py, "outputs not separated onto both polarizations"
    assert min(sx, sy) >= MIN_SNR_DB, f"decision SNR {min(sx, sy):.1f} dB"
    assert check_start_filter(sc, got, model, relock) > 50, "too few blocks checked after the relock"


@cocotb.test()
async def test_converge_dgd_2_5(dut):
    """Closed loop from the spike at a DGD of 2.5 symbols, bit-exact with the model."""
    await converge(dut, 5.0, 0.5, 5)


@cocotb.test()
async def test_converge_dgd_7_5(dut):
    """Closed loop from the spike at a DGD of 7.5 symbols, bit-exact with the model."""
    await converge(dut, 15.0, 0.5, 6)
