#!/usr/bin/env python3
"""Self-test of the layout report reader: a clean final summary, a clean block port report and variants of them."""

import subprocess
import sys
import tempfile
from pathlib import Path

PROJECT = Path(__file__).resolve().parents[2]
READER = PROJECT / "scripts" / "pnr_report.py"
CLEAN = (PROJECT / "dv" / "tests" / "cases" / "layout_summary.rpt").read_text()
PROVED = "PASS equivalence: synthesized netlist equals the RTL\nwall time 12.5 s, peak memory 412 MB\n"
UNITS = ("msm_first", "msm_second")

CLEAN_PORTS = """block_input_pins 3
block_output_pins 2
path setup input WC 41.37 lookup_req_i[4] u_queue/head_q_reg_4_/D
path setup output WC 18.04 u_lookup/valid_q_reg/CLK lookup_valid_o
path hold input WC 22.64 lookup_req_i[4] u_queue/head_q_reg_4_/D
path hold output WC 9.81 u_lookup/valid_q_reg/CLK lookup_valid_o
path setup input BC 96.12 rst_ni u_queue/state_q_reg_0_/D
path setup output BC 70.48 u_lookup/valid_q_reg/CLK lookup_valid_o
path hold input BC 12.30 lookup_req_i[4] u_queue/head_q_reg_4_/D
path hold output BC 5.47 u_lookup/valid_q_reg/CLK lookup_valid_o
"""


def write_unit(root, unit, summary, drc="", verdicts=None, ports=CLEAN_PORTS):
    reports = root / unit / "flow" / "reports" / "asap7" / unit / "base"
    reports.mkdir(parents=True)
    (reports / "6_final_summary.rpt").write_text(summary)
    (reports / "5_route_drc.rpt").write_text(drc)
    if ports is not None:
        (reports / "6_final_block_ports.rpt").write_text(ports)
    for check, text in (verdicts or {"rtl": PROVED, "layout": PROVED}).items():
        (root / unit / "eqcheck" / check).mkdir(parents=True)
        (root / unit / "eqcheck" / check / "result.txt").write_text(text)


def run_units(second=None, keep=(), ports=CLEAN_PORTS):
    with tempfile.TemporaryDirectory() as folder:
        root = Path(folder)
        write_unit(root, UNITS[0], CLEAN)
        if second is not None:
            write_unit(root, UNITS[1], *second, ports=ports)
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


def ports_with(changes):
    lines = []
    for line in CLEAN_PORTS.splitlines():
        key = next((key for key in changes if line.startswith(key + " ")), None)
        if key is None:
            lines.append(line)
        elif changes[key] is not None:
            lines.append(key + " " + changes[key])
    return "".join(line + "\n" for line in lines)


NO_OUTPUT = ports_with({
    "block_output_pins": "0",
    "path setup input WC": "11.93 lookup_req_i[4] u_queue/head_q_reg_4_/D",
    "path hold input WC": "2.71 rst_ni u_queue/state_q_reg_0_/D",
    "path setup output WC": "none",
    "path hold output WC": "none",
    "path setup output BC": "none",
    "path hold output BC": "none",
})

DRC = ("violation type: Short\n"
       "    srcs: net _1234_ net _5678_\n"
       "    bbox = ( 10.5, 20.25 ) - ( 10.6, 20.3 ) on Layer M2\n")


