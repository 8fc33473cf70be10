#!/usr/bin/env python3
"""Copies of a flat gate-level netlist, each with one planted fault."""

import argparse
import re
import sys
from collections import deque
from pathlib import Path

INSTANCE = re.compile(r"^[ \t]*([A-Za-z_]\w*)[ \t]+(\\\S+|[A-Za-z_][\w$]*)[ \t]*\((.*?)\);[ \t]*$", re.M | re.S)
PIN = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()]*?)\s*\)")
ASSIGN = re.compile(r"^[ \t]*assign[ \t]+(\\\S+\s|[^=]+?)\s*=\s*(\\\S+\s|[^;]+?)\s*;", re.M)
MODULE = re.compile(r"^\s*module\s+(\w+)\s*(?:#\s*\(.*?\)\s*)?\((.*?)\)\s*;", re.M | re.S)
OUTPUT = re.compile(r"\boutput\b([^;)]*)")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "assign", "reg"}

# complementary families: a cell is replaced by the smallest cell of the
# other family with the same numbers and the same pins
FAMILY = re.compile(r"^(AOI|OAI|AO|OA|NAND|NOR|AND|OR|XNOR|XOR|INV|BUF)(\d*)x")
COMPLEMENT = {"AO": "AOI", "AOI": "AO", "OA": "OAI", "OAI": "OA", "AND": "NAND", "NAND": "AND", "OR": "NOR",
              "NOR": "OR", "XOR": "XNOR", "XNOR": "XOR", "INV": "BUF", "BUF": "INV"}


class FaultError(Exception):
    pass


def net_name(text):
    return text.strip()


def read_cells(paths):
    """Output pins and all pins of every module in the cell and macro models."""
    cells = {}
    for path in paths:
        text = Path(path).read_text(errors="replace")
        starts = list(MODULE.finditer(text))
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
            body = text[match.start():end]
            outputs = set()
            for declaration in OUTPUT.finditer(body):
                words = re.sub(r"\[[^\]]*\]", " ", declaration.group(1)).replace(",", " ").split()
                outputs.update(word for word in words if word not in ("logic", "wire", "reg", "signed"))
            pins = set()
            for port in match.group(2).split(","):
                words = re.sub(r"\[[^\]]*\]", " ", port).split()
                if words:
                    pins.add(words[-1])
            cells[match.group(1)] = (outputs & pins or outputs, pins)
    return cells


class Netlist:
    def __init__(self, path, cells):
        self.text = Path(path).read_text()
        self.cells = cells
        self.instances = []
        self.driver = {}
        self.loads = {}
        unknown = set()
        for match in INSTANCE.finditer(self.text):
            cell, name = match.group(1), match.group(2).strip()
            if cell in KEYWORDS:
                continue
            if cell not in cells:
                # physical cells without pins (taps, fillers) have no model
                if match.group(3).strip():
                    unknown.add(cell)
                continue
            index = len(self.instances)
            self.instances.append((cell, name, match.start(3), match.end(3)))
            outputs = cells[cell][0]
            for pin in PIN.finditer(match.group(3)):
                for net in self.split(pin.group(2)):
                    if pin.group(1) in outputs:
                        self.driver[net] = index
                    else:
                        self.loads.setdefault(net, []).append(index)
        if unknown:
            raise FaultError(f"cells without a model: {' '.join(sorted(unknown)[:10])}")
        if not self.instances:
            raise FaultError(f"no instances read from {path}")
        self.aliases = {}
        for match in ASSIGN.finditer(self.text):
            self.aliases[net_name(match.group(1))] = net_name(match.group(2))

    @staticmethod
    def split(connection):
        connection = connection.strip()
        if connection.startswith("{"):
            return [net_name(part) for part in connection.strip("{}").split(",") if part.strip()]
        return [net_name(connection)]

    def pins(self, index):
        cell, name, start, end = self.instances[index]
        return [(pin.group(1), net_name(pin.group(2)), pin.start(), pin.end())
                for pin in PIN.finditer(self.text, start, end)]

    def sequential(self, index):
        cell = self.instances[index][0]
        pins = self.cells[cell][1]
        return "CLK" in pins or "clk" in pins or not cell.endswith("_ASAP7_75t_R")

    def source(self, net):
        while net in self.aliases:
            net = self.aliases[net]
        return self.driver.get(net)

    def cone(self, net):
        """Combinational cells behind a net, nearest first: depth, and whether the cell feeds nothing else."""
        seen = set()
        order = []
        queue = deque([(net, 0, True)])
        while queue:
            current, depth, private = queue.popleft()
            index = self.source(current)
            if index is None or index in seen or self.sequential(index):
                continue
            seen.add(index)
            outputs = self.cells[self.instances[index][0]][0]
            pins = self.pins(index)
            private = private and all(len(self.loads.get(net, ())) == 1 for pin, net, _, _ in pins if pin in outputs)
            order.append((index, depth, private))
            for pin, source, _, _ in pins:
                if pin not in outputs:
                    queue.append((source, depth + 1, private))
        return order

    def registers_fed(self, index):
        """Registers that a combinational cell reaches through combinational cells."""
        found = set()
        seen = {index}
        queue = deque([index])
        while queue:
            current = queue.popleft()
            outputs = self.cells[self.instances[current][0]][0]
            for pin, net, _, _ in self.pins(current):
                if pin not in outputs:
                    continue
                for load in self.loads.get(net, ()):
                    if load in seen:
                        continue
                    seen.add(load)
                    if self.sequential(load):
                        found.add(load)
                    else:
                        queue.append(load)
        return found

    def reset_level(self, net, reset, memo, depth=0):
        """Inactive level of a net of the reset tree, or None for any other net."""
        if net == reset:
            return 1
        if net in memo:
            return memo[net]
        level = None
        index = self.source(net)
        if index is not None and depth < 64:
            cell = self.instances[index][0]
            if cell.startswith(("BUF", "INV", "HB")):
                inputs = [source for pin, source, _, _ in self.pins(index) if pin == "A"]
                if inputs:
                    upstream = self.reset_level(inputs[0], reset, memo, depth + 1)
                    if upstream is not None:
                        level = 1 - upstream if cell.startswith("INV") else upstream
        memo[net] = level
        return level

    def registers(self, pattern):
        expression = re.compile(pattern)
        found = [index for index, (cell, name, _, _) in enumerate(self.instances)
                 if self.sequential(index) and expression.search(name.lstrip("\\"))]
        if len(found) != 1:
            names = " ".join(sorted(self.instances[index][1] for index in found)[:5])
            raise FaultError(f"{len(found)} registers match {pattern}, expected exactly one: {names}")
        return found

    def data_input(self, index):
        for pin, net, _, _ in self.pins(index):
            if pin == "D":
                return net
        raise FaultError(f"register {self.instances[index][1]} has no D pin")


