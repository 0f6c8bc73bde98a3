#!/usr/bin/env python3
"""Prove a mutant row equivalent to the design with a miter, or show that a control row is not."""

import argparse
import json
import os
import re
import signal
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

# Modules paired by the miter pass, each copy built with a small
# configuration. Both copies start from the same state, which is free, and
# take the reset in the first step only.
PAIRED = {
    "sb_tag_pipe": [
        "rtl/cache/sb_s3_resolve.sv", "rtl/cache/sb_pipe_tail.sv", "rtl/cache/sb_way_state.sv",
        "rtl/cache/sb_bank_pick.sv",
    ],
    "sb_retry_queue": ["rtl/common/sb_ram_1r1w.sv", "rtl/common/sb_first_one.sv", "rtl/common/sb_rr_pick.sv"],
    "sb_rsp_router": ["rtl/common/sb_ram_1r1w.sv", "rtl/common/sb_first_one.sv", "rtl/common/sb_rr_pick.sv"],
    "sb_mshr_wait": ["rtl/cache/sb_mshr_offer.sv", "rtl/common/sb_first_one.sv", "rtl/common/sb_rr_pick.sv"],
}

# Modules split out of the tag pipeline are paired inside it, because their
# own ports show S4 and S5 registers that the tag pipeline reads only under a
# valid. The mutant side's copy of the parent instantiates the mutant module.
PAIRED_WITHIN = {
    "sb_pipe_tail": "sb_tag_pipe",
    "sb_way_state": "sb_tag_pipe",
    "sb_bank_pick": "sb_tag_pipe",
}

# The parent copies take the reset at the clock, as plant.py makes the
# planted file's
ASYNC_RESET = re.compile(r"\s+or\s+negedge\s+rst_ni\b")

# Modules paired inside a wrapper of their own (dv/formal/mutants/<wrapper>.sv)
# with the unchanged files the wrapper needs. The mutant side's wrapper
# instantiates the mutant module.
WRAPPED = {
    "sb_maint": ("maint_pair", ["rtl/common/sb_fifo.sv", "rtl/top/sb_csr.sv"]),
}

# The slang reader of yosys does not take $onehot0 outside assertions, so the
# copies of the unchanged files spell it out: at most one bit set.
ONEHOT0 = re.compile(r"\$onehot0\((\w+)\)")

SMALL_CFG = (
    "'{ctx: sb_pkg::CTX_QPC, sets: 4, ways: 4, line_bytes: 2, entry_bytes: 2, pids: 4, retry_depth: 2, "
    "wb_slots: 2, rsp_fifo_depth: 2, dwq_depth: 2, lock_en: 1'b1}"
)
CFG_DEFAULT = re.compile(r"(parameter\s+cfg_t\s+CFG\s*=\s*)CfgQpc\b")

