import os

import numpy as np

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from chan import channel
from model.chain import ChainModel, config_from_word
from model.demap import fifo_cycles
from model.ebuf import Output
from tb import regs
from tb.bus import pkg_structs, unpack, unpack_cplx, unpack_struct
from tb.scenario import TopSettings, channel_config, program, top_p
from tb.top_env import LAT_DEMAP, LANES, TopEnv

SMP_W = 10
SYM_W = 12
ADC_W = 8
COEF_W = 16
FIFO_STAGE = LAT_DEMAP - 2  # demapper input to the FIFO write stage (R4)
RUN_CYCLES = 400  # after the relock
SECOND_CYCLES = 250  # after the second commit
STALLS = ((20, 3), (60, 1), (100, 12), (160, 5))  # (cycle after the commit, tready low cycles)

# Top-level nets sampled every cycle: register block outputs (the chain's own inputs) and unit boundaries
INPUTS = ("cfg", "epoch", "restart", "coef_we", "coef_bank", "coef_addr", "coef_wdata")
BOUNDARY_NETS = ("fe_x", "fe_y", "fe_side", "cd_x", "cd_y", "cd_side", "eb_x", "eb_y", "eb_side",
                 "eq_x", "eq_y", "eq_side", "foe_x", "foe_y", "foe_side", "foe_ph0", "foe_dw",
                 "cpr_x", "cpr_y", "cpr_side", "pl_x", "pl_y", "pl_flag_x", "pl_flag_y", "pl_side")
OUTPUTS = ("m_axis_tvalid_o", "m_axis_tready_i", "m_axis_tdata_o", "m_axis_tuser_o")


class Recorder:
    """Every net above, once per cycle after the edge has settled, from the first cycle out of reset."""

    def __init__(self, dut):
        self.dut = dut
        names = tuple(f"adc_{lane}_i" for lane in LANES) + INPUTS + BOUNDARY_NETS + OUTPUTS
        self.handles = {name: getattr(dut, name) for name in names}
        self.rows = {name: [] for name in names}
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if not int(dut.rst_n.value):
                for row in self.rows.values():
                    row.clear()
                continue
            for name, handle in self.handles.items():
                value = handle.value
                self.rows[name].append(int(value) if value.is_resolvable else None)

    def __len__(self):
        return len(self.rows["epoch"])


# RTL RECORDS
SIDE_LAYOUT = {False: pkg_structs()["side_t"], True: pkg_structs()["sym_side_t"]}


def side_fields(word, sym):
    return unpack_struct(SIDE_LAYOUT[sym], word)


def side_bits(word, sym):
    """valid and epoch of a side_t or sym_side_t word."""
    if word is None:
        return None, None
    fields = side_fields(word, sym)
    return fields["valid"], fields["epoch"]


def samples(rows, name, width, count, c):
    word = rows[name][c]
    if word is None:
        return None
    return unpack_cplx(word, width, count)


def model_inputs(rec, p):
    """Chain inputs from the record: lanes, epoch, restart, configuration and coefficient writes."""
    rows = rec.rows
    cycles = len(rec)
    lanes = np.zeros((cycles, 4, 2 * p), dtype=np.int64)
    for lane_index, lane in enumerate(LANES):
        for c, word in enumerate(rows[f"adc_{lane}_i"]):
            lanes[c, lane_index] = unpack(word or 0, ADC_W, 2 * p)
    structs = pkg_structs()
    cache = {}
    cfgs = []
    for word in rows["cfg"]:
        if word not in cache:
            cache[word] = config_from_word(word, structs)
        cfgs.append(cache[word])
    wdata = np.array([w or 0 for w in rows["coef_wdata"]], dtype=np.int64)
    coef = {
        "coef_we": np.array(rows["coef_we"], dtype=np.int64),
        "coef_bank": np.array(rows["coef_bank"], dtype=np.int64),
        "coef_addr": np.array(rows["coef_addr"], dtype=np.int64),
        "coef_re": np.array([v - (1 << COEF_W) if v >> (COEF_W - 1) else v for v in (wdata >> COEF_W) & 0xFFFF]),
        "coef_im": np.array([v - (1 << COEF_W) if v >> (COEF_W - 1) else v for v in wdata & 0xFFFF]),
    }
    epoch = np.array(rows["epoch"], dtype=np.int64)
    restart = np.array(rows["restart"], dtype=bool)
    return lanes, epoch, cfgs, restart, coef


