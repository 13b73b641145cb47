#!/usr/bin/env python3
"""Drivers of the box pins in a gatesyn netlist whose boxes are units or sub-modules."""
import argparse
import re
import sys

INSTANCE = re.compile(r'^\s*(\S+)\s+(?:#\(.*?\)\s*)?(\\\S+ |\S+)\s*\((.*?)\);', re.S | re.M)
PIN = re.compile(r'\.(\w+)\((.*?)\)\s*(?:,|$)', re.S)
OUTPUT_PINS = {'Y', 'Q', 'QN', 'CON', 'SN', 'H', 'L'}


def nets_of(text):
    text = text.strip()
    if text.startswith('{'):
        return [net.strip() for net in text.strip('{} \n').split(',')]
    return [text]


def read(path):
    cells = {}
    drivers = {}
    loads = {}
    with open(path) as netlist:
        text = netlist.read()
    for kind, name, body in INSTANCE.findall(text):
        if kind in ('module', 'input', 'output', 'wire', 'assign'):
            continue
        name = name.strip()
        pins = {pin: nets_of(nets) for pin, nets in PIN.findall(body)}
        cells[name] = (kind, pins)
        for pin, nets in pins.items():
            for bit, net in enumerate(reversed(nets)):
                end = (name, pin, bit)
                if kind.endswith('_ASAP7_75t_R') and pin in OUTPUT_PINS:
                    drivers[net] = end
                else:
                    loads.setdefault(net, []).append(end)
    for target, source in re.findall(r'^\s*assign\s+(.+?)\s*=\s*(.+?);', text, re.M):
        drivers.setdefault(target.strip(), ('assign ' + source.strip(), None, 0))
    return cells, drivers, loads


def depth(net, cells, drivers, limit):
    """Cells from a register or a constant to this net, or None past the limit."""
    if re.fullmatch(r"\d+'[bh][01]", net):
        return 0
    driver = drivers.get(net)
    if driver is None:
        return None
    name, pin, _ = driver
    if pin is None:
        source = name[len('assign '):]
        return depth(source, cells, drivers, limit)
    kind, pins = cells[name]
    if kind.startswith('DFF') or kind.startswith('TIE'):
        return 0
    if limit == 0:
        return None
    worst = 0
    for in_pin, nets in pins.items():
        if in_pin in OUTPUT_PINS:
            continue
        for source in nets:
            found = depth(source, cells, drivers, limit - 1)
            if found is None:
                return None
            worst = max(worst, found + 1)
    return worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('netlist')
    parser.add_argument('--boxes', nargs='+', required=True)
    parser.add_argument('--pins', nargs='+', required=True)
    parser.add_argument('--cells', type=int, required=True, help='largest cell count from a register')
    parser.add_argument('--own', action='store_true', help='each pin net has one load and its own register')
    args = parser.parse_args()

    cells, drivers, loads = read(args.netlist)
    failures = []
    checked = 0
    found_pins = set()
    for name, (kind, pins) in sorted(cells.items()):
        if kind not in args.boxes:
            continue
        for pin in args.pins:
            if pin not in pins:
                continue
            found_pins.add(pin)
            for net in pins[pin]:
                checked += 1
                found = depth(net, cells, drivers, args.cells)
                if found is None:
                    failures.append(f'{name}/{pin} ({net}): no register or constant within {args.cells} cells')
                elif args.own and len(loads.get(net, [])) != 1:
                    failures.append(f'{name}/{pin} ({net}): {len(loads.get(net, []))} loads')
    for pin in sorted(set(args.pins) - found_pins):
        failures.append(f'no box has a pin {pin}')
    print(f'box pins          {checked}')
    for failure in failures[:40]:
        print(f'fail              {failure}')
    if len(failures) > 40:
        print(f'fail              and {len(failures) - 40} more')
    print('result            ' + ('fail' if failures else 'pass'))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
