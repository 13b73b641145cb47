#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the RTL from reset, one module at a time.

dv/mutants/equivalent.tsv names each row with the module, the parameter and the
checker: the equivalence checker through the make target equiv-run, eqy, or a
miter proved by induction in SymbiYosys (miter.py). Only a proof counts: a
difference, an undecided search or a run that fails leaves the row unproved.
"""
import argparse
import resource
import shutil
import subprocess
import sys
from pathlib import Path

import miter
from run import ROOT, apply, rows

LIST = ROOT / "dv" / "mutants" / "equivalent.tsv"
VERDICTS = {0: "equivalent", 1: "differs"}

# Rows that the equivalence checker could not decide are proved with eqy, on the
# mutated module alone.
EQY = """[gold]
read_slang -D SYNTHESIS -I src src/rtl__svl_pkg.sv {packages} gold.sv --top {top} -G {param}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I src src/rtl__svl_pkg.sv {packages} gate.sv --top {top} -G {param}
prep -top {top}
memory_map
opt_clean

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
"""


def prove_with_eqy(folder, row, top, param):
    """Prove one row with eqy in folder/in; True when eqy passes."""
    work = folder / "in"
    shutil.copy(ROOT / row["path"], work / "gold.sv")
    shutil.copy(next((work / "gate").iterdir()), work / "gate.sv")
    unit = Path(row["path"]).parent
    packages = [f"src/{f.replace('/', '__')}" for f in (ROOT / unit / "sources.f").read_text().split()
                if f.endswith("_pkg.sv")]
    (work / "check.eqy").write_text(EQY.format(packages=" ".join(packages), top=top, param=param))
    proc = subprocess.run(["eqy", "-f", "check.eqy"], cwd=work, capture_output=True, text=True)
    return proc.returncode == 0


def design_files():
    """Every file of rtl/svl.f in order, with the include folder."""
    files = []

    def expand(listing):
        for word in listing.read_text().split():
            if word == "-f" or word.startswith("+incdir+"):
                continue
            if word.endswith(".f"):
                expand(ROOT / word)
            else:
                files.append(word)

    expand(ROOT / "rtl" / "svl.f")
    return files


def prepare(folder, row):
    """Copy the sources into folder/in and write the gold and gate file lists."""
    source_dir = folder / "in" / "src"
    gate_dir = folder / "in" / "gate"
    source_dir.mkdir(parents=True)
    gate_dir.mkdir()
    shutil.copy(ROOT / "rtl" / "common" / "svl_assert.svh", source_dir)
    original = (ROOT / row["path"]).read_text()
    mutated = apply(row, original)
    if mutated is None:
        return False
    gold, gate = ["+incdir+in/src"], ["+incdir+in/src"]
    for name in design_files():
        copy = Path(name.replace("/", "__"))
        shutil.copy(ROOT / name, source_dir / copy)
        gold.append(f"in/src/{copy}")
        if name == row["path"]:
            (gate_dir / copy).write_text(mutated)
            gate.append(f"in/gate/{copy}")
        else:
            gate.append(f"in/src/{copy}")
    (folder / "in" / "gold.f").write_text("\n".join(gold) + "\n")
    (folder / "in" / "gate.f").write_text("\n".join(gate) + "\n")
    return True


def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", nargs="?", default=str(ROOT / "build" / "mutants-equiv"))
    parser.add_argument("--ids", nargs="*", help="check only these rows")
    args = parser.parse_args()

    table = {r["id"]: r for r in rows()}
    failed = checked = 0
    for line in LIST.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        ident, top, param, reset, checker, free = (line.split("\t") + ["rst_ni", "-", ""])[:6]
        if args.ids and ident not in args.ids:
            continue
        checked += 1
        param = "" if param == "-" else param
        row = table[ident]
        start = cpu_seconds()
        folder = Path(args.work).resolve() / ident
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
        mutated = apply(row, (ROOT / row["path"]).read_text())
        if mutated is None or (checker != "miter" and not prepare(folder, row)):
            print(f"{ident}: line gone")
            failed += 1
            continue
        if checker == "miter":
            proved = miter.prove(folder / "miter", row, mutated, top, param, free.split(), folder / "miter.log")
            verdict = "equivalent (miter, induction)" if proved else "not proved (miter)"
            failed += not proved
            print(f"{ident} {row['path']}:{row['line']} {top} {param}: {verdict}, {cpu_seconds() - start:.0f} s CPU")
            continue
        if checker == "eqy":
            verdict = "equivalent (eqy)" if prove_with_eqy(folder, row, top, param) else "not proved (eqy)"
            failed += not verdict.startswith("equivalent")
            print(f"{ident} {row['path']}:{row['line']} {top} {param}: {verdict}, {cpu_seconds() - start:.0f} s CPU")
            continue
        proc = subprocess.run(["make", "-s", "-C", str(ROOT), "equiv-run", f"EQUIV_DIR={folder}",
                               f"EQUIV_TOP={top}", f"EQUIV_PARAM={param}",
                               f"EQUIV_RESET={'' if reset == '-' else reset}"],
                              capture_output=True, text=True)
        code = (folder / "exit.txt").read_text().strip() if (folder / "exit.txt").exists() else ""
        verdict = VERDICTS.get(int(code), "undecided") if code else "not run"
        if proc.returncode != 0 and verdict == "equivalent":
            verdict = "not run"
        failed += verdict != "equivalent"
        print(f"{ident} {row['path']}:{row['line']} {top} {param}: {verdict}, {cpu_seconds() - start:.0f} s CPU")
    if not checked:
        print("mutant equivalence proofs: no row selected")
        return 1
    print(f"mutant equivalence proofs: {'pass' if failed == 0 else 'FAIL'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
