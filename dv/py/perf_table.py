#!/usr/bin/env python3

import argparse
import pathlib
import re
import sys

PERF = re.compile(r"^\s+PERF\s+(?P<name>.+?)\s+(?P<value>-?[0-9.]+)"
                  r"(?:\s+target\s+(?P<op>>=|<=)\s+(?P<target>[0-9.]+)\s+(?P<verdict>PASS|MISS))?\s*$")
VERDICT = re.compile(r"^(PASS|FAIL) (\S+) seed (\d+)")
MODES = ("default", "full_credit")


def worst(values, op, name):
    if op == ">=":
        return min(values)
    if op == "<=":
        return max(values)
    # untargeted: the most landing lines, the fewest job boundaries
    return min(values) if "boundaries" in name else max(values)


# the run a test measures, the same for both scheduler modes
def workload(test):
    return test.removesuffix("_full_credit").removeprefix("perf_")


def main():
    parser = argparse.ArgumentParser(
        description="Performance figures of TEST.SEED.log files, per seed and worst of all seeds.")
    parser.add_argument("logs", type=pathlib.Path)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--seeds", required=True)
    args = parser.parse_args()
    tests = args.tests.split()
    seeds = args.seeds.split()

    problems = []
    figures = {}  # (figure, mode) -> {"op", "target", "seed": value}
    order = []
    for test in tests:
        for seed in seeds:
            log = args.logs / f"{test}.{seed}.log"
            if not log.is_file():
                problems.append(f"{test} seed {seed}: no log")
                continue
            verdict = None
            seen = 0
            for line in log.read_text(errors="replace").splitlines():
                if "PERF" in line:
                    match = PERF.match(line)
                    if not match:
                        problems.append(f"{test} seed {seed}: unparsed line: {line.strip()}")
                        continue
                    words = match["name"].split()
                    if words[-1] not in MODES:
                        problems.append(f"{test} seed {seed}: no scheduler mode in: {line.strip()}")
                        continue
                    key = (workload(test), " ".join(words[:-1]), words[-1])
                    if key not in figures:
                        figures[key] = {"op": match["op"], "target": match["target"], "values": {}}
                        order.append(key)
                    figures[key]["values"][seed] = float(match["value"])
                    seen += 1
                    continue
                match = VERDICT.match(line)
                if match and match[2] == test:
                    verdict = match[1]
            if verdict is None:
                problems.append(f"{test} seed {seed}: no PASS or FAIL line")
            elif verdict == "FAIL":
                problems.append(f"{test} seed {seed}: FAIL (see {log})")
            if seen == 0:
                problems.append(f"{test} seed {seed}: no figures")

    width = max([len(name) for _, name, _ in order] + [6])
    runs = max([len(run) for run, _, _ in order] + [3])
    header = f"{'run':<{runs}}  {'figure':<{width}}  {'mode':<11}" + "".join(f"  {'seed ' + s:>8}" for s in seeds)
    header += f"  {'worst':>8}  {'target':>9}  result"
    print(header)
    missed = 0
    for key in order:
        run, name, mode = key
        entry = figures[key]
        values = entry["values"]
        row = f"{run:<{runs}}  {name:<{width}}  {mode:<11}"
        for seed in seeds:
            row += f"  {values[seed]:8.3f}" if seed in values else f"  {'-':>8}"
        missing = [s for s in seeds if s not in values]
        if missing:
            problems.append(f"{run} {name} {mode}: no figure for seed {' '.join(missing)}")
        low = worst(list(values.values()), entry["op"], name) if values else float("nan")
        row += f"  {low:8.3f}"
        if entry["op"]:
            target = float(entry["target"])
            met = low >= target if entry["op"] == ">=" else low <= target
            missed += not met
            row += f"  {entry['op'] + ' ' + entry['target']:>9}  {'PASS' if met and not missing else 'MISS'}"
        print(row)
    for problem in problems:
        print(f"error: {problem}")
    if missed or problems:
        print(f"performance: {missed} figures below target, {len(problems)} problems")
        return 1
    print("performance: every target met on every seed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
