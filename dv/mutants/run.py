#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/table.tsv to a copy of the tree and run its test.

A mutant is killed when its test ran and failed (a failed check, an assertion or
the testbench's cycle watchdog). A copy that does not build, or a run that hits
the wall-clock limit, is reported as such and never counts as a kill.
"""
import argparse
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
LINKED = ["dv", "tools", "lint", "Makefile"]


def rows():
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            ident, path, number, kind, op, old, new, test = line.split("\t")
            yield dict(id=ident, path=path, line=int(number), kind=kind, op=op,
                       old=old, new=new, test=test)


def ran_tests(results):
    try:
        return len(ET.parse(results).getroot().findall(".//testcase"))
    except (OSError, ET.ParseError):
        return 0


def run(row, work, limit, seed):
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    for name in LINKED:
        (copy / name).symlink_to(ROOT / name)
    target = copy / row["path"]
    lines = target.read_text().splitlines(keepends=True)
    # A line that moved keeps its row: the text is found again if it is unique.
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    current = lines[index]
    indent = current[:len(current) - len(current.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    try:
        proc = subprocess.run(["make", "-C", str(copy), f"sim-poppy-{row['test']}",
                               "BUILD=build", f"SEED={seed}"],
                              capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return "timeout"
    results = copy / "build" / "poppy" / row["test"] / "results.xml"
    if ran_tests(results) == 0:
        return "no build"
    return "survived" if proc.returncode == 0 else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="*", help="run only rows caught by these tests")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--seed", default="1")
    args = parser.parse_args()

    work = Path(args.work)
    selected = [r for r in rows() if (not args.tests or r["test"] in args.tests)
                and (not args.ids or r["id"] in args.ids)]
    if not selected:
        print("mutants: no row selected")
        return 1
    outcome = {}
    for row in selected:
        outcome[row["id"]] = run(row, work, args.limit, args.seed)
        print(f"{row['id']} {row['path']}:{row['line']} {row['op']} -> {outcome[row['id']]}",
              flush=True)
    killed = sum(1 for v in outcome.values() if v == "killed")
    other = len(outcome) - killed
    print(f"mutants: {killed} passed, {other} failed")
    return 0 if other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
