"""Packing of the design's buses: element i at bits [i*W +: W], real part upper."""
import numpy as np


def to_signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


def pack(values, width):
    """Pack a sequence of integers, element 0 in the least significant bits."""
    mask = (1 << width) - 1
    word = 0
    for i, v in enumerate(values):
        word |= (int(v) & mask) << (i * width)
    return word


def unpack(word, width, count, signed=True):
    word = int(word)
    mask = (1 << width) - 1
    out = [(word >> (i * width)) & mask for i in range(count)]
    if signed:
        out = [to_signed(v, width) for v in out]
    return np.array(out, dtype=np.int64)


def pack_cplx(re, im, width):
    """Pack complex samples as structs {re, im}, element 0 least significant."""
    mask = (1 << width) - 1
    word = 0
    for i, (r, q) in enumerate(zip(re, im)):
        elem = ((int(r) & mask) << width) | (int(q) & mask)
        word |= elem << (2 * i * width)
    return word


def unpack_cplx(word, width, count):
    """Return (re, im) int64 arrays of `count` complex struct elements."""
    flat = unpack(word, width, 2 * count, signed=True)
    return flat[1::2].copy(), flat[0::2].copy()


def handle_int(handle):
    """Integer value of a simulator handle; raises on X or Z."""
    return int(handle.value)


def _eval_width(expr, consts):
    return int(eval(expr, {"__builtins__": {}}, dict(consts)))


def pkg_structs(path=None):
    """Packed struct layouts of a package: {name: [(field, width), ...]}, MSB first."""
    import os
    import re
    if path is None:
        path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "svl_pkg.sv")
    with open(path) as source:
        text = re.sub(r"//[^\n]*", "", source.read())
    consts = {}
    for name, expr in re.findall(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
        try:
            consts[name] = _eval_width(expr, consts)
        except Exception:
            pass
    enums = {}
    for base, name in re.findall(r"typedef\s+enum\s+logic\s*(\[[^\]]+\])?\s*\{[^}]*\}\s*(\w+);", text):
        hi_lo = re.match(r"\[(.+):(.+)\]", base) if base else None
        enums[name] = (_eval_width(hi_lo[1], consts) - _eval_width(hi_lo[2], consts) + 1) if hi_lo else 1
    structs = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+);", text, re.S):
        fields = []
        for decl in body.split(";"):
            decl = decl.strip()
            if not decl:
                continue
            match = re.match(r"(\w+)\s*(?:signed\s*)?((?:\[[^\]]+\]\s*)*)(\w+)$", decl)
            kind, dims, field = match.groups()
            width = 1
            for hi, lo in re.findall(r"\[([^:\]]+):([^\]]+)\]", dims):
                width *= _eval_width(hi, consts) - _eval_width(lo, consts) + 1
            if kind in structs:
                width *= sum(w for _, w in structs[kind])
            elif kind in enums:
                width *= enums[kind]
            fields.append((field, width))
        structs[name] = fields
    return structs


def pack_struct(layout, **values):
    """Pack named fields into a word; fields not given are zero."""
    word = 0
    for field, width in layout:
        word = (word << width) | (int(values.pop(field, 0)) & ((1 << width) - 1))
    if values:
        raise KeyError(f"unknown fields {sorted(values)}")
    return word


def unpack_struct(layout, word):
    out = {}
    shift = sum(w for _, w in layout)
    for field, width in layout:
        shift -= width
        out[field] = (int(word) >> shift) & ((1 << width) - 1)
    return out


def read_int(handle):
    """Integer value of a handle, or None while any bit is X or Z."""
    try:
        return int(handle.value)
    except ValueError:
        return None


_CLOCK_TASKS = {}


async def start_clock_reset(dut, cycles=4, clock="clk_i", reset="rst_ni"):
    """Start the 320 MHz clock unless it runs, hold reset for `cycles` and release it on a falling edge.

    No rising edge passes between the release and the return, so the caller's first cycle is the
    first one out of reset.
    """
    import cocotb
    from cocotb.clock import Clock
    from cocotb.triggers import FallingEdge
    clk = getattr(dut, clock)
    task = _CLOCK_TASKS.get(clk._path)
    if task is None or task.done():
        _CLOCK_TASKS[clk._path] = cocotb.start_soon(Clock(clk, 3125, period_high=1563, unit="ps").start())
    getattr(dut, reset).value = 0
    for _ in range(cycles):
        await FallingEdge(clk)
    getattr(dut, reset).value = 1


async def reset_before_clock(dut, cycles=4):
    """Hold reset from time zero, start the clock 1 ns later and release reset after `cycles`.

    No assertion can then sample the random start state with reset released.
    """
    import cocotb
    from cocotb.clock import Clock
    from cocotb.triggers import FallingEdge, Timer
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 3125, period_high=1563, unit="ps").start())
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


def pkg_int(name, path=None):
    """Value of an integer localparam of svl_pkg with a literal value."""
    import os
    import re
    if path is None:
        path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "svl_pkg.sv")
    with open(path) as source:
        return int(re.search(rf"localparam\s+int\s+{name}\s*=\s*(\d+);", source.read())[1])


async def run_cycles(dut, stimulus, outputs, clock="clk_i"):
    """Apply one dict of port values per cycle and read `outputs` once per cycle.

    Inputs are written on the falling edge and outputs read there before the
    next write, so record t holds the outputs after rising edge t - 1: a unit
    of latency L shows input t in record t + L.
    """
    from cocotb.triggers import FallingEdge
    clk = getattr(dut, clock)
    handles = {name: getattr(dut, name) for name in outputs}
    records = []
    ports = {}
    for values in stimulus:
        records.append({name: read_int(h) for name, h in handles.items()})
        for name, value in values.items():
            if name not in ports:
                ports[name] = getattr(dut, name)
            ports[name].value = value
        await FallingEdge(clk)
    return records
