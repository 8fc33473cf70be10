#!/usr/bin/env python3
"""Figures of one layout stage, or the run time of each stage."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# ports re-timed at BC on the clock tree as built
PORT_CORNER = "BC"
PORT_KEYS = ("insertion_early", "insertion_late", "input_hold_slack", "output_hold_slack")

SUMMARY_LINE = re.compile(
    r"^(?P<key>setup_slack|setup_tns|hold_slack|hold_tns|insertion_early|insertion_late|input_hold_slack"
    r"|output_hold_slack) (?P<corner>\w+) (?P<value>-?\d+(\.\d+)?)$"
    r"|^(?P<figure>core_area_um2|cell_area_um2|utilization_percent|macro_count|cell_count) (?P<number>\d+(\.\d+)?)$"
)

NUMBER = r"\s*-?[\d.]+\s*"
DRC_LINES = (
    re.compile(r"^violation type: .+$"),
    re.compile(r"^\s+srcs:.*$"),
    re.compile(r"^\s+comment:.*$"),
    re.compile(r"^\s+congestion information:.*$"),
    re.compile(rf"^\s+bbox = \({NUMBER},{NUMBER}\) - \({NUMBER},{NUMBER}\) on Layer \S+$"),
)

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)")

STAGE_FILES = {"place": "3_place", "cts": "4_cts", "grt": "5_1_grt", "finish": "6_final"}


class ReportError(Exception):
    pass


def read_summary(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slacks = {}
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = SUMMARY_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if match.group("key"):
            slacks[(match.group("key"), match.group("corner"))] = float(match.group("value"))
        else:
            figures[match.group("figure")] = float(match.group("number"))
    for corner in CORNERS:
        for key in ("setup_slack", "setup_tns", "hold_slack", "hold_tns"):
            if (key, corner) not in slacks:
                raise ReportError(f"{path}: no {key} for corner {corner}")
    for key in PORT_KEYS:
        if (key, PORT_CORNER) not in slacks:
            raise ReportError(f"{path}: no {key} for corner {PORT_CORNER}")
    for figure in ("core_area_um2", "cell_area_um2", "utilization_percent", "macro_count", "cell_count"):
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


def report_stage(reports, stage):
    stem = STAGE_FILES[stage]
    slacks, figures = read_summary(reports / f"{stem}_summary.rpt")
    failures = []

    print(f"stage {stage}")
    print(f"{'corner':8}{'setup ps':>12}{'setup tns':>14}{'hold ps':>12}{'hold tns':>14}")
    for corner in CORNERS:
        print(f"{corner:8}{slacks[('setup_slack', corner)]:>12.1f}{slacks[('setup_tns', corner)]:>14.1f}"
              f"{slacks[('hold_slack', corner)]:>12.1f}{slacks[('hold_tns', corner)]:>14.1f}")
        if slacks[("setup_slack", corner)] < 0:
            failures.append(f"negative setup slack at {corner}")
        if slacks[("hold_slack", corner)] < 0:
            failures.append(f"negative hold slack at {corner}")

    print(f"ports at {PORT_CORNER} on the clock tree as built")
    print(f"  clock insertion delay {slacks[('insertion_early', PORT_CORNER)]:.1f} to "
          f"{slacks[('insertion_late', PORT_CORNER)]:.1f} ps")
    print(f"  input hold {slacks[('input_hold_slack', PORT_CORNER)]:.1f} ps")
    print(f"  output hold {slacks[('output_hold_slack', PORT_CORNER)]:.1f} ps")
    for key, name in (("input_hold_slack", "input"), ("output_hold_slack", "output")):
        if slacks[(key, PORT_CORNER)] < 0:
            failures.append(f"negative {name} port hold slack at {PORT_CORNER} on the clock tree as built")

    print(f"core area {figures['core_area_um2']:.0f} um2")
    print(f"cell and macro area {figures['cell_area_um2']:.0f} um2")
    print(f"utilization {figures['utilization_percent']:.1f} %")
    print(f"macros {figures['macro_count']:.0f}")
    print(f"cells {figures['cell_count']:.0f}")

    if stage == "finish":
        violations = count_violations(reports / "5_route_drc.rpt")
        print(f"router violations {violations}")
        if violations:
            failures.append(f"{violations} router violations")
    else:
        failures.append(f"no router violation count, because the flow stopped at {stage}")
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
    parser.add_argument("--stage", choices=sorted(STAGE_FILES))
    parser.add_argument("--times", action="store_true", help="stage run times from the logs instead")
    parser.add_argument("folder", type=Path, help="reports folder, or logs folder with --times")
    parser.add_argument("synthesis_log", type=Path, nargs="?", help="synthesis log, with --times")
    args = parser.parse_args()

    try:
        if args.times:
            if args.synthesis_log is None:
                parser.error("--times needs the synthesis log")
            failures = report_times(args.folder, args.synthesis_log)
        else:
            if args.stage is None:
                parser.error("give --stage or --times")
            failures = report_stage(args.folder, args.stage)
    except ReportError as error:
        print(f"FAIL layout report: {error}")
        return 1

    for failure in failures:
        print(f"FAIL layout: {failure}")
    if not failures and not args.times:
        print("PASS layout: no negative slack at either corner or at the ports, no router violation")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
