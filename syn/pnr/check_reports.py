#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK = re.compile(r"^slack (\S+) (\S+) worst (\S+) total (\S+)$")
NETS = re.compile(r"^nets signal (\d+) unrouted (\d+)$")
CELLS = re.compile(r"^cells all (\d+) logic (\d+)$")
MACROS = re.compile(r"^macros all (\d+) timed (\d+)$")
SUPPLY = re.compile(r"^supply pins of macros all (\d+) connected (\d+)$")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.IGNORECASE)


def read_signoff(path):
    slacks = {}
    nets = cells = macros = supply = None
    for line in path.read_text().splitlines():
        if match := SLACK.match(line):
            corner, check, worst, total = match.groups()
            slacks[(corner, check)] = (float(worst), float(total))
        elif match := NETS.match(line):
            nets = tuple(int(value) for value in match.groups())
        elif match := CELLS.match(line):
            cells = tuple(int(value) for value in match.groups())
        elif match := MACROS.match(line):
            macros = tuple(int(value) for value in match.groups())
        elif match := SUPPLY.match(line):
            supply = tuple(int(value) for value in match.groups())
    return slacks, nets, cells, macros, supply


def count_drc(path):
    return sum(1 for line in path.read_text().splitlines() if DRC_ENTRY.match(line))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", required=True)
    parser.add_argument("reports", type=pathlib.Path)
    args = parser.parse_args()

    misses = []
    signoff = args.reports / "6_signoff.rpt"
    drc = args.reports / "5_route_drc.rpt"
    for path in (signoff, drc, args.reports / "6_finish.rpt"):
        if not path.is_file():
            misses.append(f"missing report {path.name}")
    if misses:
        print(f"{args.name}: FAIL, " + ", ".join(misses))
        return 1

    slacks, nets, cells, macros, supply = read_signoff(signoff)
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                misses.append(f"no {check} slack at {corner}")
            elif slacks[(corner, check)][0] < 0:
                misses.append(f"{check} slack {slacks[(corner, check)][0]:.1f} ps at {corner}")
    if nets is None:
        misses.append("no routing count")
    elif nets[1]:
        misses.append(f"{nets[1]} unrouted nets")
    if cells is None:
        misses.append("no cell count")
    if macros is None:
        misses.append("no macro count")
    elif macros[1] < macros[0]:
        misses.append(f"{macros[0] - macros[1]} macros without a timing model")
    if supply is None:
        misses.append("no supply pin count")
    elif supply[1] < supply[0]:
        misses.append(f"{supply[0] - supply[1]} of {supply[0]} macro supply pins off the grid")
    violations = count_drc(drc)
    if violations:
        misses.append(f"{violations} router DRC violations")

    def figure(corner, check):
        worst, total = slacks.get((corner, check), (float("nan"), float("nan")))
        return f"{worst:.1f}/{total:.1f}"

    print(
        f"{args.name}: cells {cells[1] if cells else '?'}, "
        f"setup WNS/TNS WC {figure('WC', 'setup')} BC {figure('BC', 'setup')} ps, "
        f"hold WNS/TNS WC {figure('WC', 'hold')} BC {figure('BC', 'hold')} ps, "
        f"DRC {violations}, unrouted {nets[1] if nets else '?'}, "
        f"macros {macros[0] if macros else '?'}, "
        f"macro supply pins {f'{supply[1]}/{supply[0]}' if supply else '?'} on the grid"
    )
    if misses:
        print(f"{args.name}: FAIL, " + ", ".join(misses))
        return 1
    print(f"{args.name}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
