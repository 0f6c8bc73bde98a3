#!/usr/bin/env python3
"""Fail unless a cocotb results file shows every test passed."""

import argparse
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def read_skip_list(path):
    reasons = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(":")
        if not reason.strip():
            raise ValueError(f"{path}:{number}: skip of {name.strip()} has no reason")
        reasons[name.strip()] = reason.strip()
    return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", nargs="+", help="JUnit XML written by cocotb")
    parser.add_argument(
        "--skip-list",
        help="lines of 'module.test: reason' for tests allowed to be skipped",
    )
    args = parser.parse_args()

    try:
        allowed = read_skip_list(args.skip_list) if args.skip_list else {}
    except (OSError, ValueError) as error:
        print(f"check_results: {error}")
        return 1

    bad = []
    unusable = []
    passed = 0
    skipped = []
    for results in args.results:
        path = Path(results)
        if not path.is_file():
            unusable.append(f"{path}: results file missing")
            continue
        try:
            root = ET.parse(path).getroot()
        except ET.ParseError as error:
            unusable.append(f"{path}: not readable XML ({error})")
            continue

        cases = list(root.iter("testcase"))
        if not cases:
            unusable.append(f"{path}: no test ran")
        for case in cases:
            name = f"{case.get('classname')}.{case.get('name')}"
            children = {child.tag: child for child in case}
            if "failure" in children or "error" in children:
                outcome = children.get("failure", children.get("error"))
                message = (outcome.get("message") or "").splitlines()
                first = message[0] if message else outcome.tag
                bad.append(f"{name}: {outcome.tag}: {first}")
            elif "skipped" in children:
                if name in allowed:
                    skipped.append(f"{name}: skipped, {allowed[name]}")
                else:
                    bad.append(f"{name}: skipped with no reason in the skip list")
            else:
                passed += 1

    for line in skipped:
        print(f"check_results: {line}")
    for line in bad + unusable:
        print(f"check_results: FAIL {line}")
    print(f"check_results: {passed} passed, {len(bad) + len(unusable)} failed, {len(skipped)} skipped")

    # Exit 2 when a run left nothing to judge, so a crash is not read as a test failure
    if unusable:
        return 2
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
