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
    parser.add_argument("--tb", required=True, help="testbench binary")
    parser.add_argument("--tests", required=True, help="space-separated test names")
    parser.add_argument("--first-seed", type=int, default=1000)
    parser.add_argument("--seeds", type=int, default=20, help="seeds per test")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--logs", required=True)
    parser.add_argument("--plain", action="store_true", help="the test's own settings on every run")
    args = parser.parse_args()

    if not os.access(args.tb, os.X_OK):
        print(f"FAIL soak: no testbench at {args.tb}")
        return 1
    os.makedirs(args.logs, exist_ok=True)
    runs = []
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        for test in args.tests.split():
            runs.append((test, seed, "" if args.plain else draw(test, seed)))

    started = time.time()
    failures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(run, args.tb, test, seed, settings, os.path.join(args.logs, f"{test}.{seed}.log"),
                        args.timeout): (test, seed, settings)
            for test, seed, settings in runs
        }
        for future in concurrent.futures.as_completed(futures):
            test, seed, settings = futures[future]
            verdict, reason, elapsed, command = future.result()
            print(f"{verdict} {test} seed {seed} ({elapsed:.0f} s) {settings}", flush=True)
            if verdict != "PASS":
                failures.append((test, seed, reason, command))

    print(f"{len(runs) - len(failures)} passed, {len(failures)} failed, {len(runs)} runs "
          f"in {time.time() - started:.0f} s")
    for test, seed, reason, command in sorted(failures):
        print(f"  {test} seed {seed}: {reason}\n    {command}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
