#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of one unit and their pass check
# =============================================================================
import argparse
import pathlib
import re
import sys

PLATFORM_PATH = pathlib.Path("asap7") / "sre" / "base"
PORT_BUDGET = pathlib.Path(__file__).resolve().parent.parent / "syn" / "port_budget.tcl"
CORNERS = ("WC", "BC")
DRIFT_CHECKS = (("unit_outputs", "min"), ("block_inputs", "max"), ("block_inputs", "min"),
                ("block_outputs", "max"), ("block_outputs", "min"))
NUMBER = r"-?\d+(?:\.\d+)?"
GAP = r"[ \t]+"
TILE = "fakeregfile_128x64"

# OpenSTA starts a worst slack at INF (1e30 s), so a corner or path group
# with nothing timed prints a huge slack. No real path comes near 1e6 ps.
UNTIMED_SLACK = 1.0e6

DELAY_FLAGS = {"-min", "-max", "-rise", "-fall", "-add_delay", "-clock_fall",
               "-network_latency_included", "-source_latency_included"}
EDGES = ("rise", "fall")
BOUNDS = ("min", "max")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"report {path} is missing")
    try:
        return path.read_text(errors="replace")
    except OSError as error:
        raise ReportError(f"report {path} cannot be read: {error.strerror}") from None


def unreadable(path, number, line):
    return ReportError(f"line {number} of {path} cannot be read: {line.strip()}")


def negative(text):
    return text.startswith("-")


# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The totals of a hierarchical netlist are in its design hierarchy section. A
# netlist of one module has no such section, and that module holds them.
def synth_cells(work):
    path = work / "reports" / PLATFORM_PATH / "synth_stat.txt"
    sections = []
    for number, line in enumerate(read(path).splitlines(), 1):
        title = re.fullmatch(r"=== (.+) ===[ \t]*", line)
        if title:
            sections.append((title.group(1), []))
        elif sections:
            sections[-1][1].append((number, line))
    if not sections:
        raise ReportError(f"{path} has no statistics of a module")
    totals = [lines for title, lines in sections if title == "design hierarchy"]
    modules = {title for title, lines in sections if title != "design hierarchy"}
    if not totals and len(modules) != 1:
        raise ReportError(f"{path} has no design hierarchy section to total its "
                          f"{len(modules)} modules")
    lines = totals[-1] if totals else sections[-1][1]

    counts = []
    tiles = []
    for number, line in lines:
        words = line.split()
        if words and words[-1] == "cells":
            found = re.fullmatch(rf"{GAP}(\d+){GAP}\S+{GAP}cells[ \t]*", line)
            if not found:
                raise unreadable(path, number, line)
            counts.append(int(found.group(1)))
        elif TILE in line:
            found = re.fullmatch(rf"{GAP}(\d+){GAP}\S+{GAP}{TILE}[ \t]*", line)
            if not found:
                raise unreadable(path, number, line)
            tiles.append(int(found.group(1)))
    if len(counts) != 1:
        raise ReportError(f"{path} has {len(counts)} cell counts in its totals, not one")
    if len(tiles) > 1:
        raise ReportError(f"{path} has {len(tiles)} tile counts in its totals, not one")
    return counts[0], tiles[0] if tiles else 0


# -----------------------------------------------------------------------------
# Detailed routing
# -----------------------------------------------------------------------------
def route_drc(work):
    log_path = work / "logs" / PLATFORM_PATH / "5_2_route.log"
    counts = []
    for number, line in enumerate(read(log_path).splitlines(), 1):
        if "Number of violations" not in line:
            continue
        found = re.fullmatch(rf"\[INFO DRT-0199\]{GAP}Number of violations = (\d+)\.[ \t]*",
                             line)
        if not found:
            raise unreadable(log_path, number, line)
        counts.append(int(found.group(1)))
    if not counts:
        raise ReportError(f"{log_path} has no violation count of the detailed router")

    rpt_path = work / "reports" / PLATFORM_PATH / "5_route_drc.rpt"
    listed = sum(1 for line in read(rpt_path).splitlines()
                 if re.match(r"[ \t]*violation type:", line))
    if listed != counts[-1]:
        raise ReportError(f"{rpt_path} lists {listed} violations where the router "
                          f"counted {counts[-1]}")
    return counts[-1]


