#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of one unit and their pass check
# =============================================================================
import argparse
import pathlib
import re
import sys

PLATFORM_PATH = pathlib.Path("asap7") / "sre" / "base"
CORNERS = ("WC", "BC")
DRIFT_CHECKS = (("unit_outputs", "min"), ("block_inputs", "max"), ("block_inputs", "min"),
                ("block_outputs", "max"), ("block_outputs", "min"))


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"report {path} is missing")
    return path.read_text(errors="replace")


def match_lines(text, pattern, path, what):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise ReportError(f"{path} has no {what}")
    return found


# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
def synth_cells(work):
    path = work / "reports" / PLATFORM_PATH / "synth_stat.txt"
    text = read(path)
    # a hierarchical netlist ends with the totals of the whole design
    text = text.split("=== design hierarchy ===")[-1]
    counts = match_lines(text, r"^\s+(\d+)\s+\S+\s+cells\s*$", path, "cell count")
    tiles = re.findall(r"^\s+(\d+)\s+\S+\s+fakeregfile_128x64\s*$", text, re.MULTILINE)
    return int(counts[-1]), int(tiles[-1]) if tiles else 0


# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
def route_drc(work):
    log_path = work / "logs" / PLATFORM_PATH / "5_2_route.log"
    counts = match_lines(read(log_path), r"Number of violations = (\d+)", log_path,
                         "violation count of the detailed router")
    rpt_path = work / "reports" / PLATFORM_PATH / "5_route_drc.rpt"
    listed = len(re.findall(r"^\s*violation type:", read(rpt_path), re.MULTILINE))
    final = int(counts[-1])
    if listed != final:
        raise ReportError(f"{rpt_path} lists {listed} violations where the router "
                          f"counted {final}")
    return final


def layout_check(work):
    path = work / "reports" / PLATFORM_PATH / "6_pnr_check.rpt"
    text = read(path)
    number = r"(-?\d+(?:\.\d+)?)"
    corners = {}
    for corner in CORNERS:
        found = match_lines(
            text,
            rf"^corner {corner}\s+setup_ws\s+{number}\s+setup_tns\s+{number}"
            rf"\s+hold_ws\s+{number}\s+hold_tns\s+{number}\s*$",
            path, f"slack line of corner {corner}")
        corners[corner] = [float(value) / 1000.0 for value in found[-1]]
    nets = match_lines(text, r"^nets signal (\d+) routed (\d+)\s*$", path, "net line")[-1]
    cells = match_lines(text, rf"^cells standard (\d+) area {number} macros (\d+) "
                        rf"area {number}\s*$", path, "cell line")[-1]
    die = match_lines(text, rf"^die {number} x {number} core {number} x {number}\s*$",
                      path, "die line")[-1]
    # only a unit with rst_n and a gated ready or valid port has these lines
    reset = {}
    for corner, rest in re.findall(r"^reset_to_ready (\S+)\s+(.*)$", text, re.MULTILINE):
        if rest.strip() == "unconstrained":
            reset[corner] = None
            continue
        found = re.fullmatch(rf"arrival\s+{number}\s+slack\s+{number}\s*", rest)
        if not found:
            raise ReportError(f"{path} has a reset path line it cannot read: {rest}")
        reset[corner] = [float(value) / 1000.0 for value in found.groups()]
    reference = {}
    leaves = {}
    for corner in CORNERS:
        if re.search(rf"^reference {corner} unread", text, re.MULTILINE):
            raise ReportError(f"{path} could not read the reference pin arrival at {corner}")
        if re.search(rf"^leaves {corner} unread ", text, re.MULTILINE):
            raise ReportError(f"{path} could not read a leaf arrival at {corner}")
        found = match_lines(text, rf"^reference {corner}\s+early {number} late {number} pin (\S+)\s*$",
                            path, f"reference pin line of corner {corner}")[-1]
        reference[corner] = (float(found[0]), float(found[1]), found[2])
        found = match_lines(text, rf"^leaves {corner}\s+count (\d+) least {number} "
                            rf"greatest {number}\s*$",
                            path, f"leaf insertion line of corner {corner}")[-1]
        leaves[corner] = (int(found[0]), float(found[1]), float(found[2]))
    required = float(match_lines(text, rf"^drift required {number}\s*$", path,
                                 "drift requirement")[-1])
    drift = {}
    for group, check in DRIFT_CHECKS:
        found = match_lines(text, rf"^drift WC {group} {check} ports (\d+)(.*)$", path,
                            f"drift line of {group} {check}")[-1]
        ports, rest = int(found[0]), found[1].strip()
        if ports == 0 and rest == "":
            continue
        if rest == "unconstrained":
            drift[(group, check)] = None
            continue
        value = re.fullmatch(rf"slack {number}", rest)
        if ports == 0 or not value:
            raise ReportError(f"{path} has a drift line it cannot read: {group} {check} {rest}")
        drift[(group, check)] = float(value.group(1))
    return (corners, [int(value) for value in nets], cells, die, reset, reference, leaves,
            (required, drift))


