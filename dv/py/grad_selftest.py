#!/usr/bin/env python3
"""Self-test of grad_check.py on dumps with known good and known bad records.

The good g of each record comes from a SoftFloat emulation of the order the
specification fixes for a backward bag (reference i, times its factor, into
partial i mod 4, then (p0 + p1) + (p2 + p3)).  The bad records repeat good
ones with a reference left out, a factor ignored or one element moved well
past the bound, and grad_check.py must fail exactly those.  A truncated dump
and an empty one must fail as well.
"""

import argparse
import os
import re
import struct
import subprocess
import sys

import numpy as np
import softfloatpy as sf

HERE = os.path.dirname(os.path.abspath(__file__))
CHECKER = os.path.join(HERE, "grad_check.py")
ONE = 0x3F800000


def f32(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def add(a, b):
    return bits32(sf.f32_add(f32(a), f32(b)))


def mul(a, b):
    return bits32(sf.f32_mul(f32(a), f32(b)))


class Record:
    def __init__(self, dim, bf16, factors, number):
        self.dim = dim
        self.bf16 = bf16
        self.factors = factors
        self.number = number
        self.refs = []  # (gradient row, factor, element bits as FP32)
        self.g = None

    def terms(self, drop_last=False, ignore_factor=False):
        refs = self.refs[:-1] if drop_last else self.refs
        out = []
        for _, factor, values in refs:
            if self.factors and not ignore_factor:
                out.append([mul(v, factor) for v in values])
            else:
                out.append(list(values))
        return out


def emulate(record, **mutation):
    partial = [[0] * record.dim for _ in range(4)]
    for i, term in enumerate(record.terms(**mutation)):
        for e in range(record.dim):
            partial[i % 4][e] = add(partial[i % 4][e], term[e])
    return [add(add(partial[0][e], partial[1][e]), add(partial[2][e], partial[3][e])) for e in range(record.dim)]


def as_float(bits):
    return float(np.frombuffer(struct.pack("<I", bits), dtype="<f4")[0])


def distance(record, g):
    """Largest |g - s| over the bound of any element, s and the bound in float64."""
    terms = np.array([[as_float(v) for v in term] for term in record.terms()], dtype=np.float64)
    s = terms.sum(axis=0)
    total = np.abs(terms).sum(axis=0)
    bound = (len(record.refs) - 1) * 2.0**-24 * total + 2.0**-40 * total
    seen = np.array([as_float(v) for v in g])
    ratio = np.abs(seen - s) / np.where(bound > 0, bound, 2.0**-149)
    return float(ratio.max())


def random_record(rng, number):
    dim = int(rng.integers(1, 257))
    record = Record(dim, bool(rng.integers(0, 2)), bool(rng.integers(0, 2)), number)
    for _ in range(int(rng.integers(1, 40))):
        values = []
        for _ in range(dim):
            sign = int(rng.integers(0, 2)) << 31
            bits = sign | (int(rng.integers(100, 140)) << 23) | int(rng.integers(0, 1 << 23))
            if record.bf16:
                bits &= 0xFFFF0000
            values.append(bits)
        factor = (int(rng.integers(0, 2)) << 31) | (int(rng.integers(118, 130)) << 23) | int(rng.integers(0, 1 << 23))
        record.refs.append((int(rng.integers(0, 1 << 20)), factor if record.factors else ONE, values))
    return record


def write_dump(path, records, truncate=False):
    with open(path, "wb") as out:
        out.write(struct.pack("<8sII", b"MSMGRAD1", 1, 0))
        for number, record in enumerate(records):
            out.write(struct.pack("<IIHBBIIHHHHI", 0x31445247, number, 1, int(record.bf16), int(record.factors),
                                  number, number * 3, 7, 0, record.dim, 0, len(record.refs)))
            for ref, factor, values in record.refs:
                out.write(struct.pack("<II", ref, factor))
                if record.bf16:
                    out.write(b"".join(struct.pack("<H", v >> 16) for v in values))
                else:
                    out.write(b"".join(struct.pack("<I", v) for v in values))
            out.write(b"".join(struct.pack("<I", v) for v in record.g))
        if truncate:
            out.write(struct.pack("<I", 0x31445247))


def run_checker(path):
    result = subprocess.run([sys.executable, CHECKER, path], capture_output=True, text=True)
    failing = {int(m) for m in re.findall(r"vector (\d+) \(", result.stdout)}
    return result.returncode, failing, result.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, help="folder for the dumps")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--records", type=int, default=60)
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    results = []

    def expect(name, ok, output):
        results.append(ok)
        print(f"{'ok  ' if ok else 'FAIL'} {name}")
        if not ok:
            sys.stdout.write(output)

    good = [random_record(rng, i) for i in range(args.records)]
    for record in good:
        record.g = emulate(record)
    path = os.path.join(args.build, "grad_good.dump")
    write_dump(path, good)
    rc, failing, output = run_checker(path)
    expect("emulated records pass", rc == 0 and not failing, output)

    # each mutation applies to a record where it moves g past the bound
    bad = []
    wrong = set()
    for record in good:
        mutated = Record(record.dim, record.bf16, record.factors, len(bad))
        mutated.refs = record.refs
        kind = len(bad) % 3
        if kind == 0 and len(record.refs) > 1:
            mutated.g = emulate(record, drop_last=True)
        elif kind == 1 and record.factors:
            mutated.g = emulate(record, ignore_factor=True)
        else:
            mutated.g = list(record.g)
            e = int(rng.integers(0, record.dim))
            value = np.frombuffer(struct.pack("<I", mutated.g[e]), dtype="<f4")[0]
            total = sum(abs(float(np.frombuffer(struct.pack("<I", v), dtype="<f4")[0])) for v in
                        [t[e] for t in record.terms()])
            moved = np.float32(float(value) + (len(record.refs) + 2) * 2.0**-20 * total + 1e-30)
            mutated.g[e] = struct.unpack("<I", moved.tobytes())[0]
        # a mutation that stays near the bound is left out of the dump
        ratio = distance(record, mutated.g)
        if 0.9 < ratio < 1.5:
            continue
        mutated.number = len(bad)
        if ratio >= 1.5:
            wrong.add(len(bad))
        bad.append(mutated)
    path = os.path.join(args.build, "grad_bad.dump")
    write_dump(path, bad)
    rc, failing, output = run_checker(path)
    expect(f"the {len(wrong)} mutated records fail and no other", rc != 0 and failing == wrong, output)

    path = os.path.join(args.build, "grad_truncated.dump")
    write_dump(path, good[:3], truncate=True)
    rc, _, output = run_checker(path)
    expect("a truncated dump fails", rc != 0, output)
    path = os.path.join(args.build, "grad_empty.dump")
    write_dump(path, [])
    rc, _, output = run_checker(path)
    expect("a dump without records fails", rc != 0, output)

    print(f"{sum(results)} passed, {len(results) - sum(results)} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
