import os
import re
import shutil
import subprocess
import tempfile

import cocotb

from tb import regs
from tb.scenario import top_p
from tb.top_env import TopEnv

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "svl_regs.h")
ALL_ONES = 0xFFFFFFFF
TAPS = 15
FD_TAPS = 65
FILTERS = 4
LANE_COUNT = 4
FRAC_TAPS = 4

# IRQ_STATUS bits of the register document that dv/tb/regs.py does not name
IRQ_PILOT_LOSS = 1 << 1
IRQ_TL_LOSS = 1 << 2

# Header field macros and flags by the register that holds them, as the register document groups the fields
FIELDS = {
    "FE_CTRL": ["FE_DC_EN", "FE_DC_SHIFT", "FE_AGC_EN", "FE_AGC_SHIFT", "FE_FRAC_EN", "FE_IQ_EN", "FE_IQ_SHIFT"],
    "FE_AGC_TARGET": ["FE_AGC_TARGET_VALUE"],
    "FE_LOS": ["FE_LOS_LOW", "FE_LOS_HIGH"],
    "FE_LOS_HOLD": ["FE_LOS_HOLD_BLOCKS"],
    "CD_CTRL": ["CD_BYPASS"],
    "TL_CTRL": ["TL_ACQ_EN", "TL_ACQ_LOG2", "TL_KP_SHIFT", "TL_KI_SHIFT", "TL_LOCK_WIN_LOG2"],
    "TL_LOCK": ["TL_LOCK_ON", "TL_LOCK_OFF"],
    "TL_CENT": ["TL_CENT_EN", "TL_CENT_SHIFT", "TL_CENT_DEAD"],
    "TL_ACQ": ["TL_ACQ_TIMEOUT"],
    "EQ_CTRL": ["EQ_FREEZE", "EQ_DD_EN", "EQ_MU_CMA", "EQ_MU_DD", "EQ_MU_RDE"],
    "EQ_CMA_LEN": ["EQ_CMA_X_UPDATES", "EQ_CMA_XY_UPDATES"],
    "EQ_CONV": ["EQ_CONV_THRESH", "EQ_CONV_COUNT"],
    "EQ_RDE_LEN": ["EQ_RDE_UPDATES"],
    "EQ_CORR": ["EQ_CORR_THRESH"],
    "FOE_CTRL": ["FOE_EN", "FOE_WIN_LOG2", "FOE_AVG"],
    "FOE_DW": ["FOE_DW_VALUE"],
    "CPR_CTRL": ["CPR_VV_EN", "CPR_DPLL_EN", "CPR_L2", "CPR_VV_N", "CPR_KP_SHIFT", "CPR_KI_SHIFT"],
    "CPR_AID": ["CPR_AID_EN", "CPR_AID_SHIFT", "CPR_AID_COUNT", "CPR_AID_THRESH"],
    "CPR_REOPEN": ["CPR_REOPEN_THRESH", "CPR_REOPEN_SHIFT", "CPR_REOPEN_COUNT"],
    "CPR_NOLOCK": ["CPR_NOLOCK_BLOCKS"],
    "PILOT_CTRL": ["PILOT_SPACING", "PILOT_LOCK_COUNT", "PILOT_ERR_LIMIT", "PILOT_DIFF_EN"],
    "DEMAP_CTRL": ["DEMAP_NOISE_SHIFT"],
    "IRQ_ENABLE": ["IRQ_DROP", "IRQ_PILOT_LOSS", "IRQ_TL_LOSS", "IRQ_LOS", "IRQ_CPR_LOSS"],
    "FE_DESKEW": [f"FE_DESKEW_LANE_{lane}" for lane in range(LANE_COUNT)],
}
# The registers of the frequency-domain equalizer, which a 15-tap build does not have
FD_FIELDS = {
    "FDEQ_CTRL": ["FDEQ_FREEZE", "FDEQ_DD_EN", "FDEQ_U_LOG2", "FDEQ_MU_CMA", "FDEQ_MU_DD", "FDEQ_MU_RDE"],
    "FDEQ_CMA_LEN": ["FDEQ_CMA_X_UPDATES", "FDEQ_CMA_XY_UPDATES"],
    "FDEQ_CONV": ["FDEQ_CONV_THRESH", "FDEQ_CONV_COUNT"],
    "FDEQ_RDE_LEN": ["FDEQ_RDE_UPDATES"],
    "FDEQ_CORR": ["FDEQ_CORR_THRESH"],
}
# A write stores U_LOG2 limited to 5 .. 8, so the other fields of FDEQ_CTRL read back with U_LOG2 at 5
FD_LIMITED = {"FDEQ_U_LOG2": 8 << 4}
FD_U_FLOOR = 5 << 4
FRAC_WORDS = ("FE_FRAC_XI", "FE_FRAC_XQ", "FE_FRAC_YI", "FE_FRAC_YQ")
for _word in FRAC_WORDS:
    FIELDS[_word] = [f"FE_FRAC_TAP_{k}" for k in range(FRAC_TAPS)]