def port_references(work):
    path = work / "results" / PLATFORM_PATH / "6_final.sdc"
    text = read(path)
    delays = re.findall(r"^set_(?:input|output)_delay\b.*$", text, re.MULTILINE)
    if not delays:
        raise ReportError(f"{path} has no port delay")
    counted = [line for line in delays if "-reference_pin" in line]
    pins = set(re.findall(r"-reference_pin \[get_pins \{([^}]*)\}\]", text))
    return len(delays), len(counted), pins


def final_report(work, reset_ready):
    read(work / "logs" / PLATFORM_PATH / "6_report.log")
    delays, counted, pins = port_references(work)
    drc = route_drc(work)
    (corners, (signal_nets, routed_nets), cells, die, reset, reference, leaves,
     (required, drift)) = layout_check(work)

    # a unit whose ports are not gated with rst_n has no such path to time
    if reset_ready:
        for corner in CORNERS:
            reset.setdefault(corner, None)
    else:
        reset = {corner: timing for corner, timing in reset.items() if timing is not None}
    failures = [f"rst_n to ready not timed at {corner}"
                for corner, timing in reset.items() if timing is None]
    # every port delay of a unit is counted from its reference pin
    if counted != delays:
        failures.append(f"{delays - counted} of {delays} port delays not counted from "
                        f"the reference pin")
    # the paths that the drift of the reference pins reaches keep it as slack at WC
    for (group, check), slack in drift.items():
        if slack is None:
            failures.append(f"{group} {check} not timed at WC")
        elif slack < required:
            failures.append(f"{group} {check} slack {slack:.1f} ps at WC, below the "
                            f"{required:.0f} ps of drift")
    # the layout check reads the arrival of the same pin that the SDC names
    if {pin.replace("\\", "") for pin in pins} != {reference["BC"][2].replace("\\", "")}:
        failures.append(f"the SDC counts from {', '.join(sorted(pins)) or 'no pin'} where the "
                        f"layout check reads {reference['BC'][2]}")
    if routed_nets != signal_nets:
        failures.append(f"{signal_nets - routed_nets} nets unrouted")
    if drc != 0:
        failures.append(f"{drc} DRC violations")
    for corner, (setup_ws, setup_tns, hold_ws, hold_tns) in corners.items():
        if setup_ws < 0 or setup_tns < 0:
            failures.append(f"setup slack {setup_ws:.3f} ns at {corner}")
        if hold_ws < 0 or hold_tns < 0:
            failures.append(f"hold slack {hold_ws:.3f} ns at {corner}")

    print(f"Unit               {work.name}")
    print(f"Reference pin      {reference['BC'][2]}")
    print(f"Reference arrival  {' / '.join(f'{reference[corner][0]:.1f}' for corner in CORNERS)} ps "
          f"({' / '.join(CORNERS)})")
    print(f"Leaves             {' / '.join(f'{leaves[corner][1]:.1f} to {leaves[corner][2]:.1f}' for corner in CORNERS)} ps "
          f"({' / '.join(CORNERS)}, {leaves['BC'][0]} leaves)")
    print(f"Port delays        {counted} of {delays} from the reference pin")
    print(f"WC drift slack     " + ", ".join(
        f"{group} {check} {'not timed' if slack is None else f'{slack:.1f}'}"
        for (group, check), slack in drift.items()) + f" ps (at least {required:.0f})")
    print(f"Routed nets        {routed_nets} of {signal_nets}")
    print(f"DRC violations     {drc}")
    print("Corner             setup WNS  setup TNS   hold WNS   hold TNS (ns)")
    for corner, (setup_ws, setup_tns, hold_ws, hold_tns) in corners.items():
        print(f"{corner:<18} {setup_ws:9.3f}  {setup_tns:9.3f}  {hold_ws:9.3f}  {hold_tns:9.3f}")
    for corner, timing in reset.items():
        if timing is None:
            print(f"rst_n to ready     {corner} not timed")
        else:
            print(f"rst_n to ready     {corner} arrival {timing[0]:.3f} ns, slack {timing[1]:.3f} ns")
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
                        help="the unit passes rst_n to a ready port")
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
