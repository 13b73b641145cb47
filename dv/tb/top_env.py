import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from tb import regs
from tb.bus import pkg_structs

CLOCK_PS = 3125
APB_SIGNALS = {
    "psel": "psel_i",
    "penable": "penable_i",
    "pwrite": "pwrite_i",
    "paddr": "paddr_i",
    "pwdata": "pwdata_i",
    "pready": "pready_o",
    "prdata": "prdata_o",
}
APB_OPTIONAL = {"pstrb": "pstrb_i", "pprot": "pprot_i", "pslverr": "pslverr_o"}
LANES = ("xi", "xq", "yi", "yq")


class SvlAxisBus(AxiStreamBus):
    _signals = {"tdata": "tdata_o"}
    _optional_signals = {"tvalid": "tvalid_o", "tready": "tready_i", "tuser": "tuser_o"}


def pack_lane_blocks(codes):
    """Packed lane words per block from an int array (blocks, 2P), sample 0 in the low byte."""
    raw = (np.asarray(codes, dtype=np.int64) & 0xFF).astype(np.uint8)
    return [int.from_bytes(row.tobytes(), "little") for row in raw]


class Beat:
    __slots__ = ("cycle", "tdata", "tuser")

    def __init__(self, cycle, tdata, tuser):
        self.cycle = cycle
        self.tdata = tdata
        self.tuser = tuser