def main():
    clean_units = run_units((CLEAN,))
    no_output = run_units((CLEAN,), ports=NO_OUTPUT)
    negative_hold = run_units((CLEAN,), ports=ports_with(
        {"path hold output BC": "-3.26 u_lookup/valid_q_reg/CLK lookup_valid_o"}))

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
        ("two clean units", clean_units, 0, "every unit equivalent to its RTL"),
        ("missing unit", run_units(), 1, "msm_second: missing report"),
        ("unit not equivalent", run_units((CLEAN, "", {
            "rtl": "FAIL equivalence: synthesized netlist against the RTL, no answer\n", "layout": PROVED})), 1,
         "msm_second: equivalence rtl: synthesized netlist against the RTL, no answer"),
        ("kept module unchecked", run_units((CLEAN,), ("--keep", "msm_second=msm_part")), 1,
         "msm_second: missing equivalence result"),
        ("unread verdict", run_units((CLEAN, "", {"rtl": "equivalent\n", "layout": PROVED})), 1,
         "unparsed line"),

        ("clean port paths", clean_units, 0, "every unit equivalent to its RTL, every block port path met"),
        ("port hold columns", clean_units, 0, (
            "| setup BC ps | hold WC ps | port hold BC ps | port hold WC ps | unrouted | DRC | equivalence |",
            "| msm_first | 15,911 | 29,962 | 45.8 | 10 | +167.7 | +3.2 | +907.7 | +66.2 | +5.5 | +9.8 | 0 | 0 |"
            " equivalent |")),
        ("port summary", clean_units, 0,
         "\nblock port paths: smallest hold slack +5.5 ps at BC (msm_first, output path u_lookup/valid_q_reg/CLK"
         " to lookup_valid_o); smallest setup slack +18.0 ps at WC (msm_first)\n"),
        ("unit without outputs", no_output, 0, (
            "| msm_second | 15,911 | 29,962 | 45.8 | 10 | +167.7 | +3.2 | +907.7 | +66.2 | +12.3 | +2.7 |",
            "every block port path met")),
        ("port summary across units", no_output, 0,
         "\nblock port paths: smallest hold slack +2.7 ps at WC (msm_second, input path rst_ni"
         " to u_queue/state_q_reg_0_/D); smallest setup slack +11.9 ps at WC (msm_second)\n"),
        ("missing port report", run_units((CLEAN,), ports=None), 1,
         ("msm_second: missing report", "6_final_block_ports.rpt", "| msm_second | missing |")),
        ("unread port line", run_units((CLEAN,), ports=ports_with({"path hold input BC": "12.30 rst_ni"})), 1,
         ("msm_second: ", "unparsed line: path hold input BC 12.30 rst_ni", "| msm_second | missing |")),
        ("port slack in ns", run_units((CLEAN,), ports=ports_with(
            {"path hold input BC": "1.2e-2 rst_ni u_queue/state_q_reg_0_/D"})), 1, "unparsed line"),
        ("missing port path", run_units((CLEAN,), ports=ports_with({"path hold output WC": None})), 1,
         ("msm_second: ", "no hold output path at WC", "| msm_second | missing |")),
        ("repeated port path", run_units((CLEAN,), ports=CLEAN_PORTS + "path setup input BC none\n"), 1,
         "setup input BC path given twice"),
        ("no output pin count", run_units((CLEAN,), ports=ports_with({"block_output_pins": None})), 1,
         "no block_output_pins"),
        ("repeated pin count", run_units((CLEAN,), ports=CLEAN_PORTS + "block_input_pins 3\n"), 1,
         "block_input_pins given twice"),
        ("negative port hold", negative_hold, 1, (
            "FAIL layout: msm_second: negative hold slack -3.26 ps on the block's output port path at BC,"
            " u_lookup/valid_q_reg/CLK to lookup_valid_o",
            "| +907.7 | +66.2 | -3.3 | +9.8 |",
            "smallest hold slack -3.3 ps at BC (msm_second, output path")),
        ("negative port setup", run_units((CLEAN,), ports=ports_with(
            {"path setup input WC": "-0.42 lookup_req_i[4] u_queue/head_q_reg_4_/D"})), 1,
         "msm_second: negative setup slack -0.42 ps on the block's input port path at WC,"
         " lookup_req_i[4] to u_queue/head_q_reg_4_/D"),
        ("pins not in the netlist", run_units((CLEAN,), ports=CLEAN_PORTS
                                              + "missing_pin lookup_req_i[7]\nmissing_pin lookup_ready_o\n"), 1,
         "msm_second: 2 pins on block ports not in the netlist: lookup_req_i[7], lookup_ready_o"),
        ("no input path with input pins", run_units((CLEAN,), ports=ports_with({"path setup input BC": "none"})),
         1, ("msm_second: ", "no setup input path at BC, though 3 input pins are on the block's ports")),
        ("no output path with output pins", run_units((CLEAN,), ports=ports_with({"path hold output WC": "none"})),
         1, "no hold output path at WC, though 2 output pins are on the block's ports"),
        ("output path without output pins", run_units((CLEAN,), ports=NO_OUTPUT.replace(
            "path hold output BC none", "path hold output BC 5.47 u_lookup/valid_q_reg/CLK lookup_valid_o")), 1,
         "hold output path at BC, though no output pin is on the block's ports"),
        ("no input pin", run_units((CLEAN,), ports=ports_with({
            "block_input_pins": "0",
            "path setup input WC": "none",
            "path hold input WC": "none",
            "path setup input BC": "none",
            "path hold input BC": "none",
        })), 1, "no input pin on the block's ports"),
    ]

    failed = 0
    for name, (returned, output), status, messages in cases:
        if isinstance(messages, str):
            messages = (messages,)
        if returned != status or not all(message in output for message in messages):
            failed += 1
            wanted = " and ".join(f"'{message}'" for message in messages)
            print(f"FAIL {name}: exit {returned}, wanted {status} and {wanted} in:\n{output}")
        else:
            print(f"PASS {name}")
    print(f"{len(cases) - failed} of {len(cases)} reader cases pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
