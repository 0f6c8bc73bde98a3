#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of the tree and run its test there."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPY_IGNORE = shutil.ignore_patterns("build", ".git", "__pycache__", "*.pyc")


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=COPY_IGNORE, symlinks=True)


def git_text(commit, relative):
    result = subprocess.run(
        ["git", "-C", str(ROOT), "show", f"{commit}:{relative}"], capture_output=True, text=True
    )
    return result.stdout if result.returncode == 0 else None


def drawn_lines(row):
    """The row's file as committed with the table that first held the row, or None."""
    result = subprocess.run(
        ["git", "-C", str(ROOT), "log", "--reverse", "--format=%H", "--", "dv/mutants/mutants.csv"],
        capture_output=True,
        text=True,
    )
    for commit in result.stdout.split():
        table = git_text(commit, "dv/mutants/mutants.csv") or ""
        if any(line.startswith(row["id"] + ",") for line in table.splitlines()):
            text = git_text(commit, row["file"])
            return text.splitlines() if text is not None else None
    return None


def locate(lines, row):
    """Index of the row's line in the current file, or None when it is gone."""
    wanted = int(row["line"]) - 1
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return None

    # Where the old text occurs more than once, keep its rank among the copies
    # it had when the row was drawn, because edits above it move the numbers.
    if len(found) > 1:
        drawn = drawn_lines(row)
        if drawn is not None:
            before = [index for index, text in enumerate(drawn) if text.strip() == row["old"]]
            if wanted in before and len(before) == len(found):
                return found[before.index(wanted)]
    return min(found, key=lambda candidate: abs(candidate - wanted))


def plant(copy, row):
    """Replace the row's line in the copy. Returns the line planted, or why it cannot be."""
    path = copy / row["file"]
    if not path.is_file():
        return "file gone"
    lines = path.read_text().splitlines(keepends=True)

    index = locate([text.rstrip("\n") for text in lines], row)
    if index is None:
        return "line gone"
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return index + 1


def run_test(copy, test, venv, timeout):
    """Run one test module of a suite in a copy. Returns the outcome word."""
    suite, _, module = test.partition(":")
    status_log = copy / "mutant-status.txt"
    status_log.unlink(missing_ok=True)
    command = [
        "make",
        "--no-print-directory",
        "-C",
        str(copy / suite),
        "test",
        f"SIM_ONLY={module}",
        f"SIM_STATUS_LOG={status_log}",
        f"SB_VENV={venv}",
    ]
    with open(copy / "mutant-run.log", "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"

    words = []
    if status_log.is_file():
        for line in status_log.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and module in fields[0].split(","):
                words.append(fields[1])
    if not words:
        return "no_run"
    for word in ("failed", "timeout", "build_error", "no_results"):
        if word in words:
            return word
    return "passed"


# Rows that are not simulated
WAIVED = "waived"
PROOF = "proof:dv/formal/mutants"


def waived(row):
    """A waived row needs its reason and its line."""
    if not row.get("reason", "").strip():
        return "no_reason"
    path = ROOT / row["file"]
    index = locate(path.read_text().splitlines(), row) if path.is_file() else None
    if index is None:
        return "line_gone"
    row["planted"] = index + 1
    return "waived"


def proved(row, work):
    """Run the row's equivalence proof again, because the design may have moved under it."""
    command = [sys.executable, str(ROOT / "dv/formal/mutants/prove.py"), row["id"], "--work", str(work / "formal")]
    result = subprocess.run(command, capture_output=True, text=True)
    (work / f"{row['id']}-proof.log").write_text(result.stdout + result.stderr)
    return "proved" if result.returncode == 0 else "proof_failed"


# Outcome of a mutant from the outcome of its test
VERDICT = {
    "failed": "killed",
    "passed": "survived",
    "timeout": "timeout",
    "build_error": "build_error",
    "no_results": "no_results",
    "no_run": "no_run",
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.csv"))
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--units", default="", help="units to run, separated by spaces")
    parser.add_argument("--ids", default="", help="mutant ids to run, separated by commas")
    parser.add_argument("--venv", default=str(ROOT / "build/venv"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a test")
    args = parser.parse_args()

    rows = read_table(args.table)
    units = set(args.units.split())
    ids = {name for name in args.ids.split(",") if name}
    selected = [row for row in rows if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not selected:
        print("mutants: no row selected")
        return 1

    work = Path(args.work).resolve()
    venv = str(Path(args.venv).resolve())
    work.mkdir(parents=True, exist_ok=True)

    # The unplanted tree must pass every test used, or no kill means anything
    tests = sorted({row["test"] for row in selected} - {WAIVED, PROOF})

    def base(number_and_test):
        number, test = number_and_test
        copy = work / f"baseline{number}"
        make_copy(copy)
        return test, run_test(copy, test, venv, args.timeout)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(pool.map(base, enumerate(tests)))
    for test in tests:
        print(f"mutants: baseline {test}: {baseline[test]}")

    def one(row):
        if row["test"] == WAIVED:
            return row, waived(row)
        if row["test"] == PROOF:
            return row, proved(row, work)
        if baseline[row["test"]] != "passed":
            return row, "baseline_failed"
        copy = work / row["id"]
        make_copy(copy)
        planted = plant(copy, row)
        if isinstance(planted, str):
            return row, planted.replace(" ", "_")
        row["planted"] = planted
        return row, VERDICT[run_test(copy, row["test"], venv, args.timeout)]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, selected))

    with open(work / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "file", "line", "planted_line", "test", "result"])
        for row, result in results:
            writer.writerow(
                [row["id"], row["unit"], row["file"], row["line"], row.get("planted", ""), row["test"], result]
            )

    counts = {}
    for row, result in results:
        counts[result] = counts.get(result, 0) + 1
        line = row.get("planted", row["line"])
        print(f"mutants: {row['id']} {row['unit']} {row['file']}:{line} {result}")
    for row, result in results:
        if result == "waived":
            print(f"mutants: {row['id']} waived: {row['reason']}")
    good = sum(counts.get(result, 0) for result in ("killed", "proved", "waived"))
    others = len(results) - good

    # Failed rows again, last, so that the tail of a long log names them
    for row, result in results:
        if result in ("killed", "proved", "waived"):
            continue
        print(f"mutants: failed {row['id']} {row['unit']} {result}")
        proof_log = work / f"{row['id']}-proof.log"
        if result == "proof_failed" and proof_log.exists():
            for text in proof_log.read_text().splitlines()[-5:]:
                print(f"mutants:   {text}")
    print("mutants: " + ", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    print(f"mutants: {good} passed, {others} failed")
    return 0 if others == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
