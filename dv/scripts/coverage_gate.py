#!/usr/bin/env python3
"""Line, branch and cover point gates of make coverage."""

import argparse
import re
import sys
from pathlib import Path


class GateError(Exception):
    pass


# Exclusion lists
def read_reasoned(path, fields):
    """Lines of FIELDS columns split on ' | ', the last being the reason."""
    entries = []
    bad = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != fields or not all(parts):
            bad.append(f"{path}:{number}: needs {fields} fields separated by ' | ', the last a reason")
            continue
        entries.append((number, parts))
    if bad:
        raise GateError("\n".join(bad))
    return entries


def squeeze(text):
    return " ".join(text.split())


def source_lines(path):
    return [squeeze(line) for line in Path(path).read_text().splitlines()]


def resolve_rows(path, sources, root):
    """Rows of 'file | count | first line | reason', their lines found by text.

    The first line must match exactly one line of the file, runs of blanks
    counting as one space. It may hold ' | ', the reason may not.
    """
    whole = {}
    ranges = {}
    problems = []
    texts = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        where = f"{path}:{number}"
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) < 4 or not all(parts):
            problems.append(f"{where}: needs 'file | lines | first line | reason', each field filled")
            continue
        name, count, reason = parts[0], parts[1], parts[-1]
        anchor = squeeze(" | ".join(parts[2:-1]))
        if name not in sources:
            problems.append(f"{where}: {name} is not an RTL file")
            continue
        if count == "*" or anchor == "*":
            if count != anchor:
                problems.append(f"{where}: a whole file needs '*' for both the lines and the first line")
            else:
                whole[name] = (reason, where)
            continue
        if not count.isdigit() or int(count) == 0:
            problems.append(f"{where}: '{count}' is neither '*' nor a count of lines")
            continue
        if name not in texts:
            texts[name] = source_lines(root / name)
        found = [n for n, source in enumerate(texts[name], 1) if source == anchor]
        if not found:
            problems.append(f"{where}: no line of {name} reads '{anchor}', so the row has lost its lines")
            continue
        if len(found) > 1:
            problems.append(f"{where}: '{anchor}' is on lines {', '.join(map(str, found))} of {name}, "
                            f"so the row is ambiguous")
            continue
        first = found[0]
        last = first + int(count) - 1
        if last > len(texts[name]):
            problems.append(f"{where}: {count} lines from line {first} run past the end of {name}")
            continue
        ranges.setdefault(name, []).append(((first, last), reason, where))
    return whole, ranges, problems


# lcov reader
def read_info(path, root):
    """Per file: {line: hits} and [(line, hits)] of the branch records."""
    files = {}
    current = None
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        where = f"{path}:{number}"
        if not line:
            continue
        key, _, value = line.partition(":")
        if line == "end_of_record":
            if current is None:
                raise GateError(f"{where}: end_of_record outside a record")
            current = None
        elif key == "TN":
            continue
        elif key == "SF":
            if current is not None:
                raise GateError(f"{where}: record of {current[0]} has no end_of_record")
            source = Path(value).resolve()
            try:
                name = source.relative_to(root).as_posix()
            except ValueError:
                name = str(source)
            record = files.setdefault(name, {"lines": {}, "branches": []})
            current = (name, record)
        elif key in ("DA", "BRDA", "LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH"):
            if current is None:
                raise GateError(f"{where}: {key} outside a record")
            fields = value.split(",")
            if key == "DA":
                if len(fields) < 2 or not fields[0].isdigit() or not fields[1].isdigit():
                    raise GateError(f"{where}: cannot read '{line}'")
                lineno = int(fields[0])
                current[1]["lines"][lineno] = current[1]["lines"].get(lineno, 0) + int(fields[1])
            elif key == "BRDA":
                if len(fields) != 4 or not fields[0].isdigit() or not (fields[3] == "-" or fields[3].isdigit()):
                    raise GateError(f"{where}: cannot read '{line}'")
                hits = 0 if fields[3] == "-" else int(fields[3])
                current[1]["branches"].append((int(fields[0]), hits))
        else:
            raise GateError(f"{where}: unknown record '{line}'")
    if current is not None:
        raise GateError(f"{path}: record of {current[0]} has no end_of_record")
    if not files:
        raise GateError(f"{path}: no source file in the coverage data")
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def lines_text(first, last):
    return str(first) if first == last else f"{first}-{last}"


