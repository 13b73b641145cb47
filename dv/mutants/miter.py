#!/usr/bin/env python3
"""Miter proofs of surviving mutants with SymbiYosys.

The miter holds the unmutated module as u_gold and the mutated copy as u_mutant,
with the same inputs, and asserts equal outputs from reset. Its induction is
closed by register correspondence: every register of the module is asserted
equal in both copies, except the registers that the row names as free, for which
formal/mutants/<module>_invariants.svh states conditional invariants. The miter's
ports and the correspondence list are written here from the module's flattened
netlist, so they follow the RTL without edits.
"""
import json
import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FORMAL = ROOT / "formal" / "mutants"
TASKS = ("run", "reset")
RESET_FREE = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce"}


def unit_sources(path):
    """Packages and sources of the mutated module's unit, in the order of its sources.f.

    Packages of other units that the unit imports come before the unit's own files.
    """
    unit = (ROOT / path).parent
    files = ["rtl/svl_pkg.sv"]
    for word in (ROOT / "rtl/common/sources.f").read_text().split():
        if word.endswith(".sv") and "/macros/" not in word:
            files.append(word)
    own = [w for w in (unit / "sources.f").read_text().split() if w.endswith(".sv")]
    imported = set()
    for name in own:
        imported.update(re.findall(r"\bimport\s+(\w+)::", (ROOT / name).read_text()))
    for package in sorted(imported):
        found = sorted(ROOT.glob(f"rtl/*/{package}.sv"))
        if found:
            rel = str(found[0].relative_to(ROOT))
            if rel not in files and rel not in own:
                files.append(rel)
    return files + own


def enum_ports(top):
    """Input ports of module top declared with an enum type, mapped to the qualified type."""
    source = next(ROOT.glob(f"rtl/*/{top}.sv")).read_text()
    typedefs = {}
    for package in ROOT.glob("rtl/**/*_pkg.sv"):
        for name in re.findall(r"typedef\s+enum\b[^;{]*\{[^}]*\}\s*(\w+)\s*;", package.read_text()):
            typedefs[name] = f"{package.stem}::{name}"
    ports = {}
    for kind, port in re.findall(r"^\s*input\s+(?:\w+::)?(\w+)\s+(?:\[[^\]]*\]\s*)*(\w+)\s*,?\s*(?://.*)?$",
                                 source, re.MULTILINE):
        if kind in typedefs:
            ports[port] = typedefs[kind]
    return ports


def registers(netlist, top, free):
    """(name, width, register bits, bits without reset) of every name that registers drive.

    Free registers and every name that shares a bit with them are left out.
    """
    module = json.loads(Path(netlist).read_text())["modules"][top]
    kind = {}
    for cell in module["cells"].values():
        if "dff" in cell["type"]:
            for bit in cell["connections"]["Q"]:
                kind[bit] = cell["type"]
    names = {n: v["bits"] for n, v in module["netnames"].items() if not v.get("hide_name")}
    patterns = [re.compile(re.escape(f).replace(r"\*", r"[^.]*") + r"$") for f in free]
    free_bits = set()
    for name, bits in names.items():
        if any(p.match(name) for p in patterns):
            free_bits.update(b for b in bits if b in kind)
    # Names that registers drive alone come first, and every register bit is
    # compared once, under the first name that holds it.
    order = sorted((n for n in names if "$" not in n),
                   key=lambda n: (not all(b in kind for b in names[n] if isinstance(b, int)), n))
    result = []
    covered = set(free_bits)
    for name in order:
        bits = names[name]
        if free_bits.intersection(bits):
            continue
        fresh = [i for i, b in enumerate(bits) if b in kind and b not in covered]
        if not fresh:
            continue
        covered.update(bits[i] for i in fresh)
        mask = sum(1 << i for i in fresh)
        unreset = sum(1 << i for i in fresh if kind[bits[i]] in RESET_FREE)
        result.append((name, len(bits), mask, unreset))
    return result


def runs(mask):
    """(msb, lsb) of every run of set bits in mask."""
    result = []
    bit = 0
    while mask >> bit:
        if mask >> bit & 1:
            top = bit
            while mask >> (top + 1) & 1:
                top += 1
            result.append((top, bit))
            bit = top + 1
        else:
            bit += 1
    return result


def write_correspondence(path, regs):
    # Slices rather than masks, so that the solver can substitute each equality.
    lines = ["// Register correspondence, written by dv/mutants/miter.py"]
    for k, (name, width, _, _) in enumerate(regs):
        lines += [f"logic [{width - 1}:0] gold_reg_{k}, mutant_reg_{k};",
                  f"assign gold_reg_{k} = u_gold.{name};",
                  f"assign mutant_reg_{k} = u_mutant.{name};"]
    lines += ["", "always_comb begin", "  if (first) begin"]
    for k, (_, width, _, unreset) in enumerate(regs):
        for msb, lsb in runs(unreset):
            lines += [f"    assume (gold_reg_{k}[{msb}:{lsb}] == mutant_reg_{k}[{msb}:{lsb}]);"]
    lines += ["  end"]
    for k, (_, width, mask, _) in enumerate(regs):
        for msb, lsb in runs(mask):
            lines += [f"  assert (gold_reg_{k}[{msb}:{lsb}] == mutant_reg_{k}[{msb}:{lsb}]);"]
    lines += ["end", ""]
    Path(path).write_text("\n".join(lines))


