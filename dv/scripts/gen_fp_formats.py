#!/usr/bin/env python3
"""Writes the adder and maximum test inputs of the narrow formats in dv/tests/cases.

fp_formats_add_vectors.txt holds adder operand pairs in FP32, bfloat16 and
binary16, the formats interleaved, with the sum of fp32_fold.add in that
format. Before the file is written, every sum is checked against exact
rational arithmetic rounded once to nearest even in its format, and the
generator fails on any difference. fp_formats_max_vectors.txt holds BMAX and
HMAX operand pairs with their maximum, taken from the value order of the
format and checked against softfloatpy's comparisons. Narrow values sit in
bits [15:0]. Each file has its own seed.
"""

import argparse
import pathlib
import random
import sys
from fractions import Fraction

import softfloatpy as sf

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fp32_fold as fold  # noqa: E402

SCRIPT = "dv/scripts/gen_fp_formats.py"
ADD_SEED = 0xBF16
MAX_SEED = 0xF16A


class Format:
    def __init__(self, name, exp_w, frac_w):
        self.name = name
        self.exp_w = exp_w
        self.frac_w = frac_w
        self.width = 1 + exp_w + frac_w
        self.digits = self.width // 4
        self.precision = frac_w + 1
        self.bias = (1 << (exp_w - 1)) - 1
        self.emin = 1 - self.bias
        self.emax = self.bias
        self.exp_ones = (1 << exp_w) - 1
        self.sign = 1 << (self.width - 1)
        self.frac_mask = (1 << frac_w) - 1
        self.exp_mask = self.exp_ones << frac_w
        self.quiet = 1 << (frac_w - 1)
        self.inf = self.exp_mask
        self.qnan = self.exp_mask | self.quiet
        self.max_finite = self.exp_mask - 1
        self.min_normal = 1 << frac_w
        self.max_subnormal = self.frac_mask
        assert self.qnan == fold.FORMATS[name][0] and self.exp_mask == fold.FORMATS[name][2]


F32 = Format(fold.F32, 8, 23)
BF16 = Format(fold.BF16, 8, 7)
F16 = Format(fold.F16, 5, 10)


# bit patterns


def exponent(x, f):
    return (x >> f.frac_w) & f.exp_ones


def is_nan(x, f):
    return exponent(x, f) == f.exp_ones and x & f.frac_mask != 0


def is_snan(x, f):
    return is_nan(x, f) and not x & f.quiet


def is_inf(x, f):
    return x & ~f.sign == f.inf


def is_subnormal(x, f):
    return exponent(x, f) == 0 and x & f.frac_mask != 0


def value(x, f):
    """Exact value of a finite pattern."""
    exp = exponent(x, f)
    mant = x & f.frac_mask
    if exp:
        mant |= 1 << f.frac_w
    else:
        exp = 1
    v = Fraction(mant) * Fraction(2) ** (exp - f.bias - f.frac_w)
    return -v if x & f.sign else v


def pack(mant, power, f, negative=False):
    """Pattern of mant * 2**power, which must be exactly representable."""
    if mant == 0:
        return f.sign if negative else 0
    while mant >= 1 << f.precision:
        assert mant & 1 == 0
        mant >>= 1
        power += 1
    while mant < 1 << f.frac_w and power > f.emin - f.frac_w:
        mant <<= 1
        power -= 1
    exp = power + f.bias + f.frac_w if mant >= 1 << f.frac_w else 0
    assert 0 <= exp < f.exp_ones and (exp > 0 or power == f.emin - f.frac_w)
    bits = (exp << f.frac_w) | (mant & f.frac_mask)
    return bits | f.sign if negative else bits


# exact reference: decode, add exactly, round once to nearest even


def floor_log2(v):
    k = v.numerator.bit_length() - v.denominator.bit_length()
    return k - 1 if Fraction(2) ** k > v else k


def round_exact(v, f):
    """Pattern of the nonzero value v rounded to nearest even, with whether it was a tie."""
    negative = v < 0
    magnitude = -v if negative else v
    exp = max(floor_log2(magnitude), f.emin)
    quantum = Fraction(2) ** (exp - f.frac_w)
    count, rest = divmod(magnitude, quantum)
    tie = rest == quantum / 2
    if rest > quantum / 2 or (tie and count & 1):
        count += 1
    if count == 1 << f.precision:
        count >>= 1
        exp += 1
    if count >= 1 << f.frac_w:
        field = exp + f.bias
        bits = f.inf if field >= f.exp_ones else (field << f.frac_w) | (count - (1 << f.frac_w))
    else:
        bits = int(count)
    return (bits | f.sign if negative else bits), tie


