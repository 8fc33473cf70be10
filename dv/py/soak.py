#!/usr/bin/env python3
"""Runs the random top-level tests on many seeds with drawn settings.

Every run's settings follow from its test name and seed alone, so a failing
run is repeated by the command printed for it.
"""

import argparse
import concurrent.futures
import os
import random
import re
import subprocess
import sys
import time

# memory latency, backpressure and register profiles; each run draws one of
# each group, and the empty entry keeps the test's own choice
LATENCY = [
    "",
    "table_latency_min=1,table_latency_max=8,host_latency_min=1,host_latency_max=8",
    "table_latency_min=300,table_latency_max=900",
    "table_latency_min=1,table_latency_max=1200,host_latency_max=400",
    "table_fixed_latency=1,table_fixed_cycles=400,host_fixed_latency=1,host_fixed_cycles=400",
    "table_fixed_latency=1,table_fixed_cycles=3",
    "table_interleave=0,host_interleave=0",
]
BACKPRESSURE = [
    "",
    "stream_tready=1,table_arready=1,table_rgap=0,host_arready=1,host_rgap=0,host_awready=1,host_wready=1",
    "stream_tready=0.05",
    "stream_tready=0.3,host_wready=0.2,host_awready=0.2,host_b_latency_max=200",
    "table_arready=0.1,table_rgap=0.8",
    "host_arready=0.1,host_rgap=0.8,axil_ready=0.2",
]
REGISTERS = [
    "",
    "full_credit=1",
    "merge_window=0",
    "merge_window=2047",
    "merge_window=1",
    "sched_margin=0",
    "sched_margin=2047",
    "full_credit=1,merge_window=2047,sched_margin=0",
]
# error rates, read by the random error and ECC tests only
ERRORS = [
    "",
    "row_error_rate=0.3,index_oob_rate=0,csr_error_rate=0,offsets_error_rate=0,tlist_error_rate=0,write_error_rate=0",
    "row_error_rate=0,index_oob_rate=0.2,csr_error_rate=0.05",
    "offsets_error_rate=1,write_error_rate=1,tlist_error_rate=0",
    "row_error_rate=0.001,index_oob_rate=0.001,csr_error_rate=0.001,offsets_error_rate=0,tlist_error_rate=0",
    "ecc_single_rate=0.2,ecc_double_rate=0",
    "ecc_single_rate=0.05,ecc_double_rate=0.02",
]


def draw(test, seed):
    chooser = random.Random(f"{test}:{seed}")
    parts = [chooser.choice(LATENCY), chooser.choice(BACKPRESSURE), chooser.choice(REGISTERS)]
    if test in ("random_errors", "random_ecc"):
        parts.append(chooser.choice(ERRORS))
    return ",".join(part for part in parts if part)


def run(binary, test, seed, settings, log, timeout):
    command = [binary, f"+test={test}", f"+seed={seed}", "+verilator+rand+reset+2"]
    if settings:
        command.append(f"+set={settings}")
    started = time.time()
    try:
        with open(log, "w") as out:
            finished = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        status = finished.returncode
    except subprocess.TimeoutExpired:
        status = None
    elapsed = time.time() - started
    with open(log) as text:
        lines = text.read().splitlines()
    verdict = "FAIL"
    if status is None:
        reason = f"wall-clock time-out after {timeout} s"
    elif any(re.match(rf"PASS {test} ", line) for line in lines) and status == 0:
        verdict, reason = "PASS", ""
    else:
        errors = [line.strip() for line in lines if "ERROR" in line or line.startswith("%Error")]
        reason = errors[0] if errors else f"exit status {status}, no PASS line"
    return verdict, reason, elapsed, " ".join(command)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", nargs=4, action="append", required=True, metavar=("NAME", "TB", "LOGS", "TESTS"),
                        help="a build size: its name, testbench binary, log folder and space-separated tests")
    parser.add_argument("--first-seed", type=int, default=1000)
    parser.add_argument("--seeds", type=int, default=20, help="seeds per test")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--budget", type=int, default=0,
                        help="wall-clock minutes after which no further run starts (0: no limit)")
    parser.add_argument("--plain", action="store_true", help="the test's own settings on every run")
    args = parser.parse_args()

    for name, binary, logs, _ in args.size:
        if not os.access(binary, os.X_OK):
            print(f"FAIL soak: no {name} testbench at {binary}")
            return 1
        os.makedirs(logs, exist_ok=True)

    # seed by seed across both sizes, so that a run cut short by the budget
    # still covers every test at every size
    runs = []
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        for name, binary, logs, tests in args.size:
            for test in tests.split():
                runs.append((name, binary, logs, test, seed, "" if args.plain else draw(test, seed)))

    started = time.time()
    deadline = started + 60 * args.budget if args.budget else None
    results = []

    def attempt(name, binary, logs, test, seed, settings):
        if deadline is not None and time.time() >= deadline:
            return None
        return run(binary, test, seed, settings, os.path.join(logs, f"{test}.{seed}.log"), args.timeout)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(attempt, *entry): entry for entry in runs}
        for future in concurrent.futures.as_completed(futures):
            name, _, _, test, seed, settings = futures[future]
            outcome = future.result()
            if outcome is None:
                continue
            verdict, reason, elapsed, command = outcome
            print(f"{verdict} {name} {test} seed {seed} ({elapsed:.0f} s) {settings}", flush=True)
            results.append((name, test, seed, verdict, reason, command))

    failures = sorted(result for result in results if result[3] != "PASS")
    skipped = len(runs) - len(results)
    for name, *_ in args.size:
        done = [result for result in results if result[0] == name]
        failed = sum(1 for result in done if result[3] != "PASS")
        print(f"{name}: {len(done) - failed} passed, {failed} failed")
    print(f"{len(results) - len(failures)} passed, {len(failures)} failed")
    print(f"{len(results)} of {len(runs)} runs in {time.time() - started:.0f} s"
          + (f", {skipped} not started within the {args.budget}-minute budget" if skipped else ""))
    for name, test, seed, _, reason, command in failures:
        print(f"  {name} {test} seed {seed}: {reason}\n    {command}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
