#!/usr/bin/env python3
"""Writes the FP32 test inputs of dv/tests/cases.

fp32_add_vectors.txt and fp32_max_vectors.txt hold operand pairs of the combine
ALU with the softfloatpy sum and the FMAX result. fold_vectors.txt holds the
FP32 episodes of the fold sequencer testbench and fold_format_vectors.txt its
bfloat16 and binary16 episodes, with the episodes that pass a value up without
an add in every format. fadd_episodes.txt, fadd_tree_episodes.txt,
fadd_hub1_cases.txt, fadd_tree_cases.txt, fadd_audit_hub1.txt and
fadd_audit_tree.txt hold the FADD episodes of the top-level tests. Every sum
is taken in the fixed FADD order of fp32_fold.py. Each file has its own seed,
so that one file's cases do not move when another's change.
"""

import argparse
import pathlib
import random
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fp32_fold as fold  # noqa: E402

SCRIPT = "dv/scripts/gen_fp32.py"
NUM_MEMBERS = fold.NUM_MEMBERS
NUM_CHILDREN = fold.NUM_CHILDREN
NUM_GROUPS = 256
ALL_MEMBERS = (1 << NUM_MEMBERS) - 1
QNAN = fold.QNAN
SIGN = 0x80000000
POS_ZERO = 0x00000000
NEG_ZERO = fold.NEG_ZERO
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
EXP_MASK = 0x7F800000
FRAC_MASK = 0x007FFFFF
MAX_FINITE = 0x7F7FFFFF


def write(out, name, header, lines):
    (out / name).write_text("".join(text + "\n" for text in [header.format(SCRIPT)] + lines))


def hexwords(values, digits=8):
    return " ".join(f"{x:0{digits}x}" for x in values)


# bit patterns


def exponent(x):
    return (x >> 23) & 0xFF


def is_snan(x):
    return fold.is_nan(x) and not x & 0x00400000


def is_inf(x):
    return (x & ~SIGN) == POS_INF


def is_subnormal(x):
    return exponent(x) == 0 and (x & FRAC_MASK) != 0


def value(x):
    """Exact value of a finite pattern."""
    mant = x & FRAC_MASK
    exp = exponent(x)
    if exp:
        mant |= 1 << 23
    else:
        exp = 1
    v = Fraction(mant) * Fraction(2) ** (exp - 150)
    return -v if x & SIGN else v


def pack(mant, power, negative=False):
    """Pattern of mant * 2**power, which must be exactly representable."""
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


def random_normal(rng, exp=None, negative=None):
    if exp is None:
        exp = rng.randint(1, 254)
    if negative is None:
        negative = rng.random() < 0.5
    return (SIGN if negative else 0) | (exp << 23) | rng.getrandbits(23)


def random_subnormal(rng):
    return (SIGN if rng.random() < 0.5 else 0) | rng.randint(1, FRAC_MASK)


def swap(rng, a, b):
    return (b, a) if rng.random() < 0.5 else (a, b)


# adder and FMAX vectors of the combine ALU

# least number of add vectors of each kind
MINIMUM = {
    "total": 20000, "subnormal_in": 1000, "subnormal_out": 500, "overflow": 300, "tie_down": 500,
    "tie_up": 500, "tie_carry": 100, "tie_sub": 300, "cancel": 1000, "nan": 300, "snan": 100,
    "inf": 200, "inf_minus_inf": 20, "zero_sum": 100, "far": 1000,
}


def order_key(x):
    if is_inf(x):
        return (-1 if x & SIGN else 1, Fraction(0), 0)
    v = value(x)
    return (0, v, 0 if v == 0 and x & SIGN else 1)


def fmax(a, b):
    if fold.is_nan(a) or fold.is_nan(b):
        return QNAN
    return b if order_key(b) > order_key(a) else a


def neighbour(x, upward):
    """Next value above (upward) or below a finite pattern."""
    if (x & ~SIGN) == 0:
        return 0x00000001 if upward else 0x80000001
    return x + 1 if bool(x & SIGN) != upward else x - 1


def classify(a, b, s):
    kinds = set()
    if is_subnormal(a) or is_subnormal(b):
        kinds.add("subnormal_in")
    if fold.is_nan(a) or fold.is_nan(b):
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
    return (x & SIGN) | min(max((x & ~SIGN) + delta, 0), MAX_FINITE)


