#!/usr/bin/env python3
"""Writes the layout tops of the QPC engine's units, and of MTT's outstanding
manager, from their port lists."""
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]

# Engine, unit name, module, and the parameters that sb_cache passes besides CFG
UNITS = [
    ("qpc", "front", "sb_frontend", {"req_t": "qpc_req_t"}),
    ("qpc", "mshr", "sb_mshr", {}),
    ("qpc", "router", "sb_rsp_router", {"rsp_t": "qpc_rsp_t", "DataMask": "NumRequesters'(1 << ReqXlate) - 1'b1"}),
    ("qpc", "wb", "sb_wb_buffer", {}),
    ("qpc", "dwq", "sb_dwq", {}),
    ("qpc", "retry", "sb_retry_queue", {}),
    ("qpc", "lock", "sb_lock_table", {}),
    ("mtt", "mshr", "sb_mshr", {}),
]

# Configuration of each engine in sb_pkg
CONFIGS = {"qpc": "CfgQpc", "mtt": "CfgMtt"}


def header(module):
    text = (ROOT / "rtl" / "cache" / f"{module}.sv").read_text()
    match = re.search(rf"^module {module}\b.*?^\);", text, re.S | re.M)
    if not match:
        sys.exit(f"make_qpc_tops: no port list of {module}")
    lines = []
    for line in match.group(0).splitlines():
        line = re.sub(r"\s*//.*$", "", line)
        if line.strip():
            lines.append(line)
    return "\n".join(lines)


def top(engine, unit, module, passed):
    text = header(module)
    head, rest = text.split("#(", 1) if "#(" in text else (None, None)
    if head is None:
        sys.exit(f"make_qpc_tops: {module} has no parameter list")
    param_text, port_text = rest.split(") (", 1)

    # Every parameter is fixed, CFG to the engine's configuration of the package
    fixed = []
    names = []
    for item in param_text.split(",\n"):
        item = item.strip()
        if not item:
            continue
        item = re.sub(r"^parameter\b", "localparam", item)
        name = re.search(r"(\w+)\s*=", item).group(1)
        if name == "CFG":
            item = re.sub(r"=.*$", f"= sb_pkg::{CONFIGS[engine]}", item, flags=re.S)
            names.append(name)
        elif name in passed:
            item = re.sub(r"=.*$", f"= {passed[name]}", item, flags=re.S)
            names.append(name)
        fixed.append("    " + item)
    missing = set(passed) - set(names)
    if missing:
        sys.exit(f"make_qpc_tops: {module} has no parameter {', '.join(sorted(missing))}")

    head = head.replace(f"module {module}", f"module sb_pnr_{engine}_{unit}")
    overrides = ",\n".join(f"      .{name}({name})" for name in names)
    return (
        f"// Layout top of the {engine.upper()} engine's {module} at its release size, written by make_qpc_tops.py\n"
        f"{head}#(\n" + ",\n".join(fixed) + "\n) (" + port_text + "\n\n"
        f"  {module} #(\n{overrides}\n  ) u_unit (.*);\n\n"
        "endmodule\n"
    )


def main():
    out = pathlib.Path(__file__).resolve().parent
    for engine, unit, module, passed in UNITS:
        (out / f"sb_pnr_{engine}_{unit}.sv").write_text(top(engine, unit, module, passed))


if __name__ == "__main__":
    main()