class TopEnv:
    def __init__(self, dut, p, seed=1):
        self.dut = dut
        self.p = p
        self.rng = np.random.default_rng(seed)
        self.cycle = 0
        self.blocks = None
        self.block_index = 0
        self.beats = []
        self.apb = None
        self.sink = None

    # CLOCK AND RESET
    async def start(self, reset_cycles=8):
        dut = self.dut
        dut.rst_ni.value = 0
        for lane in LANES:
            getattr(dut, f"adc_{lane}_i").value = 0
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0
        dut.m_axis_tready_i.value = 0
        Clock(dut.clk_i, CLOCK_PS, unit="ps", period_high=CLOCK_PS // 2).start()
        cocotb.start_soon(self._count_cycles())
        cocotb.start_soon(self._drive_adc())

        bus = ApbBus(dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.apb = ApbMaster(bus, dut.clk_i)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

        # The sink samples tvalid on every edge, so it starts once reset has cleared the output.
        # One lane per beat: the sink converts tdata to an integer once per lane, and 192
        # byte lanes of a 1536-bit beat cost more than the simulator itself.
        await self.clocks(reset_cycles)
        self.sink = AxiStreamSink(SvlAxisBus.from_prefix(dut, "m_axis"), dut.clk_i, byte_lanes=1)
        self.sink.log.setLevel("WARNING")
        await self.clocks(1)
        dut.rst_ni.value = 1
        await self.wait_ready()

    async def wait_ready(self, limit=64):
        """Wait until the register port answers, that is until the block has left reset."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if int(self.dut.rst_n.value):
                return
        raise AssertionError("internal reset still asserted")

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def sample(self, signal):
        """Value of a design signal after the current edge has settled."""
        await ReadOnly()
        value = int(signal.value)
        await RisingEdge(self.dut.clk_i)
        return value

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    # ADC LANES
    def load(self, chan_out):
        """Queue the channel's ADC blocks; block k is driven in cycle k after this call."""
        packed = [pack_lane_blocks(chan_out.lanes[lane]) for lane in LANES]
        self.blocks = list(zip(*packed))
        self.block_index = 0

    async def _drive_adc(self):
        dut = self.dut
        ports = [getattr(dut, f"adc_{lane}_i") for lane in LANES]
        while True:
            await RisingEdge(dut.clk_i)
            if self.blocks is None:
                continue
            if self.block_index >= len(self.blocks):
                raise AssertionError("channel stream exhausted")
            for port, word in zip(ports, self.blocks[self.block_index]):
                port.value = word
            self.block_index += 1

    # STREAM OUTPUT
    def collect(self):
        """Move every beat the sink received into self.beats, with its cycle."""
        while not self.sink.empty():
            frame = self.sink.recv_nowait()
            tdata = frame.tdata if isinstance(frame.tdata, int) else int(frame.tdata[0])
            tuser = frame.tuser if isinstance(frame.tuser, int) else int(frame.tuser[0])
            cycle = int(round(frame.sim_time_start / CLOCK_PS))
            self.beats.append(Beat(cycle, tdata, tuser))
        return self.beats

    # REGISTERS
    async def write(self, addr, data, error=False):
        await self.apb.write(addr, data, error_expected=error)

    async def read(self, addr, error=False):
        return int(await self.apb.read(addr, error_expected=error))

    async def first_access(self, addr, expect):
        """Read with the setup phase in the current cycle, driving the pins from a falling edge.

        The access phase must complete with zero wait states.
        """
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = addr
        await FallingEdge(dut.clk_i)
        dut.penable_i.value = 1
        await ReadOnly()
        ready, error, data = int(dut.pready_o.value), int(dut.pslverr_o.value), int(dut.prdata_o.value)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        assert ready == 1, "pready low in the first access after the block restarted"
        assert error == 0, "pslverr in the first access after the block restarted"
        assert data == expect, f"first access read 0x{data:08X}, expected 0x{expect:08X}"

    async def reset_in_traffic(self, cycles):
        """Hold rst_ni low for cycles clocks with no handshake or transfer, then release it."""
        dut = self.dut
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            assert int(dut.m_axis_tvalid_o.value) == 0, "tvalid high in reset"
            assert int(dut.pready_o.value) == 0, "pready high in reset"
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def falling_until(self, condition, limit=64):
        """Wait for a falling edge at which condition() holds."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk_i)
            if condition():
                return
        raise AssertionError("condition not reached")

    async def commit(self, swap=False, timeout=4000):
        """Commit the shadows and wait until the new epoch has reached the demapper."""
        await self.write(regs.CTRL, regs.COMMIT | (regs.SWAP if swap else 0))
        for _ in range(timeout // 8):
            if not await self.read(regs.STATUS) & (regs.COMMIT_PENDING | regs.SWAP_PENDING):
                return
            await self.clocks(8)
        raise AssertionError("commit still pending")

    async def load_coefficients(self, coefficients):
        """Write a coefficient set, (re, im) integer pairs, into the inactive bank."""
        for k, (re, im) in enumerate(coefficients):
            await self.write(regs.COEF_BASE + 4 * k, ((int(re) & 0xFFFF) << 16) | (int(im) & 0xFFFF))

    async def snapshot(self):
        await self.write(regs.CTRL, regs.SNAPSHOT)
        snap_cycle = self.cycle
        values = {}
        for addr in range(regs.SNAP_FE_AGC, regs.SNAP_NOISE + 4, 4):
            values[addr] = await self.read(addr)
        values["cycle"] = snap_cycle
        values["eb_wr"] = values[regs.SNAP_EB_WR_LO] | (values[regs.SNAP_EB_WR_HI] & 0xFFFF) << 32
        values["eb_rd"] = values[regs.SNAP_EB_RD_LO] | (values[regs.SNAP_EB_RD_HI] & 0xFFFF) << 32
        pilot = values[regs.SNAP_PILOT]
        values["pilot_lock"] = (pilot & 1, (pilot >> 1) & 1)
        values["tl_lock"] = (values[regs.SNAP_TL] >> 1) & 1
        return values


def field_bit(struct, field):
    """Bit position of a field in a packed struct of svl_pkg."""
    layout = pkg_structs()[struct]
    shift = sum(width for _, width in layout)
    for name, width in layout:
        shift -= width
        if name == field:
            return shift
    raise KeyError(f"{struct} has no {field}")


# Unit boundaries in chain order: (name, top-level signal, sideband struct, budget in cycles)
BOUNDARIES = (
    ("fe", "fe_side", "side_t", 10),
    ("cd", "cd_side", "side_t", 40),
    ("interp", "ip_side", "side_t", 10),
    ("eb", "eb_side", "side_t", 2),
    ("eq", "eq_side", "sym_side_t", 10),
    ("foe", "foe_side", "sym_side_t", 8),
    ("cpr", "cpr_side", "sym_side_t", 37),
    ("pilot", "pl_side", "side_t", None),
)
LAT_DEMAP = 6


class EpochProbe:
    """Cycle of every epoch change at each unit boundary, and of the beat that carries it out."""

    def __init__(self, env):
        self.env = env
        self.names = ["in"] + [b[0] for b in BOUNDARIES] + ["out"]
        self.changes = {name: [] for name in self.names}
        self.reset_counts()
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        taps = [("in", dut.epoch, 0)]
        for name, signal, struct, _ in BOUNDARIES:
            taps.append((name, getattr(dut, signal), field_bit(struct, "epoch")))
        last = {}
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_n.value):
                last = {}
                self.reset_counts()
                continue
            cycle = self.env.cycle
            for name, handle, bit in taps:
                text = str(handle.value)
                char = text[len(text) - 1 - bit]
                if char not in "01":
                    continue
                epoch = int(char)
                if name in last and epoch != last[name]:
                    self.changes[name].append(cycle)
                    if name == "pilot":
                        self.new_epoch_block.append(self.pilot_valid + 1)
                last[name] = epoch

            # Pilot output blocks and accepted beats, in order
            side = dut.pl_side.value
            if side.is_resolvable and (int(side) >> 1) & 1:
                self.pilot_valid += 1
                self.pilot_cycles.append(cycle)
            if int(dut.m_axis_tvalid_o.value) and int(dut.m_axis_tready_i.value):
                self.beats += 1
                self.beat_cycles.append(cycle)
                if self.new_epoch_block and self.beats == self.new_epoch_block[-1]:
                    self.changes["out"].append(cycle)

    def reset_counts(self):
        """Block and beat counts restart with the design."""
        self.pilot_valid = 0
        self.beats = 0
        self.new_epoch_block = []
        self.pilot_cycles = []
        self.beat_cycles = []

    def unit_delays(self, index=-1):
        ch = self.changes
        return {name: ch[name][index] - ch[prev][index] for prev, name in zip(self.names, self.names[1:])}

    def latency(self, index=-1):
        """ADC-to-LLR cycles of one epoch change with the EB residency taken out."""
        delays = self.unit_delays(index)
        return sum(delays.values()) - (delays["eb"] - 2)
