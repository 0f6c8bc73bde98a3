#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of the tree and run its test there."""

import argparse
import concurrent.futures
import csv
import io
import os
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPY_IGNORE = shutil.ignore_patterns("build", ".git", "__pycache__", "*.pyc")


def timed(command, timeout=None, **options):
    """Run a command in its own session. Returns its exit status (None on a time-out), wall and CPU seconds.

    The CPU time is the user and system time of the command and every
    process below it that it waited for, taken from wait4, because the
    runner's threads share one process and its children's totals.
    """
    started = time.monotonic()
    process = subprocess.Popen(command, start_new_session=True, **options)
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if timeout is not None and time.monotonic() - started > timeout:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            return None, time.monotonic() - started, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, time.monotonic() - started, usage.ru_utime + usage.ru_stime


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


def moved(tree, row):
    """The one file other than the row's, under the row's own top folder, that holds its old text, or None.

    Modules get split, so a row's line can move to a new file before its
    file column is brought up to date. A row of syn/ is looked for in syn/
    only, because the simulation wrappers in rtl/ share lines with the
    synthesis wrappers.
    """
    holders = []
    for path in sorted((tree / row["file"].split("/")[0]).rglob("*.sv")):
        if path.relative_to(tree).as_posix() == row["file"]:
            continue
        if any(text.strip() == row["old"] for text in path.read_text().splitlines()):
            holders.append(path)
    return holders[0] if len(holders) == 1 else None


def plant(copy, row):
    """Replace the row's line in the copy. Returns the line planted, or why it cannot be."""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    index = locate([text.rstrip("\n") for text in lines], row)
    if index is None:
        path = moved(copy, row)
        if path is None:
            return "line gone"
        row["file"] = path.relative_to(copy).as_posix()
        lines = path.read_text().splitlines(keepends=True)
        index = locate([text.rstrip("\n") for text in lines], row)
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return index + 1


def split_test(test):
    """Suite, module and test name of a test column (SUITE:MODULE.TEST, or SUITE:MODULE for the whole module)."""
    suite, _, named = test.partition(":")
    module, _, name = named.partition(".")
    return suite, module, name


def first_failure(copy, builds):
    """Name of the first test that failed in the runs of a copy, or None."""
    for build in builds:
        results = Path(build) / "results.xml"
        if results.is_file():
            try:
                cases = list(ET.parse(results).getroot().iter("testcase"))
            except ET.ParseError:
                cases = []
            for case in cases:
                if any(child.tag in ("failure", "error") for child in case):
                    return f"{case.get('classname')}.{case.get('name')}"

        # A run stopped at its first error leaves no results, so take the
        # test that was running then
        log = Path(build) / "sim.log"
        if log.is_file() and (Path(build) / "sim.status").read_text().strip() == "failed":
            running = None
            for line in log.read_text(errors="replace").splitlines():
                if "cocotb.regression" in line and " running " in line:
                    running = line.split(" running ", 1)[1].split()[0]
            if running:
                return running
    return None


def ran(builds, names):
    """Test names (module.test) found in the results of the runs."""
    found = set()
    for build in builds:
        results = Path(build) / "results.xml"
        if results.is_file():
            try:
                cases = ET.parse(results).getroot().iter("testcase")
                found |= {f"{case.get('classname')}.{case.get('name')}" for case in cases}
            except ET.ParseError:
                pass
    return found & set(names)


def empty(build):
    """True when a run's results file was written and holds no test."""
    results = Path(build) / "results.xml"
    try:
        return results.is_file() and not list(ET.parse(results).getroot().iter("testcase"))
    except ET.ParseError:
        return False