def exact_add(a, b, f):
    if is_nan(a, f) or is_nan(b, f):
        return f.qnan
    if is_inf(a, f) or is_inf(b, f):
        if is_inf(a, f) and is_inf(b, f) and (a ^ b) & f.sign:
            return f.qnan
        return a if is_inf(a, f) else b
    total = value(a, f) + value(b, f)
    if total == 0:
        return f.sign if a & b & f.sign else 0
    return round_exact(total, f)[0]


# operands


def random_normal(rng, f, exp=None, negative=None):
    if exp is None:
        exp = rng.randint(1, f.exp_ones - 1)
    if negative is None:
        negative = rng.random() < 0.5
    return (f.sign if negative else 0) | (exp << f.frac_w) | rng.getrandbits(f.frac_w)


def random_subnormal(rng, f):
    return (f.sign if rng.random() < 0.5 else 0) | rng.randint(1, f.frac_mask)


def random_nan(rng, f, signalling):
    payload = rng.randint(1 if signalling else 0, f.quiet - 1)
    quiet = 0 if signalling else f.quiet
    return (f.sign if rng.random() < 0.5 else 0) | f.exp_mask | quiet | payload


def random_operand(rng, f):
    pick = rng.random()
    if pick < 0.6:
        return random_normal(rng, f)
    if pick < 0.75:
        return random_subnormal(rng, f)
    if pick < 0.85:
        return rng.choice([0, f.sign, f.inf, f.inf | f.sign, f.max_finite, f.max_finite | f.sign])
    return random_nan(rng, f, rng.random() < 0.5)


def nudge(x, delta, f):
    """x moved by delta units in the last place, keeping its sign and staying finite."""
    return (x & f.sign) | min(max((x & ~f.sign) + delta, 0), f.max_finite)


def swap(rng, a, b):
    return (b, a) if rng.random() < 0.5 else (a, b)


def signed(rng, f, *values):
    """The values, all negated or not."""
    flip = f.sign if rng.random() < 0.5 else 0
    return tuple(x ^ flip for x in values)


def specials(f):
    return [0, f.sign, 1, 1 | f.sign, f.max_subnormal, f.max_subnormal | f.sign, f.min_normal,
            f.min_normal | f.sign, f.bias << f.frac_w, (f.bias << f.frac_w) | f.sign, f.max_finite,
            f.max_finite | f.sign, f.inf, f.inf | f.sign, f.qnan, f.qnan | f.sign, f.inf | 1,
            f.inf | f.sign | 1, f.inf | (f.quiet - 1), f.exp_mask | f.frac_mask, f.qnan | 1]


def tie_pair(rng, kind, f):
    """Operands whose exact sum lies halfway between two values of the format."""
    p = f.precision
    while True:
        exp = rng.randint(2, f.exp_ones - 2)
        power = exp - f.bias - f.frac_w
        if kind == "carry":
            # all-ones significand plus half an ulp
            mant = (1 << p) - 1 - 2 * rng.randint(0, 7)
            a = pack(mant, power, f)
            b = pack((1 << (p + 1)) - 1 - 2 * mant, power - 1, f)
        elif kind == "sub":
            # a one binade up, the difference lands on a half ulp of this binade
            mant = rng.randint(1 << f.frac_w, 3 << (f.frac_w - 1))
            low = max(4 * mant - (1 << (p + 1)) + 1, 1)
            high = min(4 * mant - (1 << p), (1 << p) - 1)
            if low > high:
                continue
            a = pack(mant, power + 1, f)
            b = pack(rng.randrange(low | 1, high + 1, 2), power - 1, f, negative=True)
        else:
            mant = rng.randint(1 << f.frac_w, (1 << p) - 1)
            half_ulps = rng.getrandbits(rng.randint(1, p)) | 1
            subtract = rng.random() < 0.3
            total = 2 * mant - half_ulps if subtract else 2 * mant + half_ulps
            if not (1 << p) <= total < (1 << (p + 1)) or ((total >> 1) & 1) != (kind == "up"):
                continue
            a = pack(mant, power, f)
            b = pack(half_ulps, power - 1, f, negative=subtract)
        return swap(rng, *signed(rng, f, a, b))


