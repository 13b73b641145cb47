#!/usr/bin/env python3
"""Fail unless a cocotb results file holds at least one test and no failure.

A test named in dv/known_failures.txt is reported but does not fail the run. An
entry written as NAME@RUN holds only for the run RUN, the make test name and so
the folder of the results file (tlock96 for the large build of tlock). A listed
test that passes is reported so that it can leave the list.
"""
import os
import sys
import xml.etree.ElementTree as ET

KNOWN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known_failures.txt")


def full_name(case):
    return f"{case.get('classname')}.{case.get('name')}"


def run_name(path):
    return os.path.basename(os.path.dirname(os.path.abspath(path)))


def known_failures():
    names = set()
    with open(KNOWN, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                names.add(line.split()[0])
    return names


def is_known(known, name, run):
    return name in known or f"{name}@{run}" in known


def classify(path, known):
    """Passed, failed, known-failure, skipped and listed-but-passed names of one file."""
    root = ET.parse(path).getroot()
    cases = root.findall(".//testcase")
    run = run_name(path)
    result = {"passed": [], "failed": [], "known": [], "skipped": [], "listed_passed": []}
    for case in cases:
        name = full_name(case)
        listed = is_known(known, name, run)
        if case.find("failure") is not None or case.find("error") is not None:
            result["known" if listed else "failed"].append(name)
        elif case.find("skipped") is not None:
            result["skipped"].append(name)
        else:
            result["passed"].append(name)
            if listed:
                result["listed_passed"].append(name)
    return result


def main(path):
    try:
        result = classify(path, known_failures())
    except (OSError, ET.ParseError) as err:
        print(f"{path}: no readable results ({err})")
        return 1
    print(f"{path}: {len(result['passed'])} passed, {len(result['failed'])} failed, "
          f"{len(result['skipped'])} skipped, {len(result['known'])} known failures")
    for name in result["failed"]:
        print(f"  FAILED {name}")
    for name in result["known"]:
        print(f"  KNOWN FAILURE {name} (dv/known_failures.txt)")
    for name in result["listed_passed"]:
        print(f"  LISTED BUT PASSED {name}@{run_name(path)} (take it off dv/known_failures.txt)")
    total = sum(len(v) for k, v in result.items() if k != "listed_passed")
    if not total or result["failed"] or result["skipped"]:
        return 1
    return 0


def summary(paths):
    known = known_failures()
    passed = failed = expected = 0
    listed_passed = []
    for path in paths:
        try:
            result = classify(path, known)
        except (OSError, ET.ParseError):
            failed += 1
            continue
        passed += len(result["passed"])
        failed += len(result["failed"]) + len(result["skipped"])
        expected += len(result["known"])
        listed_passed += [f"{name}@{run_name(path)}" for name in result["listed_passed"]]
    print(f"known failures (dv/known_failures.txt): {expected}")
    for name in listed_passed:
        print(f"listed in dv/known_failures.txt but passed: {name}")
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    if sys.argv[1:2] == ["--summary"]:
        sys.exit(summary(sys.argv[2:]))
    sys.exit(max(main(p) for p in sys.argv[1:]))