def rtl_eb(rec, p):
    """EB output records of the RTL, in the form ChainModel.run takes for its back half."""
    out = []
    for c in range(len(rec)):
        valid, epoch = side_bits(rec.rows["eb_side"][c], False)
        data = np.zeros((4, 2 * p), dtype=np.int64)
        if valid:
            (xr, xi), (yr, yi) = samples(rec.rows, "eb_x", SMP_W, 2 * p, c), samples(rec.rows, "eb_y", SMP_W, 2 * p, c)
            data = np.stack([xr, xi, yr, yi])
        out.append(Output(data, bool(valid), int(epoch or 0), 0, 0, 0, 0, 0))
    return out


def rtl_blocks(rec, prefix, side, width, count, sym):
    """Valid blocks of one boundary in order: (cycle, epoch, x re/im, y re/im, side word)."""
    blocks = []
    for c in range(len(rec)):
        valid, epoch = side_bits(rec.rows[side][c], sym)
        if valid:
            x = samples(rec.rows, f"{prefix}_x", width, count, c)
            y = samples(rec.rows, f"{prefix}_y", width, count, c)
            blocks.append((c, epoch, x, y, rec.rows[side][c]))
    return blocks


def rtl_beats(rec):
    rows = rec.rows
    return [(c, rows["m_axis_tdata_o"][c], rows["m_axis_tuser_o"][c]) for c in range(len(rec))
            if rows["m_axis_tvalid_o"][c] and rows["m_axis_tready_i"][c]]


# COMPARISONS
def same(a, b):
    return np.array_equal(np.asarray(a, dtype=np.int64), np.asarray(b, dtype=np.int64))


def first_front_mismatch(rec, trace, eb, p):
    """First cycle at which FE, CD or EB output differs, in chain order, or None."""
    ep = 2 * p
    stages = (
        ("fe", "fe", lambda c: (trace["fe"]["valid"][c], trace["fe"]["epoch"][c], trace["fe"]["x"][c],
                                trace["fe"]["y"][c])),
        ("cd", "cd", lambda c: (trace["cd"]["valid"][c], trace["cd"]["epoch"][c], trace["cd"]["x"][c],
                                trace["cd"]["y"][c])),
        ("eb", "eb", lambda c: (eb[c].valid, eb[c].epoch, eb[c].data[0] + 1j * eb[c].data[1],
                                eb[c].data[2] + 1j * eb[c].data[3])),
    )
    for name, prefix, expect in stages:
        for c in range(len(rec)):
            valid, epoch = side_bits(rec.rows[f"{prefix}_side"][c], False)
            want_valid, want_epoch, want_x, want_y = expect(c)
            if valid is None:
                return name, c, f"side_o unknown, expected valid {int(want_valid)}"
            if bool(valid) != bool(want_valid):
                return name, c, f"valid {valid}, expected {int(want_valid)}"
            if not valid:
                continue
            if epoch != want_epoch:
                return name, c, f"epoch {epoch}, expected {want_epoch}"
            got = samples(rec.rows, f"{prefix}_x", SMP_W, ep, c), samples(rec.rows, f"{prefix}_y", SMP_W, ep, c)
            if got[0] is None or got[1] is None:
                return name, c, "data unknown on a valid block"
            for pol, (re, im), want in zip("xy", got, (want_x, want_y)):
                if not (same(re, want.real) and same(im, want.imag)):
                    k = int(np.nonzero((re != want.real.astype(np.int64)) | (im != want.imag.astype(np.int64)))[0][0])
                    return name, c, (f"{pol}[{k}] = ({re[k]}, {im[k]}), expected "
                                     f"({int(want.real[k])}, {int(want.imag[k])})")
    return None


