import dataclasses

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan import channel
from tb import regs
from tb.scenario import TopSettings, channel_config, check_qpsk_stream, top_p
from tb.top_env import TopEnv
from test_top_offset import OFFSET, estimator_off, lock_snapshot, pilot_lock_bits

NOISE_CLOCKS = 1500  # ADC clocks of noise alone before the far end appears
LOCK_LIMIT = 6000  # cycles from the far end's first block to pilot lock on the output
LOCKED_BEATS = 16  # consecutive beats with both pilot lock bits set that count as lock
POLL = 64


class WriteMonitor:
    """APB writes seen on the port from the moment it is armed."""

    def __init__(self, dut):
        self.dut = dut
        self.writes = []
        self.armed = False
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if self.armed and int(dut.psel_i.value) and int(dut.penable_i.value) and int(dut.pwrite_i.value):
                self.writes.append(int(dut.paddr_i.value))


async def check_no_los(env, log, last=None):
    """STATUS, which must not show LOS; a change is logged."""
    status = await env.read(regs.STATUS)
    assert not status & regs.LOS, f"STATUS.LOS set in cycle {env.cycle}, block power below the threshold"
    if last is not None and status != last:
        log.info("cycle %d: STATUS 0x%02X", env.cycle, status)
    return status


async def wait_output_lock(env, limit, log):
    """Cycle from which LOCKED_BEATS beats in a row carry both pilot lock bits, read from tuser alone."""
    deadline = env.cycle + limit
    status = -1
    while env.cycle < deadline:
        await env.clocks(POLL)
        status = await check_no_los(env, log, status)
        lock = pilot_lock_bits(env, env.collect()[-LOCKED_BEATS:])
        if len(lock) == LOCKED_BEATS and (lock == 3).all():
            return env.cycle
    raise AssertionError(f"no pilot lock on the output within {limit} cycles of the far end's arrival")


@cocotb.test()
async def test_top_noise_start(dut):
    """Noise alone above the LOS threshold, then the far end at +0.1/T with the estimator off: the chain
    locks by itself with right data, and no register is written once the start-up settings are committed."""
    log = dut._log
    p = top_p(dut)
    s = TopSettings(seed=61, blocks=NOISE_CLOCKS + LOCK_LIMIT + 1200, cd_t2=0.0, freq_offset=OFFSET)
    cfg = channel_config(p, s)
    far = channel.lead_in(cfg) + NOISE_CLOCKS * p * (1 - s.ppm * 1e-6)
    chan_out = channel.run(dataclasses.replace(cfg, far_start=far), s.blocks, seed=s.seed)
    noise_rms = np.sqrt((chan_out.lanes["xi"][:NOISE_CLOCKS].astype(float) ** 2).mean())
    log.info("noise alone up to ADC clock %d, %.1f codes RMS per lane", NOISE_CLOCKS, noise_rms)

    env = TopEnv(dut, p, seed=s.seed)
    writes = WriteMonitor(dut)
    await env.start()
    env.load(chan_out)

    # Start-up settings, committed while the input is still noise
    await estimator_off(env)
    await env.write(regs.EQ_CMA_LEN, s.cma_x | s.cma_xy << 16)
    await env.commit()
    assert env.block_index < NOISE_CLOCKS // 2, "start-up settings committed too late"
    writes.armed = True

    # Noise: LOS stays low
    while env.block_index < NOISE_CLOCKS:
        await env.clocks(POLL)
        await check_no_los(env, log)
    arrival = env.cycle
    lock = await wait_output_lock(env, LOCK_LIMIT, log)
    log.info("pilot lock on the output %d cycles after the far end appeared", lock - arrival)

    await env.clocks(s.settle)
    start = len(env.collect())
    await env.clocks(s.check_cycles)
    beats = env.collect()[start:]
    check_qpsk_stream(env, chan_out, beats, s.spacing, log)
    lock_bits = pilot_lock_bits(env, beats)
    assert (lock_bits == 3).all(), f"pilot lock bit low in {int((lock_bits != 3).sum())} beats of the window"
    irq = await env.read(regs.IRQ_STATUS)
    assert not irq & regs.IRQ_LOS, "IRQ_STATUS.LOS set: loss of signal was raised during the run"
    assert not writes.writes, f"{len(writes.writes)} register writes after the start, first to 0x{writes.writes[0]:03X}"

    # Monitor state after the checks, for the log
    writes.armed = False
    snap = await lock_snapshot(env)
    log.info("SNAP_EVENTS 0x%08X, SNAP_CPR_LOCK 0x%08X, SNAP_CPR 0x%08X, SNAP_TL 0x%08X", snap[regs.SNAP_EVENTS],
             snap[regs.SNAP_CPR_LOCK], snap[regs.SNAP_CPR], snap[regs.SNAP_TL])
    assert snap[regs.SNAP_EVENTS] & 0xFF == 0, f"{snap[regs.SNAP_EVENTS] & 0xFF} LOS entries counted"
