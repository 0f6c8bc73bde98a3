#!/usr/bin/env python3
"""Write one mutant row's file with its module renamed to <module>_mutant, and the original beside it."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

from run import locate, read_table  # noqa: E402

ASYNC_RESET = re.compile(r"\s+or\s+negedge\s+rst_ni\b")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("out", help="folder for original.sv and mutant.sv")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.csv"))
    args = parser.parse_args()

    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    if not rows:
        print(f"plant: {args.id} is not in the table")
        return 1
    row = rows[0]

    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = locate([text.rstrip("\n") for text in lines], row)
    if index is None:
        print(f"plant: {args.id} line gone in {row['file']}")
        return 1
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"

    module = Path(row["file"]).stem
    source, count = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant", "".join(lines), flags=re.M)
    if count != 1:
        print(f"plant: module {module} not found once in {row['file']}")
        return 1

    # Both copies take the reset at the clock. A reset branch that holds its
    # register becomes a load of its own output under an asynchronous reset,
    # which the solver sees as a loop. The miter holds the reset for the whole
    # first step and compares from the second, where both forms agree.
    original, kept = ASYNC_RESET.subn("", (ROOT / row["file"]).read_text())
    source, planted = ASYNC_RESET.subn("", source)
    if kept != planted:
        print(f"plant: {args.id} changes the reset processes of {row['file']}")
        return 1

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "original.sv").write_text(original)
    (out / "mutant.sv").write_text(source)
    print(f"plant: {args.id} at {row['file']}:{index + 1}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
