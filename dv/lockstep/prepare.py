#!/usr/bin/env python3
"""Export two revisions of the engine RTL, the old one with every module and package renamed."""

import argparse
import pathlib
import re
import subprocess
import sys
import csv
import io
import tarfile

FILE_LISTS = ["rtl/sb_cache.f"]
EXTRA_FILES = [
    "rtl/top/sb_cache_qpc.sv",
    "rtl/top/sb_cache_mtt.sv",
    "syn/pnr/tops/sb_pnr_pkg.sv",
    "syn/pnr/tops/sb_pnr_qpc.sv",
    "syn/pnr/tops/sb_pnr_mtt.sv",
]
INCLUDES = ["rtl/top/sb_cache_engine.svh"]

DECL = re.compile(r"^\s*(?:module|package|interface)\s+(?:automatic\s+)?(\w+)", re.M)
ENGINE_NAME = re.compile(r"^\s*`define\s+SB_ENGINE_MODULE\s+(\w+)", re.M)
INCLUDE = re.compile(r'`include\s+"([^"]+)"')


def export(repo, rev):
    """Every file under rtl/ and syn/pnr/tops/ of one revision, by path."""
    data = subprocess.run(
        ["git", "-C", repo, "archive", rev, "rtl", "syn/pnr/tops"],
        check=True, capture_output=True).stdout
    files = {}
    with tarfile.open(fileobj=io.BytesIO(data)) as tar:
        for member in tar.getmembers():
            if member.isfile():
                files[member.name] = tar.extractfile(member).read().decode()
    return files


def source_list(files):
    paths = []
    for listing in FILE_LISTS:
        for line in files[listing].splitlines():
            line = line.strip()
            if line and not line.startswith(("+", "-", "#", "//")):
                paths.append(line)
    return paths + EXTRA_FILES


def write_copy(files, paths, out, prefix):
    """Write the sources flat into out, renamed when a prefix is given."""
    out = out.resolve()
    out.mkdir(parents=True, exist_ok=True)
    names = set()
    for path in paths + INCLUDES:
        text = files[path]
        names.update(DECL.findall(text))
        names.update(ENGINE_NAME.findall(text))
    names.discard("automatic")
    pattern = re.compile(r"\b(" + "|".join(sorted(names, key=len, reverse=True)) + r")\b")

    def fix(text):
        text = INCLUDE.sub(lambda m: '`include "%s%s"' % (prefix, pathlib.Path(m.group(1)).name), text)
        if prefix:
            text = pattern.sub(lambda m: prefix + m.group(1), text)
        return text

    order = []
    for path in paths + INCLUDES:
        name = prefix + pathlib.Path(path).name
        (out / name).write_text(fix(files[path]))
        if path not in INCLUDES:
            order.append(str(out / name))
    (out / "files.f").write_text("+incdir+%s\n" % out + "\n".join(order) + "\n")
    return sorted(names)


def plant(out, repo, mutant):
    """Apply one row of the mutant table to the new copy, as a deliberate test bug."""
    table = pathlib.Path(repo) / "dv" / "mutants" / "mutants.csv"
    rows = csv.DictReader(line for line in table.read_text().splitlines() if not line.startswith("#"))
    row = next((r for r in rows if r["id"] == mutant), None)
    if row is None:
        sys.exit("prepare: no mutant %s in %s" % (mutant, table))
    target = out / "new" / pathlib.Path(row["file"]).name
    text = target.read_text()
    if text.count(row["old"]) != 1:
        sys.exit("prepare: the line of %s is not found once in %s" % (mutant, target))
    target.write_text(text.replace(row["old"], row["new"]))
    (out / "new" / "revision").write_text("%s with deliberate test bug %s\n" % (
        (out / "new" / "revision").read_text().strip(), mutant))
    print("prepare: deliberate test bug %s planted in %s" % (mutant, target))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--repo", default=".")
    parser.add_argument("--old", required=True, help="revision of the reference RTL")
    parser.add_argument("--new", required=True, help="revision of the changed RTL")
    parser.add_argument("--prefix", default="old_")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--mutant", help="row of dv/mutants/mutants.csv to plant in the new copy")
    args = parser.parse_args()

    old_files = export(args.repo, args.old)
    new_files = export(args.repo, args.new)
    renamed = write_copy(old_files, source_list(old_files), args.out / "old", args.prefix)
    write_copy(new_files, source_list(new_files), args.out / "new", "")
    for label, rev in (("old", args.old), ("new", args.new)):
        sha = subprocess.run(["git", "-C", args.repo, "rev-parse", rev], check=True,
                             capture_output=True, text=True).stdout.strip()
        (args.out / label / "revision").write_text(sha + "\n")
    if args.mutant:
        plant(args.out, args.repo, args.mutant)
    print("prepare: %d names renamed with prefix %s" % (len(renamed), args.prefix))
    return 0


if __name__ == "__main__":
    sys.exit(main())
