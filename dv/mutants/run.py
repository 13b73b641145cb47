#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/table.tsv to a copy of the tree and run its test.

A mutant is killed when its test ran and failed (a failed check, an assertion or
the testbench's cycle watchdog). A copy that does not build, or a run that hits
the wall-clock limit, is reported as such and never counts as a kill. A row
listed in killers.tsv runs only those tests of its module. A row proved
equivalent by make mutants-equiv is not simulated, because no test can kill it.
"""
import argparse
import os
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
KNOWN = ROOT / "dv" / "known_failures.txt"
LINKED = ["dv", "tools", "lint", "Makefile"]


def rows():
    for line in TABLE.read_text().splitlines():
        if line and not line.startswith("#"):
            ident, path, number, kind, op, old, new, test = line.split("\t")
            yield dict(id=ident, path=path, line=int(number), kind=kind, op=op,
                       old=old, new=new, test=test)


def apply(row, text):
    """The file text with the row's fault applied, or None when its line is gone."""
    lines = text.splitlines(keepends=True)
    # A line that moved keeps its row: the text is found again if it is unique.
    index = row["line"] - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    current = lines[index]
    indent = current[:len(current) - len(current.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def listed(name):
    """First column to the rest of each row of a tab-separated list."""
    entries = {}
    for line in (ROOT / "dv" / "mutants" / name).read_text().splitlines():
        if line and not line.startswith("#"):
            fields = line.split("\t")
            entries[fields[0]] = fields[1:]
    return entries


def ran_tests(results):
    try:
        cases = ET.parse(results).getroot().findall(".//testcase")
    except (OSError, ET.ParseError):
        return 0
    return sum(case.find("skipped") is None for case in cases)


def run(row, work, limit, seed, tests):
    copy = work / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    for name in LINKED:
        (copy / name).symlink_to(ROOT / name)
    target = copy / row["path"]
    mutated = apply(row, target.read_text())
    if mutated is None:
        return "line gone"
    target.write_text(mutated)
    env = dict(os.environ)
    env.pop("COCOTB_TEST_FILTER", None)
    if tests:
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(tests) + ")$"
    try:
        proc = subprocess.run(["make", "-C", str(copy), f"sim-{row['test']}",
                               "BUILD=build", f"SEED={seed}"],
                              capture_output=True, text=True, timeout=limit, env=env)
    except subprocess.TimeoutExpired:
        return "timeout"
    results = copy / "build" / "sim" / row["test"] / "results.xml"
    if ran_tests(results) == 0:
        return "no build"
    return "survived" if proc.returncode == 0 else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", nargs="*", help="run only rows caught by these tests")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--limit", type=int, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    work = Path(args.work)
    selected = [r for r in rows() if (not args.tests or r["test"] in args.tests)
                and (not args.ids or r["id"] in args.ids)]
    if not selected:
        print("mutants: no row selected")
        return 1
    waived = listed("waivers.tsv")
    proved = listed("equivalent.tsv")
    killers = {ident: fields[0].split() for ident, fields in listed("killers.tsv").items()}
    known = set()
    for entry in KNOWN.read_text().splitlines():
        entry = entry.split("#", 1)[0].split()
        if entry and entry[0].startswith("mutant:"):
            known.add(entry[0][len("mutant:"):])

    simulated = [r for r in selected if r["id"] not in proved]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcome = dict(zip((r["id"] for r in simulated),
                           pool.map(lambda r: run(r, work, args.limit, args.seed, killers.get(r["id"])),
                                    simulated)))
    killed = failed = 0
    for row in selected:
        result = outcome.get(row["id"], "not simulated")
        note = ""
        if result == "killed":
            killed += 1
        elif result == "not simulated":
            killed += 1
            note = " (proved equivalent, make mutants-equiv)"
        elif result == "survived" and row["id"] in waived:
            killed += 1
            note = " (waived)"
        elif result == "survived" and row["id"] in known:
            note = " (known survivor, dv/known_failures.txt)"
        else:
            failed += 1
        print(f"{row['id']} {row['path']}:{row['line']} {row['op']} -> {result}{note}")
    print(f"mutants: {killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
