#!/usr/bin/env python3
"""Fail unless a cocotb results file holds at least one test and no failure.

A test named in dv/known_failures.txt is reported but does not fail the run.
"""
import os
import sys
import xml.etree.ElementTree as ET

KNOWN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known_failures.txt")


def full_name(case):
    return f"{case.get('classname')}.{case.get('name')}"


def known_failures():
    names = set()
    with open(KNOWN, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def main(path):
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError) as err:
        print(f"{path}: no readable results ({err})")
        return 1
    cases = root.findall(".//testcase")
    known = known_failures()
    bad = [full_name(c) for c in cases
           if c.find("failure") is not None or c.find("error") is not None]
    skipped = [full_name(c) for c in cases if c.find("skipped") is not None]
    failed = [n for n in bad if n not in known]
    expected = [n for n in bad if n in known]
    passed = len(cases) - len(bad) - len(skipped)
    print(f"{path}: {passed} passed, {len(failed)} failed, {len(skipped)} skipped, "
          f"{len(expected)} known failures")
    for name in failed:
        print(f"  FAILED {name}")
    for name in expected:
        print(f"  KNOWN FAILURE {name} (dv/known_failures.txt)")
    if not cases or failed or skipped:
        return 1
    return 0


def summary(paths):
    known = known_failures()
    passed = failed = expected = 0
    for path in paths:
        try:
            cases = ET.parse(path).getroot().findall(".//testcase")
        except (OSError, ET.ParseError):
            failed += 1
            continue
        for case in cases:
            if case.find("failure") is not None or case.find("error") is not None:
                if full_name(case) in known:
                    expected += 1
                else:
                    failed += 1
            elif case.find("skipped") is not None:
                failed += 1
            else:
                passed += 1
    print(f"known failures (dv/known_failures.txt): {expected}")
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    if sys.argv[1:2] == ["--summary"]:
        sys.exit(summary(sys.argv[2:]))
    sys.exit(max(main(p) for p in sys.argv[1:]))
