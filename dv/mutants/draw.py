#!/usr/bin/env python3
"""Draw RTL lines for planted faults and add them to the mutant table."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from run import locate

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
SOURCES = ["rtl/cache/*.sv", "rtl/top/*.sv", "rtl/xlate/*.sv", "rtl/common/sb_secded_*.sv", "syn/ram/*.sv"]

TABLE_NOTE = (
    "# These are deliberate test bugs. Rows are added by dv/mutants/draw.py, and each row is planted "
    "only in a copy of the tree under build/mutants/<id>/ by dv/mutants/run.py, never in the design."
)
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "reason"]

# Files of one unit
UNIT_OF_MODULE = {
    "sb_wrr_arbiter": "frontend",
    "sb_dwq": "tag_pipe",
    "sb_s3_resolve": "tag_pipe",
    "sb_pipe_tail": "tag_pipe",
    "sb_way_state": "tag_pipe",
    "sb_bank_pick": "tag_pipe",
    "sb_release": "mshr",
    "sb_mshr_offer": "mshr",
    "sb_mshr_table": "mshr",
    "sb_mshr_fill": "mshr",
    "sb_mshr_wait": "mshr",
    "sb_line_ram": "mshr",
    "sb_ctx_addr": "ctx_adapter",
    "sb_ctx_rsp": "ctx_adapter",
    "sb_xlate_check": "xlate",
    "sb_xlate_hold": "xlate",
    "sb_xlate_leaf": "xlate",
    "sb_secded_enc": "secded",
    "sb_secded_dec": "secded",
}

# Folders of one unit, for modules whose names other folders share
UNIT_OF_FOLDER = {
    "syn/ram": "syn_ram",
}

DECLARATION = re.compile(
    r"^(?:(?:module|endmodule|package|endpackage|import|input|output|inout|parameter|localparam|"
    r"logic|wire|reg|bit|byte|int|integer|genvar|typedef|struct|union|enum|function|endfunction|"
    r"task|endtask|generate|endgenerate|always_ff|always_comb|always_latch|always|initial|final|"
    r"automatic)\b|[()#.`}]|[A-Za-z_]\w*_[et]\s)"
)
CHECKS = re.compile(
    r"\b(assert|assume|cover|property|endproperty|sequence|endsequence)\b|\$(error|fatal|warning|info|display)\b|\""
)
CONDITION = re.compile(r"\b(if|case|unique|priority)\b|\?")
CONTROL_NAME = re.compile(
    r"(^|_)(valid|ready|state|busy|pend|pending|full|empty|grant|credit|count|ptr|pointer|head|"
    r"tail|lock|locked|wake|park|parked|alloc|free|ack|req|en|sel|hit|stall|pop|push|done|last|"
    r"take|load|accept|flight|wait|next|has|avail|skip|replay|keep|kill|first|busy)(_|$)"
)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def committed_text(relative):
    """A file as committed at HEAD, so that every row refers to a known version."""
    result = subprocess.run(
        ["git", "-C", str(ROOT), "show", f"HEAD:{relative}"], capture_output=True, text=True, check=True
    )
    return result.stdout


def candidate_lines(text):
    """Yield (line number, text, class) for lines that a fault can be planted in."""
    in_header = False
    in_checks = 0
    in_statement_check = False
    depth_block_comment = False
    for number, raw in enumerate(text.splitlines(), 1):
        text = raw.strip()
        if depth_block_comment:
            if "*/" in text:
                depth_block_comment = False
            continue
        if text.startswith("/*"):
            depth_block_comment = "*/" not in text
            continue

        # Simulation-only checks
        if re.match(r"`ifndef\s+SYNTHESIS", text) or re.match(r"`ifdef\s+\w*ASSERT", text):
            in_checks += 1
            continue
        if in_checks:
            if text.startswith("`if"):
                in_checks += 1
            elif text.startswith("`endif"):
                in_checks -= 1
            continue

        code = strip_comment(text)
        if not code:
            continue

        # Module header with its ports
        if re.match(r"module\b", code):
            in_header = not code.endswith(");")
            continue
        if in_header:
            if code.endswith(");"):
                in_header = False
            continue

        # Assertions outside the guarded block, up to their semicolon
        if in_statement_check:
            in_statement_check = not code.endswith(";")
            continue
        if CHECKS.search(code):
            in_statement_check = not code.endswith(";")
            continue

        if DECLARATION.match(code):
            continue
        if re.match(r"[A-Za-z_][\w:]*\s+(#\s*\(|[A-Za-z_]\w*\s*\()", code) and "<=" not in code:
            continue  # instance
        if re.match(r"[\w\s,'\[\]:]+:\s*$", code):
            continue  # case label alone
        if re.match(r"(end\s+else\s+)?if\s*\(\s*!\s*rst_ni\s*\)", code):
            continue  # reset branch
        if re.search(r"\bbegin\s*:\s*g_", code) and re.match(r"(end\s+else\s+)?(if|for)\b", code):
            continue  # generate block chosen by parameters

        yield number, raw, classify(code)


def classify(code):
    if CONDITION.search(code) or re.search(r"&&|\|\||==|!=|!(?!=)", code):
        return "control"
    target = re.match(r"(?:assign\s+)?([A-Za-z_]\w*)", code)
    if target and CONTROL_NAME.search(target.group(1)):
        return "control"
    return "other"


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


# Fault operators, in a fixed order
def invert_condition(code):
    match = re.search(r"\b(if)\s*\(", code)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(code, open_index)
    if close_index < 0:
        return None
    inner = code[open_index + 1 : close_index]
    return code[: open_index + 1] + "!(" + inner + ")" + code[close_index:]


def swap_and_or(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    swapped = "||" if match.group(0) == "&&" else "&&"
    return code[: match.start()] + swapped + code[match.end() :]


def swap_equality(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(0) == "==" else "=="
    return code[: match.start()] + swapped + code[match.end() :]


def off_by_one(code):
    # A literal on the right of an assignment or in a comparison, never a width
    body_start = max(code.find("<="), code.find("="), code.find("("))
    pattern = re.compile(r"(?<![\w'$\[:])(\d+)?'([dhb])([0-9a-fA-F_]+)|(?<![\w'$\[:.])(\d+)(?![\w'\]:.])")
    for match in pattern.finditer(code):
        if match.start() <= body_start:
            continue
        if match.group(2):
            width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
            radix = {"d": 10, "h": 16, "b": 2}[base]
            value = int(digits, radix)
            limit = (1 << int(width)) - 1 if width else None
            new_value = value - 1 if limit is not None and value >= limit else value + 1
            digits_new = {"d": str, "h": lambda v: format(v, "x"), "b": lambda v: format(v, "b")}[base](
                new_value
            )
            literal = f"{width or ''}'{base}{digits_new}"
        else:
            literal = str(int(match.group(4)) + 1)
        return code[: match.start()] + literal + code[match.end() :]
    return None


def drop_or_term(code):
    operand = r"(?:~|!)?(?:\([^()]*\)|[A-Za-z_][\w.]*(?:\[[^\]]*\])*|\d*'[dhb][0-9a-fA-F_]+)"
    match = re.search(r"(?<=[\w)\]])\s*(\|\||\|)(?![|=>-])\s*" + operand, code)
    if not match:
        return None
    return code[: match.start()] + code[match.end() :]


def hold_register(code):
    target = r"([A-Za-z_][\w.]*(?:\[(?:[^\[\]]|\[[^\]]*\])*\])*)"
    match = re.match(r"(\s*)" + target + r"(\s*<=\s*)(.+);\s*$", code)
    if not match:
        match = re.match(r"(.*\)\s*)" + target + r"(\s*<=\s*)(.+);\s*$", code)
    if not match or match.group(4).strip() == match.group(2):
        return None
    return code[: match.start(4)] + match.group(2) + ";"


OPERATORS = [
    ("invert_condition", invert_condition),
    ("swap_and_or", swap_and_or),
    ("swap_equality", swap_equality),
    ("off_by_one", off_by_one),
    ("drop_or_term", drop_or_term),
    ("hold_register", hold_register),
]


def choose_fault(raw, key, seed):
    """Pick one applicable operator for a line, the same one on every run."""
    code = strip_comment(raw)
    comment = raw[len(code) :]
    applicable = []
    for name, operator in OPERATORS:
        new = operator(code)
        if new is not None and new != code:
            applicable.append((name, new + comment))
    if not applicable:
        return None
    digest = hashlib.sha256(f"{seed}:{key}".encode()).digest()
    return applicable[int.from_bytes(digest[:4], "big") % len(applicable)]


def random_source(seed, size=1 << 20):
    """Bytes for shuf --random-source, fixed by the seed."""
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{seed}:{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(prefix="mutant-draw-", delete=False)
    handle.write(bytes(out))
    handle.close()
    return handle.name


def shuffle(items, count, source):
    if not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def unit_of(path):
    folder = path.parent.relative_to(ROOT).as_posix()
    if folder in UNIT_OF_FOLDER:
        return UNIT_OF_FOLDER[folder]
    module = path.stem
    return UNIT_OF_MODULE.get(module, module.removeprefix("sb_"))


def cocotb_modules(folder):
    if not (folder / "Makefile").is_file():
        return []
    return sorted(p.stem for p in folder.glob("test_*.py") if "import cocotb" in p.read_text())


def suite_for(unit):
    """The suite and test module that should catch a fault in a unit."""
    modules = cocotb_modules(ROOT / "dv" / "unit" / unit)
    if modules:
        preferred = [m for m in modules if unit in m]
        return f"dv/unit/{unit}:{(preferred or modules)[0]}"
    modules = cocotb_modules(ROOT / "dv" / "tests")
    if not modules:
        return None
    preferred = [m for m in modules if "top" in m]
    return f"dv/tests:{(preferred or modules)[0]}"


def changed_lines(base, relative):
    """Line numbers of a file at HEAD that were added or changed since a commit."""
    result = subprocess.run(
        ["git", "-C", str(ROOT), "diff", "--unified=0", base, "HEAD", "--", relative],
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + count))
    return numbers


def read_table():
    if not TABLE.is_file():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def given_fault(fault, taken, lines):
    """Add a fault found outside the draw to the lines. Returns its key, or [] when it cannot be a row."""
    relative, number, new = fault[0], int(fault[1]), fault[2].strip()
    try:
        text = committed_text(relative).splitlines()
    except subprocess.CalledProcessError:
        print(f"draw: {relative} is not in HEAD")
        return []
    if not 1 <= number <= len(text):
        print(f"draw: {relative} has no line {number}")
        return []
    raw = text[number - 1]
    code = strip_comment(raw.strip())
    if not code:
        print(f"draw: {relative}:{number} holds no code")
        return []
    if (relative, number) in taken:
        print(f"draw: {relative}:{number} already has a row")
        return []
    if new == raw.strip():
        print(f"draw: the fault leaves {relative}:{number} as it is")
        return []
    key = f"{relative}:{number}"
    lines[key] = (ROOT / relative, relative, number, raw, classify(code), ("reported", new))
    return [key]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30, help="rows to add, half in control logic")
    parser.add_argument("--seed", default="shadbush-cc-mutants-1", help="seed of the draw")
    parser.add_argument(
        "--kind",
        choices=["both", "control", "other"],
        default="both",
        help="draw half and half, or every row from one class (to replace removed rows)",
    )
    parser.add_argument(
        "--changed-since",
        metavar="COMMIT",
        help="draw only lines added or changed since COMMIT (a later unit or feature)",
    )
    parser.add_argument("--files", nargs="+", metavar="GLOB", help="draw only from these files")
    parser.add_argument(
        "--test",
        metavar="SUITE:MODULE",
        help="the test named in every row drawn, for a feature whose own tests are at the top level",
    )
    parser.add_argument(
        "--fault",
        nargs=3,
        metavar=("FILE", "LINE", "NEW"),
        help="add this one fault as a row with the operator 'reported', in place of a draw",
    )
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    args = parser.parse_args()

    # Lines already in the table, where they stand now
    rows = read_table()
    taken = set()
    for row in rows:
        try:
            current = committed_text(row["file"]).splitlines()
        except subprocess.CalledProcessError:
            continue
        index = locate(current, row)
        if index is not None:
            taken.add((row["file"], index + 1))

    pools = {"control": [], "other": []}
    lines = {}
    folders = sorted({pattern.split("/")[0] for pattern in SOURCES})
    tracked = subprocess.run(
        ["git", "-C", str(ROOT), "ls-tree", "-r", "--name-only", "HEAD", *folders],
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    for pattern in SOURCES:
        for path in sorted(ROOT / name for name in tracked if Path(name).match(pattern)):
            if path.stem.endswith("_pkg"):
                continue
            relative = path.relative_to(ROOT).as_posix()
            if args.files and not any(Path(relative).match(glob) for glob in args.files):
                continue
            fresh = changed_lines(args.changed_since, relative) if args.changed_since else None
            for number, raw, kind in candidate_lines(committed_text(relative)):
                if (relative, number) in taken:
                    continue
                if fresh is not None and number not in fresh:
                    continue
                key = f"{relative}:{number}"
                fault = choose_fault(raw, key, args.seed)
                if fault is None:
                    continue
                pools[kind].append(key)
                lines[key] = (path, relative, number, raw, kind, fault)

    if args.fault:
        drawn = given_fault(args.fault, taken, lines)
        if not drawn:
            return 1
    else:
        source = random_source(args.seed)
        try:
            control = {"both": args.count // 2, "control": args.count, "other": 0}[args.kind]
            drawn = shuffle(pools["control"], control, source) + shuffle(pools["other"], args.count - control, source)
        finally:
            Path(source).unlink()

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    added = []
    for key in drawn:
        path, relative, number, raw, kind, (operator, new) = lines[key]
        unit = unit_of(path)
        test = args.test or suite_for(unit)
        if test is None and args.dry_run:
            test = "(no suite yet)"
        elif test is None:
            print(f"draw: no suite can test {unit}, the draw needs dv/tests or dv/unit/{unit}")
            return 1
        added.append(
            {
                "id": f"M{next_id:03d}",
                "unit": unit,
                "file": relative,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": raw.strip(),
                "new": new.strip(),
                "test": test,
                "reason": "",
            }
        )
        next_id += 1

    if not args.fault:
        print(f"draw: {len(pools['control'])} control and {len(pools['other'])} other lines eligible")
    for row in added:
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']}: {row['old']}  ->  {row['new']}")
    if args.dry_run:
        return 0

    with TABLE.open("w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    print(f"draw: {len(added)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