# -----------------------------------------------------------------------------
# Layout check
# -----------------------------------------------------------------------------
def check_line_kind(words):
    if words[0] in ("corner", "reset_to_ready", "reference", "leaves") and len(words) > 1:
        return (words[0], words[1])
    if words[0] == "drift" and words[1:2] == ["required"]:
        return ("drift", "required")
    if words[0] == "drift" and len(words) > 3:
        return tuple(words[:4])
    if words[0] in ("nets", "cells", "die"):
        return (words[0],)
    return None


def check_lines(path):
    expected = {("drift", "required"), ("nets",), ("cells",), ("die",)}
    expected |= {(kind, corner) for kind in ("corner", "reference", "leaves")
                 for corner in CORNERS}
    expected |= {("drift", "WC", group, check) for group, check in DRIFT_CHECKS}
    optional = {("reset_to_ready", corner) for corner in CORNERS}

    lines = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip():
            continue
        kind = check_line_kind(line.split())
        if kind not in expected | optional:
            raise unreadable(path, number, line)
        lines.setdefault(kind, []).append((number, line))
    for kind, found in lines.items():
        if len(found) > 1:
            raise ReportError(f"{path} has {len(found)} lines of '{' '.join(kind)}' "
                              f"(lines {', '.join(str(number) for number, line in found)})")
    missing = sorted(expected - lines.keys())
    if missing:
        raise ReportError(f"{path} has no line of '{' '.join(missing[0])}'")
    return {kind: found[0] for kind, found in lines.items()}


def parse(path, entry, pattern):
    number, line = entry
    found = re.fullmatch(pattern + r"[ \t]*", line)
    if not found:
        raise unreadable(path, number, line)
    return found.groups()


def layout_check(work):
    path = work / "reports" / PLATFORM_PATH / "6_pnr_check.rpt"
    lines = check_lines(path)
    corners = {}
    reset = {}
    reference = {}
    leaves = {}
    for corner in CORNERS:
        corners[corner] = parse(path, lines[("corner", corner)],
                                rf"corner{GAP}{corner}{GAP}setup_ws{GAP}({NUMBER}){GAP}"
                                rf"setup_tns{GAP}({NUMBER}){GAP}hold_ws{GAP}({NUMBER}){GAP}"
                                rf"hold_tns{GAP}({NUMBER})")

        # only a unit with rst_n and a gated port has this line
        if ("reset_to_ready", corner) in lines:
            found = parse(path, lines[("reset_to_ready", corner)],
                          rf"reset_to_ready{GAP}{corner}{GAP}(?:(unconstrained)|"
                          rf"arrival{GAP}({NUMBER}){GAP}slack{GAP}({NUMBER}))")
            reset[corner] = None if found[0] else found[1:]

        entry = lines[("reference", corner)]
        if re.fullmatch(rf"reference{GAP}{corner}{GAP}unread[ \t]*", entry[1]):
            raise ReportError(f"{path} could not read the reference pin arrival at {corner}")
        reference[corner] = parse(path, entry, rf"reference{GAP}{corner}{GAP}early{GAP}"
                                  rf"({NUMBER}){GAP}late{GAP}({NUMBER}){GAP}pin{GAP}(\S+)")

        entry = lines[("leaves", corner)]
        if re.fullmatch(rf"leaves{GAP}{corner}{GAP}unread{GAP}\S+[ \t]*", entry[1]):
            raise ReportError(f"{path} could not read a leaf arrival at {corner}")
        leaves[corner] = parse(path, entry, rf"leaves{GAP}{corner}{GAP}count{GAP}(\d+){GAP}"
                               rf"least{GAP}({NUMBER}){GAP}greatest{GAP}({NUMBER})")

    required = parse(path, lines[("drift", "required")],
                     rf"drift{GAP}required{GAP}({NUMBER})")[0]
    drift = {}
    for group, check in DRIFT_CHECKS:
        entry = lines[("drift", "WC", group, check)]
        ports, untimed, slack = parse(path, entry,
                                      rf"drift{GAP}WC{GAP}{group}{GAP}{check}{GAP}ports{GAP}"
                                      rf"(\d+)(?:{GAP}(?:(unconstrained)|slack{GAP}({NUMBER})))?")
        # a group without ports has nothing to time
        if int(ports) == 0 and not untimed and slack is None:
            continue
        if int(ports) == 0 or (not untimed and slack is None):
            raise unreadable(path, *entry)
        drift[(group, check)] = slack

    nets = parse(path, lines[("nets",)], rf"nets{GAP}signal{GAP}(\d+){GAP}routed{GAP}(\d+)")
    cells = parse(path, lines[("cells",)], rf"cells{GAP}standard{GAP}(\d+){GAP}area{GAP}"
                  rf"({NUMBER}){GAP}macros{GAP}(\d+){GAP}area{GAP}({NUMBER})")
    die = parse(path, lines[("die",)], rf"die{GAP}({NUMBER}){GAP}x{GAP}({NUMBER}){GAP}"
                rf"core{GAP}({NUMBER}){GAP}x{GAP}({NUMBER})")
    return corners, reset, reference, leaves, (required, drift), nets, cells, die


