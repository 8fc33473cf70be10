#!/usr/bin/env python3
"""Pins of each unit that a port of the block reaches by wire alone, one file a unit.

The unit layouts time every unit port alike. This list lets a layout report the paths
that start or end at the block's own ports apart from those between units.
"""

import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path

CLOCK = "i_clk"


def elaborate(file_lists, parameters, top, units, work):
    """The top with its units as black boxes, by Yosys through slang, as JSON."""
    options = [f"-f {name}" for name in file_lists]
    options += [f"-G {parameter}" for parameter in parameters]
    options += [f"--blackboxed-module {unit}" for unit in units]
    script = work / "ports.ys"
    netlist = work / "top.json"
    script.write_text(f"read_slang {' '.join(options)} --top {top}\n"
                      f"hierarchy -top {top}\nproc\nopt_clean -purge\nwrite_json {netlist}\n")
    subprocess.run(["yosys", "-q", "-s", str(script)], check=True)
    return json.loads(netlist.read_text())["modules"]


def pin_name(port, index, width):
    return port if width == 1 else f"{port}[{index}]"


def unit_pins(modules, top, units):
    """Per unit type, the input and output pins on the block's ports."""
    ports = modules[top]["ports"]
    inputs = {}
    outputs = {}
    for name, port in ports.items():
        if name == CLOCK:
            continue
        for index, bit in enumerate(port["bits"]):
            if not isinstance(bit, int):
                raise SystemExit(f"block port {name}[{index}] is tied to a constant")
            target = inputs if port["direction"] == "input" else outputs
            target[bit] = pin_name(name, index, len(port["bits"]))

    pins = {unit: {"input": set(), "output": set()} for unit in units}
    reached = set()
    for instance, cell in modules[top]["cells"].items():
        if cell["type"] not in pins:
            raise SystemExit(f"{instance}: {cell['type']} is not a unit of the layout")
        definition = modules[cell["type"]]["ports"]
        for port, bits in cell["connections"].items():
            if "offset" in definition[port] or "upto" in definition[port]:
                raise SystemExit(f"{cell['type']}.{port}: only [N-1:0] ranges are mapped")
            direction = cell["port_directions"][port]
            source = inputs if direction == "input" else outputs
            for index, bit in enumerate(bits):
                if bit in source:
                    pins[cell["type"]][direction].add(pin_name(port, index, len(bits)))
                    reached.add(source[bit])

    missed = sorted((set(inputs.values()) | set(outputs.values())) - reached)
    if missed:
        raise SystemExit(f"block port bits that reach no unit pin: {' '.join(missed[:20])}")
    return pins


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-f", dest="file_lists", action="append", required=True, help="source file list")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE")
    parser.add_argument("--top", default="msm_top")
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--out", type=Path, required=True, help="folder for UNIT.txt")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as work:
        modules = elaborate(args.file_lists, args.param, args.top, args.units, Path(work))
    pins = unit_pins(modules, args.top, args.units)

    args.out.mkdir(parents=True, exist_ok=True)
    for unit in args.units:
        lines = [f"{direction} {name}" for direction in ("input", "output")
                 for name in sorted(pins[unit][direction])]
        if not lines:
            raise SystemExit(f"{unit}: no pin on a block port")
        (args.out / f"{unit}.txt").write_text("\n".join(lines) + "\n")
        print(f"{unit}: {len(pins[unit]['input'])} inputs, {len(pins[unit]['output'])} outputs on block ports")
    return 0


if __name__ == "__main__":
    sys.exit(main())
