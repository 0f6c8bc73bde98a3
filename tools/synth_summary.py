#!/usr/bin/env python3
"""Summary of one gatesyn run: figures, worst paths and the messages on the RTL."""
import collections
import pathlib
import re
import sys


def fail(message):
    print(f"synth_summary: {message}", file=sys.stderr)
    sys.exit(1)


def read(run, name):
    path = run / name
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path.read_text()


def figure(text, key, source):
    match = re.search(rf"^{key}\s+(-?[0-9.]+)\s*$", text, re.M)
    if not match:
        fail(f"no '{key}' in {source}")
    return float(match.group(1))


def parse_paths(text):
    paths = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.M)[1:]:
        head = re.match(r"Endpoint (\S+), slack (-?[0-9.]+)", block)
        start = re.search(r"^Startpoint (\S+)", block, re.M)
        if not head or not start:
            fail("a path in paths.rpt has no endpoint, slack or start point")
        cells = re.findall(r"^\s+-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s.*?(\S+) -> (\S+) \((\S+)\)", block, re.M)
        start_pin = start.group(1).rstrip(",")
        # An input port wired straight to a register has no cell on its path
        if not cells:
            if not re.search(rf"^\s+-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s.*?{re.escape(start_pin)} \(port\)", block, re.M):
                fail(f"the path to {head.group(1)} lists no cells")
            paths.append((float(head.group(2)), start_pin, head.group(1), 0))
            continue
        # The launching register or macro is the first cell when the path
        # starts at a clock pin, and is not counted as logic.
        depth = len(cells) - (1 if start_pin.endswith(cells[0][0].split("/")[-1]) and "/" in start_pin else 0)
        paths.append((float(head.group(2)), start_pin, head.group(1), depth))
    return paths


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_summary.py RUN_DIR TOP")
    run = pathlib.Path(sys.argv[1])
    top = sys.argv[2]

    results = read(run, "results.rpt")
    log = read(run, "synth.log")
    wns = figure(read(run, "wns.rpt"), "wns", "wns.rpt")
    tns = figure(read(run, "tns.rpt"), "tns", "tns.rpt")
    area = figure(read(run, "area.rpt"), "area", "area.rpt")
    cells = int(figure(results, "cells", "results.rpt"))
    registers = int(figure(results, "registers", "results.rpt"))
    memories = [line for line in read(run, "memories.rpt").splitlines() if line and not line.startswith("#")]
    paths = parse_paths(read(run, "paths.rpt"))
    if wns < 0 and not paths:
        fail("the worst slack is negative but paths.rpt holds no path")
    estimate = re.search(r"\[FLOW-040\] (.*)", log)
    if not estimate:
        fail("synth.log has no result line (FLOW-040)")

    commit = read(run, "commit").strip()
    seconds = read(run, "seconds").strip()
    netlist = run / f"{top}.v"
    if not netlist.is_file():
        fail(f"no netlist {netlist}")

    macros = collections.Counter()
    for line in read(run, "cells.rpt").splitlines():
        match = re.match(r"\s*(\d+)\s+[0-9.]+\s+(fake\S+)", line)
        if match:
            macros[match.group(2)] += int(match.group(1))

    codes = collections.Counter(re.findall(r"^(?:Warning|ERROR|Error): \[([A-Z]+-\d+)\]", log, re.M))
    print(f"Top              {top}")
    print(f"Sources          {commit}")
    print(f"Run time         {seconds} s")
    print(f"Memory limit     {read(run, 'memory_limit').strip()} bits")
    trees = read(run, 'pin_trees').strip()
    print(f"Pin trees        " + (f"signals to {trees} or more data pins buffered" if trees else "none, left to layout"))
    print(f"WNS              {wns:.1f} ps (netlist, ideal clocks, before repair)")
    print(f"TNS              {tns:.1f} ps")
    print(f"Cells            {cells} ({registers} registers)")
    print(f"Area             {area:.1f} um2")
    print(f"Macros           " + (", ".join(f"{count} x {name}" for name, count in sorted(macros.items())) or "none"))
    print(f"Layout estimate  {estimate.group(1)}")
    print(f"Memories in flops {len(memories)}, largest " +
          (max(memories, key=lambda m: int(re.search(r'= (\d+) bits', m).group(1))) if memories else "none"))
    print("Warnings         " + (", ".join(f"{code} x{count}" for code, count in sorted(codes.items())) or "none"))
    print()
    # One line per pair of buses, so the bits of one word do not fill the list
    worst = {}
    for slack, start, end, depth in paths:
        key = (re.sub(r"\[\d+\]", "[*]", start), re.sub(r"\[\d+\]", "[*]", end))
        if key not in worst:
            worst[key] = (slack, depth)
    print(f"{len(paths)} worst endpoints read, the 20 worst pairs of start and end bus:")
    print(f"{'Slack':>9}  {'Depth':>5}  Start point -> End point")
    for (start, end), (slack, depth) in list(worst.items())[:20]:
        print(f"{slack:9.1f}  {depth:5d}  {start} -> {end}")


if __name__ == "__main__":
    main()
