#!/usr/bin/env python3
"""Lockstep equivalence check of two RTL revisions of one engine: build, run seeds, compare every output."""

import argparse
import os
import pathlib
import re
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ENGINES = {
    "qpc": ("sb_cache_qpc", "sb_pkg::CfgQpc", "qpc_req_t", "qpc_rsp_t", False),
    "pnr_qpc": ("sb_pnr_qpc", "sb_pnr_pkg::CfgQpc", "qpc_req_t", "qpc_rsp_t", False),
    "mtt": ("sb_cache_mtt", "sb_pkg::CfgMtt", "mtt_req_t", "mtt_rsp_t", True),
    "pnr_mtt": ("sb_pnr_mtt", "sb_pnr_pkg::CfgMtt", "mtt_req_t", "mtt_rsp_t", True),
}


def build(work, engine, jobs):
    top, cfg, req, rsp, mtt = ENGINES[engine]
    out = work / engine
    out.mkdir(parents=True, exist_ok=True)
    binary = out / "obj" / "Vlockstep_tb"
    defines = ["+define+LS_NEW=%s" % top, "+define+LS_OLD=old_%s" % top,
               "+define+LS_CFG=%s" % cfg, "+define+LS_REQ=%s" % req, "+define+LS_RSP=%s" % rsp]
    if mtt:
        defines.append("+define+LS_MTT")
    cmd = ["verilator", "--binary", "--timing", "-j", str(jobs), "--build-jobs", str(jobs),
           "-O3", "--x-assign", "0", "--x-initial", "0", "--assert",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "-CFLAGS", "-O1",
           "-Mdir", str(out / "obj"), "--top-module", "lockstep_tb", *defines,
           "-f", str(work / "old" / "files.f"), "-f", str(work / "new" / "files.f"),
           str(HERE / "lockstep_tb.sv")]
    with open(out / "build.log", "w") as log:
        status = subprocess.run(cmd, stdout=log, stderr=subprocess.STDOUT).returncode
    if status != 0 or not binary.exists():
        print("lockstep: build of %s failed, see %s" % (engine, out / "build.log"))
        sys.exit(2)
    return binary


def run(binary, seed, cycles, log_path, trace):
    args = [str(binary), "+seed=%d" % seed, "+cycles=%d" % cycles]
    if trace:
        args.append("+trace")
    with open(log_path, "w") as log:
        status = subprocess.run(args, stdout=log, stderr=subprocess.STDOUT).returncode
    text = pathlib.Path(log_path).read_text()
    if "LOCKSTEP FAIL" in text:
        return "fail", text
    if status != 0 or "LOCKSTEP PASS" not in text:
        return "error", text
    return "pass", text


def counts(text):
    found = {}
    for line in text.splitlines():
        if line.startswith("counts "):
            for key, value in re.findall(r"(\w+) (\d+)", line):
                found[key] = found.get(key, 0) + int(value)
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=pathlib.Path,
                        help="folder that prepare.py filled")
    parser.add_argument("--engine", choices=sorted(ENGINES), default="pnr_qpc")
    parser.add_argument("--seeds", default="1,2,3,4,5")
    parser.add_argument("--cycles", type=int, default=50000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--trace", action="store_true")
    args = parser.parse_args()

    work = args.work.resolve()
    binary = work / args.engine / "obj" / "Vlockstep_tb"
    if not args.no_build:
        binary = build(work, args.engine, args.jobs)
    old = (work / "old" / "revision").read_text().strip()
    new = (work / "new" / "revision").read_text().strip()
    print("lockstep: %s, old %s, new %s" % (args.engine, old, new))

    total = {}
    cycles = 0
    failed = []
    for seed in [int(s) for s in args.seeds.split(",") if s]:
        log_path = work / args.engine / ("seed%d.log" % seed)
        outcome, text = run(binary, seed, args.cycles, log_path, args.trace)
        print("lockstep: seed %d %s (%s)" % (seed, outcome, log_path))
        if outcome != "pass":
            failed.append(seed)
            for line in text.splitlines():
                if line.startswith(("LOCKSTEP", "  old", "  new", "%Error", "[")):
                    print("  " + line)
            continue
        cycles += args.cycles
        for key, value in counts(text).items():
            total[key] = total.get(key, 0) + value

    print("lockstep: %d cycles passed over %d seeds" % (cycles, len(args.seeds.split(",")) - len(failed)))
    for key in sorted(total):
        print("  %-28s %d" % (key, total[key]))
    print("%d passed, %d failed" % (len(args.seeds.split(",")) - len(failed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
