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

# unit, control and datapath lines drawn, make target run against each
# mutant; a unit's lines come from rtl/core/sre_<unit>.v and its sub-module files
UNITS = [
    ("ingress", 2, 2, "test-ingress"),
    ("hash",    0, 1, "test-top-heavy_rules"),
    ("heavy",   3, 3, "test-heavy"),
    ("light",   2, 2, "test-top-heavy_rules"),
    ("query",   1, 1, "test-top-heavy_rules"),
    ("epoch",   2, 2, "test-epoch"),
    ("export",  3, 2, "test-export"),
    ("csr",     2, 2, "test-epoch"),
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
    r"parameter\b|integer\b|genvar\b|generate|endgenerate|begin\b|end\b|"
    r"for\b|\.\w+\s*\()")


RESET = re.compile(r"if\s*\(\s*!\s*rst_n\s*\)")
CONSTANT = re.compile(r"^[{}`\w]*'[bdh][0-9a-fA-F_xz]+[}]*;$")
REPLICATION = re.compile(r"\{\s*\([^(){}]*\)\s*\{|\{\s*`?\w+\s*\{")
NONBLOCKING = re.compile(r"^\s*[\w\[\]`:+\-*. ]+<=")
BLOCKING = re.compile(r"(?<![<>=!])=(?!=)")


def expression(code):
    """Offset where the mutable expression of a statement starts."""
    match = NONBLOCKING.match(code)
    if match:
        return match.end()
    match = BLOCKING.search(code)
    if match:
        return match.end()
    if re.search(r"\bif\s*\(", code):
        return code.index("if")
    return None


def candidates(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text):
            continue
        code = text.split("//")[0].rstrip()
        start = expression(code)
        if start is None:
            continue
        head, tail = code[:start], code[start:]
        if RESET.search(code) or CONSTANT.match(tail.replace(" ", "")):
            continue
        # replication counts only size a constant, so they are not mutated
        masked = REPLICATION.sub(lambda m: "#" * len(m.group(0)), tail)
        for old, new in OPERATORS:
            place = masked.find(old)
            if place >= 0:
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                mutated = head + tail[:place] + new + tail[place + len(old):]
                rows.append((number, code, mutated, kind))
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
    next_id = len(existing) + 1
    added = []

    for unit, controls, datas, test in UNITS:
        if args.units and unit not in args.units:
            continue
        if any(r.split("\t")[1] == unit for r in existing):
            continue
        paths = sorted(pathlib.Path("rtl/core").glob(f"sre_{unit}*.v"))
        if not paths:
            sys.exit(f"missing unit files of {unit}")
        rows = {}
        for path in paths:
            for number, code, mutated, kind in candidates(path):
                rows[f"{path}:{number}"] = (code, mutated, kind)
        for kind, want in (("control", controls), ("data", datas)):
            pool = [place for place, row in rows.items() if row[2] == kind]
            picked = shuffled(pool, f"{args.seed}-{unit}-{kind}")[:want]
            if len(picked) < want:
                sys.exit(f"{unit}: only {len(picked)} {kind} lines")
            for place in picked:
                code, mutated, _ = rows[place]
                name, number = place.split(":")
                added.append("\t".join([
                    f"M{next_id:02d}", unit, name, number, kind,
                    code.strip(), mutated.strip(), test]))
                next_id += 1

    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
    with table.open("w") as out:
        out.write(header + "\n")
        for row in existing + added:
            out.write(row + "\n")
    print(f"{len(added)} rows added to {table}")


if __name__ == "__main__":
    main()