FLAGS = {
    "CTRL_COMMIT": regs.COMMIT, "CTRL_SWAP": regs.SWAP, "CTRL_RELOCK": regs.RELOCK,
    "CTRL_SNAPSHOT": regs.SNAPSHOT, "CTRL_TAP_SNAPSHOT": regs.TAP_SNAPSHOT,
    "STATUS_COMMIT_PENDING": regs.COMMIT_PENDING, "STATUS_SWAP_PENDING": regs.SWAP_PENDING,
    "STATUS_ACTIVE_BANK": regs.ACTIVE_BANK, "STATUS_BANK_IN_USE": regs.BANK_IN_USE, "STATUS_EPOCH": regs.EPOCH,
    "STATUS_LOS": regs.LOS, "STATUS_CPR_LOCK_X": regs.CPR_LOCK_X, "STATUS_CPR_LOCK_Y": regs.CPR_LOCK_Y,
    "IRQ_DROP": regs.IRQ_DROP, "IRQ_PILOT_LOSS": IRQ_PILOT_LOSS, "IRQ_TL_LOSS": IRQ_TL_LOSS,
    "IRQ_LOS": regs.IRQ_LOS, "IRQ_CPR_LOSS": regs.IRQ_CPR_LOSS,
}

# Read-side macros of one register word: bits (lsb, width) by the register document, per polarization where the
# macro takes one
READ_FIELDS = {
    "BUILD_P": (0, 8), "BUILD_N": (8, 10),
    "SNAP_TL_METRIC_VALUE": (0, 16),
    "SNAP_EB_FILL_NOW": (0, 10), "SNAP_EB_FILL_MIN": (10, 10), "SNAP_EB_FILL_MAX": (20, 10),
    "SNAP_EB_COUNT_HI": (0, 16),
    "SNAP_EQ_PHASE": (0, 3), "SNAP_EQ_UPDATES": (16, 16),
    "SNAP_EQ_RESTARTS": (0, 8), "SNAP_EQ_RESEEDS": (8, 8), "SNAP_EQ_CENTROID": (16, 16),
    "SNAP_FOE_DW": (0, 16),
    "SNAP_EVENTS_LOS": (0, 8), "SNAP_EVENTS_TL_LOSS": (8, 8), "SNAP_EVENTS_PILOT_LOSS": (16, 8),
    "SNAP_EVENTS_TL_RESTART": (24, 8),
    "SNAP_CPR_LOSSES": (8, 8),
    "WORD_RE": (16, 16), "WORD_IM": (0, 16),
}
READ_POL_FIELDS = {
    "SNAP_POL": ((0, 16), (16, 16)),
    "SNAP_PILOT_OFFSET": ((8, 8), (16, 8)),
    "SNAP_SNR_QDB": ((0, 8), (8, 8)),
}
READ_FLAGS = {
    "SNAP_FE_LOS": 1 << 0, "SNAP_TL_ACQ_DONE": 1 << 0, "SNAP_TL_LOCK": 1 << 1,
    "SNAP_PILOT_LOCK_X": 1 << 0, "SNAP_PILOT_LOCK_Y": 1 << 1,
    "SNAP_CPR_LOCK_X": 1 << 0, "SNAP_CPR_LOCK_Y": 1 << 1,
    "BUILD_EQ_FD": regs.BUILD_EQ_FD,
}
HELPERS = {"FIELD", "GET", "GET16"}


