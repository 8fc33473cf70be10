#!/usr/bin/env python3
"""Check pooled vectors against float64 sums of their raw rows.

The dump format is described in dv/tb/pool_dump.h.

Element values.  Every row is decoded here from its bytes.  BF16 (ml-dtypes),
FP16 and FP32 elements are taken exactly.  E4M3 and E5M2 elements are decoded
by ml-dtypes (``float8_e4m3fn`` and ``float8_e5m2``) and scaled by ``2^k``,
the table's exponent offset recorded with the vector, which is exact.  An INT8 element is
``float32(q) * float32(scale) + float32(bias)`` evaluated in NumPy float32,
whose product is exact and whose add rounds to nearest even, as the
specification's Arithmetic section defines it.  In weighted-sum mode the value
is then multiplied by the row's FP32 weight in float32.  These element values
``x_1 .. x_n`` are what the lanes add.  Their formation is a single rounded
FP32 operation that the lane test covers bit for bit, so the tolerance below
covers only the order of the additions.

Reference.  ``s = sum(x_i)`` and ``S = sum(|x_i|)`` in float64, with ``u =
2^-24`` and ``E = (n - 1) * u * S``.  Any order of the n - 1 FP32 additions
leaves the rounded sum within E of s, with no higher-order term (S. M. Rump,
"Error estimation of floating-point summation and dot product", BIT 52,
2012).  Additions in the subnormal range are exact, and the lanes' additions
of a +0.0 partial are exact, so they do not count among the n - 1.
``slack = 2^-40 * S`` covers the float64 evaluation of s, S and the bound
itself (at most about 2^-43 * S for n <= 1024).

Bounds on ``|out - ref|`` for each element of a non-poisoned vector:

* sum and weighted sum, FP32 output: ``ref = s``, bound
  ``B = E + slack``.
* mean, FP32 output: ``ref = s / n``, bound
  ``B = (E + slack) / n * (1 + 2^-23 + 2^-48) + (2^-23 + 2^-48) * |ref| + 2^-150``.
  The reciprocal R[n] and the product each round once (relative 2^-24 each),
  and a subnormal product adds at most half the smallest subnormal.
* BF16 output of either: with ``B32`` the FP32 bound above, ``B = B32 * (1 +
  2^-8) + 2^-8 * |ref| + 2^-134``.  Rounding to BF16 moves the FP32 result by
  at most half a BF16 ulp (2^-8 of its magnitude), or half the smallest BF16
  subnormal.

Exact rules, checked bit for bit:

* n = 0 gives +0.0 in every element.
* a poisoned vector is all zero bytes.
* an element with a NaN input, or with inputs of +inf and -inf, is the
  canonical NaN (0x7FC00000, or 0x7FC0 in BF16).
* an element whose only non-finite inputs are infinities of one sign is that
  infinity (NaN is also accepted when the finite inputs alone could overflow
  to the other infinity).
* a finite result that can overflow (``S * (1 + n * u)`` reaches the FP32
  rounding threshold 2^128 * (1 - 2^-25), or for BF16 output the scaled
  result reaches 2^128 * (1 - 2^-9)) may also be either infinity or the
  canonical NaN.  Such elements are counted and reported.
* sum and weighted-sum FP32 results are never -0.0, because the partials
  start at +0.0 and every add rounds to nearest even.
* every NaN is canonical.

A vector passes when every element meets its rule.  The script prints every
failing vector with up to four of its elements and ends with ``N passed, M
failed``.  It exits non-zero on any failure and on a dump with no vectors.
"""

import argparse
import struct
import sys
from dataclasses import dataclass, field

import ml_dtypes
import numpy as np

MAGIC = b"MSMPOOL1"
MARKER = 0x31434556
FILE_HEADER = struct.Struct("<8sII")
VERSION = 2
VECTOR_HEADER = struct.Struct("<IIHBBIHHHHHBb4s")
ROW_HEADER = struct.Struct("<BBHII")

POOL_NAMES = ("sum", "mean", "weighted")
OFMT_NAMES = ("fp32", "bf16")
FMT_FP32, FMT_BF16, FMT_FP16, FMT_INT8, FMT_E4M3, FMT_E5M2 = range(6)
FP8_TYPES = {FMT_E4M3: ml_dtypes.float8_e4m3fn, FMT_E5M2: ml_dtypes.float8_e5m2}

U = 2.0**-24
F32_OVERFLOW = 2.0**128 * (1 - 2.0**-25)
BF16_OVERFLOW = 2.0**128 * (1 - 2.0**-9)
CANONICAL_NAN32 = 0x7FC00000
CANONICAL_NAN16 = 0x7FC0


class DumpError(Exception):
    pass


@dataclass
class Row:
    fmt: int
    tier: int
    weight: int
    index: int
    data: bytes


