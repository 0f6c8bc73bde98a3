#!/usr/bin/env python3
"""Sign-off figures of one laid-out unit, from the reports of the flow under laypnr."""
import pathlib
import re
import sys

FIELDS = {
    "nets_to_route": int,
    "nets_routed": int,
    "design_routed": int,
    "setup_slack_WC": float,
    "hold_slack_WC": float,
    "setup_slack_BC": float,
    "hold_slack_BC": float,
    "cells": int,
    "macros": int,
    "area_um2": float,
}


def fail(message):
    print(f"pnr_summary: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def signoff(path):
    figures = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?[0-9.]+(?:e-?[0-9]+)?)", line.strip())
        if not match or match.group(1) not in FIELDS:
            fail(f"{path}:{number}: cannot read '{line}'")
        figures[match.group(1)] = FIELDS[match.group(1)](match.group(2))
    missing = sorted(set(FIELDS) - set(figures))
    if missing:
        fail(f"{path} lacks {', '.join(missing)}")
    return figures


def drc_count(log, report):
    # The router prints the count after every pass; the last one stands.
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", read(log))
    if not counts:
        fail(f"{log} has no violation count from the router")
    listed = len(re.findall(r"^\s*violation type:", read(report), re.M))
    if listed != int(counts[-1]):
        fail(f"{report} lists {listed} violations and {log} counts {counts[-1]}")
    return int(counts[-1])


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_summary.py UNIT PNR_DIR")
    unit, pnr = sys.argv[1], pathlib.Path(sys.argv[2])
    layout = pnr / "layout" / unit
    reports = layout / "reports" / "asap7" / unit / "base"
    logs = layout / "logs" / "asap7" / unit / "base"

    figures = signoff(reports / "signoff.rpt")
    drc = drc_count(logs / "5_2_route.log", reports / "5_route_drc.rpt")
    commit = read(layout / "commit").strip()
    seconds = read(layout / "seconds").strip()

    status_file = pnr / "eqcheck" / unit / "status"
    if status_file.is_file():
        status = status_file.read_text().strip()
        if not status.isdigit():
            fail(f"{status_file}: cannot read '{status}'")
        eqcheck = "equal" if status == "0" else f"not proved (status {status})"
    else:
        eqcheck = "not run"

    routed = figures["nets_routed"] == figures["nets_to_route"] and figures["design_routed"] == 1
    checks = {
        "routed": routed,
        "drc": drc == 0,
        "setup WC": figures["setup_slack_WC"] >= 0,
        "setup BC": figures["setup_slack_BC"] >= 0,
        "hold WC": figures["hold_slack_WC"] >= 0,
        "hold BC": figures["hold_slack_BC"] >= 0,
        "eqcheck": eqcheck == "equal",
    }
    missed = [name for name, passed in checks.items() if not passed]

    print(f"Unit            {unit}")
    print(f"Sources         {commit}")
    print(f"Flow time       {seconds} s")
    print(f"Cells           {figures['cells']}")
    print(f"Macros          {figures['macros']}")
    print(f"Area            {figures['area_um2']:.1f} um2")
    print(f"Routed nets     {figures['nets_routed']} of {figures['nets_to_route']}")
    print(f"DRC             {drc}")
    print(f"Setup slack     WC {figures['setup_slack_WC']:.1f} ps, BC {figures['setup_slack_BC']:.1f} ps")
    print(f"Hold slack      WC {figures['hold_slack_WC']:.1f} ps, BC {figures['hold_slack_BC']:.1f} ps")
    print(f"Equivalence     {eqcheck}")
    print(f"Result          {'pass' if not missed else 'miss: ' + ', '.join(missed)}")
    sys.exit(0 if not missed else 2)


if __name__ == "__main__":
    main()