# Both copies start in reset, and a register without a reset powers up with the
# same value in both, because the mutation does not touch it. With held_i low
# (run task) the reset is then released for good, and with held_i high (reset
# task) it stays asserted. A cycle in reset shows every reset register at its
# reset value, so a trace that mixes the two only passes through states that one
# of the tasks checks. A constant reset within each task keeps the induction fast.
START = """  logic first;

  svl_initstate u_initstate (.init_o(first));

  always_comb begin
    if (held_i) begin
      assume (!rst_ni);
    end else begin
      assume (first != rst_ni);
    end
  end
"""


def write_miter(path, netlist, top, param):
    """The miter of top and top_mutant, with the ports of the flattened netlist."""
    ports = json.loads(Path(netlist).read_text())["modules"][top]["ports"]
    inputs = [n for n, p in ports.items() if p["direction"] == "input"]
    outputs = [n for n, p in ports.items() if p["direction"] == "output"]
    params = [p.split("=") for p in param.split()]
    passed_on = "#(" + ", ".join(f".{k}({k})" for k, _ in params) + ") " if params else ""

    def vector(name):
        width = len(ports[name]["bits"])
        return f"logic [{width - 1}:0]" if width > 1 else "logic"

    # An enum port takes its value by a cast, because the miter's inputs are plain vectors.
    enums = enum_ports(top)

    def driven(name):
        return f"{enums[name]}'({name})" if name in enums else name

    def instance(module, name, prefix):
        connections = [f".{n}({driven(n)})" for n in inputs] + [f".{n}({prefix}_{n})" for n in outputs]
        return [f"  {module} {passed_on}{name} ("] + [f"      {c}," for c in connections[:-1]] + \
            [f"      {connections[-1]}", "  );", ""]

    lines = [f"// Miter of {top} against a mutated copy of it, written by dv/mutants/miter.py"]
    if params:
        lines += [f"module {top}_miter #("]
        lines += [f"    parameter int {k} = {v}," for k, v in params]
        lines[-1] = lines[-1].rstrip(",")
        lines += [") ("]
    else:
        lines += [f"module {top}_miter ("]
    lines += ["    input logic held_i,  // tied off by the task"]
    lines += [f"    input {vector(n)} {n}," for n in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    lines += [f"  {vector(n)} gold_{n}, mutant_{n};" for n in outputs] + [""]
    lines += instance(top, "u_gold", "gold") + instance(f"{top}_mutant", "u_mutant", "mutant")
    lines += ["  // START", START, "  // OUTPUTS", "  always_comb begin"]
    lines += [f"    assert (gold_{n} == mutant_{n});" for n in outputs]
    lines += ["  end", "", "  // REGISTERS", '  `include "correspondence.svh"',
              f'  `include "{top}_invariants.svh"', "", "endmodule", ""]
    Path(path).write_text("\n".join(lines))


def yosys(script, log):
    proc = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    log.write_text(proc.stdout + proc.stderr)
    return proc.returncode == 0


def prove(folder, row, mutated, top, param, free, log):
    """Build and run the miter of one row in folder; True when sby proves it."""
    folder.mkdir(parents=True, exist_ok=True)
    include = ROOT / "rtl" / "common"
    sources = " ".join(str(ROOT / f) for f in unit_sources(row["path"]))
    read = f"read_slang -D SYNTHESIS -I {include} -I {folder} -I {FORMAL}"

    # Correspondence from the unmutated module
    netlist = folder / "gold.json"
    if not yosys(f"{read} {sources} --top {top} -G {param}; prep -top {top}; write_json {netlist}", log):
        return False
    write_correspondence(folder / "correspondence.svh", registers(netlist, top, free))
    write_miter(folder / f"{top}_miter.sv", netlist, top, param)

    # One elaboration of the miter serves both tasks
    mutant = folder / f"{top}_mutant.sv"
    mutant.write_text(re.sub(rf"^module {top}\b", f"module {top}_mutant", mutated, count=1, flags=re.M))
    if not yosys(f"read_verilog -formal {FORMAL / 'svl_initstate.v'}; "
                 f"{read} --extern-modules {sources} {mutant} {folder / f'{top}_miter.sv'} "
                 f"--top {top}_miter -G {param}; prep -top {top}_miter; write_rtlil {folder / 'miter.il'}", log):
        return False

    template = (FORMAL / "miter.sby").read_text()
    (folder / "miter.sby").write_text(template.replace("@TOP@", top).replace("@DESIGN@", str(folder / "miter.il")))
    proc = subprocess.run(["sby", "-f", "miter.sby"], cwd=folder, capture_output=True, text=True)
    log.write_text(proc.stdout + proc.stderr)
    return proc.returncode == 0 and all(passed(folder / f"miter_{task}") for task in TASKS)


def passed(task):
    """True when the task passed and its induction closed with one step.

    The two tasks cover a trace that mixes reset and run cycles only if every
    induction step assumes a single earlier cycle.
    """
    status = task / "status"
    if not status.exists() or not status.read_text().startswith("PASS"):
        return False
    log = (task / "logfile.txt").read_text()
    return "Temporal induction successful" in log and log.count("Trying induction in step") == 2
