#!/usr/bin/env python3
"""Figures of the unit layouts, of one layout stage, or the run time of each stage."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FIGURES = ("core_area_um2", "cell_area_um2", "utilization_percent", "macro_count", "cell_count", "unrouted_nets")

SUMMARY_LINE = re.compile(
    r"^(?P<key>setup_slack|setup_tns|hold_slack|hold_tns) (?P<corner>\w+) (?P<value>-?\d+(\.\d+)?)$"
    r"|^(?P<figure>" + "|".join(FIGURES) + r") (?P<number>\d+(\.\d+)?)$"
)

NUMBER = r"\s*-?[\d.]+\s*"
DRC_LINES = (
    re.compile(r"^violation type: .+$"),
    re.compile(r"^\s+srcs:.*$"),
    re.compile(r"^\s+comment:.*$"),
    re.compile(r"^\s+congestion information:.*$"),
    re.compile(rf"^\s+bbox = \({NUMBER},{NUMBER}\) - \({NUMBER},{NUMBER}\) on Layer \S+$"),
)

VERDICT = re.compile(r"^(?P<verdict>PASS|FAIL) equivalence: (?P<text>.+)$")
RESOURCES = re.compile(r"^wall time (?P<wall>[\d.]+) s, peak memory (?P<memory>\d+) MB$")

DIRECTIONS = ("input", "output")
PORT_LINE = re.compile(
    r"^block_(?P<pins>input|output)_pins (?P<count>\d+)$"
    r"|^missing_pin (?P<missing>\S+)$"
    r"|^path (?P<check>setup|hold) (?P<direction>input|output) (?P<corner>" + "|".join(CORNERS) + r") "
    r"(?:none|(?P<slack>-?\d+(\.\d+)?) (?P<start>\S+) (?P<end>\S+))$"
)

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)")

STAGE_FILES = {"place": "3_place", "cts": "4_cts", "grt": "5_1_grt", "finish": "6_final"}


class ReportError(Exception):
    pass


def report_matches(path, pattern):
    """(line number, match) for each non-blank line of a report, every one of which must match."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        yield number, match


def read_summary(path):
    slacks = {}
    figures = {}
    for _, match in report_matches(path, SUMMARY_LINE):
        if match.group("key"):
            slacks[(match.group("key"), match.group("corner"))] = float(match.group("value"))
        else:
            figures[match.group("figure")] = float(match.group("number"))
    for corner in CORNERS:
        for key in ("setup_slack", "setup_tns", "hold_slack", "hold_tns"):
            if (key, corner) not in slacks:
                raise ReportError(f"{path}: no {key} for corner {corner}")
    for figure in FIGURES:
        if figure not in figures:
            raise ReportError(f"{path}: no {figure}")
    return slacks, figures