def run_test(copy, suite, module, names, venv, timeout, stop_at_failure):
    """Run tests of one module of a suite in a copy.

    With names, only those tests run (module.test each), else the whole
    module. With stop_at_failure the run ends at its first failed test or
    simulation error. Returns the outcome word, the first failed test, and
    the run's wall and CPU seconds.
    """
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
        # A caller's SB_BUILD, from the environment or from a make command
        # line through MAKEFLAGS, would put every copy's runs in one folder
        f"SB_BUILD={copy / 'build'}",
        # The top-level suite runs its known issues after the named test, in
        # a simulation that reports nothing back here, so we leave it out
        "KNOWN_LIST=/dev/null",
    ]
    environment = dict(os.environ)
    if names:
        tests = "|".join(name.split(".", 1)[1] for name in sorted(names))
        environment["COCOTB_TEST_FILTER"] = rf"^{module}\.({tests})$"
    if stop_at_failure:
        environment["COCOTB_MAX_FAILURES"] = "1"
        command.append("SIM_STOP_AT_ERROR=1")
    with open(copy / "mutant-run.log", "w") as log:
        status, wall, cpu = timed(command, timeout, stdout=log, stderr=subprocess.STDOUT, env=environment)
    times = (wall, cpu)
    if status is None:
        return "timeout", None, times

    words, builds = [], []
    if status_log.is_file():
        for line in status_log.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 3 and module in fields[0].split(","):
                # A part of the suite that holds none of the named tests runs none
                if names and fields[1] == "no_results" and empty(fields[2]):
                    continue
                words.append(fields[1])
                builds.append(fields[2])
    if not words:
        return "no_run", None, times
    if names and ran(builds, names) != set(names) and "failed" not in words:
        return "no_run", None, times
    for word in ("failed", "timeout", "build_error", "no_results"):
        if word in words:
            return word, first_failure(copy, builds) if word == "failed" else None, times
    return "passed", None, times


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
        path = moved(ROOT, row)
        if path is None:
            return "line_gone"
        row["file"] = path.relative_to(ROOT).as_posix()
        index = locate(path.read_text().splitlines(), row)
    row["planted"] = index + 1
    return "waived"


def proved(row, work):
    """Run the row's equivalence proof again, because the design may have moved under it."""
    command = [sys.executable, str(ROOT / "dv/formal/mutants/prove.py"), row["id"], "--work", str(work / "formal")]
    with open(work / f"{row['id']}-proof.log", "w") as log:
        status, wall, cpu = timed(command, stdout=log, stderr=subprocess.STDOUT)
    row["times"] = (wall, cpu)
    return "proved" if status == 0 else "proof_failed"


# Outcome of a mutant from the outcome of its test
VERDICT = {
    "failed": "killed",
    "passed": "survived",
    "timeout": "timeout",
    "build_error": "build_error",
    "no_results": "no_results",
    "no_run": "no_run",
}


