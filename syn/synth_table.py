#!/usr/bin/env python3
"""Add up the bottom-up synthesis runs of syn/hierarchy.tsv into one table per unit."""
import argparse
import re
import sys
from pathlib import Path

FIELDS = ["module", "parameters", "cells", "registers", "macros", "area", "report_slack",
          "estimate_slack", "startpoint", "endpoint", "cpu", "memory"]


def plan_rows(plan, build):
    for line in Path(plan).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        size, run, module, params, count, boxes = fields[:6]
        period = fields[6] if len(fields) > 6 and fields[6] != "-" else None
        if size == str(build):
            yield dict(run=run, module=module, params=params, count=int(count), period=period)


def summary(folder):
    path = folder / "summary.tsv"
    if not path.exists():
        return None
    values = dict(zip(FIELDS, path.read_text().rstrip("\n").split("\t")))
    for name in ("cells", "registers", "macros"):
        values[name] = int(values[name])
    values["area"] = float(values["area"])
    for name in ("report_slack", "estimate_slack"):
        values[name] = None if values[name] == "none" else float(values[name])
    return values


def pin_name(point):
    """A register's name without the cell and pin that synthesis appends."""
    return re.sub(r"\$_\w+_/\w+$", "", point)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--elsewhere", nargs="*", default=[],
                        help="units synthesized in another build, left out of the total")
    args = parser.parse_args()

    units = {}
    for row in plan_rows(args.plan, args.build):
        unit = row["run"].split(".")[0]
        units.setdefault(unit, []).append(row)
    unknown = sorted(set(args.elsewhere) - set(units))
    if unknown:
        parser.error(f"no unit {' '.join(unknown)} in the plan for P = {args.build}")

    header = f"{'unit':<11} {'form':<14} {'cells':>10} {'registers':>9} {'macros':>6} " \
             f"{'area um2':>11} {'report':>8} {'estimate':>8}  worst path"
    print(f"bottom-up synthesis, P = {args.build}")
    print(header)
    total = dict(cells=0, registers=0, macros=0, area=0.0)
    worst = None
    missing = []
    for unit, rows in units.items():
        form = "whole" if len(rows) == 1 else f"{len(rows) - 1} sub-modules"
        if unit in args.elsewhere:
            print(f"{unit:<11} {form:<14} run elsewhere, not in the total")
            continue
        sums = dict(cells=0, registers=0, macros=0, area=0.0)
        unit_worst = None
        absent = []
        for row in rows:
            result = summary(Path(args.runs) / row["run"])
            if result is None:
                absent.append(row["run"])
                continue
            for name in sums:
                sums[name] += row["count"] * result[name]
            slack = result["report_slack"]
            if slack is not None and (unit_worst is None or slack < unit_worst[0]):
                path = f"{row['run']}: {pin_name(result['startpoint'])} -> {pin_name(result['endpoint'])}"
                unit_worst = (slack, result["estimate_slack"], path)
        if absent:
            missing += absent
            print(f"{unit:<11} {form:<14} not run: {' '.join(absent)}")
            continue
        for name in total:
            total[name] += sums[name]
        if unit_worst and (worst is None or unit_worst[0] < worst[0]):
            worst = unit_worst
        report, estimate, path = unit_worst if unit_worst else (None, None, "no timed path")
        print(f"{unit:<11} {form:<14} {sums['cells']:>10,} {sums['registers']:>9,} {sums['macros']:>6} "
              f"{sums['area']:>11,.1f} {report:>8.1f} {estimate if estimate is not None else 0:>8.1f}  {path}")
    periods = sorted({(row["run"].split(".")[0], row["period"]) for rows in units.values() for row in rows
                      if row["period"]})
    for unit, period in periods:
        print(f"{unit} built for {period} ps, timed at the clock")
    if args.elsewhere:
        print(f"the total leaves out: {' '.join(args.elsewhere)}")
    label = "partial" if missing else "total"
    print(f"{label:<11} {'':<14} {total['cells']:>10,} {total['registers']:>9,} {total['macros']:>6} "
          f"{total['area']:>11,.1f} {worst[0] if worst else 0:>8.1f}")
    if missing:
        print(f"missing runs: {' '.join(missing)}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