# HEADER AS SOFTWARE SEES IT
def header_macros():
    """Object-like and function-like macro names of the header, with their parameter lists, and the names
    defined as a plain hexadecimal offset."""
    with open(HEADER, encoding="utf-8") as handle:
        text = handle.read()
    objects, functions = [], {}
    for match in re.finditer(r"^#define SVL_(\w+)(\(([^)]*)\))?", text, re.M):
        name, params = match.group(1), match.group(3)
        if name == "REGS_H":
            continue
        if params is None:
            objects.append(name)
        else:
            functions[name] = [p.strip() for p in params.split(",")]
    offsets = set(re.findall(r"^#define SVL_(\w+)[ \t]+0x[0-9A-Fa-f]{3}u[ \t]*$", text, re.M))
    return objects, functions, offsets


def compile_table(objects, functions, n):
    """Compile a program against the header and return what it prints, name to value."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler on the path, so the header cannot be checked"
    lines = []
    for name in objects:
        lines.append(f'printf("{name} %lu\\n", (unsigned long)(SVL_{name}));')
    for name, params in functions.items():
        if params == ["v"]:
            lines.append(f'printf("{name} %lu\\n", (unsigned long)SVL_{name}(0xFFFFFFFFu));')
    for lane in range(LANE_COUNT):
        lines.append(f'printf("FE_DESKEW_LANE_{lane} %lu\\n", (unsigned long)SVL_FE_DESKEW_LANE({lane}, 0xFFFFFFFFu));')
        lines.append(f'printf("FE_FRAC_{lane} %lu\\n", (unsigned long)SVL_FE_FRAC({lane}));')
    for k in range(FRAC_TAPS):
        lines.append(f'printf("FE_FRAC_TAP_{k} %lu\\n", (unsigned long)SVL_FE_FRAC_TAP({k}, -1));')
    for f in range(FILTERS):
        for t in range(TAPS):
            lines.append(f'printf("EQ_TAP_{f}_{t} %lu\\n", (unsigned long)SVL_EQ_TAP({f}, {t}));')
    for f in range(FILTERS):
        for t in range(FD_TAPS):
            lines.append(f'printf("FDEQ_TAP_{f}_{t} %lu\\n", (unsigned long)SVL_FDEQ_TAP({f}, {t}));')
    for k in (0, n - 1):
        lines.append(f'printf("CD_COEF_{k} %lu\\n", (unsigned long)SVL_CD_COEF({k}));')
    lines.append('printf("CD_COEF_WORD_RE %lu\\n", (unsigned long)SVL_CD_COEF_WORD(-1, 0));')
    lines.append('printf("CD_COEF_WORD_IM %lu\\n", (unsigned long)SVL_CD_COEF_WORD(0, -1));')
    for name, params in functions.items():
        if params == ["w"]:
            lines.append(f'for (b = 0; b < 32; b++) printf("{name}_BIT%d %d\\n", b, SVL_{name}(1u << b) != 0);')
        elif params == ["w", "pol"]:
            for pol in range(2):
                lines.append(f'for (b = 0; b < 32; b++) printf("{name}_{pol}_BIT%d %d\\n", b, '
                             f'SVL_{name}(1u << b, {pol}) != 0);')
    source = "#include <stdio.h>\n#include \"svl_regs.h\"\nint main(void)\n{\n  int b;\n  " + "\n  ".join(lines) \
        + "\n  return 0;\n}\n"
    with tempfile.TemporaryDirectory() as folder:
        program = os.path.join(folder, "table")
        with open(program + ".c", "w", encoding="utf-8") as handle:
            handle.write(source)
        subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", os.path.dirname(HEADER),
                        "-o", program, program + ".c"], check=True, capture_output=True, text=True)
        output = subprocess.run([program], check=True, capture_output=True, text=True).stdout
    table = {}
    for line in output.splitlines():
        name, value = line.split()
        table[name] = int(value)
    return table


def register_names():
    """Names in dv/tb/regs.py of every register address of the map below the tap window."""
    rw, ro = regs.reset_values(32)
    addresses = set(rw) | set(ro) | {regs.CTRL, regs.IRQ_STATUS}
    addresses = {a for a in addresses if a < regs.TAP_BASE}
    names = {}
    for name in dir(regs):
        value = getattr(regs, name)
        if name.isupper() and isinstance(value, int) and value in addresses and name != "SNAP_LAST":
            names.setdefault(value, []).append(name)
    return names


def reader_mask(table, name):
    """Bits of a register word that a read-side macro looks at."""
    return sum(1 << b for b in range(32) if table[f"{name}_BIT{b}"])


def span(lsb, width):
    return ((1 << width) - 1) << lsb


def header_against_map(p):
    """The compiled header table and every disagreement with the register map of dv/tb/regs.py."""
    n = regs.frame_len(p)
    objects, functions, offsets = header_macros()
    table = compile_table(objects, functions, n)
    problems = []

    # Offsets of every register of the map
    for address, names in sorted(register_names().items()):
        found = [name for name in names if name in offsets]
        if not found:
            problems.append(f"no header offset for the register at 0x{address:03X} ({', '.join(names)})")
        for name in found:
            if table[name] != address:
                problems.append(f"SVL_{name} is 0x{table[name]:03X}, the register map has 0x{address:03X}")
    for lane, name in enumerate(FRAC_WORDS):
        if table[f"FE_FRAC_{lane}"] != getattr(regs, name):
            problems.append(f"SVL_FE_FRAC({lane}) is 0x{table[f'FE_FRAC_{lane}']:03X}, not {name}")
    for f in range(FILTERS):
        for t in range(TAPS):
            want = regs.TAP_BASE + 4 * (TAPS * f + t)
            if table[f"EQ_TAP_{f}_{t}"] != want:
                problems.append(f"SVL_EQ_TAP({f}, {t}) is 0x{table[f'EQ_TAP_{f}_{t}']:03X}, the map has 0x{want:03X}")
    for k in (0, n - 1):
        if table[f"CD_COEF_{k}"] != regs.COEF_BASE + 4 * k:
            problems.append(f"SVL_CD_COEF({k}) is 0x{table[f'CD_COEF_{k}']:03X}")
    if table["ID_VALUE"] != regs.ID_VALUE:
        problems.append(f"SVL_ID_VALUE is 0x{table['ID_VALUE']:08X}")
    if table["EQ_TAP_WORDS"] != regs.TAP_WORDS:
        problems.append(f"SVL_EQ_TAP_WORDS is {table['EQ_TAP_WORDS']}")
    for f in range(FILTERS):
        for t in range(FD_TAPS):
            want = regs.FD_TAP_BASE + 4 * (FD_TAPS * f + t)
            if table[f"FDEQ_TAP_{f}_{t}"] != want:
                problems.append(f"SVL_FDEQ_TAP({f}, {t}) is 0x{table[f'FDEQ_TAP_{f}_{t}']:03X}, the map has 0x{want:03X}")
    if table["FDEQ_TAP_WORDS"] != regs.FD_TAP_WORDS:
        problems.append(f"SVL_FDEQ_TAP_WORDS is {table['FDEQ_TAP_WORDS']}")
    for register in FD_FIELDS:
        if table.get(register) != getattr(regs, register):
            problems.append(f"SVL_{register} is {table.get(register)}, the register map has 0x{getattr(regs, register):03X}")

    # Control, status and interrupt bits
    for name, want in FLAGS.items():
        if table.get(name) != want:
            problems.append(f"SVL_{name} is {table.get(name)}, the register map has {want}")

    # Every write-side macro belongs to a register, and the fields of a register tile its writable bits
    known = {name for fields in FIELDS.values() for name in fields} | set(FLAGS) | set(offsets)
    known |= {name for fields in FD_FIELDS.values() for name in fields}
    known |= {"ID_VALUE", "EQ_TAP_WORDS", "FDEQ_TAP_WORDS", "MODE_QPSK", "MODE_16QAM"} | set(READ_FLAGS)
    handled = set(READ_FIELDS) | set(READ_POL_FIELDS) | HELPERS | {"FE_FRAC", "FE_DESKEW_LANE", "FE_FRAC_TAP",
                                                                   "EQ_TAP", "FDEQ_TAP", "CD_COEF", "CD_COEF_WORD"}
    for name in objects + [name for name, params in functions.items() if params == ["v"]]:
        if name not in known:
            problems.append(f"SVL_{name} is in no register of this check")
    for name, params in functions.items():
        if params != ["v"] and name not in handled:
            problems.append(f"SVL_{name}({', '.join(params)}) is not judged by this check")

    # Read-side macros against the field layout of their register
    for name, (lsb, width) in READ_FIELDS.items():
        got = reader_mask(table, name)
        if got != span(lsb, width):
            problems.append(f"SVL_{name} reads bits 0x{got:08X}, the register map has 0x{span(lsb, width):08X}")
    for name, fields in READ_POL_FIELDS.items():
        for pol, (lsb, width) in enumerate(fields):
            got = reader_mask(table, f"{name}_{pol}")
            if got != span(lsb, width):
                problems.append(f"SVL_{name}(w, {pol}) reads bits 0x{got:08X}, the map has 0x{span(lsb, width):08X}")
    for name, want in READ_FLAGS.items():
        if table.get(name) != want:
            problems.append(f"SVL_{name} is {table.get(name)}, the register map has {want}")
    if (table["CD_COEF_WORD_RE"], table["CD_COEF_WORD_IM"]) != (span(16, 16), span(0, 16)):
        problems.append("SVL_CD_COEF_WORD does not put the real part in 31:16 and the imaginary part in 15:0")
    rw, _ = regs.reset_values(p)
    for register, fields in FIELDS.items():
        mask = rw[getattr(regs, register)][1]
        union = 0
        for name in fields:
            bits = table[name]
            if union & bits:
                problems.append(f"SVL_{name} overlaps another field of {register}")
            union |= bits
        if union != mask:
            problems.append(f"the header fields of {register} cover 0x{union:08X}, its writable bits are 0x{mask:08X}")
    fd_rw = regs.fd_reset_values(p)
    for register, fields in FD_FIELDS.items():
        mask = fd_rw[getattr(regs, register)][1]
        union = 0
        for name in fields:
            if union & table[name]:
                problems.append(f"SVL_{name} overlaps another field of {register}")
            union |= table[name]
        if union != mask:
            problems.append(f"the header fields of {register} cover 0x{union:08X}, its writable bits are 0x{mask:08X}")
    return table, problems


# TEST
@cocotb.test()
async def test_regs_header(dut):
    """sw/svl_regs.h against the register document's map, and its field macros written to and read from the RTL."""
    p = top_p(dut)
    table, problems = header_against_map(p)
    assert not problems, "header against the register map:\n  " + "\n  ".join(problems)
    n = regs.frame_len(p)
    rw, _ = regs.reset_values(p)
    problems = []

    # The RTL keeps exactly the bits of each field macro
    env = TopEnv(dut, p)
    await env.start()
    assert await env.read(table["ID"]) == table["ID_VALUE"], "ID does not read SVL_ID_VALUE"
    build = await env.read(table["BUILD"])
    fields = [(build & reader_mask(table, name)) >> READ_FIELDS[name][0] for name in ("BUILD_P", "BUILD_N")]
    assert fields == [p, n], f"BUILD 0x{build:08X} reads P = {fields[0]} and N = {fields[1]} through the header"
    fd_build = bool(build & table["BUILD_EQ_FD"])
    for register, fields in FIELDS.items():
        address = table[register]
        for name in fields:
            await env.write(address, 0)
            await env.write(address, table[name])
            got = await env.read(address)
            if got != table[name]:
                problems.append(f"{register} keeps 0x{got:08X} of SVL_{name} = 0x{table[name]:08X}")
        await env.write(address, rw[getattr(regs, register)][0])

    # The FDEQ fields in an FD build, and in a 15-tap build registers that read zero and refuse writes
    fd_rw = regs.fd_reset_values(p)
    for register, fields in FD_FIELDS.items():
        address = table[register]
        for name in fields:
            if fd_build:
                await env.write(address, 0)
                await env.write(address, table[name])
                got = await env.read(address)
                want = FD_LIMITED.get(name, table[name] | (FD_U_FLOOR if register == "FDEQ_CTRL" else 0))
            else:
                await env.write(address, table[name], error=True)
                got = await env.read(address)
                want = 0
            if got != want:
                problems.append(f"{register} reads 0x{got:08X} after SVL_{name} = 0x{table[name]:08X}, not 0x{want:08X}")
        if fd_build:
            await env.write(address, fd_rw[getattr(regs, register)][0])
    await env.write(table["MODE"], table["MODE_16QAM"])
    if await env.read(table["MODE"]) != table["MODE_16QAM"]:
        problems.append("MODE does not keep SVL_MODE_16QAM")
    assert not problems, "header fields on the RTL:\n  " + "\n  ".join(problems)