def record(table, found):
    """Write the test that killed each row into the table's test column."""
    path = Path(table)
    lines = path.read_text().splitlines(keepends=True)
    header = [line for line in lines if not line.startswith("#")][0]
    fields = next(csv.reader([header]))
    column = fields.index("test")
    out = []
    for line in lines:
        cells = next(csv.reader([line])) if not line.startswith("#") else None
        if cells and cells[0] in found:
            cells[column] = found[cells[0]]
            text = io.StringIO()
            csv.writer(text, lineterminator="\n").writerow(cells)
            line = text.getvalue()
        out.append(line)
    path.write_text("".join(out))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.csv"))
    parser.add_argument("--work", default=str(ROOT / "build/mutants"))
    parser.add_argument("--units", default="", help="units to run, separated by spaces")
    parser.add_argument("--ids", default="", help="mutant ids to run, separated by commas")
    parser.add_argument("--venv", default=str(ROOT / "build/venv"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a test")
    parser.add_argument("--find", action="store_true",
                        help="run each row's whole module, stop at its first failed test and report that test")
    parser.add_argument("--module", default="",
                        help="with --find, run SUITE:MODULE in place of the module the row names")
    parser.add_argument("--record", action="store_true",
                        help="with --find, write each killed row's first failed test into the table")
    args = parser.parse_args()

    rows = read_table(args.table)
    units = set(args.units.split())
    ids = {name for name in args.ids.split(",") if name}
    selected = [row for row in rows if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if args.find:
        selected = [row for row in selected if row["test"] not in (WAIVED, PROOF)]
        for row in selected:
            suite, module, _ = split_test(args.module or row["test"])
            row["test"] = f"{suite}:{module}"
    if not selected:
        print("mutants: no row selected")
        return 1

    work = Path(args.work).resolve()
    venv = str(Path(args.venv).resolve())
    work.mkdir(parents=True, exist_ok=True)

    # The unplanted tree must pass every test used, or no kill means anything.
    # Each named test runs once, alone and by the same command as the
    # planted copies, since a test that follows others in one simulation
    # starts from the state they left.
    tests = sorted({row["test"] for row in selected if row["test"] not in (WAIVED, PROOF)})

    def base(number, test):
        suite, module, name = split_test(test)
        copy = work / f"baseline{number}"
        make_copy(copy)
        names = {f"{module}.{name}"} if name else set()
        outcome, _, times = run_test(copy, suite, module, names, venv, args.timeout, True)
        return outcome, times

    def one(row, baselines):
        if row["test"] == WAIVED:
            return row, waived(row)
        if row["test"] == PROOF:
            return row, proved(row, work)
        suite, module, name = split_test(row["test"])
        if baselines[row["test"]].result()[0] != "passed":
            return row, "baseline_failed"
        copy = work / row["id"]
        make_copy(copy)
        planted = plant(copy, row)
        if isinstance(planted, str):
            return row, planted.replace(" ", "_")
        row["planted"] = planted
        names = {f"{module}.{name}"} if name else set()
        outcome, failed, row["times"] = run_test(copy, suite, module, names, venv, args.timeout, True)
        row["failed"] = failed or ""
        return row, VERDICT[outcome]

    # Proofs first, since they are the longest, then every baseline, then
    # the planted rows. The pool takes jobs in order, so every baseline has
    # started before a row waits on its own.
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        proofs = {row["id"]: pool.submit(one, row, {}) for row in selected if row["test"] == PROOF}
        baselines = {test: pool.submit(base, number, test) for number, test in enumerate(tests)}
        planted = {row["id"]: pool.submit(one, row, baselines) for row in selected if row["test"] != PROOF}
        results = [(proofs.get(row["id"]) or planted[row["id"]]).result() for row in selected]

    with open(work / "baseline.csv", "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["test", "result", "wall_s", "cpu_s"])
        for test in tests:
            outcome, (wall, cpu) = baselines[test].result()
            print(f"mutants: baseline {test}: {outcome}, {wall:.0f} s wall, {cpu:.0f} s CPU")
            writer.writerow([test, outcome, f"{wall:.1f}", f"{cpu:.1f}"])

    with open(work / "results.csv", "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "file", "line", "planted_line", "test", "first_failed", "result",
                         "wall_s", "cpu_s"])
        for row, result in results:
            wall, cpu = row.get("times", (0.0, 0.0))
            writer.writerow([row["id"], row["unit"], row["file"], row["line"], row.get("planted", ""),
                             row["test"], row.get("failed", ""), result, f"{wall:.1f}", f"{cpu:.1f}"])

    counts = {}
    for row, result in results:
        counts[result] = counts.get(result, 0) + 1
        line = row.get("planted", row["line"])
        failed = f" by {row['failed']}" if row.get("failed") else ""
        took = ", {:.0f} s wall, {:.0f} s CPU".format(*row["times"]) if "times" in row else ""
        print(f"mutants: {row['id']} {row['unit']} {row['file']}:{line} {result}{failed}{took}")
    for row, result in results:
        if result == "waived":
            print(f"mutants: {row['id']} waived: {row['reason']}")
    good = sum(counts.get(result, 0) for result in ("killed", "proved", "waived"))
    others = len(results) - good

    if args.find and args.record:
        found = {}
        for row, result in results:
            if result == "killed" and row.get("failed"):
                suite, _, _ = split_test(row["test"])
                found[row["id"]] = f"{suite}:{row['failed']}"
        record(args.table, found)
        print(f"mutants: recorded the killing test of {len(found)} rows in {args.table}")

    # Failed rows again, last, so that the tail of a long log names them
    for row, result in results:
        if result in ("killed", "proved", "waived"):
            continue
        print(f"mutants: failed {row['id']} {row['unit']} {row['test']} {result}")
        proof_log = work / f"{row['id']}-proof.log"
        if result == "proof_failed" and proof_log.exists():
            for text in proof_log.read_text().splitlines()[-5:]:
                print(f"mutants:   {text}")
    spent = [baselines[test].result()[1] for test in tests] + [row["times"] for row, _ in results if "times" in row]
    print(f"mutants: {len(spent)} runs and proofs took {sum(wall for wall, _ in spent):.0f} s wall "
          f"and {sum(cpu for _, cpu in spent):.0f} s CPU in all")
    print("mutants: " + ", ".join(f"{count} {result}" for result, count in sorted(counts.items())))
    print(f"mutants: {good} passed, {others} failed")
    return 0 if others == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
