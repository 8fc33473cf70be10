#!/usr/bin/env python3
"""Self-test of the layout report reader: a clean final summary and variants of it."""

import subprocess
import sys
import tempfile
from pathlib import Path

PROJECT = Path(__file__).resolve().parents[2]
READER = PROJECT / "scripts" / "pnr_report.py"
CLEAN = (PROJECT / "dv" / "tests" / "cases" / "layout_summary.rpt").read_text()


def run_reader(summary):
    with tempfile.TemporaryDirectory() as folder:
        reports = Path(folder)
        (reports / "6_final_summary.rpt").write_text(summary)
        (reports / "5_route_drc.rpt").write_text("")
        result = subprocess.run([sys.executable, str(READER), "--stage", "finish", str(reports)],
                                capture_output=True, text=True)
    return result.returncode, result.stdout


def without(key):
    return "".join(line + "\n" for line in CLEAN.splitlines() if not line.startswith(key + " "))


def replaced(key, value):
    return "".join((f"{key} BC {value}" if line.startswith(key + " ") else line) + "\n"
                   for line in CLEAN.splitlines())


def main():
    cases = [("clean summary", CLEAN, 0, "PASS layout")]
    for key in ("insertion_early", "insertion_late", "input_hold_slack", "output_hold_slack"):
        cases.append((f"no {key}", without(key), 1, f"no {key} for corner BC"))
    cases.append(("negative input port hold", replaced("input_hold_slack", "-8.84"), 1,
                  "negative input port hold slack at BC"))
    cases.append(("negative output port hold", replaced("output_hold_slack", "-0.01"), 1,
                  "negative output port hold slack at BC"))
    cases.append(("port hold unmeasured", replaced("input_hold_slack", "none"), 1, "unparsed line"))

    failed = 0
    for name, summary, status, message in cases:
        returned, output = run_reader(summary)
        if returned != status or message not in output:
            failed += 1
            print(f"FAIL {name}: exit {returned}, wanted {status} and '{message}' in:\n{output}")
        else:
            print(f"PASS {name}")
    print(f"{len(cases) - failed} of {len(cases)} reader cases pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