def span_text(first, last):
    return f"line {first}" if first == last else f"lines {first}-{last}"


def missed_ranges(numbers):
    ranges = []
    for number in sorted(set(numbers)):
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(lines_text(a, b) for a, b in ranges)


def hits_in(record, first=1, last=None):
    """Points from FIRST to LAST, or to the end of the file, that were hit, as text."""
    def inside(n):
        return first <= n and (last is None or n <= last)

    hits = [f"line {n} {count} times" for n, count in sorted(record["lines"].items())
            if inside(n) and count]
    hits += [f"a branch on line {n} {count} times" for n, count in record["branches"]
             if inside(n) and count]
    if len(hits) > 4:
        hits = hits[:4] + [f"{len(hits) - 4} more"]
    return ", ".join(hits)


def rtl_gate(args):
    root = Path(args.root).resolve()
    sources = sorted(path.relative_to(root).as_posix() for path in (root / args.rtl).rglob("*.sv"))
    if not sources:
        raise GateError(f"no .sv file under {args.rtl}")
    data = read_info(args.info, root)

    # Exclusions
    whole, ranges, problems = resolve_rows(args.exclusions, sources, root)

    def excluded(name, lineno):
        return any(first <= lineno <= last for (first, last), _, _ in ranges.get(name, []))

    rows = []
    total = [0, 0, 0, 0]
    for name in sources:
        if name in whole:
            reason, where = whole[name]
            hit = hits_in(data[name]) if name in data else ""
            if hit:
                problems.append(f"{where}: hits in excluded {name}: {hit}")
            rows.append((name, None, f"excluded: {reason}"))
            continue
        record = data.get(name)
        if record is None:
            problems.append(f"{name}: no coverage data, and not excluded")
            continue
        lines = {n: hits for n, hits in record["lines"].items() if not excluded(name, n)}
        branches = [(n, hits) for n, hits in record["branches"] if not excluded(name, n)]
        counts = (sum(1 for hits in lines.values() if hits), len(lines),
                  sum(1 for _, hits in branches if hits), len(branches))
        total = [a + b for a, b in zip(total, counts)]
        missed = [n for n, hits in lines.items() if not hits]
        missed_branch = [n for n, hits in branches if not hits]
        notes = []
        for (first, last), reason, where in ranges.get(name, []):
            if not any(first <= n <= last for n in record["lines"]):
                problems.append(f"{where}: {span_text(first, last)} of {name} holds no coverage point")
            hit = hits_in(record, first, last)
            if hit:
                problems.append(f"{where}: hits on excluded {span_text(first, last)} of {name}: {hit}")
            notes.append(f"{span_text(first, last)} excluded: {reason}")
        if missed:
            notes.append(f"lines missed: {missed_ranges(missed)}")
        if missed_branch:
            notes.append(f"branches missed on lines: {missed_ranges(missed_branch)}")
        rows.append((name, counts, "; ".join(notes)))
    for name in data:
        if name.startswith(args.rtl.rstrip("/") + "/") and name not in sources:
            problems.append(f"{name}: coverage data for a file that is not in the repository")

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    report = ["File  lines hit/found (%)  branches hit/found (%)  missed", ""]
    for name, counts, note in rows:
        if counts is None:
            report.append(f"{name}  {note}")
        else:
            report.append(f"{name}  {counts[0]}/{counts[1]} ({percent(counts[0], counts[1]):.1f}%)  "
                          f"{counts[2]}/{counts[3]} ({percent(counts[2], counts[3]):.1f}%)"
                          + (f"  {note}" if note else ""))
    report += ["", f"total: lines {total[0]}/{total[1]} ({line_percent:.1f}%), "
               f"branches {total[2]}/{total[3]} ({branch_percent:.1f}%)"]
    if total[1] == 0 or total[3] == 0:
        problems.append("no line or no branch was found in the coverage data")
    if line_percent < args.lines:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.lines}%")
    if branch_percent < args.branches:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.branches}%")
    report += [f"failed: {problem}" for problem in problems]
    report.append("result: " + ("fail" if problems else "pass"))
    Path(args.report).write_text("\n".join(report) + "\n")
    print(f"coverage: lines {total[0]}/{total[1]} ({line_percent:.1f}%), "
          f"branches {total[2]}/{total[3]} ({branch_percent:.1f}%), see {args.report}")
    for problem in problems:
        print(f"coverage: {problem}")
    return 1 if problems else 0


