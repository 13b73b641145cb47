#!/usr/bin/env python3
"""Draw the RTL mutants: lines picked with shuf, one fault each from a fixed list.

Writes dv/mutants/table.tsv. Half of the lines come from control logic and half
from the datapath. Rows already in the table are kept, new draws only add rows.
With --unit, the new rows come from that one unit folder, for a unit whose own
tests have just passed.
"""
import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
RETIRED = ROOT / "dv" / "mutants" / "retired.tsv"
SEED = "serval-dsp mutants"

# Unit folder -> the test that must catch a fault in it.
UNIT_TEST = {
    "fe": "fe", "cd": "cd", "timing": "timing", "eq": "eq", "foe": "foe",
    "cpr": "cpr", "pilot": "pilot", "demap": "demap", "regs": "regs", "mon": "regs",
    "fdeq": "fdeq",
}

# Fault operators, in a fixed order: (name, pattern, replacement).
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r" \+ ", " - "),
    ("minus-to-plus", r" - ", " + "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("arith-to-logic", r">>>", ">>"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("fill-zero-to-one", r"'0\b", "'1"),
]

CONTROL = re.compile(r"valid|state|count|cnt|epoch|_en\b|lock|restart|ready|pending|skip|"
                     r"fill|wr_|rd_|sel|bank|first|hold|mode|irq|commit|phase_q|search|"
                     r"run|done|busy|load|clear|start|stop")
ASSERTION = re.compile(r"^\s*(`SVL_|assert\b|assume\b|cover\b|\w+\s*:\s*(assert|assume|cover)\b)")
SKIP = re.compile(r"^\s*(//|`|logic\b|localparam\b|parameter\b|typedef\b|input\b|output\b|"
                  r"import\b|module\b|end|begin|function\b|return\b|case\b|default\b|"
                  r"\)|assert|cover|initial\b|genvar\b|for\b)")


def candidates(folder=None):
    rows = []
    for path in sorted((ROOT / "rtl").glob("*/*.sv")):
        unit = path.parent.name
        if unit not in UNIT_TEST or path.name.endswith("_pkg.sv"):
            continue
        if folder is not None and path.parent != folder:
            continue
        depth = 0
        for number, text in enumerate(path.read_text().splitlines(), 1):
            # An assertion that spans lines is skipped to its closing parenthesis, because a
            # fault in its property changes no logic.
            inside = depth > 0
            if inside or ASSERTION.match(text):
                depth = max(depth + text.count("(") - text.count(")"), 0)
            if inside or SKIP.match(text) or "SVL_" in text or "=" not in text or "|->" in text:
                continue
            if not any(re.search(p, text) for _, p, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            rows.append(f"{path.relative_to(ROOT)}\t{number}\t{kind}")
    return rows


def shuf(lines, count):
    source = subprocess.run(["bash", "-c", f"yes '{SEED}' | head -c 65536"],
                            capture_output=True, check=True).stdout
    seed_file = ROOT / "build" / "mutant-seed"
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True,
                         check=True).stdout
    return [line for line in out.splitlines() if line]


def main(total, folder=None, count=None):
    existing = []
    if TABLE.exists():
        existing = [line for line in TABLE.read_text().splitlines()
                    if line and not line.startswith("#")]
    taken = {tuple(line.split("\t")[1:3]) for line in existing}
    pool = [c for c in candidates(folder) if tuple(c.split("\t")[:2]) not in taken]
    want = max(count if folder is not None else total - len(existing), 0)
    picked = []
    for kind in ("control", "data"):
        lines = [c for c in pool if c.endswith("\t" + kind)]
        if want:
            picked += shuf(lines, (want + (kind == "control")) // 2)
    chooser = random.Random(SEED)
    rows = []
    # Ids of retired rows are never reused.
    retired = [line for line in RETIRED.read_text().splitlines()
               if line and not line.startswith("#")] if RETIRED.exists() else []
    first = max((int(line.split("\t")[0][1:]) for line in existing + retired), default=0) + 1
    for number, entry in enumerate(picked, first):
        path, line, kind = entry.split("\t")
        text = (ROOT / path).read_text().splitlines()[int(line) - 1]
        usable = [(n, p, r) for n, p, r in OPERATORS if re.search(p, text)]
        name, pattern, repl = chooser.choice(usable)
        old = re.search(pattern, text).group(0)
        new_text = re.sub(pattern, repl, text, count=1)
        unit = Path(path).parent.name
        rows.append("\t".join([f"M{number:02d}", path, line, kind, name, text.strip(),
                               new_text.strip(), UNIT_TEST[unit]]))
    header = ["# Deliberate test bugs: each row is one fault applied to a copy of the RTL.",
              "# Generated by dv/mutants/draw.py; later draws only add rows.",
              "# id\tfile\tline\tkind\toperator\told text\tnew text\ttest"]
    TABLE.write_text("\n".join(header + existing + rows) + "\n")
    return 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("total", nargs="?", type=int, default=30,
                        help="rows the table should hold after a draw across all units")
    parser.add_argument("--unit", help="unit folder to add rows from, for example rtl/fdeq")
    parser.add_argument("--count", type=int, default=10, help="rows to add with --unit")
    args = parser.parse_args()
    folder = None
    if args.unit:
        folder = (ROOT / args.unit).resolve()
        if folder.parent != ROOT / "rtl" or folder.name not in UNIT_TEST:
            parser.error(f"{args.unit}: not a unit folder with a test in UNIT_TEST")
    sys.exit(main(args.total, folder, args.count))
