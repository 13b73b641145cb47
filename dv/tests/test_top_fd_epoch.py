import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan import channel
from model import fdeq_adapt as fa
from tb import regs
from tb.scenario import channel_config, top_p
from tb.top_env import TopEnv, field_bit
from test_top_fd import fd_settings

CYCLES = 3200  # channel stream, ADC clocks
SNAP_SKEW = 8  # cycles between a flip and its count in a snapshot, either way
FLIP_DELAY = fa.D_E + 3 * fa.ROUND - 1  # marked step to the step of its flip
WINDOW_QUIET = 300  # counted with no commit in flight
WINDOW_A = 600  # counted after the second commit, holds every flip that the frozen epoch's marks would make
DRAIN_B = 300  # after the FREEZE commit, longer than the flips in flight take
WINDOW_B = 800  # more than three U = 256 intervals
MARGIN = 30  # steps kept between the short epoch and the marks around it


class InputProbe:
    """Cycle and epoch bit of every valid block at the FD equalizer input."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        self.epochs = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        valid_bit, epoch_bit = field_bit("side_t", "valid"), field_bit("side_t", "epoch")
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            side = dut.eb_side.value
            if int(dut.rst_n.value) and side.is_resolvable and (int(side) >> valid_bit) & 1:
                self.cycles.append(self.env.cycle)
                self.epochs.append((int(side) >> epoch_bit) & 1)

    def epoch_index(self):
        """Commits since reset behind each valid block."""
        index, count = [], 0
        for k, bit in enumerate(self.epochs):
            count += k > 0 and bit != self.epochs[k - 1]
            index.append(count)
        return index

    def first_block(self, epoch):
        return self.epoch_index().index(epoch)


class Settings:
    """Shadow FDEQ_CTRL fields and the value of every epoch since reset."""

    def __init__(self, env):
        self.env = env
        self.shadow = {"freeze": 0, "u_log2": regs.U_LOG2_MIN}
        self.epochs = [dict(self.shadow)]

    async def write_ctrl(self, **fields):
        ctrl = await self.env.read(regs.FDEQ_CTRL)
        self.shadow.update(fields)
        ctrl = (ctrl & ~0xF1) | self.shadow["freeze"] | self.shadow["u_log2"] << 4
        await self.env.write(regs.FDEQ_CTRL, ctrl)

    async def commit(self):
        await self.env.write(regs.CTRL, regs.COMMIT)
        self.epochs.append(dict(self.shadow))
        return self.env.cycle

    async def wait_pending(self):
        while await self.env.read(regs.STATUS) & regs.COMMIT_PENDING:
            pass


def expected_flips(probe, settings, start, end, skew=SNAP_SKEW):
    """Updates put in force in cycles start to end - 1 by the marking rule, as a set over the snapshot skew.

    Round r marks step 32r + 25 when r is a multiple of U/32, U taken from the epoch of step 32r, and the
    update is dropped when the epoch of its own step has FREEZE set. Its flip is in the step FLIP_DELAY later.
    """
    index = probe.epoch_index()
    counts = set()
    for shift in range(-skew, skew + 1):
        count = 0
        for first in range(0, len(index) - FLIP_DELAY - fa.S_MARK, fa.ROUND):
            every = 1 << (settings.epochs[index[first]]["u_log2"] - 5)
            mark = first + fa.S_MARK
            if (first // fa.ROUND) % every or settings.epochs[index[mark]]["freeze"]:
                continue
            flip = probe.cycles[mark + FLIP_DELAY] + fa.MULT_STAGE
            count += start + shift <= flip < end + shift
        counts.add(count)
    return counts


async def snap_updates(env):
    await env.write(regs.CTRL, regs.SNAPSHOT)
    cycle = env.cycle
    return cycle, await env.read(regs.SNAP_EQ) >> 16, await env.read(regs.SNAP_EVENTS)


def steps_in(probe, first, last):
    return range(probe.first_block(first), probe.first_block(last))


@cocotb.test()
async def test_top_fd_short_epochs(dut):
    """A FREEZE epoch that ends as soon as it reached the demapper, then FREEZE after an epoch without a mark."""
    log = dut._log
    p = top_p(dut)
    s = fd_settings(p, cd_t2=0.0, blocks=CYCLES)
    env = TopEnv(dut, p, seed=s.seed)
    env.eq_fd = True
    chan_out = channel.run(channel_config(p, s), s.blocks, seed=s.seed)
    probe = InputProbe(env)
    settings = Settings(env)
    await env.start()
    env.load(chan_out)

    # X-only CMA throughout with no time-out, so no seed, X restart or acquisition restart holds marking
    await env.write(regs.FDEQ_CMA_LEN, 0xFFFFFFFF)
    await env.write(regs.FDEQ_CONV, regs.fields(thresh=(4096, 0), count=(0, 16)))
    await env.write(regs.TL_ACQ, 0xFFFF)
    await settings.commit()
    await settings.wait_pending()
    start_q, count_q, events_q = await snap_updates(env)
    await env.clocks(WINDOW_QUIET)
    end_q, count_end_q, _ = await snap_updates(env)
    got_q = (count_end_q - count_q) % (1 << 16)

    # CASE A: FREEZE for exactly as long as the commit rule allows, at U = 32
    await settings.write_ctrl(freeze=1)
    frozen_a = await settings.commit()
    await settings.write_ctrl(freeze=0)
    await settings.wait_pending()
    thawed_a = await settings.commit()
    start_a, count_a, _ = await snap_updates(env)
    await env.clocks(WINDOW_A)
    end_a, count_end_a, _ = await snap_updates(env)
    got_a = (count_end_a - count_a) % (1 << 16)
    await settings.wait_pending()

    # CASE B: U = 256, a harmless epoch placed between two marks, then FREEZE
    await settings.write_ctrl(u_log2=8)
    widen = await settings.commit()
    await settings.wait_pending()
    reach = probe.first_block(4) - sum(c <= widen for c in probe.cycles)  # blocks from a commit to its first
    mark = ((len(probe.cycles) + reach) // 256 + 1) * 256 + fa.S_MARK
    while len(probe.cycles) + reach < mark + MARGIN:
        await env.clocks(1)
    ctrl = await env.read(regs.FDEQ_CTRL)
    await env.write(regs.FDEQ_CTRL, ctrl ^ (1 << 16))
    harmless = await settings.commit()
    await settings.write_ctrl(freeze=1)
    await settings.wait_pending()
    frozen_b = await settings.commit()
    await env.clocks(DRAIN_B)
    start_b, count_b, _ = await snap_updates(env)
    await env.clocks(WINDOW_B)
    end_b, count_end_b, events_end = await snap_updates(env)
    got_b = (count_end_b - count_b) % (1 << 16)

    # EXPECTED FROM THE MARKING RULE
    want_q = expected_flips(probe, settings, start_q, end_q)
    want_a = expected_flips(probe, settings, start_a, end_a)
    want_b = expected_flips(probe, settings, start_b, end_b)
    frozen_steps = steps_in(probe, 2, 3)
    short_steps = steps_in(probe, 5, 6)
    marks_a = sum(k % fa.ROUND == fa.S_MARK for k in frozen_steps)
    log.info("no commit in flight: %d updates in %d cycles, expected %s", got_q, end_q - start_q, sorted(want_q))
    log.info("case A: FREEZE epoch from cycle %d to %d, %d blocks and %d marks, %d updates in %d cycles, "
             "expected %s", frozen_a, thawed_a, len(frozen_steps), marks_a, got_a, end_a - start_a, sorted(want_a))
    log.info("case B: short epoch from cycle %d, %d blocks, FREEZE from cycle %d, %d updates in %d cycles, "
             "expected %s", harmless, len(short_steps), frozen_b, got_b, end_b - start_b, sorted(want_b))
    assert (events_end ^ events_q) & 0xFF0000FF == 0, "loss of signal or an acquisition time-out in the run"
    assert not any(k % 256 == fa.S_MARK for k in short_steps), "the short U = 256 epoch holds a mark"
    assert marks_a >= 4 and want_b == {0}, "stimulus does not give the cases of the marking rule"
    assert got_q in want_q, f"{got_q} updates with no commit in flight, expected {sorted(want_q)}"
    assert got_a in want_a, f"case A: {got_a} updates, expected {sorted(want_a)} ({marks_a} dropped while frozen)"
    assert got_b in want_b, f"case B: {got_b} updates while frozen at U = 256, expected none"