# Cover points
def plan_points(path):
    """Cover point names in the first column of the test plan's Cover points table."""
    lines = Path(path).read_text().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError:
        raise GateError(f"{path}: no Cover points section") from None
    names = []
    for line in lines[start + 2:]:
        if re.fullmatch(r"-{3,}", line.strip()) and names:
            break
        match = re.match(r"(top\.[a-z_.]+)\s", line)
        if match:
            names.append(match.group(1))
    if not names:
        raise GateError(f"{path}: the Cover points table names no cover point")
    return names


def cover_gate(args):
    import yaml
    from cocotb_coverage.coverage import merge_coverage

    for path in args.inputs:
        if not Path(path).is_file():
            raise GateError(f"{path}: cover point file is missing")
    merged = Path(args.report).with_suffix(".yml")
    merge_coverage(lambda text: None, str(merged), *args.inputs)
    data = yaml.safe_load(merged.read_text())
    if not isinstance(data, dict) or not data:
        raise GateError(f"{merged}: no cover point in the merged file")
    points = {name: item["bins:_hits"] for name, item in data.items()
              if isinstance(item, dict) and "bins:_hits" in item}

    problems = []
    waived = {}
    for number, (name, bin_text, reason) in read_reasoned(args.exclusions, 3):
        if name not in points:
            problems.append(f"{args.exclusions}:{number}: {name} is not a cover point")
        elif bin_text not in {str(b) for b in points[name]}:
            problems.append(f"{args.exclusions}:{number}: {name} has no bin {bin_text}")
        else:
            waived[(name, bin_text)] = reason

    for planned in plan_points(args.plan):
        if not any(name == planned or name.startswith(planned + ".") for name in points):
            problems.append(f"{planned}: in the test plan but never sampled")

    report = []
    hit_total = bins_total = 0
    for name in sorted(points):
        bins = {str(b): hits for b, hits in points[name].items()}
        counted = {b: hits for b, hits in bins.items() if (name, b) not in waived}
        hit = sum(1 for hits in counted.values() if hits > 0)
        hit_total += hit
        bins_total += len(counted)
        missed = [b for b, hits in counted.items() if hits == 0]
        notes = [f"never hit: {', '.join(missed)}"] if missed else []
        notes += [f"excluded {b}: {waived[(name, b)]}" for b in bins if (name, b) in waived]
        report.append(f"{name}: {hit}/{len(counted)}" + (f"; {'; '.join(notes)}" if notes else ""))
        problems += [f"{name}: bin {b} never hit" for b in missed]
        problems += [f"{name}: excluded bin {b} was hit {hits} times" for b, hits in bins.items()
                     if (name, b) in waived and hits > 0]
    report.append(f"total: {hit_total}/{bins_total} bins hit, {len(waived)} excluded")
    report += [f"failed: {problem}" for problem in problems]
    report.append("result: " + ("fail" if problems else "pass"))
    Path(args.report).write_text("\n".join(report) + "\n")
    print(f"cover: {hit_total}/{bins_total} bins hit, {len(waived)} excluded, see {args.report}")
    for problem in problems:
        print(f"cover: {problem}")
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    rtl = commands.add_parser("rtl", help="line and branch coverage of the RTL from an lcov file")
    rtl.add_argument("--info", required=True)
    rtl.add_argument("--root", required=True, help="repository root")
    rtl.add_argument("--rtl", default="rtl", help="RTL folder, relative to the root")
    rtl.add_argument("--exclusions", required=True, help="lines of 'file | count or * | first line or * | reason'")
    rtl.add_argument("--lines", type=float, required=True, help="line target in percent")
    rtl.add_argument("--branches", type=float, required=True, help="branch target in percent")
    rtl.add_argument("--report", required=True)

    cover = commands.add_parser("cover", help="every bin of the test plan's cover points hit")
    cover.add_argument("--plan", required=True, help="test plan with a Cover points table")
    cover.add_argument("--exclusions", required=True, help="lines of 'cover point | bin | reason'")
    cover.add_argument("--report", required=True)
    cover.add_argument("inputs", nargs="+", help="cover point files (YAML) of the runs")

    args = parser.parse_args()
    try:
        return rtl_gate(args) if args.command == "rtl" else cover_gate(args)
    except (GateError, OSError) as error:
        print(f"{args.command}: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
