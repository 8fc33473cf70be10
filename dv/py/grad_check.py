#!/usr/bin/env python3
"""Check aggregated gradients of backward jobs against float64 sums.

The dump format is described in dv/tb/grad_dump.h.  Each record holds the
references of one updated unique row, their raw gradient rows (FP32 or BF16)
and factors, and the model's aggregated gradient g.

A term is the gradient element converted exactly to FP32, multiplied by its
FP32 factor in float32 when the table has factors.  g is an FP32 sum of the n
terms in some order of n - 1 additions, so each element must lie within
``(n - 1) * 2^-24`` of the float64 sum of absolute values of the exact sum,
the bound of the pooled-result check (see pool_check.py, whose element rules
are applied here unchanged: NaN and infinity inputs, overflow, no -0.0 from a
sum, canonical NaNs).

The script prints every failing record with up to four of its elements and
ends with ``N passed, M failed``.  It exits non-zero on any failure and on a
dump with no records.
"""

import argparse
import pathlib
import struct
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import pool_check  # noqa: E402

MAGIC = b"MSMGRAD1"
MARKER = 0x31445247
FILE_HEADER = struct.Struct("<8sII")
RECORD_HEADER = struct.Struct("<IIHBBIIHHHHI")
REF_HEADER = struct.Struct("<II")


class DumpError(Exception):
    pass


def read_dump(path):
    with open(path, "rb") as stream:
        data = stream.read()
    if len(data) < FILE_HEADER.size:
        raise DumpError("file shorter than its header")
    magic, version, _ = FILE_HEADER.unpack_from(data, 0)
    if magic != MAGIC or version != 1:
        raise DumpError(f"bad magic {magic!r} or version {version}")
    offset = FILE_HEADER.size
    expected_number = 0
    while offset < len(data):
        if offset + RECORD_HEADER.size > len(data):
            raise DumpError(f"truncated record header at byte {offset}")
        (marker, number, tag, gfmt, factors, unique, row, table, position, dim, _,
         n) = RECORD_HEADER.unpack_from(data, offset)
        if marker != MARKER:
            raise DumpError(f"missing record marker at byte {offset}")
        if number != expected_number:
            raise DumpError(f"record number {number} where {expected_number} was expected")
        if gfmt > 1 or factors > 1 or not 1 <= dim <= 256 or not 1 <= n <= 0xFFFFFF:
            raise DumpError(f"record {number} has a field out of range")
        offset += RECORD_HEADER.size
        # a weighted-sum vector of FP32 output is exactly the check g needs
        vector = pool_check.Vector(number, tag, 2 if factors else 0, 0, unique, table, position, dim, n, False)
        fmt = pool_check.FMT_BF16 if gfmt else pool_check.FMT_FP32
        length = pool_check.row_bytes(fmt, dim)
        for _ in range(n):
            if offset + REF_HEADER.size + length > len(data):
                raise DumpError(f"record {number}: truncated reference")
            ref, factor = REF_HEADER.unpack_from(data, offset)
            offset += REF_HEADER.size
            vector.rows.append(pool_check.Row(fmt, 0, factor, ref, data[offset:offset + length]))
            offset += length
        if offset + 4 * dim > len(data):
            raise DumpError(f"record {number}: truncated g")
        vector.out = data[offset:offset + 4 * dim]
        offset += 4 * dim
        expected_number += 1
        yield vector, row


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("dump")
    parser.add_argument("--elements", type=int, default=4, help="elements shown per failing record")
    args = parser.parse_args()
    passed = 0
    failed = 0
    worst = 0.0
    overflow = 0
    try:
        for vector, row in read_dump(args.dump):
            failures, overflow_count, ratio = pool_check.check_vector(vector)
            overflow += overflow_count
            worst = max(worst, ratio)
            if failures:
                failed += 1
                print(f"row {row}:", end=" ")
                pool_check.report(vector, failures, args.elements)
            else:
                passed += 1
    except (DumpError, OSError) as error:
        print(f"{args.dump}: {error}")
        print("0 passed, 1 failed")
        return 1
    if overflow:
        print(f"{overflow} elements could overflow, so an infinity or NaN was also accepted there")
    print(f"largest error of an element within bound: {worst:.3g} of its bound")
    if passed + failed == 0:
        print(f"{args.dump}: no records")
        print("0 passed, 1 failed")
        return 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