def complement(cells, cell):
    match = FAMILY.match(cell)
    if not match:
        return None
    prefix = COMPLEMENT[match.group(1)] + match.group(2) + "x"
    pins = cells[cell][1]
    found = sorted(other for other in cells if other.startswith(prefix) and cells[other][1] == pins)
    return found[0] if found else None


def plant_complement(netlist, pattern):
    for register in netlist.registers(pattern):
        for index, depth, private in netlist.cone(netlist.data_input(register)):
            cell, name, start, end = netlist.instances[index]
            if not private:
                continue
            replacement = complement(netlist.cells, cell)
            if replacement:
                offset = netlist.text.rindex(cell, 0, start)
                edit = (offset, offset + len(cell), replacement)
                register_name = netlist.instances[register][1]
                return edit, (f"cell {name} ({cell}) replaced by {replacement}, {depth} levels before "
                              f"register {register_name}")
    raise FaultError(f"no cell with a complement feeds only a register matching {pattern}")


def plant_reset(netlist, pattern, reset):
    """Ties inactive the reset inputs of the nearest gate on the register's reset path.

    A gate that feeds only this register is taken first. Where synthesis shares
    the register's reset gating with others (bits of one control register, say),
    the nearest shared gate is taken, and the description names how many other
    registers lose their reset with it.
    """
    memo = {}
    for register in netlist.registers(pattern):
        cone = netlist.cone(netlist.data_input(register))
        for want_private in (True, False):
            for index, depth, private in cone:
                cell, name, start, end = netlist.instances[index]
                outputs = netlist.cells[cell][0]
                if private != want_private:
                    continue
                tied = []
                text = netlist.text[start:end]
                for pin, net, pin_start, pin_end in reversed(netlist.pins(index)):
                    level = None if pin in outputs else netlist.reset_level(net, reset, memo)
                    if level is not None:
                        text = text[:pin_start - start] + f".{pin}(1'b{level})" + text[pin_end - start:]
                        tied.append(f"{pin} on {net} to {level}")
                if tied:
                    register_name = netlist.instances[register][1]
                    shared = "" if private else \
                        f", shared with {len(netlist.registers_fed(index)) - 1} other registers"
                    description = (f"reset pins of cell {name} ({cell}) tied inactive ({', '.join(reversed(tied))}), "
                                   f"{depth} levels before register {register_name}{shared}")
                    return (start, end, text), description
    raise FaultError(f"no gate on the reset tree feeds a register matching {pattern}")


def read_faults(path):
    faults = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 4 or fields[1] not in ("test", "reset") or fields[2] not in ("complement", "reset"):
            raise FaultError(f"{path}:{number}: expected name, run (test or reset), kind (complement or reset) "
                             "and register pattern")
        faults.append(dict(zip(("name", "run", "kind", "pattern"), fields)))
    if not faults:
        raise FaultError(f"{path}: no faults")
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--faults", required=True, help="fault list: name, run, kind, register pattern")
    parser.add_argument("--models", nargs="+", required=True, help="cell and macro models")
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--out", required=True, help="folder for the faulty copies")
    args = parser.parse_args()

    try:
        faults = read_faults(args.faults)
        netlist = Netlist(args.netlist, read_cells(args.models))
        out = Path(args.out)
        out.mkdir(parents=True, exist_ok=True)
        for fault in faults:
            if fault["kind"] == "complement":
                edit, description = plant_complement(netlist, fault["pattern"])
            else:
                edit, description = plant_reset(netlist, fault["pattern"], args.reset)
            start, end, replacement = edit
            with open(out / f"{fault['name']}.v", "w") as copy:
                copy.write(f"// copy of {args.netlist} with a planted fault: {description}\n")
                copy.write(netlist.text[:start])
                copy.write(replacement)
                copy.write(netlist.text[end:])
            (out / f"{fault['name']}.txt").write_text(f"{fault['name']} {fault['run']}: {description}\n")
            print(f"planted {fault['name']}: {description}")
    except (FaultError, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