def tie_pair(rng, kind):
    """Operands whose exact sum lies halfway between two FP32 values."""
    while True:
        exp = rng.randint(2, 253)
        if kind == "carry":
            # all-ones mantissa plus half an ulp
            mant = (1 << 24) - 1 - 2 * rng.randint(0, 7)
            a = pack(mant, exp - 150)
            b = pack((1 << 25) - 1 - 2 * mant, exp - 151)
        elif kind == "sub":
            # a one binade up, the difference lands on a half ulp of this binade
            mant = rng.randint(1 << 23, 3 << 22)
            low = max(4 * mant - (1 << 25) + 1, 1)
            high = min(4 * mant - (1 << 24), (1 << 24) - 1)
            if low > high:
                continue
            a = pack(mant, exp + 1 - 150)
            b = pack(rng.randrange(low | 1, high + 1, 2), exp - 151, negative=True)
        else:
            mant = rng.randint(1 << 23, (1 << 24) - 1)
            half_ulps = rng.getrandbits(rng.randint(1, 24)) | 1
            subtract = rng.random() < 0.3
            total = 2 * mant - half_ulps if subtract else 2 * mant + half_ulps
            if not (1 << 24) <= total < (1 << 25) or ((total >> 1) & 1) != (kind == "up"):
                continue
            a = pack(mant, exp - 150)
            b = pack(half_ulps, exp - 151, negative=subtract)
        if rng.random() < 0.5:
            a ^= SIGN
            b ^= SIGN
        return swap(rng, a, b)


def add_pairs(rng):
    specials = [0, SIGN, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x3F800000,
                0xBF800000, MAX_FINITE, MAX_FINITE | SIGN, POS_INF, NEG_INF, QNAN, 0xFFC00000,
                0x7F800001, 0xFF800001, 0x7FBFFFFF, 0x7FFFFFFF]
    pairs = [(a, b) for a in specials for b in specials]

    # random patterns and random values with close exponents
    pairs += [(rng.getrandbits(32), rng.getrandbits(32)) for _ in range(4000)]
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
        pairs.append(swap(rng, a, nudge(a ^ SIGN, rng.randint(-(1 << 24), 1 << 24))))

    # overflow, including a tie just above the largest finite value
    for _ in range(600):
        negative = rng.random() < 0.5
        a = random_normal(rng, 254, negative)
        pairs.append((a, random_normal(rng, rng.randint(251, 254), negative)))
    for negative in (False, True):
        top = MAX_FINITE | (SIGN if negative else 0)
        pairs += [(top, pack(1, 103, negative)), (top, pack(3, 102, negative)),
                  (top, pack((1 << 24) - 1, 79, negative))]

    # rounding ties in both directions, with carries out of the mantissa
    for _ in range(1200):
        pairs += [tie_pair(rng, "down"), tie_pair(rng, "up")]
    for _ in range(300):
        pairs += [tie_pair(rng, "carry"), tie_pair(rng, "sub")]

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
    pairs += [swap(rng, POS_INF, NEG_INF) for _ in range(20)]
    return pairs


def max_pairs(rng):
    specials = [0, SIGN, 0x00000001, 0x80000001, 0x3F800000, 0xBF800000, MAX_FINITE,
                MAX_FINITE | SIGN, POS_INF, NEG_INF, QNAN, 0xFFC00000, 0x7F800001, 0xFFBFFFFF]
    pairs = [(a, b) for a in specials for b in specials]
    pairs += [(rng.getrandbits(32), rng.getrandbits(32)) for _ in range(2000)]
    pairs += [(random_operand(rng), random_operand(rng)) for _ in range(2000)]
    for _ in range(500):
        a = random_operand(rng)
        pairs.append(swap(rng, a, a ^ SIGN))
    for _ in range(500):
        a = random_normal(rng)
        pairs.append(swap(rng, a, a ^ rng.getrandbits(3)))
    return pairs


def alu_vectors(out):
    rng = random.Random(0xDDB5)
    add_rows = []
    counts = dict.fromkeys(MINIMUM, 0)
    for a, b in add_pairs(rng):
        s = fold.add(a, b)
        add_rows.append(f"{a:08x} {b:08x} {s:08x}")
        counts["total"] += 1
        for kind in classify(a, b, s):
            counts[kind] += 1
    short = [f"{kind} {counts[kind]} < {low}" for kind, low in MINIMUM.items() if counts[kind] < low]
    if short:
        raise SystemExit("too few add vectors: " + ", ".join(short))
    max_rows = [f"{a:08x} {b:08x} {fmax(a, b):08x}" for a, b in max_pairs(rng)]
    header = "# generated by {}, one vector per line: a b expected"
    write(out, "fp32_add_vectors.txt", header, add_rows)
    write(out, "fp32_max_vectors.txt", header, max_rows)