@dataclass
class Vector:
    number: int
    tag: int
    pool: int
    ofmt: int
    sample: int
    table: int
    position: int
    dim: int
    n: int
    poison: bool
    exp_offset: int = 0
    rows: list = field(default_factory=list)
    out: bytes = b""

    def label(self):
        return (f"vector {self.number} (tag {self.tag}, sample {self.sample}, table {self.table}, "
                f"position {self.position}, {POOL_NAMES[self.pool]}, {OFMT_NAMES[self.ofmt]} out, "
                f"D {self.dim}, n {self.n}, k {self.exp_offset})")


def row_bytes(fmt, dim):
    if fmt == FMT_FP32:
        return 4 * dim
    if fmt in (FMT_BF16, FMT_FP16):
        return 2 * dim
    if fmt in FP8_TYPES:
        return dim
    return 4 * ((dim + 3) // 4) + 4


def read_dump(path):
    with open(path, "rb") as stream:
        data = stream.read()
    if len(data) < FILE_HEADER.size:
        raise DumpError("file shorter than its header")
    magic, version, _ = FILE_HEADER.unpack_from(data, 0)
    if magic != MAGIC or version != VERSION:
        raise DumpError(f"bad magic {magic!r} or version {version}")
    offset = FILE_HEADER.size
    expected_number = 0
    while offset < len(data):
        if offset + VECTOR_HEADER.size > len(data):
            raise DumpError(f"truncated vector header at byte {offset}")
        (marker, number, tag, pool, ofmt, sample, table, position, dim, n, rows, poison,
         exp_offset, _) = VECTOR_HEADER.unpack_from(data, offset)
        if marker != MARKER:
            raise DumpError(f"missing vector marker at byte {offset}")
        if number != expected_number:
            raise DumpError(f"vector number {number} where {expected_number} was expected")
        if (pool > 2 or ofmt > 1 or not 1 <= dim <= 256 or n > 1024 or poison > 1
                or not -16 <= exp_offset <= 15):
            raise DumpError(f"vector {number} has a field out of range")
        if not poison and rows != n:
            raise DumpError(f"vector {number} is not poisoned but records {rows} rows for n {n}")
        offset += VECTOR_HEADER.size
        vector = Vector(number, tag, pool, ofmt, sample, table, position, dim, n, bool(poison),
                        exp_offset)
        for _ in range(rows):
            if offset + ROW_HEADER.size > len(data):
                raise DumpError(f"vector {number}: truncated row header")
            fmt, tier, length, weight, index = ROW_HEADER.unpack_from(data, offset)
            offset += ROW_HEADER.size
            if fmt > FMT_E5M2 or length != row_bytes(fmt, dim):
                raise DumpError(f"vector {number}: row {index} has format {fmt} and {length} bytes")
            vector.rows.append(Row(fmt, tier, weight, index, data[offset:offset + length]))
            offset += length
        out_length = (2 if ofmt else 4) * dim
        if offset + out_length > len(data):
            raise DumpError(f"vector {number}: truncated output")
        vector.out = data[offset:offset + out_length]
        offset += out_length
        expected_number += 1
        yield vector


def decode_row(row, dim, exp_offset=0):
    """Element values of one row as float32, before the weight."""
    if row.fmt in FP8_TYPES:
        raw = np.frombuffer(row.data, dtype=np.uint8, count=dim)
        value = raw.view(FP8_TYPES[row.fmt]).astype(np.float64)
        return np.ldexp(value, exp_offset).astype(np.float32)
    if row.fmt == FMT_FP32:
        return np.frombuffer(row.data, dtype="<f4", count=dim).astype(np.float32)
    if row.fmt == FMT_BF16:
        raw = np.frombuffer(row.data, dtype="<u2", count=dim)
        return raw.view(ml_dtypes.bfloat16).astype(np.float32)
    if row.fmt == FMT_FP16:
        return np.frombuffer(row.data, dtype="<f2", count=dim).astype(np.float32)
    padded = 4 * ((dim + 3) // 4)
    q = np.frombuffer(row.data, dtype=np.int8, count=dim).astype(np.float32)
    scale, bias = np.frombuffer(row.data, dtype="<f2", count=2, offset=padded).astype(np.float32)
    return q * scale + bias


def element_values(vector):
    """n x D float32 matrix of the values the lanes add."""
    values = np.zeros((len(vector.rows), vector.dim), dtype=np.float32)
    with np.errstate(all="ignore"):
        for i, row in enumerate(vector.rows):
            value = decode_row(row, vector.dim, vector.exp_offset)
            if vector.pool == 2:
                weight = np.frombuffer(struct.pack("<I", row.weight), dtype="<f4")[0]
                value = value * np.float32(weight)
            values[i] = value
    return values


def output_values(vector):
    """Output as (float64 values, raw bits)."""
    if vector.ofmt == 0:
        bits = np.frombuffer(vector.out, dtype="<u4").astype(np.uint32)
        return bits.view(np.float32).astype(np.float64), bits
    bits = np.frombuffer(vector.out, dtype="<u2").astype(np.uint16)
    return bits.view(ml_dtypes.bfloat16).astype(np.float64), bits


def check_vector(vector):
    """Return (failing elements, elements that could overflow, largest error over bound)."""
    dim = vector.dim
    out, bits = output_values(vector)
    failures = []

    if vector.poison or vector.n == 0:
        reason = "poisoned vector not zero" if vector.poison else "empty bag not +0.0"
        for e in np.nonzero(bits)[0]:
            failures.append((int(e), int(bits[e]), None, None, reason))
        return failures, 0, 0.0

    x = element_values(vector).astype(np.float64)
    n = vector.n
    finite = np.isfinite(x)
    with np.errstate(all="ignore"):
        finite_x = np.where(finite, x, 0.0)
        s = finite_x.sum(axis=0)
        S = np.abs(finite_x).sum(axis=0)
    has_nan = np.isnan(x).any(axis=0)
    has_pos_inf = (x == np.inf).any(axis=0)
    has_neg_inf = (x == -np.inf).any(axis=0)
    expect_nan = has_nan | (has_pos_inf & has_neg_inf)
    expect_inf = ~expect_nan & (has_pos_inf | has_neg_inf)

    growth = 1 + n * U
    sum_overflow = S * growth >= F32_OVERFLOW
    E = (n - 1) * U * S
    slack = 2.0**-40 * S
    if vector.pool == 1:
        ref = s / n
        bound = ((E + slack) / n * (1 + 2.0**-23 + 2.0**-48)
                 + (2.0**-23 + 2.0**-48) * np.abs(ref) + 2.0**-150)
        scaled = S / n
    else:
        ref = s
        bound = E + slack
        scaled = S
    may_overflow = sum_overflow.copy()
    if vector.ofmt == 1:
        bound = bound * (1 + 2.0**-8) + 2.0**-8 * np.abs(ref) + 2.0**-134
        may_overflow |= scaled * growth * (1 + 2.0**-22) >= BF16_OVERFLOW

    nan_bits = CANONICAL_NAN16 if vector.ofmt else CANONICAL_NAN32
    out_nan = np.isnan(out)
    canonical_nan = bits == nan_bits
    overflow_count = 0
    worst = 0.0

    for e in range(dim):
        value = out[e]
        if out_nan[e] and not canonical_nan[e]:
            failures.append((e, int(bits[e]), None, None, "NaN not canonical"))
            continue
        if expect_nan[e]:
            if not canonical_nan[e]:
                failures.append((e, int(bits[e]), float("nan"), None, "NaN input, NaN expected"))
            continue
        if expect_inf[e]:
            infinity = np.inf if has_pos_inf[e] else -np.inf
            if value == infinity or (sum_overflow[e] and canonical_nan[e]):
                continue
            failures.append((e, int(bits[e]), infinity, None, "infinite input"))
            continue
        if may_overflow[e]:
            overflow_count += 1
            if np.isinf(value) or canonical_nan[e]:
                continue
        if out_nan[e] or np.isinf(value):
            failures.append((e, int(bits[e]), float(ref[e]), float(bound[e]), "not finite"))
            continue
        error = abs(value - ref[e])
        if error > bound[e]:
            failures.append((e, int(bits[e]), float(ref[e]), float(bound[e]), "outside bound"))
            continue
        if bound[e] > 0:
            worst = max(worst, error / bound[e])
        if vector.ofmt == 0 and vector.pool != 1 and bits[e] == 0x80000000:
            failures.append((e, int(bits[e]), float(ref[e]), float(bound[e]), "-0.0 from a sum"))
    return failures, overflow_count, worst


def report(vector, failures, limit):
    width = 4 if vector.ofmt else 8
    print(f"FAIL {vector.label()}: {len(failures)} of {vector.dim} elements wrong")
    for e, bits, ref, bound, reason in failures[:limit]:
        detail = f"  element {e}: out=0x{bits:0{width}x}"
        if ref is not None:
            detail += f" ref={ref!r}"
        if bound is not None:
            detail += f" bound={bound!r}"
        print(f"{detail} ({reason})")


def run(path, limit=4, quiet=False):
    """Check a dump; return (passed, failed vector numbers, overflow elements, worst ratio)."""
    passed = 0
    failed = []
    overflow = 0
    worst = 0.0
    for vector in read_dump(path):
        failures, overflow_count, ratio = check_vector(vector)
        overflow += overflow_count
        worst = max(worst, ratio)
        if failures:
            failed.append(vector.number)
            if not quiet:
                report(vector, failures, limit)
        else:
            passed += 1
    return passed, failed, overflow, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump")
    parser.add_argument("--elements", type=int, default=4, help="elements shown per failing vector")
    args = parser.parse_args()
    try:
        passed, failed, overflow, worst = run(args.dump, args.elements)
    except (DumpError, OSError) as error:
        print(f"{args.dump}: {error}")
        print("0 passed, 1 failed")
        return 1
    if overflow:
        print(f"{overflow} elements could overflow, so an infinity or NaN was also accepted there")
    print(f"largest error of an element within bound: {worst:.3g} of its bound")
    if passed + len(failed) == 0:
        print(f"{args.dump}: no vectors")
        print("0 passed, 1 failed")
        return 1
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
