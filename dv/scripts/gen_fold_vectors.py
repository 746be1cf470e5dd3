#!/usr/bin/env python3
"""Write the FADD episode vectors for the fold sequencer unit testbench.

Each line is one episode: member mask, child mask, root flag, the 64 member
operands, the four child partials and the expected hub value. The expected
value follows the FADD order literally: a balanced pairwise tree over member
slots 0 to 63 in which an absent member adds -0, then
((L + C0) + (C1 + C2)) + C3 with -0 for an absent child. Every addition is
softfloatpy's f32_add with round to nearest even, and a NaN result is written
as the canonical quiet NaN. Operands of absent members and partials of absent
children are random values that must not reach the result.
"""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fp32_fold as fold  # noqa: E402

SEED = 0xF01D
NUM_MEMBERS = 64
NUM_CHILDREN = 4
QNAN = 0x7FC00000
SIGN = 0x80000000
NEG_ZERO = 0x80000000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
EXP_MASK = 0x7F800000
FRAC_MASK = 0x007FFFFF
MAX_FINITE = 0x7F7FFFFF

FILE = "fold_vectors.txt"
SCRIPT = "dv/scripts/gen_fold_vectors.py"
CASES_PER_KIND = 40


def expected(mask, children, operands, partials):
    return fold.fold(mask, operands, children, partials)


def random_normal(rng, low=1, high=254):
    exp = rng.randint(low, high)
    return (SIGN if rng.random() < 0.5 else 0) | (exp << 23) | rng.getrandbits(23)


def random_subnormal(rng):
    return (SIGN if rng.random() < 0.5 else 0) | rng.randint(1, FRAC_MASK)


def random_nan(rng):
    payload = rng.randint(1, FRAC_MASK)
    return (SIGN if rng.random() < 0.5 else 0) | EXP_MASK | payload


def mixed(rng):
    pick = rng.random()
    if pick < 0.7:
        return random_normal(rng, 100, 154)
    if pick < 0.85:
        return random_subnormal(rng)
    return rng.choice([0, SIGN, MAX_FINITE, MAX_FINITE | SIGN, random_normal(rng)])


def random_mask(rng, shape):
    if shape == "full":
        return (1 << NUM_MEMBERS) - 1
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


def members(mask):
    return [m for m in range(NUM_MEMBERS) if mask >> m & 1]


def episode(rng, kind):
    shape = rng.choice(["full", "single", "range", "dense", "half", "sparse", "sparse"])
    children = rng.randrange(1 << NUM_CHILDREN) if rng.random() < 0.6 else 0
    if kind == "children_only":
        shape = "empty"
        children = rng.randrange(1, 1 << NUM_CHILDREN)
    if kind == "full_no_children":
        shape = "full"
        children = 0
    if kind == "full_all_children":
        shape = "full"
        children = (1 << NUM_CHILDREN) - 1
    if kind == "single":
        shape = "single"
    if kind in ("small", "quad", "block8"):
        shape = kind
    if kind in ("quad", "block8"):
        children = 0
    mask = random_mask(rng, shape)

    operands = [rng.getrandbits(32) for _ in range(NUM_MEMBERS)]
    partials = [rng.getrandbits(32) for _ in range(NUM_CHILDREN)]
    present = members(mask)
    inputs = [("m", m) for m in present] + [("c", i) for i in range(NUM_CHILDREN)
                                              if children >> i & 1]

    def put(source, value):
        if source[0] == "m":
            operands[source[1]] = value
        else:
            partials[source[1]] = value

    for source in inputs:
        if kind == "subnormal":
            put(source, random_subnormal(rng) if rng.random() < 0.8 else mixed(rng))
        elif kind == "zeros":
            put(source, rng.choice([0, SIGN, SIGN]))
        elif kind == "neg_zeros":
            put(source, SIGN)
        elif kind == "nan":
            put(source, random_nan(rng) if rng.random() < 0.1 else mixed(rng))
        else:
            put(source, mixed(rng))

    if kind == "inf" and inputs:
        put(rng.choice(inputs), POS_INF)
        put(rng.choice(inputs), NEG_INF)
    if kind == "cancel" and len(inputs) >= 2:
        # opposite pairs, so sums collapse to zero or to the small remainders
        rng.shuffle(inputs)
        for first, second in zip(inputs[0::2], inputs[1::2]):
            value = random_normal(rng, 120, 140)
            put(first, value)
            put(second, value ^ SIGN if rng.random() < 0.7 else (value ^ SIGN) + 1)
    if kind == "large" and inputs:
        for source in inputs:
            put(source, random_normal(rng, 250, 254))

    return mask, children, operands, partials


KINDS = ["random", "subnormal", "zeros", "neg_zeros", "nan", "inf", "cancel", "large",
         "single", "full_no_children", "full_all_children", "children_only", "small", "quad",
         "block8"]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output directory")
    args = parser.parse_args()

    rng = random.Random(SEED)
    cases = [episode(rng, kind) for kind in KINDS for _ in range(CASES_PER_KIND)]
    rng.shuffle(cases)

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    lines = [f"# generated by {SCRIPT}, one episode per line: member_mask child_mask root "
             f"operand0..operand63 partial0..partial3 expected"]
    for mask, children, operands, partials in cases:
        root = rng.randrange(2)
        words = [f"{mask:016x}", f"{children:x}", f"{root}"]
        words += [f"{x:08x}" for x in operands] + [f"{x:08x}" for x in partials]
        words.append(f"{expected(mask, children, operands, partials):08x}")
        lines.append(" ".join(words))
    (out / FILE).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
