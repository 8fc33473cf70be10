#!/usr/bin/env python3
"""FP32 add and multiply vectors for the lane test.

Every expected result comes from Berkeley SoftFloat (softfloatpy) in round to
nearest even, with every NaN result replaced by the canonical 0x7FC00000.
NumPy's float32 add and multiply serve as a second reference, and any
disagreement between the two stops the generator.

Output is one vector per line, hexadecimal, ``a b sum product class``.
"""

import argparse
import struct
import sys
from fractions import Fraction

import numpy as np
import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
SIGN = 0x80000000
EXP_MASK = 0x7F800000
MANT_MASK = 0x007FFFFF
MAX_NORMAL = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
INF = 0x7F800000
QNAN = 0x7FC00000
ONE = 0x3F800000


def bits(sign, exponent, mantissa):
    return (sign << 31) | (exponent << 23) | mantissa


def is_nan(x):
    return (x & EXP_MASK) == EXP_MASK and (x & MANT_MASK) != 0


def is_inf(x):
    return (x & ~SIGN) == INF


def is_subnormal(x):
    return (x & EXP_MASK) == 0 and (x & MANT_MASK) != 0


def is_zero(x):
    return (x & ~SIGN) == 0


def exponent_of(x):
    return (x >> 23) & 0xFF