# The layout check must ask for the drift that the port budget leaves over
def drift_budget():
    text = read(PORT_BUDGET)
    settings = {}
    for name in ("bc_alignment", "wc_drift"):
        found = re.findall(rf"^[ \t]*set{GAP}(?:::)?{name}{GAP}({NUMBER})[ \t]*$", text,
                           re.MULTILINE)
        if len(found) != 1:
            raise ReportError(f"{PORT_BUDGET} has {len(found)} settings of {name}, not one")
        settings[name] = float(found[0])
    return settings["wc_drift"] - settings["bc_alignment"]


def completion(work):
    path = work / "logs" / PLATFORM_PATH / "6_report.log"
    found = re.findall(r"^layout check written to \S*/6_pnr_check\.rpt[ \t]*$", read(path),
                       re.MULTILINE)
    if len(found) != 1:
        raise ReportError(f"{path} has {len(found)} lines of 'layout check written to', "
                          f"where a finished layout check writes one")


# -----------------------------------------------------------------------------
# Final SDC
# -----------------------------------------------------------------------------
# Words of one Tcl command, with brackets and braces kept whole
def tcl_words(line):
    words = []
    word = ""
    depth = 0
    escaped = False
    for char in line:
        if escaped:
            escaped = False
        elif char == "\\":
            escaped = True
        elif char in "[{":
            depth += 1
        elif char in "]}":
            depth -= 1
            if depth < 0:
                return None
        elif char in " \t" and depth == 0:
            if word:
                words.append(word)
            word = ""
            continue
        word += char
    if depth or escaped:
        return None
    if word:
        words.append(word)
    return words


# Name in [get_pins {name}] or [get_pins name], with the escapes removed
def object_name(word, command):
    found = re.fullmatch(rf"\[{command}{GAP}(.*?)[ \t]*\]", word)
    if not found:
        return None
    name = found.group(1)
    if re.fullmatch(r"\{[^{}]+\}", name):
        name = name[1:-1]
    elif not re.fullmatch(r"(?:[^\s\[\]{}\\]|\\.)+", name):
        return None
    return re.sub(r"\\(.)", r"\1", name)


