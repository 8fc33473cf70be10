#!/usr/bin/env python3
"""Square root, division, half-precision pack and optimizer step vectors.

Expected square roots, quotients and step results come from Berkeley
SoftFloat (softfloatpy) in round to nearest even, and NumPy's float32
arithmetic serves as a second reference. Expected BF16 and FP16 values come
from ml_dtypes and NumPy conversions, with SoftFloat's conversions as the
second reference. Any disagreement between two references stops the
generator. Every NaN result is replaced by the canonical NaN of its format
(0x7FC00000, BF16 0x7FC0, FP16 0x7E00).

One unit is written per call, one vector per line in hexadecimal:
  sqrt  ``a root class``
  div   ``a b quotient class``
  pack  ``value bf16 fp16 class``
  step  ``q state recip lr eps optim state_out rate class`` (optim 1 is Adagrad)
"""

import argparse
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

SIGN = 0x80000000
EXP_MASK = 0x7F800000
MANT_MASK = 0x007FFFFF
INF = 0x7F800000
QNAN = 0x7FC00000
MAX_NORMAL = 0x7F7FFFFF
MIN_NORMAL = 0x00800000
ONE = 0x3F800000
BF16_QNAN = 0x7FC0
FP16_QNAN = 0x7E00

SPECIALS = [
    0x00000000, 0x80000000, INF, INF | SIGN, QNAN, QNAN | SIGN, 0x7FC00001, 0x7FFFFFFF,
    0x7F800001, 0xFFBFFFFF, 0x7FA00000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00400000, MIN_NORMAL, MIN_NORMAL | SIGN, MAX_NORMAL, MAX_NORMAL | SIGN, ONE, ONE | SIGN,
    0x40000000, 0x40800000, 0x3F7FFFFF, 0x3F800001, 0x407FFFFF, 0x00800001, 0x7F000000,
    0x3F000000, 0x00000003, 0x33800000, 0x4B800000,
]


# helpers

def u32(values):
    return np.asarray(values, dtype=np.int64).astype(np.uint32)


def bits(sign, exponent, mantissa):
    sign = np.asarray(sign, dtype=np.int64)
    exponent = np.asarray(exponent, dtype=np.int64)
    mantissa = np.asarray(mantissa, dtype=np.int64)
    return u32((sign << 31) | (exponent << 23) | (mantissa & MANT_MASK))


def as_f32(x):
    return np.asarray(x, dtype=np.uint32).view(np.float32)


def as_f64(x):
    return as_f32(x).astype(np.float64)


def from_f64(values):
    """Bits of float64 values that are known to be float32 values."""
    return np.asarray(values, dtype=np.float64).astype(np.float32).view(np.uint32)


def is_nan(x):
    return ((x & EXP_MASK) == EXP_MASK) & ((x & MANT_MASK) != 0)


def is_inf(x):
    return (x & ~np.uint32(SIGN)) == INF


def is_zero(x):
    return (x & ~np.uint32(SIGN)) == 0


def is_sub(x):
    return ((x & EXP_MASK) == 0) & ((x & MANT_MASK) != 0)


def exponent_of(x):
    return ((x >> 23) & 0xFF).astype(np.int64)


def canonical(x):
    x = np.array(x, dtype=np.uint32)
    x[is_nan(x)] = QNAN
    return x


def ulp_of(x):
    """Spacing of the float32 grid at finite x, as float64."""
    exponent = np.maximum(exponent_of(x), 1)
    return np.ldexp(1.0, exponent - 150)


def mixed_operands(rng, count):
    """Operands of every class: zeros, subnormals, normals in several bands, infinities, NaNs."""
    kinds = rng.choice(9, size=count, p=[0.03, 0.12, 0.10, 0.30, 0.08, 0.25, 0.02, 0.02, 0.08])
    sign = rng.integers(0, 2, count)
    mantissa = rng.integers(0, 1 << 23, count)
    exponent = np.select(
        [kinds == 0, kinds == 1, kinds == 2, kinds == 3, kinds == 4, kinds == 5, kinds == 6,
         kinds == 7],
        [0, 0, rng.integers(1, 25, count), rng.integers(100, 155, count),
         rng.integers(230, 255, count), rng.integers(1, 255, count), 255, 255],
        0)
    mantissa = np.where(kinds == 0, 0, mantissa)
    mantissa = np.where(kinds == 6, 0, mantissa)
    mantissa = np.where((kinds == 1) | (kinds == 7), np.maximum(mantissa, 1), mantissa)
    values = bits(sign, exponent, mantissa)
    return np.where(kinds == 8, u32(rng.integers(0, 1 << 32, count)), values)


def short_mantissa(rng, count, width):
    """Mantissas whose significand has at most width bits."""
    return rng.integers(0, 1 << (width - 1), count) << (24 - width)


def sf32(x):
    return sf.Float32.from_bytes(int(x).to_bytes(4, "big"))


def sf_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def mode_counts(rng, count, weights):
    names = list(weights)
    probabilities = np.array([weights[name] for name in names], dtype=np.float64)
    drawn = rng.multinomial(count, probabilities / probabilities.sum())
    return dict(zip(names, drawn))


