#!/usr/bin/env python3
"""Fail unless a cocotb results file holds at least one test and no failure."""
import sys
import xml.etree.ElementTree as ET


def main(path):
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError) as err:
        print(f"{path}: no readable results ({err})")
        return 1
    cases = root.findall(".//testcase")
    failed = [c.get("name") for c in cases
              if c.find("failure") is not None or c.find("error") is not None]
    skipped = [c.get("name") for c in cases if c.find("skipped") is not None]
    passed = len(cases) - len(failed) - len(skipped)
    print(f"{path}: {passed} passed, {len(failed)} failed, {len(skipped)} skipped")
    for name in failed:
        print(f"  FAILED {name}")
    if not cases or failed or skipped:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(max(main(p) for p in sys.argv[1:]))
