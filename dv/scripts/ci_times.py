#!/usr/bin/env python3
"""Print the wall and CPU time of each CI step, then every failure again."""

import argparse
import re
import sys
from pathlib import Path

# Lines of a step's log that name a failed test, row, task or check
FAILURE = re.compile(r"\b(fail|failed|FAIL|timeout|time-out|timed out|build_error|no_run|no_results|"
                     r"line_gone|proof_failed|baseline_failed|survived|missing|not installed|refused)\b")
PASSING = re.compile(r"\b0 failed\b|\bexpected FAIL\b|FAIL, expected FAIL")


def read_time(path):
    """Wall, user and system seconds from /usr/bin/time -f '%e %U %S', or None."""
    if not path.is_file():
        return None
    fields = path.read_text().split()
    try:
        return tuple(float(field) for field in fields[-3:])
    except ValueError:
        return None


def minutes(seconds):
    return f"{seconds / 60:6.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder with STEP.time, STEP.log and STEP.status of each step")
    parser.add_argument("steps", nargs="+")
    parser.add_argument("--wall", type=float, help="wall seconds of the whole run, whose steps may overlap")
    args = parser.parse_args()
    folder = Path(args.folder)

    rows, failed = [], []
    total_cpu = 0.0
    for step in args.steps:
        status_file = folder / f"{step}.status"
        status = status_file.read_text().strip() if status_file.is_file() else "not run"
        times = read_time(folder / f"{step}.time")
        if status != "0":
            failed.append(step)
        if times is None:
            rows.append(f"{step:10s} {'failed' if status != '0' else 'passed':8s} {'-':>8s} {'-':>8s}")
            continue
        wall, user, system = times
        total_cpu += user + system
        result = "passed" if status == "0" else "failed"
        rows.append(f"{step:10s} {result:8s} {minutes(wall):>8s} {minutes(user + system):>8s}")

    lines = ["ci: step       result   wall min  CPU min"]
    lines += [f"ci: {row}" for row in rows]
    run_wall = minutes(args.wall) if args.wall is not None else "-"
    lines.append(f"ci: {'make ci':10s} {'':8s} {run_wall:>8s} {minutes(total_cpu):>8s}")
    text = "\n".join(lines)
    print(text)
    (folder / "times.txt").write_text(text + "\n")

    for step in failed:
        log = folder / f"{step}.log"
        print(f"ci: {step} failed")
        if not log.is_file():
            print(f"ci:   no log of {step}")
            continue
        for line in log.read_text(errors="replace").splitlines():
            if FAILURE.search(line) and not PASSING.search(line):
                print(f"ci:   {line.strip()[:200]}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