def boundary_pairs(f):
    """Sums at the subnormal and overflow boundaries, in both signs."""
    p = f.precision
    top = f.max_finite
    half_power = f.emax - f.frac_w - 1
    half = pack(1, half_power, f)
    below_half = pack((1 << p) - 1, half_power - p, f)
    above_half = pack((1 << f.frac_w) + 1, half_power - f.frac_w, f)
    ulp = pack(1, half_power + 1, f)
    pairs = [
        (f.max_subnormal, 1), (f.min_normal, 1 | f.sign), (f.max_subnormal, f.max_subnormal),
        (f.min_normal, f.min_normal | f.sign), (f.max_subnormal, f.max_subnormal | f.sign),
        (f.min_normal, f.max_subnormal | f.sign), (f.min_normal + 1, f.min_normal | f.sign),
        (f.min_normal, f.min_normal), (f.min_normal + 1, 1 | f.sign),
        (2 * f.min_normal, 1 | f.sign), (2 * f.min_normal, f.min_normal | f.sign),
        (top, half), (top, below_half), (top, above_half), (top, ulp), (top, top),
        (top - 1, half), (top, half | f.sign), (top, ulp | f.sign), (top - 1, ulp),
        (top - 1, below_half), (top - 1, above_half),
    ]
    return [(a ^ flip, b ^ flip) for a, b in pairs for flip in (0, f.sign)]