def first_back_mismatch(rec, trace, beats, p):
    """First unit boundary of the back half at which RTL and model part, compared block by block."""
    eq_model = [r for r in trace.get("eq", []) if r["valid"]]
    eq_rtl = rtl_blocks(rec, "eq", "eq_side", SYM_W, p, True)
    foe_model = trace.get("foe", [])
    foe_rtl = rtl_blocks(rec, "foe", "foe_side", SYM_W, p, True)
    cpr_model = trace.get("cpr", [])
    cpr_rtl = rtl_blocks(rec, "cpr", "cpr_side", SYM_W, p, True)
    pilot_model = trace.get("pilot", [])
    pilot_rtl = rtl_blocks(rec, "pl", "pl_side", SYM_W, p, False)

    def pair(index, got, want_x, want_y):
        c, _, x, y, _ = got
        for pol, have, want in (("x", x, want_x), ("y", y, want_y)):
            if have is None:
                return f"block {index} (cycle {c}): {pol} unknown"
            if not (same(have[0], want[0]) and same(have[1], want[1])):
                k = int(np.nonzero((have[0] != np.asarray(want[0])) | (have[1] != np.asarray(want[1])))[0][0])
                return (f"block {index} (cycle {c}): {pol}[{k}] = ({have[0][k]}, {have[1][k]}), "
                        f"expected ({int(want[0][k])}, {int(want[1][k])})")
        return None

    for name, rtl, model in (("eq", eq_rtl, eq_model), ("foe", foe_rtl, foe_model), ("cpr", cpr_rtl, cpr_model),
                             ("pilot", pilot_rtl, pilot_model)):
        if not rtl or len(rtl) > len(model):
            return name, f"{len(rtl)} valid blocks from the RTL, {len(model)} from the model"
    for index, (got, want) in enumerate(zip(eq_rtl, eq_model)):
        text = pair(index, got, want["out"][0], want["out"][1])
        if text:
            return "eq", text
        fields = side_fields(got[4], True)
        side = (got[1], fields["mode"], fields["usable"], fields["mark"])
        expect = (want["epoch"], want["mode"], want["usable"], want.get("mark", 0))
        if side != expect:
            return "eq", f"block {index} (cycle {got[0]}): epoch, mode, usable, mark {side}, expected {expect}"
    for index, (got, want) in enumerate(zip(foe_rtl, foe_model)):
        text = pair(index, got, want["out"][0], want["out"][1])
        if text:
            return "foe", text
        c = got[0]
        phase = (rec.rows["foe_ph0"][c], rec.rows["foe_dw"][c])
        if phase != (int(want["ph0"]) & 0xFFFF, int(want["dw"]) & 0xFFFF):
            return "foe", f"block {index} (cycle {c}): ph0, dw {phase}, expected {(want['ph0'], want['dw'])}"
    for index, (got, want) in enumerate(zip(cpr_rtl, cpr_model)):
        text = pair(index, got, want[0], want[1])
        if text:
            return "cpr", text
    for index, (got, want) in enumerate(zip(pilot_rtl, pilot_model)):
        text = pair(index, got, want["x"], want["y"])
        if text:
            return "pilot", text
        if got[1] != want["epoch"]:
            return "pilot", f"block {index} (cycle {got[0]}): epoch {got[1]}, expected {want['epoch']}"
        c = got[0]
        flags = [unpack(rec.rows[f"pl_flag_{pol}"][c], 1, p, signed=False) for pol in "xy"]
        if not (same(flags[0], want["fx"]) and same(flags[1], want["fy"])):
            return "pilot", f"block {index} (cycle {c}): pilot flags differ"
    got = rtl_beats(rec)
    for index, (have, want) in enumerate(zip(got, expected_beats(rec, beats))):
        if have[0] != want[0]:
            return "demap", f"beat {index} accepted in cycle {have[0]}, expected {want[0]}"
        if have[1] != want[1] or have[2] != want[2]:
            return "demap", f"beat {index} (cycle {have[0]}): tdata/tuser differ"
    return None


def expected_beats(rec, beats):
    """Accepted beats (cycle, tdata, tuser) of the model behind the output FIFO, with the recorded tready."""
    cycles = len(rec)
    in_fifo = np.zeros(cycles, dtype=bool)
    inside = [b for b in beats if b["cycle"] + FIFO_STAGE < cycles]
    for b in inside:
        in_fifo[b["cycle"] + FIFO_STAGE] = True
    tready = [bool(v) for v in rec.rows["m_axis_tready_i"]]
    written, _, tvalid = fifo_cycles(in_fifo, tready)
    kept = [b for b, write in zip(inside, written) if write]
    accepted = [c for c in range(cycles) if tvalid[c] and tready[c]]
    return [(c, b["tdata"], b["tuser"]) for c, b in zip(accepted, kept)]