def port_delay(words):
    values = []
    flags = set()
    references = []
    index = 1
    while index < len(words):
        word = words[index]
        if word in ("-clock", "-reference_pin") and index + 1 < len(words):
            if word == "-reference_pin":
                references.append(words[index + 1])
            index += 2
            continue
        if word.startswith("-") and not re.fullmatch(NUMBER, word):
            if word not in DELAY_FLAGS:
                return None
            flags.add(word[1:])
        else:
            values.append(word)
        index += 1
    if len(values) != 2 or not re.fullmatch(NUMBER, values[0]):
        return None
    port = object_name(values[1], "get_ports")
    if port is None:
        return None
    edges = {edge for edge in EDGES if edge in flags} or set(EDGES)
    bounds = {bound for bound in BOUNDS if bound in flags} or set(BOUNDS)
    return port, references, {(edge, bound) for edge in edges for bound in bounds}


def final_sdc(work):
    path = work / "results" / PLATFORM_PATH / "6_final.sdc"
    design = []
    clocks = set()
    delays = []
    commands = ("current_design", "create_clock", "set_input_delay", "set_output_delay")
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = tcl_words(line)
        if words is None:
            if line.split()[0] in commands:
                raise unreadable(path, number, line)
            continue
        if words[0] == "current_design":
            design.append(words[1:])
        elif words[0] == "create_clock":
            clocks |= {object_name(word, "get_ports") for word in words
                       if word.startswith("[get_ports")}
        elif words[0] in ("set_input_delay", "set_output_delay"):
            delay = port_delay(words)
            if delay is None:
                raise unreadable(path, number, line)
            delays.append((number, words[0].split("_")[1]) + delay)
    if len(design) != 1 or len(design[0]) != 1:
        raise ReportError(f"{path} does not name one current design")
    if None in clocks:
        raise ReportError(f"{path} has a clock port it cannot read")
    if not delays:
        raise ReportError(f"{path} has no port delay")
    return path, design[0][0], clocks, delays


# -----------------------------------------------------------------------------
# Final netlist ports
# -----------------------------------------------------------------------------
# The top module opens with its port list and one declaration per port, as
# write_verilog gives them. A bus is timed bit by bit as name[index].
def port_name(text):
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", text):
        return text
    if re.fullmatch(r"\\\S+", text):
        return text[1:]
    return None


def netlist_ports(work, design):
    path = work / "results" / PLATFORM_PATH / "6_final.v"
    header = None
    names = None
    ports = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        if header is None:
            if re.match(rf"module{GAP}{re.escape(design)}[ \t]*\(", line):
                header = line.split("(", 1)[1]
                if ");" in header:
                    names = header
            continue
        if names is None:
            header += "\n" + line
            if ");" in line:
                names = header
            continue
        if not line.strip():
            break
        found = re.fullmatch(r"[ \t]*(input|output|inout)(?:[ \t]+\[(\d+):(\d+)\])?"
                             r"[ \t]+(\S+)[ \t]*;[ \t]*", line)
        name = port_name(found.group(4)) if found else None
        if name is None or found.group(1) == "inout" or name in ports:
            raise unreadable(path, number, line)
        ports[name] = found.groups()[:3]
    else:
        raise ReportError(f"{path} has no port declarations of module {design}")

    listed, rest = names.split(");", 1)
    listed = [port_name(text.strip()) for text in listed.split(",") if text.strip()]
    if rest.strip() or None in listed or sorted(listed) != sorted(ports):
        raise ReportError(f"{path} declares other ports than module {design} lists")
    bits = {"input": set(), "output": set()}
    for name, (direction, first, last) in ports.items():
        if first is None:
            bits[direction].add(name)
            continue
        low, high = sorted((int(first), int(last)))
        bits[direction] |= {f"{name}[{index}]" for index in range(low, high + 1)}
    return bits


# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every delay line counts from the reference pin that the layout check reads,
# and every port but the clock has its own min and max delays.
def port_delays(work, reference):
    path, design, clocks, delays = final_sdc(work)
    bits = netlist_ports(work, design)
    failures = []

    pins = {corner: reference[corner][2].replace("\\", "") for corner in CORNERS}
    if len(set(pins.values())) != 1:
        failures.append("the layout check reads the reference pin " + " and ".join(
            f"{pins[corner]} at {corner}" for corner in CORNERS))
    uncounted = []
    for number, direction, port, references, covered in delays:
        if len(references) != 1:
            uncounted.append((number, f"{len(references)} reference pins"))
            continue
        pin = object_name(references[0], "get_pins")
        if pin is None:
            uncounted.append((number, f"counts from {references[0]}"))
        else:
            for corner in CORNERS:
                if pin != pins[corner]:
                    uncounted.append((number, f"counts from {pin} where the layout check "
                                              f"reads {pins[corner]} at {corner}"))
                    break
    if uncounted:
        number, reason = uncounted[0]
        failures.append(f"{len(uncounted)} of {len(delays)} port delays not counted from the "
                        f"reference pin, first at line {number} of {path.name} ({reason})")

    coverage = {}
    for number, direction, port, references, covered in delays:
        if port not in bits[direction]:
            raise ReportError(f"line {number} of {path} sets an {direction} delay on {port}, "
                              f"which is no {direction} of the final netlist")
        coverage.setdefault((direction, port), set()).update(covered)
    wanted = {(edge, bound) for edge in EDGES for bound in BOUNDS}
    missing = []
    for direction in ("input", "output"):
        for port in sorted(bits[direction] - (clocks if direction == "input" else set())):
            lacking = wanted - coverage.get((direction, port), set())
            if lacking:
                what = " and ".join(bound for bound in BOUNDS
                                    if any(bound == lack for edge, lack in lacking))
                missing.append(f"{port} has no {what} {direction} delay")
    if missing:
        ports = len(bits["input"] - clocks) + len(bits["output"])
        failures.append(f"{len(missing)} of {ports} ports without their own min and max "
                        f"delays, first {missing[0]}")
    summary = (len(delays) - len(uncounted), len(delays),
               len(bits["input"] - clocks), len(bits["output"]), sorted(clocks & bits["input"]))
    return failures, summary


