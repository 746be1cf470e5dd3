#!/usr/bin/env python3
"""Write the FP32 add and max vectors for the combine ALU unit testbench.

Expected sums come from softfloatpy with round to nearest even, and every NaN
result is written as the canonical quiet NaN. Expected maxima follow the FMAX
rule directly: any NaN gives the canonical quiet NaN, -0 orders below +0.
"""

import argparse
import pathlib
import random
from fractions import Fraction

import softfloatpy as sf

SEED = 0xDDB5
QNAN = 0x7FC00000
SIGN = 0x80000000
EXP_MASK = 0x7F800000
FRAC_MASK = 0x007FFFFF
MAX_FINITE = 0x7F7FFFFF
POS_INF = 0x7F800000
NEG_INF = 0xFF800000

ADD_FILE = "fp32_add_vectors.txt"
MAX_FILE = "fp32_max_vectors.txt"
SCRIPT = "dv/scripts/gen_fp32_vectors.py"

# smallest number of add vectors of each kind the file must hold
MINIMUM = {
    "total": 20000,
    "subnormal_in": 1000,
    "subnormal_out": 500,
    "overflow": 300,
    "tie_down": 500,
    "tie_up": 500,
    "tie_carry": 100,
    "tie_sub": 300,
    "cancel": 1000,
    "nan": 300,
    "snan": 100,
    "inf": 200,
    "inf_minus_inf": 20,
    "zero_sum": 100,
    "far": 1000,
}


def exponent(x):
    return (x >> 23) & 0xFF


def is_nan(x):
    return exponent(x) == 0xFF and (x & FRAC_MASK) != 0


def is_snan(x):
    return is_nan(x) and not x & 0x00400000


def is_inf(x):
    return (x & ~SIGN) == POS_INF


def is_subnormal(x):
    return exponent(x) == 0 and (x & FRAC_MASK) != 0


def value(x):
    """Exact value of a finite FP32 bit pattern."""
    exp = exponent(x)
    mant = x & FRAC_MASK
    if exp:
        mant |= 1 << 23
    else:
        exp = 1
    v = Fraction(mant) * Fraction(2) ** (exp - 150)
    return -v if x & SIGN else v


def pack(mant, power, negative=False):
    """Bits of mant * 2**power, which must be exactly representable."""
    if mant == 0:
        return SIGN if negative else 0
    while mant >= 1 << 24:
        assert mant & 1 == 0
        mant >>= 1
        power += 1
    while mant < 1 << 23 and power > -149:
        mant <<= 1
        power -= 1
    exp = power + 150 if mant >= 1 << 23 else 0
    assert 0 <= exp < 255 and (exp > 0 or power == -149)
    bits = (exp << 23) | (mant & FRAC_MASK)
    return bits | SIGN if negative else bits


