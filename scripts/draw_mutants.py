#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines with shuf and pick their faults
# =============================================================================
"""Append new rows to the mutant table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic of each unit, and each line gets the first
operator of the fixed list that applies to it. Rows already in the table are
kept as they are, so a later draw only adds rows.
"""

import argparse
import pathlib
import re
import subprocess
import sys

# unit, file, share of the thirty mutants, test run against each mutant
UNITS = [
    ("ingress", "rtl/core/sre_ingress.v", 4, "top-mutant"),
    ("hash",    "rtl/core/sre_hash.v",    2, "top-mutant"),
    ("heavy",   "rtl/core/sre_heavy.v",   6, "heavy"),
    ("light",   "rtl/core/sre_light.v",   4, "top-mutant"),
    ("query",   "rtl/core/sre_query.v",   2, "top-mutant"),
    ("epoch",   "rtl/core/sre_epoch.v",   4, "top-mutant"),
    ("export",  "rtl/core/sre_export.v",  5, "top-mutant"),
    ("csr",     "rtl/core/sre_csr.v",     3, "top-mutant"),
]

# fixed operator list, tried in this order
OPERATORS = [
    ("==",    "!="),
    ("!=",    "=="),
    ("&&",    "||"),
    ("||",    "&&"),
    (">=",    ">"),
    ("<=",    "<"),
    (" > ",   " >= "),
    (" < ",   " <= "),
    (" + ",   " - "),
    (" - ",   " + "),
    ("1'b1",  "1'b0"),
    ("1'b0",  "1'b1"),
    (" & ",   " | "),
    (" | ",   " & "),
    (" ^ ",   " | "),
    ("~",     ""),
    ("!",     ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|_en\b|enable|state|pending|busy|done|hold|"
    r"commit|credit|full|empty|count|last|start|clear|match|evict|install")
SKIP = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|wire\b|reg\b|localparam\b|"
    r"parameter\b|integer\b|genvar\b|generate|endgenerate|begin\b|end\b|else\b|"
    r"\.\w+\s*\()")


def candidates(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text) or "assign" not in text and "<=" not in text \
                and "=" not in text:
            continue
        code = text.split("//")[0]
        for old, new in OPERATORS:
            if old in code:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((number, code.rstrip(), old, new, kind))
                break
    return rows


def shuffled(lines, seed):
    source = subprocess.run(
        ["bash", "-c", f"yes {seed} | head -c 65536"],
        check=True, capture_output=True).stdout
    seed_file = pathlib.Path("build/mutants/random_source")
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(
        ["shuf", f"--random-source={seed_file}"],
        input="\n".join(lines) + "\n", check=True, capture_output=True,
        text=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="sunrise-mutant-draw")
    parser.add_argument("--units", nargs="*", default=None)
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = []
    if table.exists():
        existing = [r for r in table.read_text().splitlines()[1:] if r]
    taken = {(r.split("\t")[1], r.split("\t")[3]) for r in existing}
    next_id = len(existing) + 1
    added = []

    for unit, name, share, test in UNITS:
        if args.units and unit not in args.units:
            continue
        if any(r.split("\t")[1] == unit for r in existing):
            continue
        path = pathlib.Path(name)
        if not path.exists():
            sys.exit(f"missing unit file {name}")
        rows = candidates(path)
        for kind, want in (("control", (share + 1) // 2),
                           ("data", share // 2)):
            pool = [f"{n}" for n, _, _, _, k in rows if k == kind]
            picked = shuffled(pool, f"{args.seed}-{unit}-{kind}")[:want]
            if len(picked) < want:
                sys.exit(f"{unit}: only {len(picked)} {kind} lines")
            for number in picked:
                row = next(r for r in rows if str(r[0]) == number)
                _, code, old, new, _ = row
                text = code.strip()
                added.append("\t".join([
                    f"M{next_id:02d}", unit, name, number, kind,
                    text, text.replace(old, new, 1), test]))
                taken.add((unit, number))
                next_id += 1

    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
    with table.open("w") as out:
        out.write(header + "\n")
        for row in existing + added:
            out.write(row + "\n")
    print(f"{len(added)} rows added to {table}")


if __name__ == "__main__":
    main()
