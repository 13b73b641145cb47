"""Farrow section against floating-point cubic Lagrange interpolation."""
import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

LATENCY = 6
SMP_MAX = 511
SMP_MIN = -512


def lagrange(taps, mu):
    """Cubic Lagrange through taps at -1, 0, 1, 2, evaluated at mu."""
    s0, s1, s2, s3 = taps
    return (-mu * (mu - 1) * (mu - 2) / 6 * s0 + (mu + 1) * (mu - 1) * (mu - 2) / 2 * s1
            - (mu + 1) * mu * (mu - 2) / 2 * s2 + (mu + 1) * mu * (mu - 1) / 6 * s3)


@cocotb.test()
async def test_farrow_lagrange(dut):
    """Output within one LSB of the rounded, clipped Lagrange value; exact at mu = 0."""
    mu_w = int(dut.MU_W.value)
    rng = np.random.default_rng(3)
    count = 4000
    taps = rng.integers(SMP_MIN, SMP_MAX + 1, size=(count, 4))
    smooth = np.cumsum(rng.integers(-60, 61, size=(count, 4)), axis=1) + rng.integers(-300, 300, size=(count, 1))
    taps[::2] = np.clip(smooth[::2], SMP_MIN, SMP_MAX)  # band-limited-like rows next to random ones
    mu = rng.integers(0, 1 << mu_w, size=count)
    mu[::7] = 0
    mu[3::7] = (1 << mu_w) - 1

    # Inputs settle before the first rising edge, so cycle 0 is the first sample.
    for name, value in zip(("s0_i", "s1_i", "s2_i", "s3_i"), taps[0]):
        getattr(dut, name).value = int(value) & 0x3FF
    dut.mu_i.value = int(mu[0])
    dut.clk_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 3125, period_high=1563, unit="ps").start(start_high=False))
    await FallingEdge(dut.clk_i)
    got = []
    for c in range(count + LATENCY):
        k = min(c, count - 1)
        for name, value in zip(("s0_i", "s1_i", "s2_i", "s3_i"), taps[k]):
            getattr(dut, name).value = int(value) & 0x3FF
        dut.mu_i.value = int(mu[k])
        await ReadOnly()
        if c >= LATENCY:
            got.append(dut.y_o.value.to_signed())
        await FallingEdge(dut.clk_i)

    got = np.array(got)
    want = np.array([lagrange(t, m / (1 << mu_w)) for t, m in zip(taps, mu)])
    want = np.clip(np.floor(want + 0.5), SMP_MIN, SMP_MAX)
    error = np.abs(got - want)
    dut._log.info("largest error %d LSB, %d of %d outputs off by one", error.max(), np.sum(error == 1), count)
    assert error.max() <= 1, f"output {int(np.argmax(error))} is {int(error.max())} LSB off"
    exact = mu == 0
    assert np.array_equal(got[exact], taps[exact, 1]), "mu = 0 must return s1 exactly"