def to_float(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def to_bits(f):
    return int.from_bytes(f.to_bytes(), "big")


def add_ref(a, b):
    result = to_bits(sf.f32_add(to_float(a), to_float(b)))
    return QNAN if is_nan(result) else result


def order_key(x):
    if is_inf(x):
        return (-1 if x & SIGN else 1, Fraction(0), 0)
    v = value(x)
    negative_zero = v == 0 and bool(x & SIGN)
    return (0, v, 0 if negative_zero else 1)


def max_ref(a, b):
    if is_nan(a) or is_nan(b):
        return QNAN
    return b if order_key(b) > order_key(a) else a


def neighbour(x, upward):
    """Next FP32 value above (upward) or below a finite pattern."""
    if (x & ~SIGN) == 0:
        return 0x00000001 if upward else 0x80000001
    if bool(x & SIGN) != upward:
        return x + 1
    return x - 1


def classify(a, b, s):
    """Kinds of one add vector, used to count coverage."""
    kinds = set()
    if is_subnormal(a) or is_subnormal(b):
        kinds.add("subnormal_in")
    if is_nan(a) or is_nan(b):
        kinds.add("nan")
    if is_snan(a) or is_snan(b):
        kinds.add("snan")
    if is_inf(a) or is_inf(b):
        kinds.add("inf")
        if is_inf(a) and is_inf(b) and (a ^ b) & SIGN:
            kinds.add("inf_minus_inf")
    if "nan" in kinds or "inf" in kinds:
        return kinds
    if is_subnormal(s):
        kinds.add("subnormal_out")
    if is_inf(s):
        kinds.add("overflow")
        return kinds
    if (s & ~SIGN) == 0:
        kinds.add("zero_sum")
    exact = value(a) + value(b)
    subtract = bool((a ^ b) & SIGN)
    if subtract and exponent(s) + 1 < max(exponent(a), exponent(b)):
        kinds.add("cancel")
    if abs(exponent(a) - exponent(b)) >= 24:
        kinds.add("far")
    rounded = value(s)
    if exact != rounded:
        other = neighbour(s, exact > rounded)
        if not is_inf(other) and 2 * abs(exact - rounded) == abs(value(other) - rounded):
            kinds.add("tie_up" if abs(rounded) > abs(exact) else "tie_down")
            if subtract:
                kinds.add("tie_sub")
            if (s & FRAC_MASK) == 0 and exponent(s) > max(exponent(a), exponent(b)):
                kinds.add("tie_carry")
    return kinds


def random_normal(rng, exp=None, negative=None):
    if exp is None:
        exp = rng.randint(1, 254)
    if negative is None:
        negative = rng.random() < 0.5
    return (SIGN if negative else 0) | (exp << 23) | rng.getrandbits(23)


def random_subnormal(rng):
    return (SIGN if rng.random() < 0.5 else 0) | rng.randint(1, FRAC_MASK)


def random_nan(rng, signalling):
    quiet = 0 if signalling else 0x00400000
    payload = rng.randint(1 if signalling else 0, 0x003FFFFF)
    return (SIGN if rng.random() < 0.5 else 0) | EXP_MASK | quiet | payload


def random_operand(rng):
    pick = rng.random()
    if pick < 0.6:
        return random_normal(rng)
    if pick < 0.75:
        return random_subnormal(rng)
    if pick < 0.85:
        return rng.choice([0, SIGN, POS_INF, NEG_INF, MAX_FINITE, MAX_FINITE | SIGN])
    return random_nan(rng, rng.random() < 0.5)


def nudge(x, delta):
    """x moved by delta units in the last place, keeping its sign and staying finite."""
    magnitude = min(max((x & ~SIGN) + delta, 0), MAX_FINITE)
    return (x & SIGN) | magnitude


def swap(rng, a, b):
    return (b, a) if rng.random() < 0.5 else (a, b)


def tie_pair(rng, kind):
    """Operands whose exact sum lies halfway between two FP32 values."""
    while True:
        exp = rng.randint(2, 253)
        if kind == "carry":
            # all-ones mantissa plus half an ulp
            mant = (1 << 24) - 1 - 2 * rng.randint(0, 7)
            half_ulps = (1 << 25) - 1 - 2 * mant
            a = pack(mant, exp - 150)
            b = pack(half_ulps, exp - 151)
        elif kind == "sub":
            # a one binade up, the difference lands on a half ulp of this binade
            mant = rng.randint(1 << 23, 3 << 22)
            low = max(4 * mant - (1 << 25) + 1, 1)
            high = min(4 * mant - (1 << 24), (1 << 24) - 1)
            if low > high:
                continue
            half_ulps = rng.randrange(low | 1, high + 1, 2)
            a = pack(mant, exp + 1 - 150)
            b = pack(half_ulps, exp - 151, negative=True)
        else:
            mant = rng.randint(1 << 23, (1 << 24) - 1)
            bits = rng.randint(1, 24)
            half_ulps = rng.getrandbits(bits) | 1
            subtract = rng.random() < 0.3
            total = 2 * mant - half_ulps if subtract else 2 * mant + half_ulps
            if not (1 << 24) <= total < (1 << 25):
                continue
            want_up = kind == "up"
            if ((total >> 1) & 1) != want_up:
                continue
            a = pack(mant, exp - 150)
            b = pack(half_ulps, exp - 151, negative=subtract)
        if rng.random() < 0.5:
            a ^= SIGN
            b ^= SIGN
        return swap(rng, a, b)


def add_pairs(rng):
    pairs = []

    # directed zeros, infinities and NaNs
    specials = [0, SIGN, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x3F800000,
                0xBF800000, MAX_FINITE, MAX_FINITE | SIGN, POS_INF, NEG_INF, QNAN, 0xFFC00000,
                0x7F800001, 0xFF800001, 0x7FBFFFFF, 0x7FFFFFFF]
    for a in specials:
        for b in specials:
            pairs.append((a, b))

    # random patterns and random values with close exponents
    for _ in range(4000):
        pairs.append((rng.getrandbits(32), rng.getrandbits(32)))
    for _ in range(6000):
        exp = rng.randint(1, 254)
        other = min(max(exp + rng.randint(-30, 30), 1), 254)
        pairs.append((random_normal(rng, exp), random_normal(rng, other)))

    # cancellation
    for _ in range(2000):
        a = random_normal(rng, rng.randint(30, 254))
        if rng.random() < 0.5:
            b = nudge(a ^ SIGN, rng.randint(-200, 200))
        else:
            b = ((a ^ SIGN) - (1 << 23)) ^ rng.getrandbits(rng.randint(1, 23))
        pairs.append(swap(rng, a, b))
    for _ in range(500):
        a = random_normal(rng)
        pairs.append(swap(rng, a, a ^ SIGN))

    # subnormal inputs and results
    for _ in range(1500):
        a = random_subnormal(rng)
        b = random_subnormal(rng) if rng.random() < 0.5 else random_normal(rng, rng.randint(1, 4))
        pairs.append(swap(rng, a, b))
    for _ in range(1000):
        a = random_normal(rng, rng.randint(1, 3))
        b = nudge(a ^ SIGN, rng.randint(-(1 << 24), 1 << 24))
        pairs.append(swap(rng, a, b))

    # overflow, including a tie just above the largest finite value
    for _ in range(600):
        negative = rng.random() < 0.5
        a = random_normal(rng, 254, negative)
        b = random_normal(rng, rng.randint(251, 254), negative)
        pairs.append((a, b))
    for negative in (False, True):
        s = SIGN if negative else 0
        pairs.append((MAX_FINITE | s, pack(1, 103, negative)))
        pairs.append((MAX_FINITE | s, pack(3, 102, negative)))
        pairs.append((MAX_FINITE | s, pack((1 << 24) - 1, 79, negative)))

    # rounding ties in both directions, with carries out of the mantissa
    for _ in range(1200):
        pairs.append(tie_pair(rng, "down"))
        pairs.append(tie_pair(rng, "up"))
    for _ in range(300):
        pairs.append(tie_pair(rng, "carry"))
        pairs.append(tie_pair(rng, "sub"))

    # large exponent differences, around the sticky boundary and beyond
    for _ in range(1500):
        exp = rng.randint(30, 254)
        gap = rng.choice([23, 24, 25, 26, 27, 28, 31, 32, 33, rng.randint(24, exp - 1)])
        pairs.append(swap(rng, random_normal(rng, exp), random_normal(rng, max(exp - gap, 1))))

    # NaNs and infinities against everything
    for _ in range(600):
        a = random_nan(rng, rng.random() < 0.5)
        pairs.append(swap(rng, a, random_operand(rng)))
    for _ in range(400):
        a = rng.choice([POS_INF, NEG_INF])
        pairs.append(swap(rng, a, random_operand(rng)))
    for _ in range(20):
        pairs.append(swap(rng, POS_INF, NEG_INF))

    return pairs


def max_pairs(rng):
    pairs = []
    specials = [0, SIGN, 0x00000001, 0x80000001, 0x3F800000, 0xBF800000, MAX_FINITE,
                MAX_FINITE | SIGN, POS_INF, NEG_INF, QNAN, 0xFFC00000, 0x7F800001, 0xFFBFFFFF]
    for a in specials:
        for b in specials:
            pairs.append((a, b))
    for _ in range(2000):
        pairs.append((rng.getrandbits(32), rng.getrandbits(32)))
    for _ in range(2000):
        pairs.append((random_operand(rng), random_operand(rng)))
    for _ in range(500):
        a = random_operand(rng)
        pairs.append(swap(rng, a, a ^ SIGN))
    for _ in range(500):
        a = random_normal(rng)
        pairs.append(swap(rng, a, a ^ rng.getrandbits(3)))
    return pairs


def write(path, rows):
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# generated by {SCRIPT}, one vector per line: a b expected\n")
        for a, b, expected in rows:
            out.write(f"{a:08x} {b:08x} {expected:08x}\n")


def main():
    default_out = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=default_out,
                        help="folder for the vector files")
    args = parser.parse_args()

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(SEED)

    add_rows = []
    counts = {kind: 0 for kind in MINIMUM}
    for a, b in add_pairs(rng):
        s = add_ref(a, b)
        add_rows.append((a, b, s))
        counts["total"] += 1
        for kind in classify(a, b, s):
            counts[kind] += 1
    short = [f"{kind} {counts[kind]} < {low}" for kind, low in MINIMUM.items() if counts[kind] < low]
    if short:
        raise SystemExit("too few add vectors: " + ", ".join(short))

    max_rows = [(a, b, max_ref(a, b)) for a, b in max_pairs(rng)]

    args.out.mkdir(parents=True, exist_ok=True)
    write(args.out / ADD_FILE, add_rows)
    write(args.out / MAX_FILE, max_rows)
    print(" ".join(f"{kind}={count}" for kind, count in counts.items()),
          f"max={len(max_rows)}")


if __name__ == "__main__":
    main()
