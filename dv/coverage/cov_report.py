#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from merged Verilator coverage counts.

Points are read from a merged coverage .dat and folded over instances, so a
source line or branch counts as covered when any instance reached it.
Verilator's line coverage gives each statement block a point whose span names
its source lines, and each arm of a decision (if, else, case item,
conditional operator) a point of its own, typed line or branch. Lines are the
spans of all these points. Branches are the decision arms, so an if without
an else still counts twice, once for each way it can go. Simulation models
under rtl/macros, code inside `ifndef SYNTHESIS blocks and the entries of the
exclusion file are left out.

Cover properties (user points) are reported one by one with their counts. A
cover property that was never reached fails the report unless the exclusion
file lists it as waiting on a named test.

The exit status is nonzero when either total is below the minimum, when no
point was read, when a cover property was not reached, or when an exclusion
entry no longer matches anything.
"""

import argparse
import collections
import os
import re
import sys

RTL_DIR = "rtl/"
MODEL_DIR = "rtl/macros/"

# line points that are not one arm of a decision
NOT_ARMS = ("block",)


def parse_dat(path):
    """Yields (fields, count) for every point of a coverage .dat file."""
    with open(path, encoding="latin-1") as dat:
        for line in dat:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                if "\x02" in item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            yield fields, int(count)


def span_lines(spec, fallback):
    lines = set()
    if not spec:
        return {fallback}
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def synthesis_off_lines(text):
    """Source lines that only exist when SYNTHESIS is not defined."""
    stack = []
    hidden = set()
    directive = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
    for number, line in enumerate(text.splitlines(), start=1):
        match = directive.match(line)
        if match:
            word, name = match.groups()
            if word in ("ifdef", "ifndef"):
                stack.append([word, name, False])
            elif word in ("else", "elsif") and stack:
                stack[-1][2] = True
            elif word == "endif" and stack:
                stack.pop()
        if match or any(is_off(entry) for entry in stack):
            hidden.add(number)
    return hidden


def is_off(entry):
    word, name, in_else = entry
    if name != "SYNTHESIS":
        return False
    return (word == "ifndef") != in_else


def function_lines(text_lines, name):
    """Lines of the named function, from its header to endfunction."""
    header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*\(")
    lines = set()
    inside = False
    for number, line in enumerate(text_lines, start=1):
        if not inside and header.search(line):
            inside = True
        if inside:
            lines.add(number)
            if re.match(r"^\s*endfunction\b", line):
                break
    return lines


class Exclusion:
    def __init__(self, origin, path, selector, reason):
        self.origin = origin
        self.path = path
        self.selector = selector
        self.reason = reason
        self.used = False

    @property
    def cover(self):
        return self.selector[len("cover:"):] if self.selector.startswith("cover:") else None

    def lines(self, text_lines):
        if self.cover is not None:
            return set()
        if self.selector == "*":
            return set(range(1, len(text_lines) + 1))
        if self.selector.startswith("function:"):
            return function_lines(text_lines, self.selector[len("function:"):])
        if self.selector.startswith("/") and self.selector.endswith("/") and len(self.selector) > 1:
            pattern = re.compile(self.selector[1:-1])
            return {n for n, line in enumerate(text_lines, start=1) if pattern.search(line)}
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", self.selector)
        if not match:
            raise ValueError(f"{self.origin}: bad line selector {self.selector}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        return set(range(first, last + 1))


def read_exclusions(path):
    entries = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, start=1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            origin = f"{path}:{number}"
            rest = line[len(parts[0]):].lstrip()
            if rest.startswith("/") and re.search(r"/\s", rest[1:]):
                # a regex selector may hold spaces; it ends at the first slash before a blank
                end = re.search(r"/\s", rest[1:]).start() + 1
                parts = [parts[0], rest[:end + 1], rest[end + 1:].strip()]
            if len(parts) < 3 or not parts[2].strip():
                raise ValueError(f"{origin}: an exclusion needs a file, a line selector and a reason")
            entries.append(Exclusion(origin, parts[0], parts[1], parts[2]))
    return entries


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dat", required=True, help="merged coverage counts")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0, help="minimum line and branch percentage")
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    parser.add_argument("--root", default=".", help="repository root")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    sources = {}

    def source(path):
        if path not in sources:
            with open(os.path.join(args.root, path), encoding="utf-8") as handle:
                sources[path] = handle.read().splitlines()
        return sources[path]

    hidden = {}
    for entry in exclusions:
        if not os.path.isfile(os.path.join(args.root, entry.path)):
            print(f"{entry.origin}: no such file {entry.path}")
            return 1

    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    user_hits = collections.defaultdict(int)
    points = 0
    for fields, count in parse_dat(args.dat):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if not path.startswith(RTL_DIR) or path.startswith(MODEL_DIR):
            continue
        points += 1
        line = int(fields.get("l", "0"))
        if path not in hidden:
            hidden[path] = synthesis_off_lines("\n".join(source(path)))
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            user_hits[(path, line, fields.get("o", ""))] += count
            continue
        if kind not in ("line", "branch"):
            continue
        arm = fields.get("o", "")
        covered_lines = span_lines(fields.get("S", ""), line) if kind == "line" or "S" in fields else set()
        for number in covered_lines:
            line_hits[(path, number)] += count
        if kind == "branch" or arm not in NOT_ARMS:
            branch_hits[(path, line, int(fields.get("n", "0")), arm)] += count

    if points == 0:
        print("no coverage points of rtl/ in the merged counts")
        return 1

    def excluded(path, number):
        if number in hidden.get(path, ()):
            return True
        hit = False
        for entry in exclusions:
            if entry.path == path and number in entry.lines(source(path)):
                entry.used = True
                hit = True
        return hit

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = collections.defaultdict(list)
    missed_branches = collections.defaultdict(list)
    dropped = 0
    for (path, number), count in sorted(line_hits.items()):
        if excluded(path, number):
            dropped += 1
            continue
        per_file[path][1] += 1
        if count:
            per_file[path][0] += 1
        else:
            missed_lines[path].append(number)
    for (path, number, column, arm), count in sorted(branch_hits.items()):
        if excluded(path, number):
            dropped += 1
            continue
        per_file[path][3] += 1
        if count:
            per_file[path][2] += 1
        else:
            missed_branches[path].append((number, arm))

    print(f"{'file':34} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for path in sorted(per_file, key=lambda p: percent(per_file[p][0] + per_file[p][2],
                                                       per_file[p][1] + per_file[p][3])):
        line_hit, line_all, branch_hit, branch_all = per_file[path]
        for index, value in enumerate(per_file[path]):
            totals[index] += value
        print(f"{path:34} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}% "
              f"{branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':34} {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}%")
    print(f"{dropped} points excluded ({len(exclusions)} listed exclusions, models and assertion blocks)")

    compiled = {path for path, _ in line_hits}
    quiet = []
    for folder, _, names in os.walk(os.path.join(args.root, RTL_DIR)):
        relative = os.path.relpath(folder, args.root) + "/"
        if relative.startswith(MODEL_DIR):
            continue
        quiet += [relative + name for name in names if name.endswith(".sv") and relative + name not in compiled]
    quiet.sort()
    if quiet:
        print("no line or branch points in: " + " ".join(quiet))

    waiting = {(entry.path, entry.cover): entry for entry in exclusions if entry.cover is not None}
    user_hit = sum(1 for count in user_hits.values() if count)
    unreached = 0
    print(f"cover properties: {user_hit}/{len(user_hits)} reached")
    for (path, number, name), count in sorted(user_hits.items()):
        entry = waiting.get((path, name))
        if entry is not None:
            entry.used = True
        if count:
            note = "" if entry is None else "  (listed as waiting, but reached)"
            print(f"  {count:9} {path}:{number} {name}{note}")
        elif entry is not None:
            print(f"  {'waiting':>9} {path}:{number} {name}: {entry.reason}")
        else:
            print(f"  {'MISSED':>9} {path}:{number} {name}")
            unreached += 1
    if not user_hits:
        print("no cover properties in the merged counts")
        unreached += 1

    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as report:
            for path in sorted(set(missed_lines) | set(missed_branches)):
                text = source(path)
                report.write(f"{path}\n")
                for number in missed_lines[path]:
                    report.write(f"  line   {number:5}: {text[number - 1].strip()}\n")
                for number, arm in missed_branches[path]:
                    report.write(f"  {arm:6} {number:5}: {text[number - 1].strip()}\n")
        print(f"uncovered lines and branches: {args.uncovered}")

    stale = [entry for entry in exclusions if not entry.used]
    for entry in stale:
        print(f"{entry.origin}: exclusion matches no coverage point ({entry.path} {entry.selector})")

    status = 0
    if unreached:
        print(f"FAIL cover properties: {unreached} not reached")
        status = 1
    if line_total < args.min or branch_total < args.min:
        print(f"FAIL coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, minimum {args.min:g}%")
        status = 1
    else:
        print(f"PASS coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, minimum {args.min:g}%")
    if stale:
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