# fold sequencer episodes, with random operands and partials in the absent slots

FOLD_KINDS = ["random", "subnormal", "zeros", "neg_zeros", "nan", "inf", "cancel", "large", "single",
              "full_no_children", "full_all_children", "children_only", "small", "quad", "block8"]
# episodes without an add: one member or child port 0 alone, a NaN or any other value
PASS_KINDS = ["lone_nan", "pass"]

# per format: exponent and fraction widths, and the exponent ranges of mixed, cancelling and large
# operands
FOLD_FIELDS = {
    fold.F32: (8, 23, (100, 154), (120, 140), (250, 254)),
    fold.BF16: (8, 7, (100, 154), (120, 140), (250, 254)),
    fold.F16: (5, 10, (8, 22), (12, 18), (29, 30)),
}


def fold_sign(fmt):
    return 1 << (FOLD_FIELDS[fmt][0] + FOLD_FIELDS[fmt][1])


def fold_normal(rng, fmt, exp):
    _, frac_w, _, _, _ = FOLD_FIELDS[fmt]
    return (fold_sign(fmt) if rng.random() < 0.5 else 0) | (exp << frac_w) | rng.getrandbits(frac_w)


def fold_subnormal(rng, fmt):
    return (fold_sign(fmt) if rng.random() < 0.5 else 0) | rng.randint(1, (1 << FOLD_FIELDS[fmt][1]) - 1)


def fold_inf(fmt):
    exp_w, frac_w, _, _, _ = FOLD_FIELDS[fmt]
    return ((1 << exp_w) - 1) << frac_w


def fold_nan(rng, fmt):
    """A NaN other than the canonical one, quiet or signalling, of either sign."""
    _, frac_w, _, _, _ = FOLD_FIELDS[fmt]
    while True:
        x = (fold_sign(fmt) if rng.random() < 0.5 else 0) | fold_inf(fmt) | rng.randint(1, (1 << frac_w) - 1)
        if x != fold.FORMATS[fmt][0]:
            return x


def fold_mixed(rng, fmt=fold.F32):
    exp_w, frac_w, mixed, _, _ = FOLD_FIELDS[fmt]
    pick = rng.random()
    if pick < 0.7:
        return fold_normal(rng, fmt, rng.randint(*mixed))
    if pick < 0.85:
        return fold_subnormal(rng, fmt)
    max_finite = fold_inf(fmt) - 1
    sign = fold_sign(fmt)
    normal = fold_normal(rng, fmt, rng.randint(1, (1 << exp_w) - 2))
    return rng.choice([0, sign, max_finite, max_finite | sign, normal])