def check_counts(rec, beats):
    return len(rtl_beats(rec)), len(expected_beats(rec, beats))


def save_record(rec):
    """Keep the record next to the results so a mismatch can be replayed against the model alone."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = os.path.dirname(results) if results else "."
    path = os.path.join(folder, "record.npz")
    np.savez_compressed(path, **{k: np.array(v, dtype=object) for k, v in rec.rows.items()})
    return path


class Replay:
    """A saved record in the Recorder's form."""

    def __init__(self, path):
        with np.load(path, allow_pickle=True) as data:
            self.rows = {k: list(data[k]) for k in data.files}

    def __len__(self):
        return len(self.rows["epoch"])


def compare(rec, p, log, eq_fd=False):
    """Whole chain from the ADC lanes, and the back half alone from the RTL EB output after a front mismatch."""
    lanes, epoch, cfgs, restart, coef = model_inputs(rec, p)
    chain = ChainModel(p, eq_fd)
    trace = {}
    result = chain.run(lanes, epoch, cfgs, restart=restart, coef=coef, trace=trace)
    front = first_front_mismatch(rec, trace, result["eb"], p)
    back = first_back_mismatch(rec, trace, result["beats"], p)
    got, want = check_counts(rec, result["beats"])
    log.info("whole chain: front %s, back %s, beats %d RTL / %d model", front, back, got, want)
    if front is not None:
        trace_eb = {}
        alone = chain.run(None, epoch, cfgs, restart=restart, eb=rtl_eb(rec, p), trace=trace_eb)
        log.info("back half from the RTL EB output: %s", first_back_mismatch(rec, trace_eb, alone["beats"], p))
    return front, back, got, want


async def start_recorded(dut, s, config, setup):
    """Start the top on the channel of `config` with every boundary recorded, and program it with
    `setup(env, s)`."""
    env = TopEnv(dut, top_p(dut), seed=s.seed)
    chan_out = channel.run(config, s.blocks, seed=s.seed)
    rec = Recorder(dut)
    await env.start()
    env.load(chan_out)
    await setup(env, s)
    return env, rec


async def stop_recording(dut, rec):
    rec.running = False
    await RisingEdge(dut.clk_i)


async def run_scenario(dut, s):
    env, rec = await start_recorded(dut, s, channel_config(top_p(dut), s), program)
    await env.clocks(RUN_CYCLES)

    # Second epoch: 16QAM, lane deskew, faster FE loops, V&V with the longer integral path, a faster noise average
    await env.write(regs.MODE, 1)
    await env.write(regs.FE_DESKEW, regs.fields(xi=(2, 0), yq=(5, 24)))
    await env.write(regs.FE_CTRL, regs.fields(dc_en=(1, 0), dc_shift=(3, 4), agc_en=(1, 8), agc_shift=(3, 12)))
    await env.write(regs.CPR_CTRL, regs.fields(vv_en=(1, 0), dpll_en=(1, 1), l2=(1, 2), vv_n=(6, 8), kp=(4, 16),
                                               ki=(9, 24)))
    await env.write(regs.FOE_CTRL, regs.fields(en=(1, 0), win=(3, 8), avg=(2, 16)))
    await env.write(regs.DEMAP_CTRL, 4)
    await env.commit()

    # Output stalls, the third one long enough to fill the FIFO and drop beats
    start = env.cycle
    for at, length in STALLS:
        await env.clocks(start + at - env.cycle)
        env.sink.pause = True
        await env.clocks(length)
        env.sink.pause = False
    await env.clocks(start + SECOND_CYCLES - env.cycle)
    await stop_recording(dut, rec)
    return env, rec


# TESTS
@cocotb.test()
async def test_chain_bittrue(dut):
    """CD commit with a bank swap, relock, a second epoch under output stalls; the whole chain against the model."""
    log = dut._log
    s = TopSettings(blocks=4000)
    env, rec = await run_scenario(dut, s)
    p = env.p
    log.info("recorded %d cycles", len(rec))

    log.info("record saved to %s", save_record(rec))
    front, back, got, want = compare(rec, p, log)

    assert got > 0, "no beat on the output"
    assert front is None, f"front half parts at {front[0]}, cycle {front[1]}: {front[2]}"
    assert back is None, f"back half parts at {back[0]}: {back[1]}"
    assert got == want, f"{got} beats from the RTL, {want} from the model"