# The response router carries its response type as data and looks inside it
# only at the tag and status, which lead every type. Every other bit is moved
# through the banks and FIFOs lane by lane, so its pair is built with a
# response of the tag, the status and one data byte in place of the 2060-bit
# QPC one, and with entries only for the clients and the translation unit as
# in the MTT cache, which gives a 16-word bank RAM in place of 32.
NARROW_TYPE = {
    "sb_rsp_router": [
        (re.compile(r"(parameter\s+type\s+rsp_t\s*=\s*)qpc_rsp_t\b"), "logic [TagWidth + $bits(status_e) + 7:0]"),
        (re.compile(r"(parameter\s+logic\s+\[NumRequesters-1:0\]\s+DataMask\s*=\s*)'1"), "9'h07f"),
    ],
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

PAIR = """plugin -i slang
read_slang -DSYNTHESIS --top {module} --top {module}_mutant {params}{package} {others} {work}/original.sv {work}/mutant.sv
proc
memory -nomap{memory_options}
memory_map
opt_clean
miter -equiv -flatten -make_outputs{miter_options} -ignore_gold_x {module} {module}_mutant pair
hierarchy -top pair
expose -dff pair
write_rtlil {work}/pair.il
write_json {work}/pair.json
"""

SBY_PAIRED = """[options]
mode prove
depth {depth}
aigsmt none

[engines]
{engine}

[script]
read_rtlil pair.il
read_verilog -sv -formal pair_miter.sv
prep -top pair_miter

[files]
{work}/pair.il
{work}/pair_miter.sv
"""


def spelled_out(source):
    return ONEHOT0.sub(r"(((\1) & ((\1) - 1'b1)) == '0)", source)


def maint_lemmas(ports, wire):
    """Invariants of the register block and the engine's command queue, asserted on the original side.

    The register block pushes only cache numbers below five, and the queue
    holds count entries from its read pointer on, so every queued and
    running command names a cache below five. The mutant differs only for
    a cache of five or more, so with these the equality of the two sides is
    inductive.
    """
    engine = "gold.u_engine."
    command = len(ports[engine + "cmd_q"]["bits"])
    index = (command - 6) // 2
    cache = f"[{2 * index + 2}:{2 * index}]"
    count, read, write = (wire(engine + "u_queue." + name) for name in ("count_q", "read_ptr_q", "write_ptr_q"))
    lines = ["    if (!first_q) begin",
             f"      assert ({count} <= 3'd4);",
             f"      assert ({write} == queue_tail);",
             f"      assert ({wire(engine + 'cmd_q')}{cache} < 3'd5);"]
    wires = [f"  wire [1:0] queue_tail = {read} + {count}[1:0];"]
    slot = 0
    while engine + f"u_queue.storage_q[{slot}]" in ports:
        wires.append(f"  wire [1:0] queue_age_{slot} = 2'd{slot} - {read};")
        lines.append(f"      assert (queue_age_{slot} >= {count} || "
                     f"{wire(engine + f'u_queue.storage_q[{slot}]')}{cache} < 3'd5);")
        slot += 1
    lines.append("    end")
    return wires, lines


# Invariants that make a wrapped pair's proof inductive
LEMMAS = {
    "maint_pair": maint_lemmas,
}

# Rows whose fault is in a reset branch only, with the registers that may
# differ after the reset and for how many cycles. Both copies load every
# register by the same logic out of reset, so the register the fault holds
# differs only in the first cycle after the reset, and a register loaded from
# it only in the cycle after that. The pair asserts every register equal once
# its cycles are over, which makes the equality inductive, and k-induction
# proves it in a few minutes where abc pdr on the outputs alone ran past the
# time limit.
#
# A row whose fault changes only a value that no register and no output
# reads is settled with no window: every register is equal in every cycle.
SETTLED = {
    "M040": {"s4_tag_set_q": 1, "s5_tag_set_q": 2},
    "M087": {},
    "M088": {"slot_cell_q": 1},
    "M065": {"scrub_fix_way_q": 1},
    "M066": {"scrub_fix_q": 1, "s5_scrub_fixed_q": 2},
    "M004": {"s5_tag_valid_q": 1},
    "M070": {"bank_re_q": 1},
    "M125": {"hold_way_q": 1},
}


def router_reads(ports, gold, gate):
    """Bank read data of the response router, compared once the bank is read after the reset.

    With a read enable set in the first cycle out of reset, a bank's read
    register takes a word that the design never looks at, and keeps it up to
    the bank's next read. A port reads that register only in the cycle after
    a read it was granted, so we track which banks were read from the second
    cycle on and assert that every arriving head comes from one of them. A
    bank number past the last reads bank 0, as in the design.
    """
    banks = len(ports["gold.bank_re_q"]["bits"])
    read_enable = gold("gold.bank_re_q")
    wires = [f"  reg [{banks - 1}:0] loaded_q = '0;",
             "  always @(posedge clk_i)",
             f"    if (!first_q && !second_q) loaded_q <= loaded_q | {read_enable};"]
    lines = ["    if (!first_q && !second_q) begin"]
    for bank in range(banks):
        data = f"gold.g_bank[{bank}].u_ram.rdata_q"
        lines.append(f"      assert (!loaded_q[{bank}] || {gold(data)} == {gate(data.replace('gold.', 'gate.', 1))});")
    port = 0
    grants = gold("gold.read_grant_q")
    while f"gold.g_fifo[{port}].g_data.arrive_q" in ports:
        prefix = f"gold.g_fifo[{port}].g_data."
        arrive_bank, read_bank = gold(prefix + "arrive_bank_q"), gold(prefix + "read_bank_q")
        lines.append(f"      assert (!{gold(prefix + 'arrive_q')} || loaded_q[{arrive_bank} < {banks} ? {arrive_bank} : 0]);")
        lines.append(f"      assert (!{grants}[{port}] || {read_bank} < {banks} && {read_enable}[{read_bank}]);")
        port += 1
    lines.append("    end")
    return wires, lines, {"rdata_q"}


def router_cells(ports, gold, gate):
    """S5 ring words of the response router, compared where the design reads them.

    Each data FIFO slot records the ring word that holds its S5 response. A
    slot's word is written by the S5 push that fills the slot, and read only
    while the slot is counted and names the S5 bank, so we compare it only
    then. A bank's registered read address is compared in the cycles it
    reads. With the FIFO's pointer invariant (the write pointer is the
    count past the read pointer), which is proved as well, this is
    inductive.
    """
    lines = ["    if (!first_q) begin"]
    port = 0
    while f"gold.g_fifo[{port}].g_data.slot_cell_q" in ports:
        prefix = f"gold.g_fifo[{port}]."
        cells, banks = prefix + "g_data.slot_cell_q", prefix + "g_data.slot_bank_q"
        count, read = gold(prefix + "count_q"), gold(prefix + "read_ptr_q")
        depth = len(ports[banks]["bits"]) // 2
        width = len(ports[cells]["bits"]) // depth
        write = gold(prefix + "write_ptr_q")
        lines.append(f"      assert ((32'({read}) + 32'({count})) % 32'd{depth} == 32'({write}));")
        for slot in range(depth):
            counted = f"((32'd{slot} + 32'd{depth} - 32'({read})) % 32'd{depth}) < 32'({count})"
            field = f"[{width * (slot + 1) - 1}:{width * slot}]"
            lines.append(f"      assert (!({counted} && {gold(banks)}[{2 * slot + 1}:{2 * slot}] == 2'd0) || "
                         f"{gold(cells)}{field} == {gate(cells.replace('gold.', 'gate.', 1))}{field});")
        port += 1
    read_enable, address = gold("gold.bank_re_q"), "gold.bank_raddr_q"
    banks = len(ports["gold.bank_re_q"]["bits"])
    width = len(ports[address]["bits"]) // banks
    for bank in range(banks):
        field = f"[{width * (bank + 1) - 1}:{width * bank}]"
        lines.append(f"      assert (!{read_enable}[{bank}] || "
                     f"{gold(address)}{field} == {gate(address.replace('gold.', 'gate.', 1))}{field});")
    lines.append("    end")
    return [], lines, {"slot_cell_q", "bank_raddr_q"}


def wait_holds(ports, gold, gate):
    """Held ways of the wait queue, compared where the design reads them.

    A PID's held way is read only while it holds one, and the registered
    copies of a held way (the S3 lookup and the end of a hold) only under
    their own valids, so we compare each of them only then.
    """
    holds, ways = gold("gold.hold_valid_q"), "gold.hold_way_q"
    pids = len(ports["gold.hold_valid_q"]["bits"])
    width = len(ports[ways]["bits"]) // pids
    lines = ["    if (!first_q) begin"]
    for pid in range(pids):
        field = f"[{width * (pid + 1) - 1}:{width * pid}]"
        lines.append(f"      assert (!{holds}[{pid}] || {gold(ways)}{field} == {gate(ways.replace('gold.', 'gate.', 1))}{field});")
    for valid, value in (("gold.end_valid_q", "gold.end_way_q"), ("gold.hold_s3_valid_o", "gold.hold_s3_way_o")):
        lines.append(f"      assert (!{gold(valid)} || {gold(value)} == {gate(value.replace('gold.', 'gate.', 1))});")
    lines.append("    end")
    return [], lines, {"hold_way_q", "end_way_q", "hold_s3_way_o"}


def joined(*readers):
    """Late reads of several kinds in one pair."""
    def read(ports, gold, gate):
        wires, lines, late = [], [], set()
        for reader in readers:
            more_wires, more_lines, more_late = reader(ports, gold, gate)
            wires, lines, late = wires + more_wires, lines + more_lines, late | more_late
        return wires, lines, late
    return read


# Registers of a settled pair that differ for a while after the reset, with
# the invariants that say when the design reads them, per module and, where
# a row needs more, per row
LATE_READS = {
    "sb_rsp_router": router_reads,
    "sb_mshr_wait": wait_holds,
}
LATE_READS_ROW = {
    "M088": joined(router_reads, router_cells),
}

# Outputs of a paired module that the cache reads only under a valid, with
# that valid. The pair compares them only while the valid is high. The retry
# queue's bind way reaches the outstanding manager as the way of a bind's
# CMD_MISS, which the table takes only under cmd_valid_i.
OUTPUT_VALIDS = {
    "sb_retry_queue": {"bind_way_o": "bind_valid_o"},
    "sb_mshr_wait": {"hold_s3_way_o": "hold_s3_valid_o"},
}

# Paired modules whose read address flops stay out of their memories' read
# ports. Merged into a port, such a flop becomes a read register with a
# generated name, which expose -dff leaves out, so it starts apart in the two
# copies. The retry queue reads its control words at registered slots.
PLAIN_READS = {"sb_retry_queue"}


def pair_miter(ports, equal_start, lemmas=None, settled=None, late_reads=None, valids=None):
    """Top of a pair: every input free and shared, and each register equal in both copies at the start.

    Without the equal start the copies' registers start apart, a control that
    must fail wherever state without a reset reaches an output. With lemmas,
    the two copies' registers are also asserted equal in every later step,
    beside the lemmas' own invariants. With valids, each output is compared
    on its own, and an output named there only while its valid is high.
    """
    inputs = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "input" and name not in ("in_clk_i", "in_rst_ni")]
    states = [(name, len(port["bits"])) for name, port in ports.items()
              if port["direction"] == "output" and name.startswith("gold.")]
    gate = {name for name, port in ports.items() if port["direction"] == "output" and name.startswith("gate.")}
    lines = ["module pair_miter (", "    input clk_i,", "    input rst_ni,"]
    lines += [f"    input [{width - 1}:0] {name}," for name, width in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", "  wire trigger;"]
    pairs = []
    for number, (name, width) in enumerate(states):
        twin = "gate." + name[len("gold."):]
        if twin not in gate:
            continue
        lines += [f"  wire [{width - 1}:0] gold_{number};", f"  wire [{width - 1}:0] gate_{number};"]
        pairs.append((number, name, twin))
    wires = {name: f"gold_{number}" for number, name, _ in pairs}
    extra_wires, extra_lines = lemmas(ports, wires.__getitem__) if lemmas else ([], [])
    late = set()
    if late_reads:
        twins = {twin: f"gate_{number}" for number, _, twin in pairs}
        late_wires, late_lines, late = late_reads(ports, wires.__getitem__, twins.__getitem__)
        extra_lines = extra_lines + late_lines
    lines += extra_wires
    # Each output's own compare from the miter pass, which ignores the
    # gold copy's unknown bits as the trigger does
    outputs = []
    if valids is not None:
        outputs = [(name[len("gold_"):], len(port["bits"])) for name, port in ports.items()
                   if port["direction"] == "output" and name.startswith("gold_")]
        for name, width in outputs:
            lines += [f"  wire [{width - 1}:0] gold_{name};", f"  wire cmp_{name};"]
    lines += ["  pair u_pair (", "      .in_clk_i(clk_i),", "      .in_rst_ni(rst_ni),"]
    lines += [f"      .{name}({name})," for name, _ in inputs]
    for number, name, twin in pairs:
        lines += [f"      .\\{name} (gold_{number}),", f"      .\\{twin} (gate_{number}),"]
    for name, _ in outputs:
        lines += [f"      .gold_{name}(gold_{name}),", f"      .cmp_{name}(cmp_{name}),"]
    lines += ["      .trigger(trigger)", "  );", "  reg first_q = 1'b1;",
              "  always @(posedge clk_i) first_q <= 1'b0;",
              "  reg second_q = 1'b0;",
              "  always @(posedge clk_i) second_q <= first_q;",
              "  reg [1:0] step_q = 2'd0;",
              "  always @(posedge clk_i) if (step_q != 2'd3) step_q <= step_q + 2'd1;"]
    if late_reads:
        lines += late_wires
    lines += ["  always @* begin",
              "    if (first_q) assume (!rst_ni);",
              "    else assume (rst_ni);"]
    if valids is None:
        lines.append("    if (!first_q) assert (!trigger);")
    for name, _ in outputs:
        valid = valids.get(name)
        guard = f"!first_q && gold_{valid}" if valid else "!first_q"
        lines.append(f"    if ({guard}) assert (cmp_{name});")
    if equal_start:
        lines += [f"    if (first_q) assume (gold_{number} == gate_{number});" for number, _, _ in pairs]
    if lemmas:
        lines += [f"    if (!first_q) assert (gold_{number} == gate_{number});" for number, _, _ in pairs]
    lines += extra_lines
    if settled is not None:
        # The step count agrees with the first two steps' flags, which
        # k-induction does not know from a free start
        lines += ["    assert (first_q == (step_q == 2'd0));", "    assert (second_q == (step_q == 2'd1));"]
        for number, name, _ in pairs:
            cycles = settled.get(name.split(".")[-1], 0)
            if cycles == 0:
                lines.append(f"    if (second_q) assert (gold_{number} == gate_{number});")
            if name.split(".")[-1] not in late:
                lines.append(f"    if (step_q >= 2'd{max(2, cycles + 1)}) assert (gold_{number} == gate_{number});")
    lines += ["  end", "endmodule", ""]
    return "\n".join(lines), len(pairs)


def prove(row, work, masked, timeout, every_output=False):
    """Run the miter of one row. Returns PASS, FAIL, or why there is no answer."""
    module = Path(row["file"]).stem
    parent = PAIRED_WITHIN.get(module)
    if module not in MITERS and module not in PAIRED and module not in WRAPPED and parent is None:
        return f"no miter for {module}"
    top = MITERS.get(module, "pair_miter")

    planted = subprocess.run(
        [sys.executable, str(HERE / "plant.py"), row["id"], str(work), "--table", str(ROOT / "dv/mutants/mutants.csv")],
        capture_output=True,
        text=True,
    )
    if planted.returncode != 0:
        return planted.stdout.strip() or "plant failed"

    job = work / "miter.sby"
    lemmas = None
    valids = OUTPUT_VALIDS.get(module) if masked and not every_output else None
    if module in WRAPPED:
        wrapper, needed = WRAPPED[module]
        others = []
        for name in needed:
            others.append(work / Path(name).name)
            others[-1].write_text(spelled_out((ROOT / name).read_text()))
        text = (HERE / f"{wrapper}.sv").read_text()
        twin, renamed = re.subn(rf"^module\s+{wrapper}\b", f"module {wrapper}_mutant", text, flags=re.M)
        twin, placed = re.subn(rf"^(\s*){module}(\s+u_)", rf"\g<1>{module}_mutant\g<2>", twin, flags=re.M)
        if renamed != 1 or placed != 1:
            return f"wrapper {wrapper} does not hold {module} once"
        (work / f"{wrapper}.sv").write_text(text)
        (work / f"{wrapper}_mutant.sv").write_text(twin)
        others += [work / f"{wrapper}.sv", work / f"{wrapper}_mutant.sv"]
        script = PAIR.format(
            module=wrapper,
            params="" if masked else "-G Bypass=1 ",
            package=ROOT / "rtl/common/sb_pkg.sv",
            others=" ".join(str(path) for path in others),
            work=work,
            memory_options="",
            miter_options="",
        )
        lemmas = LEMMAS.get(wrapper) if masked else None
    elif module in PAIRED or parent is not None:
        for name in ("original.sv", "mutant.sv"):
            text, count = CFG_DEFAULT.subn(r"\g<1>" + SMALL_CFG, (work / name).read_text())
            if count != 1:
                return f"configuration of {module} not found"
            for pattern, narrow in NARROW_TYPE.get(module, []):
                text, count = pattern.subn(r"\g<1>" + narrow, text)
                if count != 1:
                    return f"parameter of {module} not found: {pattern.pattern}"
            (work / name).write_text(text)
        others = [str(ROOT / name) for name in PAIRED.get(module, [])]
        if parent is not None:
            source = ASYNC_RESET.sub("", (ROOT / f"rtl/cache/{parent}.sv").read_text())
            source, count = CFG_DEFAULT.subn(r"\g<1>" + SMALL_CFG, source)
            twin, renamed = re.subn(rf"^module\s+{parent}\b", f"module {parent}_mutant", source, flags=re.M)
            twin, placed = re.subn(rf"^(\s*){module}(\s+#)", rf"\g<1>{module}_mutant\g<2>", twin, flags=re.M)
            if count != 1 or renamed != 1 or placed != 1:
                return f"{parent} does not hold {module} once"
            (work / f"{parent}.sv").write_text(source)
            (work / f"{parent}_mutant.sv").write_text(twin)
            others = [str(ROOT / name) for name in PAIRED[parent] if Path(name).stem != module]
            others += [str(work / f"{parent}.sv"), str(work / f"{parent}_mutant.sv")]
        script = PAIR.format(
            module=parent or module,
            params="",
            package=ROOT / "rtl/common/sb_pkg.sv",
            others=" ".join(others),
            work=work,
            memory_options=" -nordff" if module in PLAIN_READS else "",
            miter_options=" -make_outcmp" if valids is not None else "",
        )
    if module in WRAPPED or module in PAIRED or parent is not None:
        paired = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        (work / "pair.log").write_text(paired.stdout + paired.stderr)
        if paired.returncode != 0:
            return "pairing failed"
        ports = json.loads((work / "pair.json").read_text())["modules"]["pair"]["ports"]

        # A wrapped pair always starts equal, and its control is the bypass
        settled = SETTLED.get(row["id"]) if masked else None
        late_reads = LATE_READS_ROW.get(row["id"], LATE_READS.get(module)) if settled is not None else None
        if valids is not None and not {name for pair in valids.items() for name in pair} <= {
                name[len("gold_"):] for name in ports if name.startswith("gold_")}:
            return f"an output of OUTPUT_VALIDS is not a port of {module}"
        text, count = pair_miter(ports, masked or module in WRAPPED, lemmas, settled, late_reads, valids)
        if count == 0:
            return "no registers paired"
        (work / "pair_miter.sv").write_text(text)
        # Bitwuzla takes the settled pairs of the tag pipeline in about a
        # minute each, where Yices took five to eight. The maintenance pair's
        # lemmas make it inductive in two steps, which takes seconds where
        # abc pdr took two minutes.
        if settled is not None:
            engine, depth = "smtbmc bitwuzla", max(settled.values(), default=0) + 2
        elif lemmas is not None:
            engine, depth = "smtbmc bitwuzla", 2
        else:
            engine, depth = "abc pdr", 20
        job.write_text(SBY_PAIRED.format(work=work, engine=engine, depth=depth))
    else:
        job.write_text(
            SBY.format(
                top=top,
                masked=int(masked),
                package=ROOT / "rtl/common/sb_pkg.sv",
                work=work,
                miter=HERE / f"{top}.sv",
            )
        )
    # The solvers run in their own session, so that a time-out stops them all
    try:
        process = subprocess.Popen(
            ["sby", "-f", "-d", str(work / "miter"), str(job)],
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )
    except FileNotFoundError:
        return "sby not found"
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "timeout"
    (work / "sby.log").write_text(output)
    status = (work / "miter" / "status")
    words = status.read_text().split() if status.is_file() else []
    return words[0] if words else "no status"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--expect", choices=["PASS", "FAIL"], default="PASS")
    parser.add_argument("--unmasked", action="store_true",
                        help="compare payloads in every cycle, start a pair's registers apart, or queue a "
                        "wrapped pair's commands past the register block")
    parser.add_argument("--every-output", action="store_true",
                        help="compare every output of a pair in every cycle, with the registers started equal")
    parser.add_argument("--work", default=str(ROOT / "build/formal/mutants"))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds")
    args = parser.parse_args()

    rows = [row for row in read_table(ROOT / "dv/mutants/mutants.csv") if row["id"] == args.id]
    if not rows:
        print(f"prove: {args.id} is not in the table")
        return 1

    name = args.id + ("_unmasked" if args.unmasked else "") + ("_every_output" if args.every_output else "")
    work = Path(args.work).resolve() / name
    work.mkdir(parents=True, exist_ok=True)
    outcome = prove(rows[0], work, not args.unmasked, args.timeout, args.every_output)
    print(f"prove: {name} {outcome}, expected {args.expect}")
    return 0 if outcome == args.expect else 1


if __name__ == "__main__":
    sys.exit(main())
