#!/usr/bin/env python3
"""Prove a mutant row equivalent to the design with a miter, or show that a control row is not."""

import argparse
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

from run import read_table  # noqa: E402

# Miter of each mutated module
MITERS = {
    "sb_ctx_adapter": "ctx_adapter_miter",
    "sb_release": "release_miter",
}

SBY = """[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang -DSYNTHESIS --top {top} -G Masked={masked} sb_pkg.sv original.sv mutant.sv {top}.sv
prep -top {top}

[files]
{package}
{work}/original.sv
{work}/mutant.sv
{miter}
"""


def prove(row, work, masked, timeout):
    """Run the miter of one row. Returns PASS, FAIL, or why there is no answer."""
    module = Path(row["file"]).stem
    if module not in MITERS:
        return f"no miter for {module}"
    top = MITERS[module]

    planted = subprocess.run(
        [sys.executable, str(HERE / "plant.py"), row["id"], str(work), "--table", str(ROOT / "dv/mutants/mutants.csv")],
        capture_output=True,
        text=True,
    )
    if planted.returncode != 0:
        return planted.stdout.strip() or "plant failed"

    job = work / "miter.sby"
    job.write_text(
        SBY.format(
            top=top,
            masked=int(masked),
            package=ROOT / "rtl/common/sb_pkg.sv",
            work=work,
            miter=HERE / f"{top}.sv",
        )
    )
    try:
        result = subprocess.run(
            ["sby", "-f", "-d", str(work / "miter"), str(job)], capture_output=True, text=True, timeout=timeout
        )
    except FileNotFoundError:
        return "sby not found"
    except subprocess.TimeoutExpired:
        return "timeout"
    (work / "sby.log").write_text(result.stdout + result.stderr)
    status = (work / "miter" / "status")
    words = status.read_text().split() if status.is_file() else []
    return words[0] if words else "no status"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--expect", choices=["PASS", "FAIL"], default="PASS")
    parser.add_argument("--unmasked", action="store_true", help="compare payloads in every cycle")
    parser.add_argument("--work", default=str(ROOT / "build/formal/mutants"))
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds")
    args = parser.parse_args()

    rows = [row for row in read_table(ROOT / "dv/mutants/mutants.csv") if row["id"] == args.id]
    if not rows:
        print(f"prove: {args.id} is not in the table")
        return 1

    name = args.id + ("_unmasked" if args.unmasked else "")
    work = Path(args.work).resolve() / name
    work.mkdir(parents=True, exist_ok=True)
    outcome = prove(rows[0], work, not args.unmasked, args.timeout)
    print(f"prove: {name} {outcome}, expected {args.expect}")
    return 0 if outcome == args.expect else 1


if __name__ == "__main__":
    sys.exit(main())
