#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines with shuf and pick their faults
# =============================================================================
"""Append new rows to the mutant table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic of each unit, and each line gets the first
operator of the fixed list that applies to it. Rows already in the table are
kept as they are, so a later draw only adds rows.

With --refill, a row whose line is gone from its file, or which is named with
--drop because it does not build, leaves the table for dropped.tsv beside it,
and one line of the same unit and kind is drawn in its place under the next
free number, or of another unit of the same block when none is left. A line
that did not build is never drawn again.
"""

import argparse
import pathlib
import re
import subprocess
import sys
import tempfile

# unit, control and datapath lines drawn, make target run against each
# mutant; a unit's lines come from rtl/core/sre_<unit>.v and its sub-module
# files, and a monitor unit's (tcpm_<name>) from rtl/tcpm/sre_tcpm_<name>*.v
UNITS = [
    ("ingress", 2, 2, "test-ingress"),
    ("hash",    0, 1, "test-top-heavy_rules"),
    ("heavy",   3, 3, "test-heavy"),
    ("light",   2, 2, "test-top-heavy_rules"),
    ("query",   1, 1, "test-top-heavy_rules"),
    ("epoch",   2, 2, "test-epoch"),
    ("export",  3, 2, "test-export"),
    ("csr",     2, 2, "test-epoch"),
    ("tcpm_ingress", 2, 2, "test-tcpm_ingress"),
    ("tcpm_hash",    1, 2, "test-tcpm_ingress"),
    ("tcpm_conn",    5, 5, "test-tcpm_conn"),
    ("tcpm_track",   3, 3, "test-tcpm_track"),
    ("tcpm_event",   2, 1, "test-tcpm-small_evt_fifo_full"),
    ("tcpm_csr",     2, 2, "test-tcpm-registers"),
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
    with tempfile.NamedTemporaryFile(prefix="mutant_draw_") as seed_file:
        seed_file.write(source)
        seed_file.flush()
        result = subprocess.run(
            ["shuf", f"--random-source={seed_file.name}"],
            input="\n".join(lines) + "\n", check=True, capture_output=True,
            text=True)
    return result.stdout.splitlines()


def code_of(text):
    """Line text as the table keeps it, without comment and blanks."""
    return text.split("//")[0].strip()


def locate(path, line, old):
    """Line now holding old text: the recorded one, or the only other one."""
    if not path.exists():
        return "gone", None
    codes = [code_of(text) for text in path.read_text().splitlines()]
    if 0 < line <= len(codes) and codes[line - 1] == old:
        return "same", line
    found = [number for number, code in enumerate(codes, start=1) if code == old]
    if len(found) == 1:
        return "moved", found[0]
    return ("gone", None) if not found else ("ambiguous", None)


def unit_rows(unit):
    """Candidate lines of a unit keyed by file:line."""
    folder = "rtl/tcpm" if unit.startswith("tcpm_") else "rtl/core"
    paths = sorted(pathlib.Path(folder).glob(f"sre_{unit}*.v"))
    if not paths:
        sys.exit(f"missing unit files of {unit}")
    rows = {}
    for path in paths:
        for number, code, mutated, kind in candidates(path):
            rows[f"{path}:{number}"] = (code, mutated, kind)
    return rows


def row_text(number, unit, place, row, test):
    code, mutated, kind = row
    name, line = place.split(":")
    return "\t".join([f"M{number:02d}", unit, name, line, kind,
                      code.strip(), mutated.strip(), test])


def dropped_table(table):
    """Record of the rows that left the table, next to it."""
    return table.with_name("dropped.tsv")


def read_dropped(path):
    if not path.exists():
        return []
    return [row for row in path.read_text().splitlines()[1:] if row]


def write_dropped(path, rows):
    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest\treason"
    with path.open("w") as out:
        out.write(header + "\n")
        for row in rows:
            out.write(row + "\n")


def refill(existing, drop, seed, table):
    """Rows kept, rows removed and their replacements."""
    tests = {unit: test for unit, _, _, test in UNITS}
    kept, removed = [], []
    for row in existing:
        field = row.split("\t")
        status, where = locate(pathlib.Path(field[2]), int(field[3]), field[5])
        if field[0] in drop:
            removed.append((field, "does not build"))
        elif status == "gone":
            removed.append((field, "line gone"))
        else:
            if status == "ambiguous":
                print(f"{field[0]}: old text found on several lines, row kept")
            kept.append(row)
    missing = drop - {row.split("\t")[0] for row in existing}
    if missing:
        sys.exit(f"no rows {' '.join(sorted(missing))} in the table")

    # lines in use, followed to where they are now, and the lines of rows
    # that did not build, now or in an earlier refill, so that no
    # replacement lands on them again
    taken = set()
    broken = [field for field, why in removed if why == "does not build"]
    broken += [row.split("\t") for row in read_dropped(dropped_table(table))
               if row.split("\t")[-1] == "does not build"]
    for field in broken:
        status, where = locate(pathlib.Path(field[2]), int(field[3]), field[5])
        taken.add(f"{field[2]}:{where if where else field[3]}")
    for row in kept:
        field = row.split("\t")
        status, where = locate(pathlib.Path(field[2]), int(field[3]), field[5])
        taken.add(f"{field[2]}:{where if where else field[3]}")

    next_id = 1 + max(int(row.split("\t")[0][1:]) for row in existing)
    added = []
    for field, why in removed:
        unit, kind = field[1], field[4]
        # A unit with no line of the kind left passes the row to the other
        # units of its block, so the control and datapath halves stay even.
        block = [name for name, _, _, _ in UNITS
                 if name != unit and name.startswith("tcpm_") == unit.startswith("tcpm_")]
        for source in [unit] + block:
            rows = unit_rows(source)
            pool = []
            for place, row in rows.items():
                name = place.split(":")[0]
                same = sum(1 for text in pathlib.Path(name).read_text().splitlines()
                           if code_of(text) == row[0].strip())
                # a replacement line must be unique in its file, so it can be followed
                if row[2] == kind and place not in taken and same == 1:
                    pool.append(place)
            if pool:
                break
        if not pool:
            sys.exit(f"{unit}: no {kind} line left to replace {field[0]}")
        picked = shuffled(pool, f"{seed}-{source}-{kind}-{field[0]}")[:1]
        taken.add(picked[0])
        added.append(row_text(next_id, source, picked[0], rows[picked[0]], tests[source]))
        print(f"{field[0]} leaves the table ({why}), M{next_id:02d} replaces it")
        next_id += 1
    return kept, added


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="sunrise-mutant-draw")
    parser.add_argument("--units", nargs="*", default=None)
    parser.add_argument("--refill", action="store_true",
                        help="replace rows whose line is gone or that are dropped")
    parser.add_argument("--drop", nargs="*", default=[],
                        help="rows that do not build, with --refill")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = []
    if table.exists():
        existing = [r for r in table.read_text().splitlines()[1:] if r]
    if args.drop and not args.refill:
        sys.exit("--drop needs --refill")

    if args.refill:
        if not existing:
            sys.exit(f"{table} holds no rows")
        kept, added = refill(existing, set(args.drop), args.seed, table)
        gone = [row for row in existing if row not in kept]
        reasons = {row.split("\t")[0]: ("does not build" if row.split("\t")[0] in args.drop
                                          else "line gone") for row in gone}
        write_dropped(dropped_table(table), read_dropped(dropped_table(table)) +
                      [row + "\t" + reasons[row.split("\t")[0]] for row in gone])
        write_table(table, kept + added)
        print(f"{len(existing) - len(kept)} rows removed, {len(added)} rows added to {table}")
        return

    next_id = 1 + max([int(r.split("\t")[0][1:]) for r in existing] + [0])
    added = []

    for unit, controls, datas, test in UNITS:
        if args.units and unit not in args.units:
            continue
        if any(r.split("\t")[1] == unit for r in existing):
            continue
        rows = unit_rows(unit)
        for kind, want in (("control", controls), ("data", datas)):
            pool = [place for place, row in rows.items() if row[2] == kind]
            picked = shuffled(pool, f"{args.seed}-{unit}-{kind}")[:want]
            if len(picked) < want:
                sys.exit(f"{unit}: only {len(picked)} {kind} lines")
            for place in picked:
                added.append(row_text(next_id, unit, place, rows[place], test))
                next_id += 1

    write_table(table, existing + added)
    print(f"{len(added)} rows added to {table}")


def write_table(table, rows):
    header = "id\tunit\tfile\tline\tkind\told\tnew\ttest"
    with table.open("w") as out:
        out.write(header + "\n")
        for row in rows:
            out.write(row + "\n")


if __name__ == "__main__":
    main()