def fold_mask(rng, shape):
    if shape == "full":
        return ALL_MEMBERS
    if shape == "single":
        return 1 << rng.randrange(NUM_MEMBERS)
    if shape == "empty":
        return 0
    if shape == "quad":
        return 0xF << (4 * rng.randrange(NUM_MEMBERS // 4))
    if shape == "block8":
        return 0xFF if rng.random() < 0.5 else 0xFF << (8 * rng.randrange(NUM_MEMBERS // 8))
    if shape == "small":
        return sum(1 << m for m in rng.sample(range(NUM_MEMBERS), rng.randint(1, 4)))
    if shape == "range":
        low = rng.randrange(NUM_MEMBERS)
        high = rng.randrange(low, NUM_MEMBERS)
        return ((1 << (high - low + 1)) - 1) << low
    density = {"dense": 0.8, "half": 0.5, "sparse": 0.12}[shape]
    mask = 0
    while mask == 0:
        mask = sum(1 << m for m in range(NUM_MEMBERS) if rng.random() < density)
    return mask


def fold_episode(rng, kind, fmt=fold.F32):
    exp_w, frac_w, _, cancel, large = FOLD_FIELDS[fmt]
    sign = fold_sign(fmt)
    shape = rng.choice(["full", "single", "range", "dense", "half", "sparse", "sparse"])
    children = rng.randrange(1 << NUM_CHILDREN) if rng.random() < 0.6 else 0
    if kind == "children_only":
        shape = "empty"
        children = rng.randrange(1, 1 << NUM_CHILDREN)
    elif kind in ("full_no_children", "full_all_children"):
        shape = "full"
        children = 0 if kind == "full_no_children" else (1 << NUM_CHILDREN) - 1
    elif kind in ("single", "small", "quad", "block8"):
        shape = kind
    elif kind in PASS_KINDS:
        shape, children = ("single", 0) if rng.random() < 0.5 else ("empty", 1)
    if kind in ("quad", "block8"):
        children = 0
    mask = fold_mask(rng, shape)

    slots = {("m", m): rng.getrandbits(32) for m in range(NUM_MEMBERS)}
    slots.update({("c", p): rng.getrandbits(32) for p in range(NUM_CHILDREN)})
    inputs = [("m", m) for m in range(NUM_MEMBERS) if mask >> m & 1]
    inputs += [("c", p) for p in range(NUM_CHILDREN) if children >> p & 1]
    for source in inputs:
        if kind == "subnormal":
            slots[source] = fold_subnormal(rng, fmt) if rng.random() < 0.8 else fold_mixed(rng, fmt)
        elif kind == "zeros":
            slots[source] = rng.choice([0, sign, sign])
        elif kind == "neg_zeros":
            slots[source] = sign
        elif kind == "nan":
            if rng.random() < 0.1:
                payload = rng.randint(1, (1 << frac_w) - 1)
                slots[source] = (sign if rng.random() < 0.5 else 0) | fold_inf(fmt) | payload
            else:
                slots[source] = fold_mixed(rng, fmt)
        elif kind == "lone_nan":
            slots[source] = fold_nan(rng, fmt)
        else:
            slots[source] = fold_mixed(rng, fmt)
    if kind == "inf" and inputs:
        slots[rng.choice(inputs)] = fold_inf(fmt)
        slots[rng.choice(inputs)] = fold_inf(fmt) | sign
    if kind == "cancel" and len(inputs) >= 2:
        # opposite pairs, so sums collapse to zero or to the small remainders
        rng.shuffle(inputs)
        for first, second in zip(inputs[0::2], inputs[1::2]):
            v = fold_normal(rng, fmt, rng.randint(*cancel))
            slots[first] = v
            slots[second] = v ^ sign if rng.random() < 0.7 else (v ^ sign) + 1
    if kind == "large":
        for source in inputs:
            slots[source] = fold_normal(rng, fmt, rng.randint(*large))
    # bits 31:16 of a narrow value are ignored, so half of the episodes, and every one without an
    # add, fill them
    if fmt != fold.F32 and (kind == "pass" or rng.random() < 0.5):
        for source in inputs:
            slots[source] |= rng.getrandbits(16) << 16
    operands = [slots["m", m] for m in range(NUM_MEMBERS)]
    partials = [slots["c", p] for p in range(NUM_CHILDREN)]
    return mask, children, operands, partials


def fold_value(x, fmt):
    return x if fmt == fold.F32 else x & 0xFFFF


def fold_lines(rng, cases, name=None):
    lines = []
    for fmt, (mask, children, operands, partials) in cases:
        root = rng.randrange(2)
        expected = fold.fold(mask, [fold_value(x, fmt) for x in operands], children,
                             [fold_value(x, fmt) for x in partials], fmt)
        line = f"{mask:016x} {children:x} {root} {hexwords(operands)} {hexwords(partials)} {expected:08x}"
        lines.append(line if name is None else f"{line} {fmt}")
    return lines


def fold_vectors(out):
    rng = random.Random(0xF01D)
    cases = [(fold.F32, fold_episode(rng, kind)) for kind in FOLD_KINDS for _ in range(40)]
    rng.shuffle(cases)
    write(out, "fold_vectors.txt", "# generated by {}, one episode per line: member_mask child_mask root "
          "operand0..operand63 partial0..partial3 expected", fold_lines(rng, cases))

    # bfloat16 and binary16 episodes of every kind, and the episodes without an add in every format
    rng = random.Random(0xF01E)
    cases = [(fmt, fold_episode(rng, kind, fmt))
             for fmt in (fold.BF16, fold.F16) for kind in FOLD_KINDS for _ in range(20)]
    cases += [(fmt, fold_episode(rng, kind, fmt))
              for fmt in (fold.F32, fold.BF16, fold.F16) for kind in PASS_KINDS for _ in range(20)]
    rng.shuffle(cases)
    write(out, "fold_format_vectors.txt", "# generated by {}, one episode per line: member_mask child_mask root "
          "operand0..operand63 partial0..partial3 expected format, a bf16 or f16 value in bits 15:0",
          fold_lines(rng, cases, "format"))


# FADD operands of the top-level tests


def fadd_operand(rng, kind):
    if kind == "normal":
        return rng.getrandbits(1) << 31 | rng.randrange(1, 0xFF) << 23 | rng.getrandbits(23)
    if kind == "near":
        # similar magnitudes, so that order changes the rounding
        return rng.getrandbits(1) << 31 | rng.randrange(120, 134) << 23 | rng.getrandbits(23)
    if kind == "subnormal":
        return rng.getrandbits(1) << 31 | rng.randrange(1, 1 << 23)
    return rng.choice([POS_ZERO, NEG_ZERO, POS_INF, NEG_INF, 0x7F800001, 0xFFC00001, MAX_FINITE,
                       MAX_FINITE | SIGN])


def fadd_operands(rng, mask, kinds):
    return [fadd_operand(rng, rng.choice(kinds)) if mask >> i & 1 else 0 for i in range(NUM_MEMBERS)]


def special_operands(mask, values):
    """Operands of the members of mask, taken from values in slot order."""
    operands = [0] * NUM_MEMBERS
    for slot, v in zip([i for i in range(NUM_MEMBERS) if mask >> i & 1], values):
        operands[slot] = v
    return operands


# one hub with child partials


def fadd_episodes(out):
    rng = random.Random(0xFADD)
    episodes = []
    for a, b in ((POS_INF, NEG_INF), (0, NEG_ZERO), (NEG_ZERO, NEG_ZERO), (NEG_ZERO, 0)):
        operands = [a, b] + [0] * (NUM_MEMBERS - 2)
        episodes.append((0b11, operands, 0, [0] * NUM_CHILDREN))
    episodes.append((1 << (NUM_MEMBERS - 1), [0] * (NUM_MEMBERS - 1) + [POS_INF], 0b0010, [0, NEG_INF, 0, 0]))
    for _ in range(100):
        mask = rng.getrandbits(NUM_MEMBERS) if rng.random() < 0.7 else rng.getrandbits(NUM_MEMBERS) & rng.getrandbits(NUM_MEMBERS)
        mask = mask or 1
        kinds = rng.choice([["normal"], ["near"], ["near", "subnormal"], ["normal", "special"]])
        children = rng.getrandbits(NUM_CHILDREN) if rng.random() < 0.5 else 0
        operands = fadd_operands(rng, mask, kinds)
        partials = [fadd_operand(rng, rng.choice(kinds)) if children >> p & 1 else 0 for p in range(NUM_CHILDREN)]
        episodes.append((mask, operands, children, partials))
    lines = [f"{mask:016x} {children:x} {fold.fold(mask, operands, children, partials):08x} "
             f"{hexwords(operands)} {hexwords(partials)}" for mask, operands, children, partials in episodes]
    write(out, "fadd_episodes.txt", "# generated by {} (seed 0xfadd); do not edit\n"
          "# member_mask child_mask expected operand[0..63] partial[0..3], hex, absent entries 0", lines)


# the 21-hub tree, every hub in the group: root 0, mid hubs 1 to 4, leaf 5 + 4k + p on port p of mid hub 1 + k

FIRST_LEAF = 5


def hub21_children(h):
    if h == 0:
        return [1, 2, 3, 4]
    return [FIRST_LEAF + 4 * (h - 1) + p for p in range(4)] if h < FIRST_LEAF else []


def hub21_masks(rng, kind):
    masks = [0] * 21
    for h in range(FIRST_LEAF, 21):
        if kind == "single":
            masks[h] = 1 << rng.randrange(NUM_MEMBERS)
        elif (kind == "burst" and h == 9) or kind == "full":
            masks[h] = ALL_MEMBERS
        else:
            for m in rng.sample(range(NUM_MEMBERS), rng.randint(1, 4)):
                masks[h] |= 1 << m
    return masks


def fadd_tree_episodes(out):
    rng = random.Random(0x7AEE)
    lines = []
    # every leaf full: 1,024 members, without specials so that the sum is not almost always a NaN
    weights = {"full": [9, 0, 1, 0]}
    for kind, count in (("random", 40), ("single", 8), ("burst", 8), ("full", 8)):
        masks = hub21_masks(rng, kind)
        lines.append(f"group {kind} {count}")
        lines += [f"{h} {masks[h]:016x}" for h in range(21)]
        for _ in range(count):
            mix = weights.get(kind, [6, 2, 1, 1])
            operands = [[fadd_operand(rng, rng.choices(["near", "normal", "subnormal", "special"], mix)[0])
                         if masks[h] >> m & 1 else 0 for m in range(NUM_MEMBERS)] for h in range(21)]
            values = [0] * 21
            for h in reversed(range(21)):
                kids = hub21_children(h)
                partials = [values[c] for c in kids] + [0] * (NUM_CHILDREN - len(kids))
                values[h] = fold.fold(masks[h], operands[h], (1 << len(kids)) - 1, partials)
            for h in range(21):
                present = [m for m in range(NUM_MEMBERS) if masks[h] >> m & 1]
                lines.append(" ".join([str(h), f"{values[h]:08x}", str(len(present))]
                                      + [f"{m} {operands[h][m]:08x}" for m in present]))
    write(out, "fadd_tree_episodes.txt", "# generated by {} (seed 0x7aee); do not edit\n"
          "# group <kind> <episodes>, then per hub: <hub> <member_mask>\n"
          "# each episode: per hub <hub> <expected> <count> then <member> <operand> pairs, hex", lines)


# named cases: one-hub lines and tree groups of the five-hub and 21-hub benches, as wired there,
# child port p of hub h leading to TREES[tree][h][p]

TREES = {
    "hub5": {0: {0: 1, 1: 2, 2: 3}, 1: {0: 4}},
    "hub21": {0: {p: 1 + p for p in range(4)},
              **{mid: {p: 5 + 4 * (mid - 1) + p for p in range(4)} for mid in range(1, 5)}},
}
TREE_HUBS = {"hub5": 5, "hub21": 21}
CASE_KINDS = [["near"], ["near", "subnormal"], ["normal"], ["normal", "special"]]
TREE_KINDS = [["near"], ["near", "subnormal"], ["normal", "special"]]


def hub1_line(name, mask, operands):
    return f"{name} {mask:016x} {fold.local_sum(mask, operands):08x} {hexwords(operands)}"


def tree_hubs_in(tree, hubs, h):
    return {p: child for p, child in TREES[tree].get(h, {}).items() if child in hubs}


def random_tree(rng, tree):
    hubs = {0}
    for h in range(1, TREE_HUBS[tree]):
        parent = next(p for p, children in TREES[tree].items() if h in children.values())
        if parent in hubs and rng.random() < 0.7:
            hubs.add(h)
    masks = {}
    for h in hubs:
        mask = 0
        if not tree_hubs_in(tree, hubs, h) or rng.random() < 0.7:
            for _ in range(rng.randint(1, 6)):
                mask |= 1 << rng.randrange(NUM_MEMBERS)
        masks[h] = mask
    return hubs, masks


def tree_config(tree, name, hubs, masks, episodes, fmt=fold.F32):
    """episodes: list of {hub: operands}"""
    order = sorted(hubs)
    # the FP32 files have no format field
    label = f"{tree} {name}" if fmt == fold.F32 else f"{tree} {name} {fmt}"
    digits = 8 if fmt == fold.F32 else 4
    lines = [f"config {label} {len(order)} {len(episodes)}"]
    lines += [f"hub {h} {masks[h]:016x} {sum(1 << p for p in tree_hubs_in(tree, hubs, h)):x}" for h in order]
    for operands in episodes:
        values = {}

        def visit(h):
            partials = [0] * NUM_CHILDREN
            for p, child in sorted(tree_hubs_in(tree, hubs, h).items()):
                visit(child)
                partials[p] = values[child]
            present = sum(1 << p for p in tree_hubs_in(tree, hubs, h))
            values[h] = fold.fold(masks[h], operands[h], present, partials, fmt)

        visit(0)
        lines.append("episode")
        lines += [f"value {h} {values[h]:0{digits}x} {hexwords(operands[h], digits)}" for h in order]
    return lines


def cases_hub1(rng):
    lines = []

    # +inf with -inf, +0 with -0, -0 with -0, and a lone NaN
    for a, b in ((POS_INF, NEG_INF), (POS_ZERO, NEG_ZERO), (NEG_ZERO, NEG_ZERO), (NEG_INF, POS_INF)):
        for low, high in ((0, 1), (5, 40), (62, 63)):
            operands = [0] * NUM_MEMBERS
            operands[low], operands[high] = a, b
            lines.append(hub1_line("inf_zero", 1 << low | 1 << high, operands))
    operands = [0] * NUM_MEMBERS
    operands[17] = 0x7F800001
    lines.append(hub1_line("inf_zero", 1 << 17, operands))
    operands = [POS_INF if i % 2 else NEG_ZERO for i in range(NUM_MEMBERS - 1)] + [NEG_INF]
    lines.append(hub1_line("inf_zero", ALL_MEMBERS, operands))

    # a pending member's group, and a second group of the same members
    for _ in range(6):
        mask = rng.getrandbits(NUM_MEMBERS) | 0b11
        lines.append(hub1_line("busy", mask, fadd_operands(rng, mask, rng.choice(CASE_KINDS))))

    # FADD traffic of four groups over disjoint members 32 to 63, each group keeping its mask
    for _ in range(16):
        for group in range(4):
            mask = 0xFF << (32 + 8 * group)
            lines.append(hub1_line(f"traffic{group}", mask, fadd_operands(rng, mask, ["near"])))

    # the group that completes after an aborted burst, and the group that the aborted members enter at once
    for _ in range(8):
        lines.append(hub1_line("chain_burst", ALL_MEMBERS, fadd_operands(rng, ALL_MEMBERS, ["near"])))
        lines.append(hub1_line("chain_next", ALL_MEMBERS, fadd_operands(rng, ALL_MEMBERS, ["near"])))

    # the episode that completes after the epoch has wrapped, in several masks
    for mask in (ALL_MEMBERS, 0xFF, 0xF0F0_F0F0_F0F0_F0F0, 0x8000_0000_0000_0003):
        lines.append(hub1_line("wrap", mask, fadd_operands(rng, mask, ["near", "subnormal"])))

    # members 0 to 7, for arrival orders that leave partials of several levels in one row
    for _ in range(4):
        lines.append(hub1_line("levels", 0xFF, fadd_operands(rng, 0xFF, ["near"])))

    # 32 groups of one hub open at once, each with one member counted and one to come
    for group in range(NUM_MEMBERS // 2):
        mask = 1 << group | 1 << (group + NUM_MEMBERS // 2)
        lines.append(hub1_line("open32", mask, fadd_operands(rng, mask, rng.choice(CASE_KINDS))))
    return lines


def cases_tree(rng):
    lines = []
    for tree, count in (("hub5", 6), ("hub21", 4)):
        for index in range(count):
            hubs, masks = random_tree(rng, tree)
            episodes = []
            for _ in range(4):
                kinds = rng.choice(TREE_KINDS)
                episodes.append({h: fadd_operands(rng, masks[h], kinds) for h in hubs})
            lines += tree_config(tree, f"random{index}", hubs, masks, episodes)

    # +inf and -inf, and +0 and -0, meeting as child partials at the root and at the mid hub
    masks = {0: 1 << 9, 1: 0, 2: 1 << 3, 3: 1 << 60, 4: 1 << 20 | 1 << 21}
    episodes = []
    for values in (
        ((NEG_ZERO,), (), (POS_INF,), (NEG_INF,), (NEG_ZERO, NEG_ZERO)),
        ((NEG_ZERO,), (), (POS_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((NEG_ZERO,), (), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((POS_INF,), (), (POS_ZERO,), (NEG_ZERO,), (NEG_INF, NEG_ZERO)),
        ((NEG_ZERO,), (), (POS_INF,), (POS_ZERO,), (NEG_INF, NEG_INF)),
        ((POS_ZERO,), (), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, POS_ZERO)),
    ):
        episodes.append({h: special_operands(masks[h], values[h]) for h in range(5)})
    lines += tree_config("hub5", "inf_zero", set(range(5)), masks, episodes)

    # every group of the five-hub tree: one member at a hub below the root, one member at the root
    for group in range(NUM_GROUPS):
        leaf = 1 + group // NUM_MEMBERS
        hubs = {0, leaf} if leaf < 4 else {0, 1, 4}
        masks = dict.fromkeys(hubs, 0)
        masks[leaf] = 1 << (group % NUM_MEMBERS)
        masks[0] = 1 << (group % 8)
        operands = {h: fadd_operands(rng, masks[h], rng.choice(TREE_KINDS)) for h in hubs}
        lines += tree_config("hub5", f"all{group}", hubs, masks, [operands])

    # an abort during the fold at the mid hub and at the root, then episodes that must be exact
    masks = {0: ALL_MEMBERS, 1: ALL_MEMBERS, 4: 0b1111}
    episodes = [{h: fadd_operands(rng, masks[h], ["near"]) for h in masks} for _ in range(4)]
    lines += tree_config("hub5", "fold_abort", set(masks), masks, episodes)

    # the root-only group that the root members enter at once after the abort
    episodes = [{0: fadd_operands(rng, ALL_MEMBERS, ["near"])} for _ in range(4)]
    lines += tree_config("hub5", "fold_next", {0}, {0: ALL_MEMBERS}, episodes)
    return lines


def audit_hub1(rng):
    lines = []

    # every group, one opener among 56 members and one completer among the eight above them
    for group in range(NUM_GROUPS):
        opener = group % 56
        mask = 1 << opener | 1 << (56 + opener % 8)
        lines.append(hub1_line("all256", mask, fadd_operands(rng, mask, rng.choice(TREE_KINDS))))

    # busy arrivals queued right behind a member's own arrival
    for _ in range(8):
        mask = rng.getrandbits(NUM_MEMBERS) | 0b11
        lines.append(hub1_line("busy_queued", mask, fadd_operands(rng, mask, rng.choice(TREE_KINDS))))

    # members 0 to 7 in the orders of the level check, arriving in consecutive cycles
    for _ in range(8):
        lines.append(hub1_line("levels_burst", 0xFF, fadd_operands(rng, 0xFF, ["near"])))

    # the episode after a quiesce of an aborted group
    for mask in (0xFF, ALL_MEMBERS):
        lines.append(hub1_line("after_quiesce", mask, fadd_operands(rng, mask, ["near", "subnormal"])))
    return lines


def audit_tree(rng):
    lines = []

    # infinities and zeros meeting a local sum at the mid hub and at the root
    masks = {0: 1 << 9, 1: 1 << 12, 2: 1 << 3, 3: 1 << 60, 4: 1 << 20 | 1 << 21}
    episodes = []
    for values in (
        ((NEG_ZERO,), (NEG_INF,), (NEG_ZERO,), (NEG_ZERO,), (POS_INF, NEG_ZERO)),
        ((NEG_ZERO,), (POS_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((NEG_INF,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (POS_INF, NEG_ZERO)),
        ((POS_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((NEG_ZERO,), (POS_INF,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_INF)),
        ((NEG_INF,), (NEG_ZERO,), (POS_INF,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((POS_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((POS_INF,), (NEG_ZERO,), (NEG_ZERO,), (NEG_INF,), (NEG_ZERO, NEG_ZERO)),
        ((POS_ZERO,), (POS_ZERO,), (NEG_ZERO,), (POS_ZERO,), (POS_ZERO, NEG_ZERO)),
    ):
        episodes.append({h: special_operands(masks[h], values[h]) for h in range(5)})
    lines += tree_config("hub5", "inf_zero_local", set(range(5)), masks, episodes)

    # a full mid hub with its leaf, for aborts during its own fold, and the group its members enter next
    for name, masks in (("mid_abort", {0: 0b11, 1: ALL_MEMBERS, 4: 0b1111}), ("mid_next", {0: 0, 1: ALL_MEMBERS})):
        episodes = [{h: fadd_operands(rng, masks[h], ["near"]) for h in masks} for _ in range(6)]
        lines += tree_config("hub5", name, set(masks), masks, episodes)
    return lines


def named_cases(out, seed, hub1_file, hub1_cases, tree_file, tree_cases):
    rng = random.Random(seed)
    hub1_lines = hub1_cases(rng)
    tree_lines = tree_cases(rng)
    header = f"# generated by {{}} (seed {seed:#x}); do not edit\n"
    write(out, hub1_file, header + "# name member_mask expected operand[0..63], hex, absent members 0", hub1_lines)
    write(out, tree_file, header + "# config bench name hubs episodes / hub h member_mask child_mask / episode / "
          "value h expected operand[0..63], hex", tree_lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases",
                        help="folder for the generated files")
    out = parser.parse_args().out
    out.mkdir(parents=True, exist_ok=True)
    alu_vectors(out)
    fold_vectors(out)
    fadd_episodes(out)
    fadd_tree_episodes(out)
    named_cases(out, 0xB0DD, "fadd_hub1_cases.txt", cases_hub1, "fadd_tree_cases.txt", cases_tree)
    named_cases(out, 0xA0D1, "fadd_audit_hub1.txt", audit_hub1, "fadd_audit_tree.txt", audit_tree)


if __name__ == "__main__":
    main()