def count_violations(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not any(pattern.match(line) for pattern in DRC_LINES):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if line.startswith("violation type:"):
            count += 1
    return count


def read_verdict(path):
    if not path.is_file():
        raise ReportError(f"missing equivalence result {path}")
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    if not lines:
        raise ReportError(f"{path}: empty")
    match = VERDICT.match(lines[0])
    if not match:
        raise ReportError(f"{path}:1: unparsed line: {lines[0]}")
    wall = None
    for number, line in enumerate(lines[1:], 2):
        resources = RESOURCES.match(line)
        if not resources:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        wall = float(resources.group("wall"))
    return match.group("verdict") == "PASS", match.group("text"), wall


def read_block_ports(path):
    pins = {}
    missing = []
    paths = {}
    for number, match in report_matches(path, PORT_LINE):
        if match.group("pins"):
            if match.group("pins") in pins:
                raise ReportError(f"{path}:{number}: block_{match.group('pins')}_pins given twice")
            pins[match.group("pins")] = int(match.group("count"))
        elif match.group("missing"):
            missing.append(match.group("missing"))
        else:
            combination = (match.group("check"), match.group("direction"), match.group("corner"))
            if combination in paths:
                raise ReportError(f"{path}:{number}: {' '.join(combination)} path given twice")
            paths[combination] = None
            if match.group("slack"):
                paths[combination] = (float(match.group("slack")), match.group("start"), match.group("end"))

    for direction in DIRECTIONS:
        if direction not in pins:
            raise ReportError(f"{path}: no block_{direction}_pins")
    # every unit takes the reset from a block port, so no input pin means a wrong pin list
    if not pins["input"]:
        raise ReportError(f"{path}: no input pin on the block's ports")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            for direction in DIRECTIONS:
                combination = (check, direction, corner)
                if combination not in paths:
                    raise ReportError(f"{path}: no {check} {direction} path at {corner}")
                if paths[combination] is None and pins[direction]:
                    raise ReportError(f"{path}: no {check} {direction} path at {corner}, "
                                      f"though {pins[direction]} {direction} pins are on the block's ports")
                if paths[combination] is not None and not pins[direction]:
                    raise ReportError(f"{path}: {check} {direction} path at {corner}, "
                                      f"though no {direction} pin is on the block's ports")
    return pins, missing, paths


def port_failures(missing, paths):
    failures = []
    if missing:
        failures.append(f"{len(missing)} pins on block ports not in the netlist: {', '.join(missing)}")
    for (check, direction, corner), path in paths.items():
        if path is not None and path[0] < 0:
            slack, start, end = path
            failures.append(f"negative {check} slack {slack:.2f} ps on the block's {direction} port path "
                            f"at {corner}, {start} to {end}")
    return failures


def smallest_port_slack(paths, check, corners=CORNERS):
    found = [(path[0], corner, direction, path[1], path[2])
             for (path_check, direction, corner), path in paths.items()
             if path_check == check and corner in corners and path is not None]
    return min(found, key=lambda item: item[0])


def stage_failures(slacks, figures, violations, stage):
    failures = []
    if slacks[("setup_slack", "WC")] < 0:
        failures.append("negative setup slack at WC")
    if slacks[("hold_slack", "BC")] < 0:
        failures.append("negative hold slack at BC")
    for corner, key in (("BC", "setup_slack"), ("WC", "hold_slack")):
        if slacks[(key, corner)] < 0:
            failures.append(f"negative {key.split('_')[0]} slack at {corner}")
    if stage == "finish":
        if figures["unrouted_nets"]:
            failures.append(f"{figures['unrouted_nets']:.0f} nets not routed")
        if violations:
            failures.append(f"{violations} router violations")
    else:
        failures.append(f"no routed layout, because the flow stopped at {stage}")
    return failures


def report_stage(reports, stage):
    stem = STAGE_FILES[stage]
    slacks, figures = read_summary(reports / f"{stem}_summary.rpt")
    violations = count_violations(reports / "5_route_drc.rpt") if stage == "finish" else None

    print(f"stage {stage}")
    print(f"{'corner':8}{'setup ps':>12}{'setup tns':>14}{'hold ps':>12}{'hold tns':>14}")
    for corner in CORNERS:
        print(f"{corner:8}{slacks[('setup_slack', corner)]:>12.1f}{slacks[('setup_tns', corner)]:>14.1f}"
              f"{slacks[('hold_slack', corner)]:>12.1f}{slacks[('hold_tns', corner)]:>14.1f}")
    print(f"core area {figures['core_area_um2']:.0f} um2")
    print(f"cell and macro area {figures['cell_area_um2']:.0f} um2")
    print(f"utilization {figures['utilization_percent']:.1f} %")
    print(f"macros {figures['macro_count']:.0f}")
    print(f"cells {figures['cell_count']:.0f}")
    if violations is not None:
        print(f"unrouted nets {figures['unrouted_nets']:.0f}")
        print(f"router violations {violations}")
    return stage_failures(slacks, figures, violations, stage)


def unit_paths(root, unit):
    base = root / unit
    reports = base / "flow" / "reports" / "asap7" / unit / "base"
    return (reports / "6_final_summary.rpt", reports / "5_route_drc.rpt", reports / "6_final_block_ports.rpt",
            base / "eqcheck")


def report_units(root, units, kept):
    header = ("unit", "cells", "area um2", "util %", "macros", "setup WC ps", "hold BC ps",
              "setup BC ps", "hold WC ps", "port hold BC ps", "port hold WC ps",
              "unrouted", "DRC", "equivalence")
    rows = []
    failures = []
    smallest_hold = None
    smallest_setup = None
    for unit in units:
        summary, drc, ports, eq_dir = unit_paths(root, unit)
        try:
            slacks, figures = read_summary(summary)
            violations = count_violations(drc)
            pins, missing, paths = read_block_ports(ports)
            checks = ["rtl", "layout"] + [f"rtl-{module}" for module in kept.get(unit, [])]
            verdicts = []
            for check in checks:
                passed, text, wall = read_verdict(eq_dir / check / "result.txt")
                verdicts.append(passed)
                if not passed:
                    failures.append(f"{unit}: equivalence {check}: {text}")
        except ReportError as error:
            failures.append(f"{unit}: {error}")
            rows.append((unit,) + ("missing",) * (len(header) - 1))
            continue
        failures += [f"{unit}: {failure}" for failure in stage_failures(slacks, figures, violations, "finish")]
        failures += [f"{unit}: {failure}" for failure in port_failures(missing, paths)]
        verdict = "equivalent" if all(verdicts) else "not proved"

        hold = smallest_port_slack(paths, "hold")
        setup = smallest_port_slack(paths, "setup")
        if smallest_hold is None or hold[0] < smallest_hold[0]:
            smallest_hold = hold + (unit,)
        if smallest_setup is None or setup[0] < smallest_setup[0]:
            smallest_setup = setup + (unit,)
        port_hold = [smallest_port_slack(paths, "hold", (corner,))[0] for corner in ("BC", "WC")]
        rows.append((unit, f"{figures['cell_count']:,.0f}", f"{figures['cell_area_um2']:,.0f}",
                     f"{figures['utilization_percent']:.1f}", f"{figures['macro_count']:.0f}",
                     f"{slacks[('setup_slack', 'WC')]:+.1f}", f"{slacks[('hold_slack', 'BC')]:+.1f}",
                     f"{slacks[('setup_slack', 'BC')]:+.1f}", f"{slacks[('hold_slack', 'WC')]:+.1f}",
                     f"{port_hold[0]:+.1f}", f"{port_hold[1]:+.1f}",
                     f"{figures['unrouted_nets']:.0f}", str(violations), verdict))
    print("| " + " | ".join(header) + " |")
    print("|" + " --- |" * len(header))
    for row in rows:
        print("| " + " | ".join(row) + " |")

    print()
    if smallest_hold is None:
        print("block port paths: no unit's report read")
    else:
        slack, corner, direction, start, end, unit = smallest_hold
        line = (f"block port paths: smallest hold slack {slack:+.1f} ps at {corner} "
                f"({unit}, {direction} path {start} to {end})")
        slack, corner, _, _, _, unit = smallest_setup
        print(line + f"; smallest setup slack {slack:+.1f} ps at {corner} ({unit})")
    return failures


def report_times(logs, synthesis_log):
    rows = []
    for path in [synthesis_log] + sorted(logs.glob("*.log")):
        if not path.is_file():
            raise ReportError(f"missing log {path}")
        seconds = None
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours = int(match.group(1) or 0)
                seconds = (seconds or 0) + 3600 * hours + 60 * int(match.group(2)) + float(match.group(3))
        if seconds is not None:
            rows.append((path.stem, seconds))
        elif path == synthesis_log:
            raise ReportError(f"{path}: no run time")
    if len(rows) < 2:
        raise ReportError(f"no stage times in {logs}")
    for name, seconds in rows:
        print(f"{name:32}{seconds / 60:8.1f} min")
    print(f"{'total':32}{sum(seconds for _, seconds in rows) / 60:8.1f} min")
    return []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", help="units laid out under the folder, each in a folder of its name")
    parser.add_argument("--keep", action="append", default=[], metavar="UNIT=MODULE,..",
                        help="modules kept whole in a unit, each with an equivalence check of its own")
    parser.add_argument("--stage", choices=sorted(STAGE_FILES))
    parser.add_argument("--times", action="store_true", help="stage run times from the logs instead")
    parser.add_argument("folder", type=Path, help="units folder, reports folder, or logs folder with --times")
    parser.add_argument("synthesis_log", type=Path, nargs="?", help="synthesis log, with --times")
    args = parser.parse_args()

    kept = {}
    for item in args.keep:
        unit, _, modules = item.partition("=")
        kept[unit] = [module for module in modules.split(",") if module]

    try:
        if args.times:
            if args.synthesis_log is None:
                parser.error("--times needs the synthesis log")
            failures = report_times(args.folder, args.synthesis_log)
        elif args.units:
            failures = report_units(args.folder, args.units, kept)
        else:
            if args.stage is None:
                parser.error("give --units, --stage or --times")
            failures = report_stage(args.folder, args.stage)
    except ReportError as error:
        print(f"FAIL layout report: {error}")
        return 1

    for failure in failures:
        print(f"FAIL layout: {failure}")
    if not failures and not args.times:
        print("PASS layout: no negative slack at either corner, every net routed, no router violation"
              + (", every unit equivalent to its RTL, every block port path met" if args.units else ""))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