def check_classes(label, counts, required, total):
    """Each floor is given for a million vectors and scales with the count, to at least one."""
    print(f"{label} classes: " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    floors = {name: max(1, floor * total // 1000000) for name, floor in required.items()}
    missing = [f"{name} ({counts.get(name, 0)} < {floor})" for name, floor in floors.items()
               if counts.get(name, 0) < floor]
    if missing:
        print(f"{label} class coverage missing: " + ", ".join(missing))
        return False
    return True


def report_disagreement(label, columns, expected, second, names):
    bad = np.nonzero(expected != second)[0]
    for index in bad[:20]:
        operands = " ".join(f"{int(c[index]):08x}" for c in columns)
        print(f"reference disagreement {label} {names[index]}: {operands} "
              f"reference={int(expected[index]):08x} second={int(second[index]):08x}")
    if len(bad):
        print(f"{len(bad)} {label} vectors disagree between the references")
    return len(bad) == 0


# square root

def odd_square_root(target, width):
    """Odd s with s*s = target modulo 2**width, for target = 1 modulo 8."""
    root = 1
    for k in range(3, width):
        if (root * root - target) % (1 << (k + 1)):
            root += 1 << (k - 1)
    return root % (1 << width)


def sqrt_hard(rng, count):
    """Radicands whose root lies within about c * 2**-26 ulp of a midpoint.

    With midpoint significand 2R+1 and radicand significand X, X * 2**width
    - (2R+1)**2 = c for a small c, width 25 for radicands in [1, 2) and 26 in
    [2, 4). Each c = 7 modulo 8 gives four roots of (2R+1)**2 = -c.
    """
    values = []
    while len(values) < count:
        c = int(rng.integers(-1 << 10, 1 << 10)) * 8 + 7
        width = int(rng.integers(25, 27))
        base = odd_square_root((-c) % (1 << width), width)
        for odd in (base, (1 << width) - base, (base + (1 << (width - 1))) % (1 << width),
                    ((1 << width) - base + (1 << (width - 1))) % (1 << width)):
            if not (1 << 24) <= odd < (1 << 25):
                continue
            significand, rest = divmod(odd * odd + c, 1 << width)
            if rest or not (1 << 23) <= significand < (1 << 24):
                continue
            # width 25 wants an even unbiased exponent, width 26 an odd one
            exponent = 2 * int(rng.integers(1, 127)) + (width == 25)
            values.append(int(bits(0, exponent, significand & MANT_MASK)))
    return u32(values[:count])


def sqrt_operands(rng, count):
    directed = [(x, "special") for x in SPECIALS]
    for exponent in (0, 1, 2, 126, 127, 128, 253, 254):
        for mantissa in (0, 1, 0x400000, 0x7FFFFE, 0x7FFFFF):
            directed.append((int(bits(0, exponent, mantissa)), "boundary"))
    for k in (1, 2, 3, 4, 9, 16, 0x7FFFFF):
        directed.append((k, "subnormal"))

    counts = mode_counts(rng, count, {
        "any": 0.08, "normal": 0.20, "unit": 0.08, "subnormal": 0.10, "tiny": 0.04,
        "square": 0.08, "square_subnormal": 0.03, "near_tie": 0.15, "near_tie_subnormal": 0.04,
        "hard_tie": 0.10,
        "negative": 0.03, "top": 0.02, "special": 0.05,
    })
    chunks = []

    def add(name, values):
        chunks.append((u32(values), name))

    n = counts["any"]
    add("any", rng.integers(0, 1 << 32, n))
    n = counts["normal"]
    add("normal", bits(0, rng.integers(1, 255, n), rng.integers(0, 1 << 23, n)))
    n = counts["unit"]
    add("unit", bits(0, rng.integers(120, 136, n), rng.integers(0, 1 << 23, n)))
    n = counts["subnormal"]
    add("subnormal", bits(0, 0, rng.integers(1, 1 << 23, n)))
    n = counts["tiny"]
    width = rng.integers(1, 12, n)
    add("tiny", bits(0, 0, np.maximum(rng.integers(0, 1 << 30, n) >> (30 - width), 1)))

    # r with a 12-bit significand squares exactly
    n = counts["square"]
    root = bits(0, rng.integers(127 - 74, 127 + 52, n), short_mantissa(rng, n, 12))
    add("square", from_f64(as_f64(root) ** 2))
    n = counts["square_subnormal"]
    k = 2 * rng.integers(1, 1 << 11, n)
    add("square_subnormal", from_f64(np.ldexp(k.astype(np.float64) ** 2, -150)))

    # the square of a midpoint between two roots, rounded, and its neighbours
    for name, low, high in (("near_tie", 64, 191), ("near_tie_subnormal", 52, 64)):
        n = counts[name]
        root = bits(0, rng.integers(low, high, n), rng.integers(0, 1 << 23, n))
        middle = as_f64(root) + ulp_of(root) / 2
        square = from_f64(middle * middle).astype(np.int64) + rng.integers(-2, 3, n)
        add(name, np.clip(square, 1, MAX_NORMAL))

    add("hard_tie", sqrt_hard(rng, counts["hard_tie"]))
    n = counts["negative"]
    add("negative", bits(1, rng.integers(0, 255, n), rng.integers(1, 1 << 23, n)))
    n = counts["top"]
    add("top", bits(0, rng.integers(250, 255, n), MANT_MASK - rng.integers(0, 64, n)))
    n = counts["special"]
    add("special", rng.choice(u32(SPECIALS), n))

    values = np.concatenate([u32([x for x, _ in directed])] + [c for c, _ in chunks])
    names = [name for _, name in directed]
    for chunk, name in chunks:
        names.extend([name] * len(chunk))
    return values, names


def sqrt_classes(a, root):
    finite = ~is_nan(a) & ~is_inf(a) & ~is_zero(a) & ((a & SIGN) == 0)
    x = as_f64(a)
    r = as_f64(root)
    # x - r*r is exact in float64, and is about 2r times the root's error
    error = np.where(finite, (x - r * r) / np.where(finite, 2 * r * ulp_of(root), 1), 0)
    exact = finite & (error == 0)
    near = finite & ~exact & (np.abs(error) > 0.5 - 2.0 ** -10)
    counts = {
        "zero_pos": int(np.sum(a == 0)),
        "zero_neg": int(np.sum(a == SIGN)),
        "negative": int(np.sum(((a & SIGN) != 0) & ~is_zero(a) & ~is_nan(a))),
        "inf": int(np.sum(a == INF)),
        "nan_operand": int(np.sum(is_nan(a))),
        "snan_operand": int(np.sum(is_nan(a) & ((a & 0x00400000) == 0))),
        "subnormal_operand": int(np.sum(finite & is_sub(a))),
        "odd_exponent": int(np.sum(finite & ~is_sub(a) & (exponent_of(a) % 2 == 0))),
        "even_exponent": int(np.sum(finite & ~is_sub(a) & (exponent_of(a) % 2 == 1))),
        "exact_square": int(np.sum(exact & ~is_sub(a))),
        "exact_square_subnormal": int(np.sum(exact & is_sub(a))),
        "near_tie_down": int(np.sum(near & (error > 0))),
        "near_tie_up": int(np.sum(near & (error < 0))),
        "round_down": int(np.sum(finite & (error > 0))),
        "round_up": int(np.sum(finite & (error < 0))),
        "largest_normal": int(np.sum(a == MAX_NORMAL)),
        "root_mantissa_ones": int(np.sum(finite & ((root & MANT_MASK) == MANT_MASK))),
    }
    required = {name: 1 for name in counts}
    required.update({"near_tie_down": 20000, "near_tie_up": 20000, "exact_square": 20000,
                     "exact_square_subnormal": 10000, "subnormal_operand": 100000})
    return counts, required


def build_sqrt(rng, count):
    a, names = sqrt_operands(rng, count)
    root = canonical(u32([sf_bits(sf.f32_sqrt(sf32(x))) for x in a.tolist()]))
    second = canonical(np.sqrt(as_f32(a)).view(np.uint32))
    if not report_disagreement("sqrt", [a], root, second, names):
        return None
    counts, required = sqrt_classes(a, root)
    if not check_classes("sqrt", counts, required, len(a)):
        return None
    return "a root class", [a, root], names


# division

def div_hard(rng, count):
    """Pairs whose quotient lies within about c * 2**-24 ulp of a midpoint.

    With an odd divisor significand B and midpoint significand 2Q+1,
    A * 2**width - (2Q+1) * B = c for a small odd c, width 24 for quotients
    in [1, 2) and 25 in [1/2, 1), so 2Q+1 = -c / B modulo 2**width.
    """
    a_values = []
    b_values = []
    while len(a_values) < count:
        divisor = int(rng.integers(1 << 22, 1 << 23)) * 2 + 1
        c = int(rng.integers(-1 << 11, 1 << 11)) * 2 + 1
        width = int(rng.integers(24, 26))
        odd = (-c * pow(divisor, -1, 1 << width)) % (1 << width)
        if width == 24:
            odd += 1 << 24
        if not (1 << 24) <= odd < (1 << 25):
            continue
        dividend, rest = divmod(odd * divisor + c, 1 << width)
        if rest or not (1 << 23) <= dividend < (1 << 24) or (dividend >= divisor) != (width == 24):
            continue
        a_exp = int(rng.integers(40, 215))
        b_exp = int(np.clip(a_exp + int(rng.integers(-100, 101)), 1, 254))
        sign = int(rng.integers(0, 4))
        a_values.append(int(bits(sign & 1, a_exp, dividend & MANT_MASK)))
        b_values.append(int(bits(sign >> 1, b_exp, divisor & MANT_MASK)))
    return u32(a_values), u32(b_values)


def div_operands(rng, count):
    directed = []
    for x in SPECIALS:
        for y in SPECIALS:
            directed.append((x, y, "special"))
    # subnormal ties next to the smallest normal, and the smallest results
    for k in (0, 1, 2, 3, 0x3FFFFF, 0x400000, 0x7FFFFE, 0x7FFFFF):
        directed.append((2 * k + 1, 0x3F000000, "subnormal_tie"))
        directed.append((2 * k + 1, 0x3F000000 | SIGN, "subnormal_tie"))
    directed += [(MAX_NORMAL, 0x3F7FFFFF, "overflow"), (MAX_NORMAL, 0x3F800001, "max"),
                 (0x00000001, 0x40000000, "underflow"), (0x00000001, 0x40400000, "underflow"),
                 (0x00000001, 0x3FC00000, "underflow"), (MIN_NORMAL, 0x3F800001, "min_normal"),
                 (MIN_NORMAL, 0x3F7FFFFF, "min_normal"), (0x00000003, 0x40000000, "tie"),
                 (0x00FFFFFF, 0x40000000, "min_normal_tie"),
                 (0x80FFFFFF, 0x40000000, "min_normal_tie"),
                 (0x00FFFFFF, 0x40000001, "min_normal"), (0x00FFFFFF, 0x3FFFFFFF, "min_normal")]

    counts = mode_counts(rng, count, {
        "any": 0.06, "mixed": 0.20, "close": 0.08, "exact": 0.07, "subnormal_result": 0.12,
        "subnormal_tie": 0.06, "subnormal_tie_top": 0.02, "near_tie": 0.08, "hard_tie": 0.10,
        "overflow": 0.05,
        "min_normal": 0.06, "subnormal_operand": 0.08, "special": 0.02,
    })
    chunks = []

    def add(name, a, b):
        a = u32(a)
        b = u32(b)
        swap = rng.integers(0, 2, len(a)).astype(bool) if name in ("any", "mixed", "special") \
            else np.zeros(len(a), dtype=bool)
        chunks.append((np.where(swap, b, a), np.where(swap, a, b), name))

    def signs(n):
        return u32(rng.integers(0, 2, n) << 31)

    def with_scale(n, low, high):
        """Pairs whose quotient has a biased exponent from low to high."""
        a_exp = rng.integers(max(1, low), 255, n)
        target = rng.integers(low, high + 1, n)
        b_exp = np.clip(a_exp + 127 - target, 1, 254)
        a = bits(rng.integers(0, 2, n), a_exp, rng.integers(0, 1 << 23, n))
        b = bits(rng.integers(0, 2, n), b_exp, rng.integers(0, 1 << 23, n))
        return a, b

    n = counts["any"]
    add("any", rng.integers(0, 1 << 32, n), rng.integers(0, 1 << 32, n))
    n = counts["mixed"]
    add("mixed", mixed_operands(rng, n), mixed_operands(rng, n))
    n = counts["close"]
    a_exp = rng.integers(1, 255, n)
    add("close", bits(rng.integers(0, 2, n), a_exp, rng.integers(0, 1 << 23, n)),
        bits(rng.integers(0, 2, n), np.clip(a_exp + rng.integers(-2, 3, n), 1, 254),
             rng.integers(0, 1 << 23, n)))

    # q * b with two 12-bit significands is exact
    n = counts["exact"]
    q = bits(rng.integers(0, 2, n), rng.integers(30, 225, n), short_mantissa(rng, n, 12))
    b = bits(rng.integers(0, 2, n), rng.integers(30, 225, n), short_mantissa(rng, n, 12))
    product = as_f64(q) * as_f64(b)
    a = from_f64(product)
    keep = as_f64(a) == product
    add("exact", a[keep], b[keep])

    n = counts["subnormal_result"]
    add("subnormal_result", *with_scale(n, -26, 2))
    n = counts["overflow"]
    add("overflow", *with_scale(n, 250, 258))
    n = counts["min_normal"]
    a, b = with_scale(n, -1, 2)
    near_one = MANT_MASK - rng.integers(0, 16, n)
    a = np.where(rng.integers(0, 2, n) == 1, (a & ~np.uint32(MANT_MASK)) | u32(near_one), a)
    add("min_normal", a, b)

    # (2k+1) * 2**-150 is halfway between two subnormals; a = that times b is exact
    n = counts["subnormal_tie"]
    b_sig = rng.integers(1, 1 << 8, n)
    k = rng.integers(0, 1 << 15, n)
    shift = rng.integers(1, 110, n)
    b64 = np.ldexp(b_sig.astype(np.float64), shift)
    a64 = np.ldexp((2 * k + 1).astype(np.float64) * b_sig, shift - 150)
    a = from_f64(a64) | signs(n)
    b = from_f64(b64) | signs(n)
    keep = (np.abs(as_f64(a)) == a64) & (np.abs(as_f64(b)) == b64)
    add("subnormal_tie", a[keep], b[keep])
    n = counts["subnormal_tie_top"]
    k = np.where(rng.integers(0, 2, n) == 1, (1 << 23) - 1 - rng.integers(0, 64, n),
                 rng.integers(0, 1 << 23, n))
    shift = rng.integers(1, 100, n)
    a = from_f64(np.ldexp((2 * k + 1).astype(np.float64), shift - 150)) | signs(n)
    b = from_f64(np.ldexp(1.0, shift)) | signs(n)
    add("subnormal_tie_top", a, b)

    # a rounded from (q + ulp/2) * b, and its neighbours
    n = counts["near_tie"]
    q = bits(rng.integers(0, 2, n), rng.integers(40, 215, n), rng.integers(0, 1 << 23, n))
    b = bits(rng.integers(0, 2, n), rng.integers(40, 215, n), rng.integers(0, 1 << 23, n))
    middle = np.abs(as_f64(q)) + ulp_of(q) / 2
    a = from_f64(middle * as_f64(b)).astype(np.int64) + rng.integers(-2, 3, n)
    a = u32(a) ^ u32((q & SIGN).astype(np.int64))
    keep = ~is_nan(a) & ~is_inf(a) & ~is_zero(a)
    add("near_tie", a[keep], b[keep])

    add("hard_tie", *div_hard(rng, counts["hard_tie"]))
    n = counts["subnormal_operand"]
    side = rng.integers(0, 3, n)
    sub = bits(rng.integers(0, 2, n), 0, rng.integers(1, 1 << 23, n))
    sub2 = bits(rng.integers(0, 2, n), 0, rng.integers(1, 1 << 23, n))
    normal = bits(rng.integers(0, 2, n), rng.integers(1, 255, n), rng.integers(0, 1 << 23, n))
    add("subnormal_operand", np.where(side == 1, normal, sub), np.where(side == 0, normal, sub2))
    n = counts["special"]
    add("special", rng.choice(u32(SPECIALS), n), mixed_operands(rng, n))

    # the modes that keep only exact cases come out short, so mixed pairs fill up the count
    n = count - sum(len(c[0]) for c in chunks)
    add("mixed", mixed_operands(rng, n), mixed_operands(rng, n))

    a = np.concatenate([u32([x for x, _, _ in directed])] + [c[0] for c in chunks])
    b = np.concatenate([u32([y for _, y, _ in directed])] + [c[1] for c in chunks])
    names = [name for _, _, name in directed]
    for chunk in chunks:
        names.extend([chunk[2]] * len(chunk[0]))
    return a, b, names


def div_classes(a, b, quot):
    ordinary = ~is_nan(a) & ~is_nan(b) & ~is_inf(a) & ~is_inf(b) & ~is_zero(a) & ~is_zero(b)
    finite = ordinary & ~is_inf(quot)
    x = as_f64(a)
    y = as_f64(b)
    q = as_f64(quot)
    # q*y - x is exact in float64; a tie leaves exactly half an ulp of q times y
    residue = np.where(finite, q * y - x, 0)
    half = np.abs(ulp_of(quot) * y) / 2
    tie = finite & (np.abs(residue) == half)
    up = finite & (residue * np.sign(x) > 0)
    exact = finite & (residue == 0)
    closeness = np.where(finite & ~tie, np.abs(np.abs(residue) - half) / half, 1)
    near = finite & ~exact & ~tie & (closeness < 2.0 ** -10)
    sub_result = finite & is_sub(quot)
    counts = {
        "nan_operand": int(np.sum(is_nan(a) | is_nan(b))),
        "zero_by_zero": int(np.sum(is_zero(a) & is_zero(b))),
        "inf_by_inf": int(np.sum(is_inf(a) & is_inf(b))),
        "by_zero": int(np.sum(~is_nan(a) & ~is_zero(a) & is_zero(b))),
        "by_inf": int(np.sum(~is_nan(a) & ~is_inf(a) & is_inf(b))),
        "inf_by_finite": int(np.sum(is_inf(a) & ~is_nan(b) & ~is_inf(b))),
        "zero_by_finite": int(np.sum(is_zero(a) & ~is_nan(b) & ~is_zero(b))),
        "subnormal_dividend": int(np.sum(ordinary & is_sub(a))),
        "subnormal_divisor": int(np.sum(ordinary & is_sub(b))),
        "subnormal_result": int(np.sum(sub_result)),
        "subnormal_to_normal": int(np.sum(finite & up & (np.abs(q) == 2.0 ** -126))),
        "underflow_to_zero": int(np.sum(ordinary & is_zero(quot))),
        "overflow": int(np.sum(ordinary & is_inf(quot))),
        "largest_normal": int(np.sum(ordinary & ((quot & ~np.uint32(SIGN)) == MAX_NORMAL))),
        "exact": int(np.sum(exact)),
        "tie_down": int(np.sum(tie & ~up)),
        "tie_up": int(np.sum(tie & up)),
        "near_tie": int(np.sum(near)),
        "negative_result": int(np.sum(finite & (x * y < 0))),
    }
    required = {name: 1 for name in counts}
    required.update({"tie_down": 10000, "tie_up": 10000, "near_tie": 30000, "exact": 20000,
                     "subnormal_result": 50000})
    return counts, required


def build_div(rng, count):
    a, b, names = div_operands(rng, count)
    quot = canonical(u32([sf_bits(sf.f32_div(sf32(x), sf32(y)))
                          for x, y in zip(a.tolist(), b.tolist())]))
    second = canonical((as_f32(a) / as_f32(b)).view(np.uint32))
    if not report_disagreement("div", [a, b], quot, second, names):
        return None
    counts, required = div_classes(a, b, quot)
    if not check_classes("div", counts, required, len(a)):
        return None
    return "a b quotient class", [a, b, quot], names


# pack

def pack_operands(rng, count):
    directed = [(x, "special") for x in SPECIALS]
    directed += [(x, "fp16_edge") for x in (
        0x477FE000, 0x477FEFFF, 0x477FF000, 0x477FF001, 0xC77FF000, 0x38800000, 0x387FE000,
        0x387FF000, 0x33800000, 0x33000000, 0x33000001, 0x33C00000, 0x337FFFFF, 0x387FC000)]
    directed += [(x, "bf16_edge") for x in (
        0x7F7F8000, 0x7F7F7FFF, 0x7F7FFFFF, 0x00008000, 0x00018000, 0x00007FFF, 0x3F808000,
        0x3F818000)]

    counts = mode_counts(rng, count, {
        "any": 0.15, "mixed": 0.10, "half_range": 0.25, "bf16_tie": 0.08, "fp16_tie": 0.08,
        "fp16_subnormal_tie": 0.08, "near_tie": 0.10, "fp16_top": 0.05, "bf16_top": 0.03,
        "fp32_subnormal": 0.04, "special": 0.04,
    })
    chunks = []

    def add(name, values):
        chunks.append((u32(values), name))

    def signs(n):
        return rng.integers(0, 2, n)

    n = counts["any"]
    add("any", rng.integers(0, 1 << 32, n))
    n = counts["mixed"]
    add("mixed", mixed_operands(rng, n))
    n = counts["half_range"]
    add("half_range", bits(signs(n), rng.integers(95, 146, n), rng.integers(0, 1 << 23, n)))
    n = counts["bf16_tie"]
    mantissa = (rng.integers(0, 1 << 7, n) << 16) | 0x8000
    add("bf16_tie", bits(signs(n), rng.integers(0, 255, n), mantissa))
    n = counts["fp16_tie"]
    mantissa = (rng.integers(0, 1 << 10, n) << 13) | 0x1000
    add("fp16_tie", bits(signs(n), rng.integers(113, 143, n), mantissa))
    # below the normal range the halfway bit moves up one place per exponent step
    n = counts["fp16_subnormal_tie"]
    exponent = rng.integers(102, 113, n)
    drop = 126 - exponent
    significand = (1 << 23) | rng.integers(0, 1 << 23, n)
    significand = (significand >> drop << drop) | (1 << (drop - 1))
    add("fp16_subnormal_tie", bits(signs(n), exponent, significand))
    n = counts["near_tie"]
    base = np.concatenate([bits(signs(n // 2), rng.integers(1, 255, n // 2),
                                (rng.integers(0, 1 << 7, n // 2) << 16) | 0x8000),
                           bits(signs(n - n // 2), rng.integers(100, 143, n - n // 2),
                                (rng.integers(0, 1 << 10, n - n // 2) << 13) | 0x1000)])
    add("near_tie", base.astype(np.int64) + rng.choice([-2, -1, 1, 2], n))
    n = counts["fp16_top"]
    add("fp16_top",
        bits(signs(n), rng.integers(141, 144, n), MANT_MASK - rng.integers(0, 1 << 14, n)))
    n = counts["bf16_top"]
    add("bf16_top", bits(signs(n), 254, MANT_MASK - rng.integers(0, 1 << 16, n)))
    n = counts["fp32_subnormal"]
    add("fp32_subnormal", bits(signs(n), 0, rng.integers(1, 1 << 23, n)))
    n = counts["special"]
    add("special", rng.choice(u32(SPECIALS), n))

    values = np.concatenate([u32([x for x, _ in directed])] + [c for c, _ in chunks])
    names = [name for _, name in directed]
    for chunk, name in chunks:
        names.extend([name] * len(chunk))
    return values, names


def pack_classes(x, bf16, fp16):
    finite = ~is_nan(x) & ~is_inf(x)
    magnitude = x & ~np.uint32(SIGN)
    bf16_mag = bf16 & 0x7FFF
    fp16_mag = fp16 & 0x7FFF
    exponent = exponent_of(x)
    normal_half = finite & (exponent >= 113) & (exponent <= 142)
    sub_half = finite & (exponent >= 101) & (exponent <= 112)
    drop = np.clip(126 - exponent, 1, 30)
    significand = (x & MANT_MASK) | np.uint32(MIN_NORMAL)
    below = significand & u32((np.int64(1) << drop) - 1)
    halfway = u32(np.int64(1) << (drop - 1))
    counts = {
        "nan": int(np.sum(is_nan(x))),
        "inf": int(np.sum(is_inf(x))),
        "zero": int(np.sum(magnitude == 0)),
        "fp32_subnormal": int(np.sum(is_sub(x))),
        "bf16_tie": int(np.sum(finite & ((x & 0xFFFF) == 0x8000))),
        "bf16_round_up": int(np.sum(finite & (bf16_mag != (magnitude >> 16)))),
        "bf16_overflow": int(np.sum(finite & (bf16_mag == 0x7F80))),
        "bf16_subnormal": int(np.sum(finite & ((bf16_mag & 0x7F80) == 0) & (bf16_mag != 0))),
        "fp16_tie": int(np.sum(normal_half & ((x & 0x1FFF) == 0x1000))),
        "fp16_subnormal_tie": int(np.sum(sub_half & (below == halfway))),
        "fp16_subnormal": int(np.sum(finite & ((fp16_mag & 0x7C00) == 0) & (fp16_mag != 0))),
        "fp16_to_zero": int(np.sum(finite & (magnitude != 0) & (fp16_mag == 0))),
        "fp16_to_min_normal": int(np.sum(finite & (exponent == 112) & (fp16_mag == 0x0400))),
        "fp16_overflow": int(np.sum(finite & (fp16_mag == 0x7C00))),
        "fp16_round_to_inf": int(np.sum(finite & (exponent == 142) & (fp16_mag == 0x7C00))),
        "fp16_largest": int(np.sum(finite & (fp16_mag == 0x7BFF))),
    }
    required = {name: 1 for name in counts}
    required.update({"bf16_tie": 20000, "fp16_tie": 20000, "fp16_subnormal_tie": 20000})
    return counts, required


def build_pack(rng, count):
    x, names = pack_operands(rng, count)
    bf16 = as_f32(x).astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.uint32)
    fp16 = as_f32(x).astype(np.float16).view(np.uint16).astype(np.uint32)
    bf16[is_nan(x)] = BF16_QNAN
    fp16[is_nan(x)] = FP16_QNAN
    values = x.tolist()
    sf_bf16 = u32([int.from_bytes(sf.f32_to_bf16(sf32(v)).to_bytes(), "big") for v in values])
    sf_fp16 = u32([int.from_bytes(sf.f32_to_f16(sf32(v)).to_bytes(), "big") for v in values])
    sf_bf16[is_nan(x)] = BF16_QNAN
    sf_fp16[is_nan(x)] = FP16_QNAN
    if not (report_disagreement("bf16", [x], bf16, sf_bf16, names)
            and report_disagreement("fp16", [x], fp16, sf_fp16, names)):
        return None
    counts, required = pack_classes(x, bf16, fp16)
    if not check_classes("pack", counts, required, len(x)):
        return None
    return "value bf16 fp16 class", [x, bf16, fp16], names


# optimizer step

def recip_table():
    """R[n], the float32 value nearest to 1/n."""
    one = sf32(ONE)
    counts = np.arange(1, 257, dtype=np.float32).view(np.uint32).tolist()
    return [sf_bits(sf.f32_div(one, sf32(n))) for n in counts]


def job_leaders(rng, n):
    """Index of the first vector of each vector's job, jobs of 1 to 16 vectors."""
    starts = np.zeros(n, dtype=bool)
    ends = np.cumsum(rng.integers(1, 17, n // 4 + 1))
    starts[ends[ends < n]] = True
    if n:
        starts[0] = True
    return np.maximum.accumulate(np.where(starts, np.arange(n), 0))


def step_operands(rng, count):
    recips = u32(recip_table())
    counts = mode_counts(rng, count, {
        "typical": 0.45, "wide": 0.15, "random": 0.08, "sgd_raw": 0.07, "subnormal": 0.08,
        "zero_state": 0.05, "negative_state": 0.04, "special": 0.08,
    })
    chunks = []

    def positive(n, low, high):
        return bits(0, rng.integers(low, high, n), rng.integers(0, 1 << 23, n))

    for name, n in counts.items():
        optim = rng.integers(0, 2, n)
        recip = rng.choice(recips, n)
        if name == "typical":
            q = positive(n, 110, 145)
            state = positive(n, 100, 150)
            lr = positive(n, 110, 126)
            eps = np.where(rng.integers(0, 8, n) == 0, 0, positive(n, 80, 115))
        elif name == "wide":
            q = positive(n, 1, 255)
            state = positive(n, 1, 255)
            lr = positive(n, 1, 255)
            eps = positive(n, 1, 255)
            recip = np.where(rng.integers(0, 2, n) == 1, recip, positive(n, 1, 255))
        elif name in ("random", "sgd_raw"):
            q, state, recip, lr, eps = (u32(rng.integers(0, 1 << 32, n)) for _ in range(5))
            if name == "sgd_raw":
                optim = np.zeros(n, dtype=np.int64)
        elif name == "subnormal":
            q = bits(0, rng.integers(0, 3, n), rng.integers(1, 1 << 23, n))
            state = bits(0, rng.integers(0, 3, n), rng.integers(0, 1 << 23, n))
            lr = positive(n, 1, 127)
            eps = bits(0, 0, rng.integers(0, 1 << 23, n))
        elif name == "zero_state":
            q = np.where(rng.integers(0, 2, n) == 1, 0, positive(n, 100, 140))
            state = u32(np.where(rng.integers(0, 2, n) == 1, 0, SIGN))
            lr = positive(n, 110, 126)
            eps = np.where(rng.integers(0, 2, n) == 1, 0, positive(n, 80, 115))
        elif name == "negative_state":
            q = positive(n, 100, 140)
            state = bits(1, rng.integers(100, 150, n), rng.integers(0, 1 << 23, n))
            lr = positive(n, 110, 126)
            eps = positive(n, 80, 115)
        else:
            pool = u32(SPECIALS)
            q, state, lr, eps = (rng.choice(pool, n) for _ in range(4))
            recip = np.where(rng.integers(0, 2, n) == 1, recip, rng.choice(pool, n))
        # the optimizer, lr and eps are a job's own and hold over its run of vectors
        leader = job_leaders(rng, n)
        optim, lr, eps = (u32(np.broadcast_to(column, (n,)))[leader] for column in (optim, lr, eps))
        chunks.append(([u32(q), u32(state), u32(recip), u32(lr), u32(eps), u32(optim)], name))

    columns = [np.concatenate([c[0][i] for c in chunks]) for i in range(6)]
    names = []
    for chunk, name in chunks:
        names.extend([name] * len(chunk[0]))
    return columns, names


def step_reference(q, state, recip, lr, eps, optim):
    out_state = []
    out_rate = []
    for args in zip(q.tolist(), state.tolist(), recip.tolist(), lr.tolist(), eps.tolist(),
                    optim.tolist()):
        q_i, a_i, r_i, lr_i, eps_i, adagrad = args
        if not adagrad:
            out_state.append(a_i)
            out_rate.append(lr_i)
            continue
        accum = sf.f32_add(sf32(a_i), sf.f32_mul(sf32(q_i), sf32(r_i)))
        denom = sf.f32_add(sf.f32_sqrt(accum), sf32(eps_i))
        out_state.append(sf_bits(accum))
        out_rate.append(sf_bits(sf.f32_div(sf32(lr_i), denom)))
    adagrad = optim == 1
    out_state = u32(out_state)
    out_rate = u32(out_rate)
    out_state[adagrad] = canonical(out_state[adagrad])
    out_rate[adagrad] = canonical(out_rate[adagrad])
    return out_state, out_rate


def step_numpy(q, state, recip, lr, eps, optim):
    accum = as_f32(state) + as_f32(q) * as_f32(recip)
    rate = as_f32(lr) / (np.sqrt(accum) + as_f32(eps))
    adagrad = optim == 1
    return (np.where(adagrad, canonical(accum.view(np.uint32)), state),
            np.where(adagrad, canonical(rate.view(np.uint32)), lr))


def build_step(rng, count):
    columns, names = step_operands(rng, count)
    out_state, out_rate = step_reference(*columns)
    np_state, np_rate = step_numpy(*columns)
    if not (report_disagreement("step state", columns, out_state, np_state, names)
            and report_disagreement("step rate", columns, out_rate, np_rate, names)):
        return None
    adagrad = columns[5] == 1
    accum = np.where(adagrad, out_state, 0)
    counts = {
        "sgd": int(np.sum(~adagrad)),
        "sgd_nan_payload": int(np.sum(~adagrad & is_nan(columns[3]) & (columns[3] != QNAN))),
        "adagrad": int(np.sum(adagrad)),
        "adagrad_finite": int(np.sum(adagrad & ~is_nan(out_rate) & ~is_inf(out_rate))),
        "nan_rate": int(np.sum(adagrad & (out_rate == QNAN))),
        "inf_rate": int(np.sum(adagrad & is_inf(out_rate))),
        "zero_rate": int(np.sum(adagrad & is_zero(out_rate))),
        "subnormal_rate": int(np.sum(adagrad & is_sub(out_rate))),
        "negative_accum": int(np.sum(adagrad & ((accum & SIGN) != 0) & ~is_nan(accum)
                                     & ~is_zero(accum))),
        "subnormal_accum": int(np.sum(adagrad & is_sub(accum))),
        "zero_accum": int(np.sum(adagrad & is_zero(accum))),
    }
    required = {name: 1 for name in counts}
    required["adagrad_finite"] = 125000
    if not check_classes("step", counts, required, count):
        return None
    return ("q state recip lr eps optim state_out rate class",
            columns + [out_state, out_rate], names)


# main

BUILDERS = {"sqrt": build_sqrt, "div": build_div, "pack": build_pack, "step": build_step}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("unit", choices=sorted(BUILDERS))
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=1000000)
    args = parser.parse_args()

    # NaN, infinite and overflowing operands are meant, so NumPy stays quiet about them
    np.seterr(all="ignore")
    if sf.get_rounding_mode() != sf.RoundingMode.NEAR_EVEN:
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)

    # each unit draws from its own stream, so one unit's vectors do not move another's
    rng = np.random.default_rng([args.seed, sorted(BUILDERS).index(args.unit)])
    built = BUILDERS[args.unit](rng, args.random)
    if built is None:
        return 1
    header, columns, names = built
    widths = [4 if args.unit == "pack" and i > 0 else 8 for i in range(len(columns))]
    if args.unit == "step":
        widths[5] = 1
    rows = zip(*[c.tolist() for c in columns], names)
    with open(args.output, "w", encoding="ascii") as out:
        out.write(f"# generated by dv/py/opt_vectors.py {args.unit} --seed {args.seed} "
                  f"--random {args.random}\n")
        out.write(f"# {header}\n")
        formats = " ".join(f"{{:0{w}x}}" for w in widths) + " {}\n"
        out.writelines(formats.format(*row) for row in rows)
    print(f"wrote {len(names)} {args.unit} vectors to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
