#!/usr/bin/env python3
"""Prove two gate netlists of one module equal with Yosys and ABC's dsec."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

EQUIVALENT = 0
DIFFERENT = 1
UNDECIDED = 2

# Cells without logic, dropped before the netlists are compared
PHYSICAL_CELLS = ("TAPCELL*", "FILLER*", "DECAP*")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="module of both netlists")
    parser.add_argument("--gold", required=True, type=Path, help="reference netlist")
    parser.add_argument("--gate", required=True, type=Path, help="netlist under check")
    parser.add_argument("--lib", action="append", required=True, help="Liberty file of the cells")
    parser.add_argument("--work", required=True, type=Path, help="folder for the AIGER files and logs")
    parser.add_argument("--timeout", type=int, default=1800, help="wall budget of the proof, seconds")
    parser.add_argument("--depth", type=int, default=4, help="induction depth of dsec")
    return parser.parse_args()


def yosys_script(args, netlist, aiger):
    lines = [f"read_liberty -ignore_miss_func {lib}" for lib in args.lib]
    lines += [
        f"read_verilog {netlist.resolve()}",
        f"hierarchy -check -top {args.top}",
        "delete " + " ".join(f"t:{cell}" for cell in PHYSICAL_CELLS),
        "flatten",
        "proc",
        "opt_clean -purge",
        # Any cell left unflattened has no logic model, and the check must stop there.
        "select -assert-none t:* t:$* %d",
        "async2sync",
        "setundef -undriven -init -zero",
        "dffunmap",
        "aigmap",
        "opt_clean -purge",
        "stat",
        f"write_aiger -zinit -symbols {aiger.resolve()}",
    ]
    return "\n".join(lines) + "\n"


def run(command, log, timeout=None):
    env = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=env,
                              timeout=timeout).returncode


def write_aiger(args, name, netlist):
    script = args.work / f"{name}.ys"
    aiger = args.work / f"{name}.aig"
    script.write_text(yosys_script(args, netlist, aiger))
    status = run(["yosys", "-q", "-l", str(args.work / f"{name}_yosys.log"), "-s", str(script)],
                 args.work / f"{name}_yosys.out")
    if status != 0 or not aiger.exists():
        print(f"{name}: netlist not read (yosys exit {status}), see {args.work}/{name}_yosys.log")
        return None
    return aiger


def main():
    args = parse_args()
    args.work.mkdir(parents=True, exist_ok=True)
    for netlist in (args.gold, args.gate):
        if not netlist.is_file():
            print(f"missing netlist {netlist}")
            return UNDECIDED

    start = time.time()
    gold = write_aiger(args, "gold", args.gold)
    gate = write_aiger(args, "gate", args.gate)
    if gold is None or gate is None:
        return UNDECIDED

    log = args.work / "dsec.log"
    command = f"read_aiger {gold}; print_stats; read_aiger {gate}; print_stats; dsec -v -F {args.depth} {gold} {gate}"
    try:
        status = run(["yosys-abc", "-c", command], log, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        print(f"{args.top}: no answer within {args.timeout} s")
        return UNDECIDED
    text = log.read_text()
    elapsed = time.time() - start

    # Only the closing line of dsec counts, and anything else is undecided.
    if status == 0 and re.search(r"^Networks are equivalent", text, re.M):
        verdict, code = "equivalent", EQUIVALENT
    elif re.search(r"^Networks are NOT EQUIVALENT", text, re.M):
        verdict, code = "not equivalent", DIFFERENT
    else:
        verdict, code = "no answer", UNDECIDED
    print(f"{args.top}: {verdict} ({elapsed:.0f} s), log {log}")
    return code


if __name__ == "__main__":
    sys.exit(main())