def to_sf(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical(x):
    return CANONICAL_NAN if is_nan(x) else x


def ref_add(a, b):
    return canonical(from_sf(sf.f32_add(to_sf(a), to_sf(b))))


def ref_mul(a, b):
    return canonical(from_sf(sf.f32_mul(to_sf(a), to_sf(b))))


def exact(x):
    """Exact value of a non-NaN x, with infinity standing for 2^128 in the rounding tests."""
    if is_inf(x):
        return Fraction(-(2**128) if x & SIGN else 2**128)
    return Fraction(struct.unpack("<f", struct.pack("<I", x))[0])


def next_away(x):
    """Neighbour of a finite x one ulp further from zero."""
    return x + 1


def next_toward(x):
    """Neighbour of a nonzero finite x one ulp closer to zero."""
    return x - 1


def rounding_class(result, true_value):
    """Return 'exact', 'tie_down', 'tie_up' or 'inexact' for a finite result."""
    got = exact(result)
    if got == true_value:
        return "exact"
    if abs(got) < abs(true_value):
        other = next_away(result & ~SIGN) | (result & SIGN)
        if is_zero(result):
            other = 1 | (SIGN if true_value < 0 else 0)
        tie_down = abs(true_value - got) == abs(exact(other) - true_value)
        return "tie_down" if tie_down else "inexact"
    other = next_toward(result & ~SIGN) | (result & SIGN)
    return "tie_up" if abs(got - true_value) == abs(true_value - exact(other)) else "inexact"


def classify_add(a, b, s):
    classes = []
    special = is_nan(a) or is_nan(b) or is_inf(a) or is_inf(b)
    if is_nan(a) or is_nan(b):
        classes.append("nan_operand")
        if (is_nan(a) and not a & 0x00400000) or (is_nan(b) and not b & 0x00400000):
            classes.append("snan_operand")
    if is_inf(a) and is_inf(b) and (a ^ b) & SIGN:
        classes.append("inf_minus_inf")
    elif is_inf(s):
        classes.append("inf_result" if special else "overflow")
    if is_zero(a) and is_zero(b):
        classes.append("signed_zeros")
    if special:
        return classes
    if is_subnormal(a) and is_subnormal(b):
        classes.append("subnormal_plus_subnormal")
    if is_subnormal(s) and not is_subnormal(a) and not is_subnormal(b):
        classes.append("subnormal_from_normals")
    if not is_zero(a) and a == b ^ SIGN:
        classes.append("x_minus_x")
    if s in (MAX_NORMAL, MAX_NORMAL | SIGN) or a in (MAX_NORMAL, MAX_NORMAL | SIGN):
        classes.append("largest_normal")
    if MIN_NORMAL in (a & ~SIGN, b & ~SIGN, s & ~SIGN):
        classes.append("smallest_normal")
    if is_inf(s):
        return classes
    if not is_zero(s) and exponent_of(s) > max(exponent_of(a), exponent_of(b)):
        classes.append("exponent_carry")
    true_value = exact(a) + exact(b)
    effective_sub = (a ^ b) & SIGN and not is_zero(a) and not is_zero(b)
    if effective_sub and not is_zero(s) and exponent_of(s) + 8 <= max(exponent_of(a), exponent_of(b)):
        classes.append("cancellation")
    if abs(exponent_of(a) - exponent_of(b)) > 25 and not is_zero(a) and not is_zero(b):
        classes.append("large_shift")
    rounding = rounding_class(s, true_value)
    if rounding != "exact":
        classes.append(rounding)
    return classes


def classify_mul(a, b, p):
    classes = []
    special = is_nan(a) or is_nan(b) or is_inf(a) or is_inf(b)
    if is_nan(a) or is_nan(b):
        classes.append("nan_operand")
    elif (is_inf(a) and is_zero(b)) or (is_zero(a) and is_inf(b)):
        classes.append("inf_times_zero")
    elif is_inf(p):
        classes.append("inf_result" if special else "overflow")
    if is_zero(a) and is_zero(b):
        classes.append("signed_zeros")
    if special:
        return classes
    if is_subnormal(a) or is_subnormal(b):
        classes.append("subnormal_operand")
    if is_subnormal(p) and not is_subnormal(a) and not is_subnormal(b):
        classes.append("subnormal_from_normals")
    if is_zero(p) and not is_zero(a) and not is_zero(b):
        classes.append("underflow_to_zero")
    if is_inf(p):
        return classes
    rounding = rounding_class(p, exact(a) * exact(b))
    if rounding != "exact":
        classes.append(rounding)
    return classes


REQUIRED_ADD = [
    "signed_zeros", "x_minus_x", "subnormal_plus_subnormal", "subnormal_from_normals",
    "exponent_carry", "overflow", "inf_result", "inf_minus_inf", "nan_operand",
    "snan_operand", "largest_normal", "smallest_normal", "cancellation", "large_shift",
    "tie_down", "tie_up", "inexact",
]
REQUIRED_MUL = [
    "signed_zeros", "subnormal_operand", "subnormal_from_normals", "underflow_to_zero",
    "overflow", "inf_result", "inf_times_zero", "nan_operand", "tie_down", "tie_up",
    "inexact",
]
MIN_TIES = 50


def directed():
    """Hand-picked operand pairs with a short name each."""
    pz, nz = 0x00000000, 0x80000000
    pinf, ninf = INF, INF | SIGN
    min_sub = 0x00000001
    max_sub = 0x007FFFFF
    half = 0x3F000000
    two = 0x40000000
    pairs = []

    def add(name, a, b):
        pairs.append((name, a, b))

    for a in (pz, nz):
        for b in (pz, nz):
            add("zeros", a, b)
    for x in (ONE, 0x40490FDB, min_sub, max_sub, MIN_NORMAL, MAX_NORMAL, 0x1234567):
        add("zero_operand", x, nz)
        add("zero_operand", nz, x | SIGN)
        add("zero_operand", pz, x)
        add("x_minus_x", x, x | SIGN)
        add("x_minus_x", x | SIGN, x)

    # subnormal operands and results
    add("subnormals", min_sub, min_sub)
    add("subnormals", 0x00400000, 0x00400000)
    add("subnormals", max_sub, min_sub)
    add("subnormals", max_sub, max_sub)
    add("subnormals", max_sub, min_sub | SIGN)
    add("subnormals", 0x00012345, 0x80054321)
    add("subnormal_result", 0x00800001, 0x80800000)
    add("subnormal_result", 0x00C00000, 0x80800000)
    add("subnormal_result", 0x00800000, 0x807FFFFF)
    add("subnormal_result", 0x01000000, 0x80FFFFFF)
    add("subnormal_result", MIN_NORMAL, half)
    add("subnormal_result", MIN_NORMAL, 0x34000000)
    add("subnormal_result", 0x00000003, half)
    add("subnormal_result", min_sub, half)
    add("subnormal_result", min_sub, 0x3F400000)
    add("subnormal_result", max_sub, two)
    add("subnormal_result", min_sub, 0x4B000000)
    add("subnormal_result", min_sub, 0x7F000000)

    # carries into the exponent
    add("carry", 0x3FFFFFFF, 0x3FFFFFFF)
    add("carry", 0x3F7FFFFF, 0x33800000)
    add("carry", 0x3F7FFFFF, 0x33800001)
    add("carry", 0x3FFFFFFF, 0x34000000)
    add("carry", 0x3FFFFFFF, 0x3F800000)
    add("carry", 0x4B7FFFFF, ONE)
    add("carry", 0x3FB504F3, 0x3FB504F3)
    add("carry", 0x3FFFFFFF, 0x3FFFFFFF | SIGN)

    # overflow
    add("overflow", MAX_NORMAL, MAX_NORMAL)
    add("overflow", MAX_NORMAL | SIGN, MAX_NORMAL | SIGN)
    add("overflow", MAX_NORMAL, 0x73000000)
    add("overflow", MAX_NORMAL, 0x72FFFFFF)
    add("overflow", MAX_NORMAL, 0x73000001)
    add("overflow", MAX_NORMAL, two)
    add("overflow", 0x7F000000, 0x7F000000)
    add("overflow", 0x5F800000, 0x5F800000)
    add("overflow", 0x5F800000, 0x60000000)
    add("overflow", MAX_NORMAL, 0x3F800001)

    # infinities and NaNs
    specials = [pinf, ninf, QNAN, QNAN | SIGN, 0x7FC00001, 0x7FFFFFFF, 0x7F800001,
                0xFF800001, 0x7FA00000, 0xFFBFFFFF]
    ordinary = [pz, nz, ONE, ONE | SIGN, min_sub, MAX_NORMAL | SIGN]
    for x in specials:
        for y in specials + ordinary:
            add("special", x, y)
            add("special", y, x)

    # largest and smallest normals
    for x in (MIN_NORMAL, MIN_NORMAL | SIGN, MAX_NORMAL, MAX_NORMAL | SIGN):
        for y in (MIN_NORMAL, MAX_NORMAL, ONE, half, two, 0x00000002, 0x3F7FFFFF, 0x3F800001):
            add("extreme", x, y)
            add("extreme", x, y | SIGN)

    # cancellation and sticky bits
    add("cancel", ONE, 0x3F7FFFFF | SIGN)
    add("cancel", 0x4E800000, 0x4E7FFFFF | SIGN)
    add("cancel", 0x4B800001, 0x4B800000 | SIGN)
    add("cancel", 0x3FC00001, 0x3FC00000 | SIGN)
    add("cancel", ONE, 0x33000000 | SIGN)
    add("cancel", ONE, 0x33000001 | SIGN)
    add("cancel", ONE, 0x33800000 | SIGN)
    add("cancel", ONE, 0x30800000 | SIGN)
    add("cancel", ONE, 0x30800000)
    add("cancel", ONE, 0x26900000)
    add("cancel", ONE, min_sub | SIGN)
    add("cancel", MAX_NORMAL, min_sub | SIGN)
    add("cancel", MIN_NORMAL, 0x00000001 | SIGN)
    add("cancel", 0x4F000000, 0x3F800000 | SIGN)
    add("cancel", 0x4C000000, 0x4BFFFFFF | SIGN)
    add("cancel", 0x4C000001, 0x40000000 | SIGN)

    # ties to even in both directions
    add("tie", ONE, 0x33800000)
    add("tie", 0x3F800001, 0x33800000)
    add("tie", ONE | SIGN, 0x33800000 | SIGN)
    add("tie", 0x3F800001 | SIGN, 0x33800000 | SIGN)
    add("tie", 0x4B000000, half)
    add("tie", 0x4B000001, half)
    add("tie", 0x4B800000, ONE)
    add("tie", 0x4B800000, 0x40400000)
    add("tie", 0x3F800003, 0xB3800000)
    add("tie", 0x3F800002, 0xB3800000)

    # multiply ties, 12-bit by 13-bit significands
    add("mul_tie", 0x3F800800, 0x3F800800)
    add("mul_tie", 0x3F801000, 0x3F800C00)
    add("mul_tie", 0x3FC00800, 0x3FC00400)
    add("mul_tie", 0x00000003, half)
    add("mul_tie", 0x00000005, half)
    add("mul_tie", 0x00000001, 0x3FC00000)
    return pairs


def random_operand(rng, kind):
    sign = int(rng.integers(0, 2))
    mantissa = int(rng.integers(0, 1 << 23))
    if kind == "zero":
        return bits(sign, 0, 0)
    if kind == "subnormal":
        return bits(sign, 0, mantissa or 1)
    if kind == "low":
        return bits(sign, int(rng.integers(1, 25)), mantissa)
    if kind == "mid":
        return bits(sign, int(rng.integers(100, 155)), mantissa)
    if kind == "high":
        return bits(sign, int(rng.integers(230, 255)), mantissa)
    if kind == "normal":
        return bits(sign, int(rng.integers(1, 255)), mantissa)
    if kind == "inf":
        return bits(sign, 255, 0)
    if kind == "nan":
        return bits(sign, 255, mantissa or 1)
    return int(rng.integers(0, 1 << 32))


KINDS = ["zero", "subnormal", "low", "mid", "high", "normal", "inf", "nan", "any"]
KIND_WEIGHTS = [0.03, 0.12, 0.10, 0.30, 0.08, 0.25, 0.02, 0.02, 0.08]


def random_pairs(rng, count):
    pairs = []
    modes = ["independent", "close", "near_negation", "far", "add_tie", "mul_tie",
             "mul_low", "mul_high"]
    weights = [0.40, 0.15, 0.08, 0.07, 0.10, 0.08, 0.06, 0.06]
    for _ in range(count):
        mode = rng.choice(modes, p=weights)
        if mode == "independent":
            a = random_operand(rng, rng.choice(KINDS, p=KIND_WEIGHTS))
            b = random_operand(rng, rng.choice(KINDS, p=KIND_WEIGHTS))
        elif mode == "close":
            a = random_operand(rng, "normal")
            shift = int(rng.integers(-3, 4))
            exponent = min(254, max(1, exponent_of(a) + shift))
            b = bits(int(rng.integers(0, 2)), exponent, int(rng.integers(0, 1 << 23)))
        elif mode == "near_negation":
            a = random_operand(rng, rng.choice(["normal", "subnormal", "low"]))
            step = int(rng.integers(-8, 9))
            magnitude = min(MAX_NORMAL, max(1, (a & ~SIGN) + step))
            b = magnitude | ((a & SIGN) ^ SIGN)
        elif mode == "far":
            a = random_operand(rng, "normal")
            distance = int(rng.integers(20, 60))
            exponent = max(0, exponent_of(a) - distance)
            b = bits(int(rng.integers(0, 2)), exponent, int(rng.integers(0, 1 << 23)))
        elif mode == "add_tie":
            a = random_operand(rng, rng.choice(["normal", "low"]))
            distance = int(rng.integers(1, 25))
            exponent = exponent_of(a) - distance
            if exponent < 1:
                exponent, distance = 1, exponent_of(a) - 1
            mantissa = int(rng.integers(0, 1 << 23))
            if distance:
                mantissa = (mantissa >> distance << distance) | (1 << (distance - 1))
            b = bits(int(rng.integers(0, 2)), exponent, mantissa & MANT_MASK)
        elif mode == "mul_tie":
            a = bits(int(rng.integers(0, 2)), int(rng.integers(64, 190)),
                     int(rng.integers(0, 1 << 11)) << 12)
            b = bits(int(rng.integers(0, 2)), int(rng.integers(64, 190)),
                     (int(rng.integers(0, 1 << 11)) << 12) | (1 << 11))
        elif mode == "mul_low":
            a = random_operand(rng, "normal")
            target = int(rng.integers(-30, 4))
            exponent = target + 127 - exponent_of(a)
            b = bits(int(rng.integers(0, 2)), min(254, max(0, exponent)),
                     int(rng.integers(0, 1 << 23)))
        else:
            a = random_operand(rng, "normal")
            target = int(rng.integers(250, 258))
            exponent = target + 127 - exponent_of(a)
            b = bits(int(rng.integers(0, 2)), min(254, max(1, exponent)),
                     int(rng.integers(0, 1 << 23)))
        if rng.integers(0, 2):
            a, b = b, a
        pairs.append((f"random_{mode}", a, b))
    return pairs


def numpy_check(vectors):
    """Compare the SoftFloat results with NumPy's float32 arithmetic."""
    a = np.array([v[1] for v in vectors], dtype=np.uint32)
    b = np.array([v[2] for v in vectors], dtype=np.uint32)
    with np.errstate(all="ignore"):
        fa = a.view(np.float32)
        fb = b.view(np.float32)
        total = (fa + fb).view(np.uint32).copy()
        product = (fa * fb).view(np.uint32).copy()
    for result in (total, product):
        nan = ((result & EXP_MASK) == EXP_MASK) & ((result & MANT_MASK) != 0)
        result[nan] = CANONICAL_NAN
    bad = []
    for i, vector in enumerate(vectors):
        if int(total[i]) != vector[3] or int(product[i]) != vector[4]:
            bad.append((vector, int(total[i]), int(product[i])))
    return bad


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=100000)
    args = parser.parse_args()

    if sf.get_rounding_mode() != sf.RoundingMode.NEAR_EVEN:
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)

    rng = np.random.default_rng(args.seed)
    pairs = directed() + random_pairs(rng, args.random)
    vectors = [(name, a, b, ref_add(a, b), ref_mul(a, b)) for name, a, b in pairs]

    disagreements = numpy_check(vectors)
    if disagreements:
        for (name, a, b, s, p), total, product in disagreements[:20]:
            print(f"reference disagreement {name}: a={a:08x} b={b:08x} "
                  f"softfloat sum={s:08x} prod={p:08x} numpy sum={total:08x} prod={product:08x}")
        print(f"{len(disagreements)} vectors disagree between SoftFloat and NumPy")
        return 1

    add_counts = dict.fromkeys(REQUIRED_ADD, 0)
    mul_counts = dict.fromkeys(REQUIRED_MUL, 0)
    for _, a, b, s, p in vectors:
        for name in classify_add(a, b, s):
            add_counts[name] = add_counts.get(name, 0) + 1
        for name in classify_mul(a, b, p):
            mul_counts[name] = mul_counts.get(name, 0) + 1

    missing = []
    for label, counts, required in (("add", add_counts, REQUIRED_ADD),
                                    ("mul", mul_counts, REQUIRED_MUL)):
        print(f"{label} classes: " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
        for name in required:
            floor = MIN_TIES if name.startswith("tie") else 1
            if counts[name] < floor:
                missing.append(f"{label} {name} ({counts[name]} < {floor})")
    if missing:
        print("class coverage missing: " + ", ".join(missing))
        return 1

    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# generated by dv/py/fp_vectors.py --seed {args.seed} --random {args.random}\n")
        out.write("# a b sum product class\n")
        for name, a, b, s, p in vectors:
            out.write(f"{a:08x} {b:08x} {s:08x} {p:08x} {name}\n")
    print(f"wrote {len(vectors)} vectors to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