def add_pairs(rng, f, scale):
    pairs = [(a, b) for a in specials(f) for b in specials(f)]
    pairs += boundary_pairs(f)
    p = f.precision
    top_exp = f.exp_ones - 1

    # random patterns and random values with close exponents
    pairs += [(rng.getrandbits(f.width), rng.getrandbits(f.width)) for _ in range(3 * scale)]
    for _ in range(3 * scale):
        exp = rng.randint(1, top_exp)
        other = min(max(exp + rng.randint(-p - 6, p + 6), 1), top_exp)
        pairs.append((random_normal(rng, f, exp), random_normal(rng, f, other)))

    # cancellation, to zero, to small values and to subnormals
    for _ in range(scale):
        a = random_normal(rng, f, rng.randint(min(p + 2, top_exp), top_exp))
        if rng.random() < 0.5:
            b = nudge(a ^ f.sign, rng.randint(-4 * p, 4 * p), f)
        else:
            b = ((a ^ f.sign) - (1 << f.frac_w)) ^ rng.getrandbits(rng.randint(1, f.frac_w))
        pairs.append(swap(rng, a, b))
    for _ in range(scale // 4):
        a = random_normal(rng, f)
        pairs.append(swap(rng, a, a ^ f.sign))
    for _ in range(scale // 2):
        a = random_normal(rng, f, rng.randint(1, 3))
        pairs.append(swap(rng, a, nudge(a ^ f.sign, rng.randint(-(1 << p), 1 << p), f)))

    # every subnormal of the narrow formats, a sample of FP32's: against the smallest normal,
    # against its complement to the smallest normal, and against a random small operand
    if f.frac_w <= 10:
        magnitudes = range(1, f.min_normal)
    else:
        magnitudes = [rng.randint(1, f.frac_mask) for _ in range(scale // 2)]
    for s in magnitudes:
        pairs.append(swap(rng, *signed(rng, f, s, f.min_normal | f.sign)))
        pairs.append(swap(rng, *signed(rng, f, s, f.min_normal - s)))
        other = random_subnormal(rng, f) if rng.random() < 0.5 else random_normal(rng, f, rng.randint(1, 3))
        pairs.append(swap(rng, s | (f.sign if rng.random() < 0.5 else 0), other))

    # overflow
    for _ in range(scale // 4):
        negative = rng.random() < 0.5
        a = random_normal(rng, f, top_exp, negative)
        pairs.append((a, random_normal(rng, f, rng.randint(top_exp - 3, top_exp), negative)))

    # rounding ties in both directions, with carries out of the significand and after subtraction
    for _ in range(scale // 3):
        pairs += [tie_pair(rng, "down", f), tie_pair(rng, "up", f)]
    for _ in range(scale // 10):
        pairs += [tie_pair(rng, "carry", f), tie_pair(rng, "sub", f)]

    # large exponent differences, around the sticky boundary and beyond
    for _ in range(scale // 2):
        exp = rng.randint(p + 6, top_exp)
        gap = rng.choice([p - 1, p, p + 1, p + 2, p + 3, p + 4, rng.randint(p, exp - 1)])
        pairs.append(swap(rng, random_normal(rng, f, exp), random_normal(rng, f, max(exp - gap, 1))))

    # NaNs and infinities against everything
    for _ in range(scale // 5):
        pairs.append(swap(rng, random_nan(rng, f, rng.random() < 0.5), random_operand(rng, f)))
    for _ in range(scale // 8):
        pairs.append(swap(rng, rng.choice([f.inf, f.inf | f.sign]), random_operand(rng, f)))
    pairs += [swap(rng, f.inf, f.inf | f.sign) for _ in range(10)]
    return pairs


def classify(a, b, s, f):
    kinds = set()
    if is_subnormal(a, f) or is_subnormal(b, f):
        kinds.add("subnormal_in")
    if is_nan(a, f) or is_nan(b, f):
        kinds.add("nan")
    if is_snan(a, f) or is_snan(b, f):
        kinds.add("snan")
    if is_inf(a, f) or is_inf(b, f):
        kinds.add("inf")
        if is_inf(a, f) and is_inf(b, f) and (a ^ b) & f.sign:
            kinds.add("inf_minus_inf")
    if "nan" in kinds or "inf" in kinds:
        return kinds
    if is_subnormal(s, f):
        kinds.add("subnormal_out")
    if s & ~f.sign == f.min_normal:
        kinds.add("min_normal_out")
    if is_inf(s, f):
        kinds.add("overflow")
    subtract = bool((a ^ b) & f.sign)
    total = value(a, f) + value(b, f)
    if total == 0:
        kinds.add("zero_sum")
        return kinds
    if subtract and not is_inf(s, f) and exponent(s, f) + 1 < max(exponent(a, f), exponent(b, f)):
        kinds.add("cancel")
    if abs(exponent(a, f) - exponent(b, f)) >= f.precision:
        kinds.add("far")
    rounded, tie = round_exact(total, f)
    if tie:
        up = is_inf(rounded, f) or abs(value(rounded, f)) > abs(total)
        kinds.add("tie_up" if up else "tie_down")
        if subtract:
            kinds.add("tie_sub")
        if not is_inf(rounded, f) and rounded & f.frac_mask == 0 and up:
            kinds.add("tie_carry")
        if is_inf(rounded, f) or rounded & ~f.sign == f.max_finite:
            kinds.add("tie_top")
    return kinds


# least number of add vectors of each kind in each format
KINDS = ["total", "subnormal_in", "subnormal_out", "min_normal_out", "overflow", "tie_down", "tie_up",
         "tie_carry", "tie_sub", "tie_top", "cancel", "zero_sum", "far", "nan", "snan", "inf",
         "inf_minus_inf"]
MINIMUM = {
    F32.name: [7000, 1000, 450, 250, 70, 260, 300, 45, 200, 20, 340, 130, 1700, 300, 150, 130, 10],
    BF16.name: [15000, 650, 350, 120, 200, 650, 850, 130, 550, 60, 850, 320, 5800, 480, 240, 230, 10],
    F16.name: [17500, 3500, 1400, 1000, 250, 800, 1000, 120, 700, 90, 950, 320, 3100, 680, 350, 230, 10],
}
SCALE = {F32.name: 600, BF16.name: 1500, F16.name: 1500}


def add_vectors(out):
    rng = random.Random(ADD_SEED)
    rows = []
    report = []
    for f in (F32, BF16, F16):
        counts = dict.fromkeys(KINDS, 0)
        differ = []
        for a, b in add_pairs(rng, f, SCALE[f.name]):
            s = fold.add(a, b, f.name)
            if s != exact_add(a, b, f):
                differ.append(f"{f.name} {a:0{f.digits}x} + {b:0{f.digits}x}: softfloatpy {s:0{f.digits}x}, "
                              f"exact {exact_add(a, b, f):0{f.digits}x}")
            rows.append(f"{f.name} {a:0{f.digits}x} {b:0{f.digits}x} {s:0{f.digits}x}")
            counts["total"] += 1
            for kind in classify(a, b, s, f):
                counts[kind] += 1
        if differ:
            raise SystemExit(f"{len(differ)} {f.name} sums differ from exact rounding:\n" + "\n".join(differ[:20]))
        short = [f"{kind} {counts[kind]} < {low}" for kind, low in zip(KINDS, MINIMUM[f.name]) if counts[kind] < low]
        if short:
            raise SystemExit(f"too few {f.name} add vectors: " + ", ".join(short))
        report.append(f.name + " " + " ".join(f"{kind} {counts[kind]}" for kind in KINDS))
    rng.shuffle(rows)
    header = (f"# generated by {SCRIPT} (seed {ADD_SEED:#x}); do not edit\n"
              "# one vector per line: format a b expected, hex, bfloat16 and binary16 in bits [15:0]\n"
              + "".join(f"# {line}\n" for line in report))
    (out / "fp_formats_add_vectors.txt").write_text(header + "".join(row + "\n" for row in rows))


# maxima


def order_key(x, f):
    if is_inf(x, f):
        return (-1 if x & f.sign else 1, Fraction(0), 0)
    v = value(x, f)
    return (0, v, 0 if v == 0 and x & f.sign else 1)


def fmax(a, b, f):
    if is_nan(a, f) or is_nan(b, f):
        return f.qnan
    return b if order_key(b, f) > order_key(a, f) else a


def softfloat_less(a, b, f):
    if f is F16:
        return sf.f16_lt(sf.Float16.from_bytes(a.to_bytes(2, "big")), sf.Float16.from_bytes(b.to_bytes(2, "big")))
    wide = [sf.bf16_to_f32(sf.BFloat16.from_bytes(x.to_bytes(2, "big"))) for x in (a, b)]
    return sf.f32_lt(*wide)


def check_max(a, b, m, f):
    """softfloatpy's order agrees with the maximum, -0 below +0 aside."""
    if is_nan(a, f) or is_nan(b, f):
        return m == f.qnan
    if softfloat_less(a, b, f):
        return m == b
    if softfloat_less(b, a, f):
        return m == a
    if a == b:
        return m == a
    return (a | b) & ~f.sign == 0 and m == 0


def max_pairs(rng, f):
    values = specials(f)
    pairs = [(a, b) for a in values for b in values]
    pairs += [(rng.getrandbits(f.width), rng.getrandbits(f.width)) for _ in range(2000)]
    pairs += [(random_operand(rng, f), random_operand(rng, f)) for _ in range(2000)]
    for _ in range(500):
        a = random_operand(rng, f)
        pairs.append(swap(rng, a, a ^ f.sign))
    for _ in range(300):
        a = random_operand(rng, f)
        pairs.append((a, a))
    for _ in range(500):
        a = random_normal(rng, f)
        pairs.append(swap(rng, a, a ^ rng.getrandbits(3)))
    for _ in range(500):
        a = random_subnormal(rng, f)
        pairs.append(swap(rng, a, rng.choice([random_subnormal(rng, f), 0, f.sign, a ^ f.sign,
                                              f.min_normal | (a & f.sign)])))
    return pairs


def max_vectors(out):
    rng = random.Random(MAX_SEED)
    rows = []
    for f in (BF16, F16):
        for a, b in max_pairs(rng, f):
            m = fmax(a, b, f)
            if not check_max(a, b, m, f):
                raise SystemExit(f"{f.name} max of {a:04x} and {b:04x} is {m:04x}, which softfloatpy's order contradicts")
            rows.append(f"{f.name} {a:04x} {b:04x} {m:04x}")
    rng.shuffle(rows)
    header = (f"# generated by {SCRIPT} (seed {MAX_SEED:#x}); do not edit\n"
              "# one vector per line: format a b expected, hex in bits [15:0]\n")
    (out / "fp_formats_max_vectors.txt").write_text(header + "".join(row + "\n" for row in rows))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases",
                        help="folder for the generated files")
    out = parser.parse_args().out
    out.mkdir(parents=True, exist_ok=True)
    add_vectors(out)
    max_vectors(out)


if __name__ == "__main__":
    main()
