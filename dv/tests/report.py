#!/usr/bin/env python3
"""Known-issue outcomes and the target figures of a run."""

import json
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def read_known(path):
    reasons = {}
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            name, _, reason = line.partition(":")
            reasons[name.strip()] = reason.strip()
    return reasons


def known(list_path, results_path, status_path=None):
    reasons = read_known(list_path)
    run = "passed"
    if status_path:
        status = Path(status_path)
        run = status.read_text().strip() if status.is_file() else "no status"
    outcomes = {}
    path = Path(results_path)
    if path.is_file():
        try:
            for case in ET.parse(path).getroot().iter("testcase"):
                name = f"{case.get('classname')}.{case.get('name')}"
                tags = {child.tag for child in case}
                outcomes[name] = "failed" if tags & {"failure", "error"} else (
                    "skipped" if "skipped" in tags else "passed")
        except ET.ParseError:
            pass
    for name, reason in reasons.items():
        outcome = outcomes.get(name, "did not run to completion")
        note = "  (now passes, take it off the known-issue list)" if outcome == "passed" else ""

        # A failed RTL assertion fails the run but no test in the results file
        if outcome == "passed" and run != "passed":
            outcome = f"passed in the results file, but the run ended {run}"
            note = "  (see the run's log for assertions before taking it off the list)"
        print(f"known issue: {name}: {outcome}; {reason}{note}")
    return 0


def figures(out_path, inputs, target="make test", tests="test_targets"):
    rows = []
    for source in inputs:
        for line in Path(source).read_text().splitlines():
            if line.strip():
                rows.append(json.loads(line))
    out = Path(out_path)
    out.parent.mkdir(parents=True, exist_ok=True)
    if not rows:
        out.write_text("Target figures\n==============\n\nNo target test ran to completion.\n")
        print(f"figures: none recorded, see {out}")
        return 1
    header = ("Figure", "Measured", "Target", "Result", "Test")
    body = [(row["figure"], f"{row['measured']} {row['unit']}".strip(), str(row["target"]), row["result"],
             row["test"] + (f" ({row['note']})" if row.get("note") else "")) for row in rows]
    widths = [max(len(header[i]), *(len(r[i]) for r in body)) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = ["Target figures", "==============", "",
             f"Measured by ``{target}`` in dv/tests (the target tests of {tests}).", "",
             rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip() for r in body]
    lines += [rule, ""]
    out.write_text("\n".join(lines))
    for row in body:
        print("figure: " + ", ".join(row))
    return 0


def cover(out_path, inputs):
    """Merge the cover points of every run and list the bins never hit."""
    import yaml
    from cocotb_coverage.coverage import merge_coverage

    present = [path for path in inputs if Path(path).is_file()]
    if not present:
        print("cover: no coverage file was written")
        return 1
    merged = Path(out_path).with_suffix(".yml")
    merge_coverage(lambda text: None, str(merged), *present)
    data = yaml.safe_load(merged.read_text())
    lines = []
    for name, item in sorted(data.items()):
        if "bins:_hits" not in item:
            continue
        missing = [str(b) for b, hits in item["bins:_hits"].items() if hits == 0]
        lines.append(f"{name}: {item['cover_percentage']}%" + (f", never hit: {', '.join(missing)}" if missing else ""))
    total = data.get("top", {}).get("cover_percentage")
    lines.append(f"all cover points: {total}%")
    Path(out_path).write_text("\n".join(lines) + "\n")
    print(f"cover: {total}% of the test plan's bins, see {out_path}")
    return 0


def main():
    if len(sys.argv) >= 4 and sys.argv[1] == "known":
        return known(*sys.argv[2:5])
    if len(sys.argv) >= 3 and sys.argv[1] == "cover":
        return cover(sys.argv[2], sys.argv[3:])
    if len(sys.argv) >= 3 and sys.argv[1] == "figures":
        inputs, options = [], {}
        words = iter(sys.argv[3:])
        for word in words:
            if word in ("--target", "--tests"):
                options[word[2:]] = next(words)
            else:
                inputs.append(word)
        return figures(sys.argv[2], inputs, **options)
    print("usage: report.py known LIST RESULTS [STATUS] | figures OUT FIGURES... [--target T] [--tests M] | cover OUT COVERAGE...")
    return 2


if __name__ == "__main__":
    sys.exit(main())
