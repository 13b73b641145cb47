#!/usr/bin/env python3
"""Fail unless a cocotb results file holds at least one test and no failure.

A test named in dv/known_failures.txt is reported but does not fail the run. An
entry written as NAME@RUN holds only for the run RUN, the make test name and so
the folder of the results file (tlock96 for the large build of tlock). An entry
gives a pattern between slashes after the name; the failure message must then
match it, so that a listed test failing for another reason still fails the run.
Only the entries of long targets and mutants (NAME with a colon) go without. A
name may hold * wildcards, for a family of generated tests. A listed test that
passes is reported so that it can leave the list.
"""
import fnmatch
import os
import re
import sys
import xml.etree.ElementTree as ET

KNOWN = os.path.join(os.path.dirname(os.path.abspath(__file__)), "known_failures.txt")


def full_name(case):
    return f"{case.get('classname')}.{case.get('name')}"


def run_name(path):
    return os.path.basename(os.path.dirname(os.path.abspath(path)))


def known_failures():
    """Listed names, each with the pattern its failure message must match (None for any)."""
    entries = {}
    with open(KNOWN, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, _, rest = line.partition(" ")
            rest = rest.strip()
            pattern = None
            if rest.startswith("/"):
                end = rest.find("/ ", 1)
                if end < 0:
                    end = len(rest) - 1 if rest.endswith("/") else -1
                if end < 1:
                    raise ValueError(f"{KNOWN}: unterminated pattern for {name}")
                pattern = re.compile(rest[1:end])
            elif ":" not in name:
                raise ValueError(f"{KNOWN}: {name} has no pattern for its failure message")
            entries[name] = pattern
    return entries


def failure_message(case):
    node = case.find("failure")
    if node is None:
        node = case.find("error")
    return node.get("message") or node.text or ""


def is_known(known, name, run, message=None):
    """Listed for this run, and, where the entry has a pattern, failing with a matching message."""
    for key in (name, f"{name}@{run}"):
        entry = next((k for k in known if k == key or ("*" in k and fnmatch.fnmatchcase(key, k))), None)
        if entry is not None:
            pattern = known[entry]
            return message is None or pattern is None or bool(pattern.search(message))
    return False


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
            expected = is_known(known, name, run, failure_message(case))
            result["known" if expected else "failed"].append(name)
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
    except (OSError, ET.ParseError, ValueError) as err:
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
