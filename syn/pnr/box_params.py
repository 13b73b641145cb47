#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

INSTANCE = re.compile(r"^(\s*)(\w+) #\((.*)\) (\S+\s*\()\s*$")
OVERRIDE = re.compile(r"\.(\w+)\(([^()]*)\)")
SIZED = re.compile(r"^\d*'s?([bdh])([0-9a-fA-F_]+)$")
BASES = {"b": 2, "d": 10, "h": 16}


def value(text):
    text = text.strip()
    if match := SIZED.match(text):
        return int(match.group(2).replace("_", ""), BASES[match.group(1)])
    return int(text)


def parse_box(text):
    module, _, params = text.partition(":")
    expected = {}
    for item in filter(None, params.split(",")):
        name, _, number = item.partition("=")
        expected[name] = int(number)
    return module, expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--box", action="append", default=[], help="module:NAME=value,...")
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("output", type=pathlib.Path)
    args = parser.parse_args()

    boxes = dict(parse_box(text) for text in args.box)
    found = {module: 0 for module in boxes}
    errors = []
    lines = []
    for number, line in enumerate(args.netlist.read_text().splitlines(keepends=True), 1):
        match = INSTANCE.match(line)
        if match and match.group(2) in boxes:
            indent, module, overrides, rest = match.groups()
            given = {name: value(text) for name, text in OVERRIDE.findall(overrides)}
            # A parameter left at its default is not written, so only the given ones are compared.
            for name, number_given in given.items():
                if boxes[module].get(name) != number_given:
                    errors.append(f"line {number}: {module} has {name}={number_given}, its block row "
                                  f"{boxes[module].get(name, 'does not set it')}")
            found[module] += 1
            line = f"{indent}{module} {rest}\n"
        elif match:
            errors.append(f"line {number}: parameters on {match.group(2)}, which is no block")
        lines.append(line)

    for module, count in found.items():
        if not count:
            errors.append(f"no instance of {module}")
    if errors:
        print("\n".join(f"{args.netlist}: {error}" for error in errors))
        return 1
    args.output.write_text("".join(lines))
    print(", ".join(f"{module} x{count}" for module, count in sorted(found.items())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
