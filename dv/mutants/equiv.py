#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the RTL with eqy, one unit module at a time.

dv/mutants/equivalent.tsv names each row with the module and parameter to check.
"""
import subprocess
import sys
from pathlib import Path

from run import ROOT, apply, rows

LIST = ROOT / "dv" / "mutants" / "equivalent.tsv"

EQY = """[gold]
read_slang -D SYNTHESIS -I . {sources} gold.sv --top {top} -G {param}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -I . {sources} gate.sv --top {top} -G {param}
prep -top {top}
memory_map
opt_clean

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
"""


def unit_sources(path):
    """Package, common header and the unit's own packages ahead of the mutated file."""
    unit = Path(path).parent
    listed = (ROOT / unit / "sources.f").read_text().split()
    return [ROOT / "rtl" / "svl_pkg.sv"] + [ROOT / f for f in listed if f.endswith("_pkg.sv")]


def main(work):
    table = {r["id"]: r for r in rows()}
    failed = 0
    for line in LIST.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        ident, top, param = line.split("\t")[:3]
        row = table[ident]
        folder = Path(work) / ident
        subprocess.run(["rm", "-rf", str(folder)], check=True)
        folder.mkdir(parents=True)
        sources = unit_sources(row["path"])
        for source in sources + [ROOT / "rtl" / "common" / "svl_assert.svh"]:
            (folder / source.name).write_text(source.read_text())
        original = (ROOT / row["path"]).read_text()
        (folder / "gold.sv").write_text(original)
        mutated = apply(row, original)
        if mutated is None:
            print(f"{ident}: line gone")
            failed += 1
            continue
        (folder / "gate.sv").write_text(mutated)
        (folder / "check.eqy").write_text(EQY.format(
            sources=" ".join(s.name for s in sources), top=top, param=param))
        proc = subprocess.run(["eqy", "-f", "check.eqy"], cwd=folder, capture_output=True, text=True)
        verdict = "equivalent" if proc.returncode == 0 else "not proved"
        failed += proc.returncode != 0
        print(f"{ident} {row['path']}:{row['line']} {top} {param}: {verdict}")
    print(f"mutant equivalence proofs: {'pass' if failed == 0 else 'FAIL'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else str(ROOT / "build" / "mutants-equiv")))