# -----------------------------------------------------------------------------
# Pass check
# -----------------------------------------------------------------------------
def final_report(work, reset_ready):
    completion(work)
    (corners, reset, reference, leaves, (required, drift), nets, cells,
     die) = layout_check(work)
    failures, (counted, delays, inputs, outputs, clocks) = port_delays(work, reference)
    drc = route_drc(work)
    budget = drift_budget()

    # a unit whose ports are not gated with rst_n has no such path to time
    if reset_ready:
        for corner in CORNERS:
            reset.setdefault(corner, None)
    else:
        reset = {corner: timing for corner, timing in reset.items() if timing is not None}
    for corner, timing in reset.items():
        if timing is None or float(timing[1]) >= UNTIMED_SLACK:
            failures.append(f"rst_n to ready and valid ports not timed at {corner}")
        elif negative(timing[1]):
            failures.append(f"rst_n to port slack {timing[1]} ps at {corner}")

    # the paths that the drift of the reference pins reaches keep it as slack at WC
    if float(required) != budget:
        failures.append(f"the layout check asks for {required} ps of WC drift slack where "
                        f"the port budget leaves {budget:g} ps")
    for (group, check), slack in drift.items():
        if slack is None or float(slack) >= UNTIMED_SLACK:
            failures.append(f"{group} {check} not timed at WC")
        elif float(slack) < budget:
            failures.append(f"{group} {check} slack {float(slack):.2f} ps at WC, below the "
                            f"{budget:g} ps of drift")

    signal_nets, routed_nets = (int(value) for value in nets)
    if signal_nets == 0:
        failures.append("the layout holds no signal net")
    elif routed_nets != signal_nets:
        failures.append(f"{routed_nets} of {signal_nets} signal nets routed")
    if drc != 0:
        failures.append(f"{drc} DRC violations")
    for corner, (setup_ws, setup_tns, hold_ws, hold_tns) in corners.items():
        for check, worst, total in (("setup", setup_ws, setup_tns), ("hold", hold_ws, hold_tns)):
            if float(worst) >= UNTIMED_SLACK:
                failures.append(f"no {check} path timed at {corner}")
            elif negative(worst):
                failures.append(f"{check} WNS {worst} ps at {corner}")
            if negative(total):
                failures.append(f"{check} TNS {total} ps at {corner}")

    # summary table
    print(f"Unit               {work.name}")
    print(f"Reference pin      {' / '.join(sorted({reference[corner][2] for corner in CORNERS}))}")
    print(f"Reference arrival  "
          f"{' / '.join(f'{float(reference[corner][0]):.1f}' for corner in CORNERS)} ps "
          f"({' / '.join(CORNERS)})")
    print(f"Leaves             " + " / ".join(
        f"{float(leaves[corner][1]):.1f} to {float(leaves[corner][2]):.1f}" for corner in CORNERS)
        + f" ps ({' / '.join(CORNERS)}, {leaves['BC'][0]} leaves)")
    print(f"Port delays        {counted} of {delays} from the reference pin")
    print(f"Ports              {inputs} inputs and {outputs} outputs, clock "
          f"{', '.join(clocks) or 'none'}")
    print(f"WC drift slack     " + ", ".join(
        f"{group} {check} {'not timed' if slack is None else f'{float(slack):.2f}'}"
        for (group, check), slack in drift.items()) + f" ps (at least {budget:g})")
    print(f"Routed nets        {routed_nets} of {signal_nets}")
    print(f"DRC violations     {drc}")
    print("Corner             setup WNS  setup TNS   hold WNS   hold TNS (ns)")
    for corner, values in corners.items():
        print(f"{corner:<18} " + "  ".join(f"{float(value) / 1000.0:9.3f}" for value in values))
    for corner, timing in reset.items():
        if timing is None:
            print(f"rst_n to port      {corner} not timed")
        else:
            print(f"rst_n to port      {corner} arrival {float(timing[0]) / 1000.0:.3f} ns, "
                  f"slack {float(timing[1]) / 1000.0:.3f} ns")
    print(f"Standard cells     {cells[0]} ({float(cells[1]):.1f} um2)")
    print(f"Macros             {cells[2]} ({float(cells[3]):.1f} um2)")
    print(f"Die                {float(die[0]):.1f} x {float(die[1]):.1f} um "
          f"({float(die[0]) * float(die[1]):.1f} um2)")
    print(f"Result             {'FAIL: ' + ', '.join(failures) if failures else 'PASS'}")
    return not failures


def main():
    parser = argparse.ArgumentParser(description="Layout figures of one flow work folder")
    parser.add_argument("work", type=pathlib.Path, help="flow work folder of one unit")
    parser.add_argument("--synth", action="store_true", help="check the cell count only")
    parser.add_argument("--max-cells", type=int, default=0,
                        help="largest synthesized cell count to lay out")
    parser.add_argument("--macros", type=int, default=0,
                        help="tile count that the sizes give")
    parser.add_argument("--reset-ready", action="store_true",
                        help="the unit gates a ready or valid port with rst_n")
    args = parser.parse_args()

    try:
        if args.synth:
            cells, tiles = synth_cells(args.work)
            print(f"{args.work.name}: {cells} cells after synthesis, {tiles} of them tiles")
            if tiles != args.macros:
                print(f"error: {args.work.name} holds {tiles} tiles where the sizes give "
                      f"{args.macros}", file=sys.stderr)
                return 1
            if args.max_cells and cells > args.max_cells:
                print(f"error: {args.work.name} holds {cells} cells, above the "
                      f"{args.max_cells} that one layout run can route", file=sys.stderr)
                return 1
            return 0
        return 0 if final_report(args.work, args.reset_ready) else 1
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
