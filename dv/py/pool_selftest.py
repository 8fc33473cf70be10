#!/usr/bin/env python3
"""Self-test of pool_check.py on dumps with known good and known bad vectors.

The good outputs come from an element-by-element SoftFloat emulation of the
order the specification fixes (row i of a path into partial i mod 4, then
(p0 + p1) + (p2 + p3), then on-chip plus off-chip, then the mean multiply by
R[n] and the BF16 rounding).  FP8 elements are built there field by field
from the format definitions, apart from the checker's ml-dtypes decode.  The
bad dump repeats the good one with a set of vectors made wrong on purpose, and
pool_check.py must fail exactly those.
A dump written by the C++ PoolDump class is checked the same way.
"""

import argparse
import os
import re
import struct
import subprocess
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

HERE = os.path.dirname(os.path.abspath(__file__))
CHECKER = os.path.join(HERE, "pool_check.py")
FMT_FP32, FMT_BF16, FMT_FP16, FMT_INT8, FMT_E4M3, FMT_E5M2 = range(6)
FP8_FORMATS = (FMT_E4M3, FMT_E5M2)
SUM, MEAN, WEIGHTED = range(3)
CANONICAL_NAN32 = 0x7FC00000
CANONICAL_NAN16 = 0x7FC0
ONE = 0x3F800000


