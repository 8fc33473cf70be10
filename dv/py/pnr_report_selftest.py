#!/usr/bin/env python3
"""Self-test of the layout report reader: a clean final summary and variants of it."""

import subprocess
import sys
import tempfile
from pathlib import Path

PROJECT = Path(__file__).resolve().parents[2]
READER = PROJECT / "scripts" / "pnr_report.py"
CLEAN = (PROJECT / "dv" / "tests" / "cases" / "layout_summary.rpt").read_text()
PROVED = "PASS equivalence: synthesized netlist equals the RTL\nwall time 12.5 s, peak memory 412 MB\n"
UNITS = ("msm_first", "msm_second")


def write_unit(root, unit, summary, drc="", verdicts=None):
    reports = root / unit / "flow" / "reports" / "asap7" / unit / "base"
    reports.mkdir(parents=True)
    (reports / "6_final_summary.rpt").write_text(summary)
    (reports / "5_route_drc.rpt").write_text(drc)
    for check, text in (verdicts or {"rtl": PROVED, "layout": PROVED}).items():
        (root / unit / "eqcheck" / check).mkdir(parents=True)
        (root / unit / "eqcheck" / check / "result.txt").write_text(text)


def run_units(second=None, keep=()):
    with tempfile.TemporaryDirectory() as folder:
        root = Path(folder)
        write_unit(root, UNITS[0], CLEAN)
        if second is not None:
            write_unit(root, UNITS[1], *second)
        command = [sys.executable, str(READER), str(root), "--units", *UNITS, *keep]
        result = subprocess.run(command, capture_output=True, text=True)
    return result.returncode, result.stdout


def run_stage(summary, drc=""):
    with tempfile.TemporaryDirectory() as folder:
        reports = Path(folder)
        (reports / "6_final_summary.rpt").write_text(summary)
        (reports / "5_route_drc.rpt").write_text(drc)
        result = subprocess.run([sys.executable, str(READER), "--stage", "finish", str(reports)],
                                capture_output=True, text=True)
    return result.returncode, result.stdout


def without(key, corner=None):
    return "".join(line + "\n" for line in CLEAN.splitlines()
                   if not line.startswith(key + " " + (corner + " " if corner else "")))


def replaced(key, corner, value):
    prefix = key + " " + (corner + " " if corner else "")
    return "".join((prefix + value if line.startswith(prefix) else line) + "\n" for line in CLEAN.splitlines())


DRC = ("violation type: Short\n"
       "    srcs: net _1234_ net _5678_\n"
       "    bbox = ( 10.5, 20.25 ) - ( 10.6, 20.3 ) on Layer M2\n")


def main():
    cases = [
        ("clean summary", run_stage(CLEAN), 0, "PASS layout"),
        ("no setup slack at WC", run_stage(without("setup_slack", "WC")), 1, "no setup_slack for corner WC"),
        ("no unrouted count", run_stage(without("unrouted_nets")), 1, "no unrouted_nets"),
        ("negative setup at WC", run_stage(replaced("setup_slack", "WC", "-0.02")), 1,
         "negative setup slack at WC"),
        ("negative hold at BC", run_stage(replaced("hold_slack", "BC", "-3.10")), 1, "negative hold slack at BC"),
        ("unmeasured slack", run_stage(replaced("hold_slack", "BC", "none")), 1, "unparsed line"),
        ("unrouted nets", run_stage(replaced("unrouted_nets", None, "3")), 1, "3 nets not routed"),
        ("router violation", run_stage(CLEAN, DRC), 1, "1 router violations"),
        ("unread router report", run_stage(CLEAN, "Short at M2\n"), 1, "unparsed line"),
        ("two clean units", run_units((CLEAN,)), 0, "every unit equivalent to its RTL"),
        ("missing unit", run_units(), 1, "msm_second: missing report"),
        ("unit not equivalent", run_units((CLEAN, "", {
            "rtl": "FAIL equivalence: synthesized netlist against the RTL, no answer\n", "layout": PROVED})), 1,
         "msm_second: equivalence rtl: synthesized netlist against the RTL, no answer"),
        ("kept module unchecked", run_units((CLEAN,), ("--keep", "msm_second=msm_part")), 1,
         "msm_second: missing equivalence result"),
        ("unread verdict", run_units((CLEAN, "", {"rtl": "equivalent\n", "layout": PROVED})), 1,
         "unparsed line"),
    ]

    failed = 0
    for name, (returned, output), status, message in cases:
        if returned != status or message not in output:
            failed += 1
            print(f"FAIL {name}: exit {returned}, wanted {status} and '{message}' in:\n{output}")
        else:
            print(f"PASS {name}")
    print(f"{len(cases) - failed} of {len(cases)} reader cases pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