def row_bytes(fmt, dim):
    if fmt == FMT_FP32:
        return 4 * dim
    if fmt in (FMT_BF16, FMT_FP16):
        return 2 * dim
    if fmt in FP8_FORMATS:
        return dim
    return 4 * ((dim + 3) // 4) + 4


def fp8_to_f32(fmt, byte, k):
    """FP32 bits of an OFP8 byte times 2^k, built field by field."""
    mantissa_bits, bias = (3, 7) if fmt == FMT_E4M3 else (2, 15)
    top = (1 << (7 - mantissa_bits)) - 1
    sign = (byte >> 7) << 31
    exponent = (byte >> mantissa_bits) & top
    mantissa = byte & ((1 << mantissa_bits) - 1)
    if fmt == FMT_E4M3 and exponent == top and mantissa == 7:
        return CANONICAL_NAN32
    if fmt == FMT_E5M2 and exponent == top:
        return CANONICAL_NAN32 if mantissa else sign | 0x7F800000
    if exponent == 0 and mantissa == 0:
        return sign
    if exponent == 0:
        unbiased = 1 - bias
        while mantissa < (1 << mantissa_bits):
            mantissa <<= 1
            unbiased -= 1
        mantissa &= (1 << mantissa_bits) - 1
    else:
        unbiased = exponent - bias
    return sign | ((unbiased + k + 127) << 23) | (mantissa << (23 - mantissa_bits))


# softfloat helpers on integer bit patterns

def f32(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def canon(x):
    return CANONICAL_NAN32 if (x & 0x7F800000) == 0x7F800000 and x & 0x7FFFFF else x


def add(a, b):
    return canon(bits32(sf.f32_add(f32(a), f32(b))))


def mul(a, b):
    return canon(bits32(sf.f32_mul(f32(a), f32(b))))


def reciprocal(n):
    one = sf.ui32_to_f32(sf.UInt32.from_int(1))
    return bits32(sf.f32_div(one, sf.ui32_to_f32(sf.UInt32.from_int(n))))


def to_bf16(x, truncate=False):
    if truncate:
        return x >> 16
    half = int.from_bytes(sf.f32_to_bf16(f32(x)).to_bytes(), "big")
    if (half & 0x7F80) == 0x7F80 and half & 0x7F:
        return CANONICAL_NAN16
    return half


def row_elements(fmt, data, dim, drop_bias=False, exp_offset=0, fp8_fault=None):
    """FP32 bit patterns of a row's elements, through SoftFloat."""
    if fmt in FP8_FORMATS:
        if fp8_fault == "other format":
            fmt = FMT_E5M2 if fmt == FMT_E4M3 else FMT_E4M3
        values = [fp8_to_f32(fmt, byte, exp_offset) for byte in data[:dim]]
        if fp8_fault == "flush":
            values = [v if byte & 0x78 else v & 0x80000000 for v, byte in zip(values, data[:dim])]
        if fp8_fault == "infinity as NaN":
            values = [CANONICAL_NAN32 if v & 0x7FFFFFFF == 0x7F800000 else v for v in values]
        return values
    if fmt == FMT_FP32:
        return list(struct.unpack_from(f"<{dim}I", data))
    if fmt == FMT_BF16:
        halves = struct.unpack_from(f"<{dim}H", data)
        return [bits32(sf.bf16_to_f32(sf.BFloat16.from_bytes(h.to_bytes(2, "big")))) for h in halves]
    if fmt == FMT_FP16:
        halves = struct.unpack_from(f"<{dim}H", data)
        return [bits32(sf.f16_to_f32(sf.Float16.from_bytes(h.to_bytes(2, "big")))) for h in halves]
    padded = 4 * ((dim + 3) // 4)
    scale_half, bias_half = struct.unpack_from("<HH", data, padded)
    scale = bits32(sf.f16_to_f32(sf.Float16.from_bytes(scale_half.to_bytes(2, "big"))))
    bias = bits32(sf.f16_to_f32(sf.Float16.from_bytes(bias_half.to_bytes(2, "big"))))
    values = []
    for q in struct.unpack_from(f"<{dim}b", data):
        product = mul(bits32(sf.i32_to_f32(sf.Int32.from_int(q))), scale)
        values.append(product if drop_bias else add(product, bias))
    return values


class Bag:
    """One pooled vector: its rows and the fields of its record."""

    def __init__(self, pool, ofmt, dim, tag=1, sample=0, table=0, position=0):
        self.pool = pool
        self.ofmt = ofmt
        self.dim = dim
        self.tag = tag
        self.sample = sample
        self.table = table
        self.position = position
        self.rows = []  # (fmt, tier, weight bits, index, bytes)
        self.poison = False
        self.n = None
        self.out = None
        self.exp_offset = 0

    def add_row(self, fmt, data, tier=0, weight=ONE, index=0):
        assert len(data) == row_bytes(fmt, self.dim)
        self.rows.append((fmt, tier, weight, index, bytes(data)))

    def bag_length(self):
        return len(self.rows) if self.n is None else self.n


def emulate(bag, drop_last=False, ignore_weight=False, skip_mean=False, drop_bias=False,
            truncate=False, exp_offset=None, fp8_fault=None):
    """Output bytes of a bag in the specification's order."""
    dim = bag.dim
    n = bag.bag_length()
    if bag.poison or n == 0:
        return bytes((2 if bag.ofmt else 4) * dim)
    rows = bag.rows[:-1] if drop_last else bag.rows
    partials = {tier: [[0] * dim for _ in range(4)] for tier in (0, 1)}
    counts = {0: 0, 1: 0}
    k = bag.exp_offset if exp_offset is None else exp_offset
    for fmt, tier, weight, _, data in rows:
        values = row_elements(fmt, data, dim, drop_bias, k, fp8_fault)
        if bag.pool == WEIGHTED and not ignore_weight:
            values = [mul(v, weight) for v in values]
        target = partials[tier][counts[tier] % 4]
        for e in range(dim):
            target[e] = add(target[e], values[e])
        counts[tier] += 1
    path = {}
    for tier in (0, 1):
        p = partials[tier]
        path[tier] = [add(add(p[0][e], p[1][e]), add(p[2][e], p[3][e])) for e in range(dim)]
    if counts[1] and counts[0]:
        result = [add(path[1][e], path[0][e]) for e in range(dim)]
    elif counts[1]:
        result = path[1]
    elif counts[0]:
        result = path[0]
    else:
        result = [0] * dim
    if bag.pool == MEAN and not skip_mean:
        r = reciprocal(n)
        result = [mul(v, r) for v in result]
    if bag.ofmt:
        return struct.pack(f"<{dim}H", *[to_bf16(v, truncate) for v in result])
    return struct.pack(f"<{dim}I", *result)


def write_dump(path, bags):
    with open(path, "wb") as out:
        out.write(struct.pack("<8sII", b"MSMPOOL1", 2, 0))
        for number, bag in enumerate(bags):
            out.write(struct.pack("<IIHBBIHHHHHBb4s", 0x31434556, number, bag.tag, bag.pool,
                                  bag.ofmt, bag.sample, bag.table, bag.position, bag.dim,
                                  bag.bag_length(), len(bag.rows), int(bag.poison),
                                  bag.exp_offset, bytes(4)))
            for fmt, tier, weight, index, data in bag.rows:
                out.write(struct.pack("<BBHII", fmt, tier, len(data), weight, index))
                out.write(data)
            out.write(bag.out)


# row contents

def fp8_row(fmt, rng, dim, nonfinite=0.0):
    """Random FP8 bytes, finite but for a NaN or infinity with the given chance per element."""
    data = bytearray(rng.integers(0, 256, size=dim, dtype=np.uint8).tobytes())
    for e in range(dim):
        special = (data[e] & 0x7F) == 0x7F if fmt == FMT_E4M3 else (data[e] & 0x7C) == 0x7C
        if special and rng.random() >= nonfinite:
            data[e] &= 0xBF
    return bytes(data)


def encode(fmt, values, dim, rng):
    """Row bytes holding float values (rounded to the format)."""
    if fmt in FP8_FORMATS:
        return fp8_row(fmt, rng, dim)
    if fmt == FMT_FP32:
        return np.asarray(values, dtype="<f4").tobytes()
    if fmt == FMT_FP16:
        with np.errstate(over="ignore"):
            return np.asarray(values, dtype="<f2").tobytes()
    if fmt == FMT_BF16:
        return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view("<u2").tobytes()
    q = rng.integers(-128, 128, size=dim).astype(np.int8).tobytes()
    pad = bytes(4 * ((dim + 3) // 4) - dim)
    scale = np.float16(rng.uniform(2.0**-10, 0.05) * rng.choice([-1.0, 1.0])).tobytes()
    bias = np.float16(rng.uniform(-2.0, 2.0)).tobytes()
    return q + pad + scale + bias


def random_values(rng, kind, dim):
    if kind == "unit":
        return rng.uniform(-2.0, 2.0, dim)
    if kind == "positive":
        return rng.uniform(1.0, 2.0, dim)
    if kind == "wide":
        return rng.choice([-1.0, 1.0], dim) * 2.0 ** rng.uniform(-30, 30, dim)
    if kind == "tiny":
        return rng.choice([-1.0, 1.0], dim) * 2.0 ** rng.uniform(-149, -120, dim)
    raise ValueError(kind)


def random_bag(rng, number):
    pool = int(rng.integers(0, 3))
    ofmt = int(rng.integers(0, 2))
    dim = int(rng.choice([1, 3, 8, 16, 17, 31, 64, 100, 128, 256]))
    n = int(rng.choice([0, 1, 1, 2, 3, 4, 5, 7, 8, 9, 13, 31]))
    if dim * n > 3000:
        dim = max(1, 3000 // n)
    bag = Bag(pool, ofmt, dim, tag=number % 7, sample=number // 5, table=int(rng.integers(0, 256)),
              position=number % 5)
    bag.exp_offset = int(rng.integers(-16, 16))
    formats = rng.choice(6, size=int(rng.integers(1, 3)), replace=False)
    kind = rng.choice(["unit", "wide", "tiny"], p=[0.6, 0.3, 0.1])
    previous = None
    for _ in range(n):
        fmt = FMT_FP32 if kind == "tiny" else int(rng.choice(formats))
        values = random_values(rng, kind, dim)
        # cancel the previous row, exactly or nearly
        if previous is not None and rng.random() < 0.3:
            values = -previous * rng.choice([1.0, 1.0 + 2.0**-20])
        previous = values
        weight = ONE
        if pool == WEIGHTED:
            w = float(rng.choice([rng.uniform(-4, 4), 0.0, 2.0**-130, 1.5]))
            weight = int(np.float32(w).view(np.uint32))
        bag.add_row(fmt, encode(fmt, values, dim, rng), tier=int(rng.integers(0, 2)), weight=weight,
                    index=int(rng.integers(0, 1 << 20)))
    if rng.random() < 0.05:
        bag.poison = True
        del bag.rows[int(rng.integers(0, len(bag.rows) + 1)):]
        bag.n = n
    return bag


def special_bags():
    """Directed good vectors: specials, overflow, long bags, single tiers."""
    rng = np.random.default_rng(7)
    bags = []
    inf, nan = float("inf"), float("nan")

    bag = Bag(SUM, 0, 8)
    for values in ([1.0, inf, -inf, nan, inf, 0.0, -1.0, 2.0],
                   [2.0, 1.0, 1.0, 1.0, inf, -0.0, 1.0, 3.0],
                   [3.0, 0.0, inf, 0.0, 1.0, -0.0, 0.0, 4.0]):
        bag.add_row(FMT_FP32, encode(FMT_FP32, values, 8, rng), tier=len(bag.rows) % 2)
    bags.append(bag)

    for ofmt in (0, 1):
        bag = Bag(MEAN, ofmt, 4)
        for _ in range(3):
            bag.add_row(FMT_FP32, encode(FMT_FP32, [3.0e38, -3.0e38, 1.0e38, 1.0], 4, rng))
        bags.append(bag)

    bag = Bag(SUM, 1, 4)
    bag.add_row(FMT_FP32, encode(FMT_FP32, [3.39e38, 3.38e38, -3.39e38, 1.0], 4, rng))
    bags.append(bag)

    bag = Bag(WEIGHTED, 0, 4)
    bag.add_row(FMT_FP32, encode(FMT_FP32, [inf, 1.0, 3.0e38, 1.0e-40], 4, rng),
                weight=int(np.float32(0.0).view(np.uint32)))
    bag.add_row(FMT_FP32, encode(FMT_FP32, [1.0, 1.0, 3.0e38, 1.0e-40], 4, rng),
                weight=int(np.float32(4.0).view(np.uint32)))
    bags.append(bag)

    for pool in (SUM, MEAN, WEIGHTED):
        bag = Bag(pool, 0, 16)
        for i in range(1024):
            bag.add_row(FMT_BF16, encode(FMT_BF16, random_values(rng, "unit", 16), 16, rng),
                        tier=int(i % 3 == 0), weight=int(np.float32(0.75).view(np.uint32)))
        bags.append(bag)

    for tier in (0, 1):
        bag = Bag(SUM, 0, 32)
        for _ in range(6):
            bag.add_row(FMT_INT8, encode(FMT_INT8, None, 32, rng), tier=tier)
        bags.append(bag)

    bag = Bag(MEAN, 1, 256)
    for _ in range(9):
        bag.add_row(FMT_FP16, encode(FMT_FP16, random_values(rng, "unit", 256), 256, rng),
                    tier=int(rng.integers(0, 2)))
    bags.append(bag)

    # every FP8 byte at the extreme offsets, with NaN, both infinities and
    # every subnormal, in each mode and output format
    every_byte = bytes(range(256))
    for k in (-16, 0, 15):
        for pool in (SUM, MEAN, WEIGHTED):
            for ofmt in (0, 1):
                bag = Bag(pool, ofmt, 256)
                bag.exp_offset = k
                for fmt in FP8_FORMATS:
                    bag.add_row(fmt, every_byte, tier=0, weight=int(np.float32(-1.5).view(np.uint32)))
                    bag.add_row(fmt, every_byte[::-1], tier=1)
                bags.append(bag)
    for k in (-16, 15):
        bag = Bag(SUM, 0, 64)
        bag.exp_offset = k
        for i in range(40):
            fmt = FMT_E5M2 if i % 3 else FMT_E4M3
            bag.add_row(fmt, fp8_row(fmt, rng, 64, nonfinite=0.002), tier=i % 2)
        bags.append(bag)
    return bags


# vectors made wrong on purpose: name, bag builder, wrong output

def mutated_bags():
    rng = np.random.default_rng(11)
    cases = []

    def positive_bag(pool, ofmt, fmt, n, dim=32, weights=None):
        bag = Bag(pool, ofmt, dim)
        for i in range(n):
            weight = ONE if weights is None else int(np.float32(weights[i]).view(np.uint32))
            bag.add_row(fmt, encode(fmt, random_values(rng, "positive", dim), dim, rng),
                        tier=i % 2, weight=weight)
        return bag

    bag = positive_bag(SUM, 0, FMT_BF16, 8)
    cases.append(("row left out", bag, emulate(bag, drop_last=True)))

    bag = positive_bag(WEIGHTED, 0, FMT_FP32, 3, weights=[2.0, 2.5, 3.0])
    cases.append(("weight not applied", bag, emulate(bag, ignore_weight=True)))

    bag = positive_bag(MEAN, 1, FMT_FP16, 5)
    cases.append(("mean not applied", bag, emulate(bag, skip_mean=True)))

    bag = positive_bag(SUM, 0, FMT_BF16, 3)
    bag.poison = True
    cases.append(("poisoned vector not zero", bag, emulate(_unpoisoned(bag))))

    bag = positive_bag(SUM, 0, FMT_FP32, 1)
    out = bytearray(emulate(bag))
    out[28] ^= 1
    cases.append(("one ulp off in a single-row bag", bag, bytes(out)))

    bag = Bag(SUM, 0, 4)
    values = [1.5, -2.0, 3.0, 0.25]
    bag.add_row(FMT_FP32, encode(FMT_FP32, values, 4, rng), tier=0)
    bag.add_row(FMT_FP32, encode(FMT_FP32, [-v for v in values], 4, rng), tier=1)
    out = bytearray(emulate(bag))
    assert out[0:4] == bytes(4)
    out[3] = 0x80
    cases.append(("-0.0 from a sum", bag, bytes(out)))

    bag = Bag(SUM, 0, 4)
    bag.add_row(FMT_FP32, encode(FMT_FP32, [1.0, 2.0, 3.0, float("nan")], 4, rng))
    bag.add_row(FMT_FP32, encode(FMT_FP32, [1.0, 2.0, 3.0, 4.0], 4, rng))
    out = bytearray(emulate(bag))
    out[12:16] = struct.pack("<I", 0x7FC00001)
    cases.append(("NaN not canonical", bag, bytes(out)))

    bag = Bag(SUM, 1, 4)
    bag.add_row(FMT_FP32, struct.pack("<4I", 0x3F80FFFF, 0x3FC0FFFF, 0x4000FFFF, 0xBF80FFFF))
    cases.append(("BF16 truncated, not rounded", bag, emulate(bag, truncate=True)))

    bag = positive_bag(SUM, 0, FMT_BF16, 4)
    out = bytearray(emulate(bag))
    out[0:4], out[4:8] = out[4:8], out[0:4]
    cases.append(("elements swapped", bag, bytes(out)))

    bag = Bag(SUM, 0, 8)
    for tier in (0, 1, 0):
        data = bytearray(encode(FMT_INT8, None, 8, rng))
        data[10:12] = np.float16(0.75).tobytes()
        bag.add_row(FMT_INT8, bytes(data), tier=tier)
    cases.append(("INT8 bias left out", bag, emulate(bag, drop_bias=True)))

    bag = Bag(SUM, 0, 2)
    bag.add_row(FMT_FP32, encode(FMT_FP32, [float("inf"), 1.0], 2, rng))
    bag.add_row(FMT_FP32, encode(FMT_FP32, [1.0, 1.0], 2, rng))
    out = bytearray(emulate(bag))
    out[0:4] = struct.pack("<I", 0x7F7FFFFF)
    cases.append(("infinity lost", bag, bytes(out)))

    bag = Bag(MEAN, 0, 4)
    bag.n = 0
    out = bytearray(emulate(bag))
    out[8:12] = struct.pack("<I", 0x80000000)
    cases.append(("empty bag gives -0.0", bag, bytes(out)))

    bag = positive_bag(MEAN, 0, FMT_BF16, 3)
    out = bytearray(emulate(bag))
    value = struct.unpack_from("<I", out, 20)[0]
    struct.pack_into("<I", out, 20, value + 8)
    cases.append(("mean off by 8 ulps", bag, bytes(out)))

    # FP8 rows of positive normals, 1 to 2 before the offset
    def fp8_bag(fmt, k, n=3, dim=16, pool=SUM, data=None):
        bag = Bag(pool, 0, dim)
        bag.exp_offset = k
        mantissa_bits, one = (3, 0x38) if fmt == FMT_E4M3 else (2, 0x3C)
        for i in range(n):
            row = data or bytes(one | int(m) for m in rng.integers(0, 1 << mantissa_bits, size=dim))
            bag.add_row(fmt, row, tier=i % 2)
        return bag

    bag = fp8_bag(FMT_E4M3, 6)
    cases.append(("E4M3 offset not applied", bag, emulate(bag, exp_offset=0)))
    bag = fp8_bag(FMT_E5M2, -5, pool=MEAN)
    cases.append(("E5M2 offset negated", bag, emulate(bag, exp_offset=5)))
    bag = fp8_bag(FMT_E5M2, 15)
    cases.append(("E5M2 offset off by one", bag, emulate(bag, exp_offset=14)))
    bag = fp8_bag(FMT_E4M3, -16, pool=WEIGHTED)
    cases.append(("E4M3 decoded as E5M2", bag, emulate(bag, fp8_fault="other format")))
    bag = fp8_bag(FMT_E4M3, 0, data=bytes([1, 2, 3, 4, 5, 6, 7, 0x81] * 2))
    cases.append(("E4M3 subnormals flushed", bag, emulate(bag, fp8_fault="flush")))
    bag = fp8_bag(FMT_E5M2, 15, data=bytes([1, 2, 3, 0x83] * 4))
    cases.append(("E5M2 subnormals flushed", bag, emulate(bag, fp8_fault="flush")))
    bag = fp8_bag(FMT_E5M2, 0, n=2, data=bytes([0x7C, 0xFC, 0x3C, 0x7C] * 4))
    cases.append(("E5M2 infinity taken as NaN", bag, emulate(bag, fp8_fault="infinity as NaN")))
    bag = fp8_bag(FMT_E4M3, 3, n=1, data=bytes([0x7E, 0xFE, 0x7F, 0x38] * 4))
    out = bytearray(emulate(bag))
    out[8:12] = struct.pack("<I", 0x43E00000)
    cases.append(("E4M3 NaN byte taken as 448", bag, bytes(out)))
    return cases


def _unpoisoned(bag):
    clean = Bag(bag.pool, bag.ofmt, bag.dim)
    clean.rows = list(bag.rows)
    clean.exp_offset = bag.exp_offset
    return clean


def run_checker(python, dump):
    result = subprocess.run([python, CHECKER, dump], capture_output=True, text=True, check=False)
    lines = result.stdout.strip().splitlines()
    failing = {int(m.group(1)) for m in (re.match(r"FAIL vector (\d+) ", line) for line in lines) if m}
    return result.returncode, failing, lines[-1] if lines else "", result.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, help="folder for the dumps")
    parser.add_argument("--roundtrip", help="program that writes a dump with PoolDump")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--random", type=int, default=400)
    parser.add_argument("-v", "--verbose", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    python = sys.executable
    results = []

    def expect(name, ok, detail, output):
        results.append(ok)
        print(f"{'ok  ' if ok else 'FAIL'} {name}: {detail}")
        if not ok or args.verbose:
            sys.stdout.write(output)

    rng = np.random.default_rng(args.seed)
    good = special_bags() + [random_bag(rng, i) for i in range(args.random)]
    for bag in good:
        if bag.out is None:
            bag.out = emulate(bag)
    mutations = mutated_bags()
    for _, bag, _ in mutations:
        bag.out = emulate(bag)
    clean = good + [bag for _, bag, _ in mutations]

    clean_path = os.path.join(args.build, "pool_clean.dump")
    write_dump(clean_path, clean)
    rc, failing, last, output = run_checker(python, clean_path)
    expect("clean dump", rc == 0 and not failing and last == f"{len(clean)} passed, 0 failed",
           last, output)

    # the bad dump: the same vectors, some made wrong
    bad = list(clean)
    wrong = {}
    for offset, (name, bag, out) in enumerate(mutations):
        if out == bag.out:
            expect(f"mutation {name}", False, "mutated output equals the good one", "")
            continue
        copy = Bag(bag.pool, bag.ofmt, bag.dim)
        copy.rows, copy.poison, copy.n, copy.out = bag.rows, bag.poison, bag.n, out
        copy.exp_offset = bag.exp_offset
        number = len(good) + offset
        bad[number] = copy
        wrong[number] = name
    bad_path = os.path.join(args.build, "pool_bad.dump")
    write_dump(bad_path, bad)
    rc, failing, last, output = run_checker(python, bad_path)
    expected_last = f"{len(bad) - len(wrong)} passed, {len(wrong)} failed"
    expect("wrong vectors caught", rc != 0 and failing == set(wrong) and last == expected_last,
           f"{last}, expected {expected_last}", output)
    for number, name in sorted(wrong.items()):
        caught = number in failing
        expect(f"  vector {number}, {name}", caught, "caught" if caught else "missed", "")
    for number in sorted(failing - set(wrong)):
        expect(f"  vector {number}", False, "failed without a fault", "")

    # broken files fail too
    truncated_path = os.path.join(args.build, "pool_truncated.dump")
    with open(clean_path, "rb") as source, open(truncated_path, "wb") as target:
        target.write(source.read()[:-3])
    rc, _, last, output = run_checker(python, truncated_path)
    expect("truncated dump", rc != 0 and last == "0 passed, 1 failed", last, output)
    empty_path = os.path.join(args.build, "pool_empty.dump")
    write_dump(empty_path, [])
    rc, _, last, output = run_checker(python, empty_path)
    expect("dump without vectors", rc != 0 and last == "0 passed, 1 failed", last, output)

    if args.roundtrip:
        dump_path = os.path.join(args.build, "pool_roundtrip.dump")
        writer = subprocess.run([args.roundtrip, dump_path], capture_output=True, text=True,
                                check=False)
        match = re.search(r"wrote (\d+) vectors, vector (\d+) wrong", writer.stdout)
        if writer.returncode != 0 or not match:
            expect("PoolDump writer", False, f"exit {writer.returncode}", writer.stdout + writer.stderr)
        else:
            total, bad_number = int(match.group(1)), int(match.group(2))
            rc, failing, last, output = run_checker(python, dump_path)
            expected_last = f"{total - 1} passed, 1 failed"
            expect("PoolDump writer", rc != 0 and failing == {bad_number} and last == expected_last,
                   f"{last}, expected {expected_last} with vector {bad_number} wrong", output)
    else:
        expect("PoolDump writer", False, "no --roundtrip program given", "")

    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
