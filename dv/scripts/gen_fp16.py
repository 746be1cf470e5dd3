#!/usr/bin/env python3
"""Writes the bfloat16 and binary16 test inputs of dv/tests/cases.

half_hub1_cases.txt holds named one-hub BADD and HADD episodes, half_tree_cases.txt
the group configurations of the five-hub and 21-hub benches with the sum of every
hub, half_far_cases.txt the episodes of one non-root hub whose children are far
ends driven by the testbench, and badd_tree_episodes.txt and hadd_tree_episodes.txt
the 21-hub latency episodes in the layout of fadd_tree_episodes.txt. Every sum is
taken in the fixed fold order of fp32_fold.py. Each file has its own seed.

The edge cases place two operands so that one add decides the episode, and the
add is checked here against exact arithmetic to overflow, to round a tie or to
give a subnormal, as the case says.
"""

import argparse
import pathlib
import random
import sys
from fractions import Fraction

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fp32_fold as fold  # noqa: E402
from gen_fp32 import hub21_children, hub21_masks, random_tree, tree_config  # noqa: E402
import softfloatpy as sf  # noqa: E402

SCRIPT = "dv/scripts/gen_fp16.py"
NUM_MEMBERS = fold.NUM_MEMBERS
NUM_CHILDREN = fold.NUM_CHILDREN
ALL_MEMBERS = (1 << NUM_MEMBERS) - 1
SIGN = 0x8000
POS_ZERO = 0x0000
NEG_ZERO = 0x8000

# per format: exponent bits, fraction bits, +inf, largest finite, NaNs that are not canonical
FORMATS = {
    fold.BF16: (8, 7, 0x7F80, 0x7F7F, [0x7F81, 0xFFC1, 0x7FFF, 0xFFA5]),
    fold.F16: (5, 10, 0x7C00, 0x7BFF, [0x7C01, 0xFE01, 0x7FFF, 0xFD55]),
}


def write(out, name, header, lines):
    (out / name).write_text("".join(text + "\n" for text in [header.format(SCRIPT)] + lines))


def hexwords(values):
    return " ".join(f"{x:04x}" for x in values)


def pos_inf(fmt):
    return FORMATS[fmt][2]


def neg_inf(fmt):
    return FORMATS[fmt][2] | SIGN


def nans(fmt):
    return FORMATS[fmt][4]


def pattern(fmt, exponent, fraction=0, negative=False):
    return (SIGN if negative else 0) | exponent << FORMATS[fmt][1] | fraction


# exact values, which confirm the event of each edge case


def exact(x, fmt):
    """Exact value of a pattern that is not a NaN, with infinity as the power of two past the largest finite."""
    exp_bits, frac_bits, inf, _, _ = FORMATS[fmt]
    bias = (1 << (exp_bits - 1)) - 1
    if x & ~SIGN == inf:
        v = Fraction(2) ** (bias + 1)
    else:
        exp = x >> frac_bits & ((1 << exp_bits) - 1)
        mant = x & ((1 << frac_bits) - 1) | (1 << frac_bits if exp else 0)
        v = Fraction(mant) * Fraction(2) ** (max(exp, 1) - bias - frac_bits)
    return -v if x & SIGN else v


def neighbour(x, upward):
    """The next pattern above (upward) or below x, infinity included."""
    if x & ~SIGN == 0:
        return 0x0001 if upward else SIGN | 0x0001
    return x + 1 if bool(x & SIGN) != upward else x - 1


def add_events(a, b, fmt):
    """What the one rounding of a + b does, for a and b finite: overflow, subnormal, inexact and tie."""
    frac_bits, inf = FORMATS[fmt][1], FORMATS[fmt][2]
    total = exact(a, fmt) + exact(b, fmt)
    s = fold.add(a, b, fmt)
    events = set()
    if s & ~SIGN == inf:
        events.add("overflow")
    elif 0 < s & ~SIGN < 1 << frac_bits:
        events.add("subnormal")
    rounded = exact(s, fmt)
    if rounded != total:
        events.add("inexact")
        other = exact(neighbour(s, total > rounded), fmt)
        if 2 * abs(total - rounded) == abs(other - rounded):
            events.add("tie")
    return events


# operands


def operand(rng, fmt, kind):
    exp_bits, frac_bits, inf, top, _ = FORMATS[fmt]
    bias = (1 << (exp_bits - 1)) - 1
    exp_max = (1 << exp_bits) - 2
    sign = rng.getrandbits(1) << 15
    if kind == "normal":
        return sign | rng.randint(1, exp_max) << frac_bits | rng.getrandbits(frac_bits)
    if kind == "near":
        # similar magnitudes, so that order changes the rounding
        return sign | rng.randint(bias - 3, bias + 3) << frac_bits | rng.getrandbits(frac_bits)
    if kind == "large":
        # the top two binades, so that sums overflow
        return sign | rng.randint(exp_max - 1, exp_max) << frac_bits | rng.getrandbits(frac_bits)
    if kind == "subnormal":
        return sign | rng.randint(1, (1 << frac_bits) - 1)
    return rng.choice([POS_ZERO, NEG_ZERO, inf, inf | SIGN, top, top | SIGN] + nans(fmt)[:2])


def operands(rng, fmt, mask, kinds, weights=None):
    return [operand(rng, fmt, rng.choices(kinds, weights)[0]) if mask >> i & 1 else 0
            for i in range(NUM_MEMBERS)]


def special_operands(mask, values):
    """Operands of the members of mask, taken from values in slot order."""
    result = [0] * NUM_MEMBERS
    for slot, v in zip([i for i in range(NUM_MEMBERS) if mask >> i & 1], values):
        result[slot] = v
    return result


def random_mask(rng):
    shape = rng.choice(["full", "dense", "half", "sparse", "sparse", "single", "range"])
    if shape == "full":
        return ALL_MEMBERS
    if shape == "single":
        return 1 << rng.randrange(NUM_MEMBERS)
    if shape == "range":
        low = rng.randrange(NUM_MEMBERS)
        high = rng.randrange(low, NUM_MEMBERS)
        return ((1 << (high - low + 1)) - 1) << low
    density = {"dense": 0.8, "half": 0.5, "sparse": 0.1}[shape]
    mask = 0
    while mask == 0:
        mask = sum(1 << m for m in range(NUM_MEMBERS) if rng.random() < density)
    return mask


KINDS = [["near"], ["near", "subnormal"], ["normal"], ["normal", "special"], ["near", "large"]]


# maxima, from softfloatpy's comparisons


def as_float(x, fmt):
    if fmt == fold.F16:
        return sf.Float16.from_bytes(x.to_bytes(2, "big"))
    return sf.bf16_to_f32(sf.BFloat16.from_bytes(x.to_bytes(2, "big")))


def less(a, b, fmt):
    if fmt == fold.F16:
        return sf.f16_lt_quiet(as_float(a, fmt), as_float(b, fmt))
    return sf.f32_lt_quiet(as_float(a, fmt), as_float(b, fmt))


def maximum(values, fmt):
    if any(fold.is_nan(v, fmt) for v in values):
        return fold.FORMATS[fmt][0]
    top = values[0]
    for v in values[1:]:
        # +0 and -0 compare equal, and +0 is the larger
        if less(top, v, fmt) or (not less(v, top, fmt) and v == POS_ZERO):
            top = v
    return top


# edge cases: one add decides the episode


def edge_pairs(fmt):
    """(events the add must show, events it must not show, a, b) for the edges of one format"""
    exp_bits, frac_bits, _, top, _ = FORMATS[fmt]
    bias = (1 << (exp_bits - 1)) - 1
    high = (1 << exp_bits) - 2
    ones = (1 << frac_bits) - 1
    one = pattern(fmt, bias)
    half_ulp = pattern(fmt, bias - frac_bits - 1)
    top_half_ulp = pattern(fmt, high - frac_bits - 1)
    shift = frac_bits - 7
    return [
        # overflow, and a tie at the largest finite value, whose odd fraction rounds up to infinity
        ({"overflow"}, set(), top, top),
        ({"overflow"}, set(), pattern(fmt, high, 0, True), pattern(fmt, high, 1, True)),
        ({"overflow", "tie"}, set(), top, top_half_ulp),
        ({"overflow", "tie"}, set(), top_half_ulp | SIGN, top | SIGN),
        ({"inexact"}, {"overflow"}, top, top_half_ulp - 1),
        ({"inexact"}, {"overflow"}, (top_half_ulp - 1) | SIGN, top | SIGN),
        # subnormal results of normal and subnormal operands
        ({"subnormal"}, set(), pattern(fmt, 1, 1), pattern(fmt, 1, 0, True)),
        ({"subnormal"}, set(), pattern(fmt, 1, 3), pattern(fmt, 0, ones, True)),
        ({"subnormal"}, set(), pattern(fmt, 0, 0x25), pattern(fmt, 0, 0x13)),
        ({"subnormal"}, set(), pattern(fmt, 0, 0x31, True), pattern(fmt, 0, 0x11)),
        ({"subnormal"}, set(), pattern(fmt, 2, 0, True), pattern(fmt, 1, ones)),
        (set(), {"subnormal", "inexact"}, pattern(fmt, 0, ones), pattern(fmt, 0, 1)),
        (set(), {"subnormal", "inexact"}, pattern(fmt, 0, 7), pattern(fmt, 0, 7, True)),
        # ties to even: down, up, up with a carry into the exponent, across a binade below 1, with a
        # subnormal operand, and in a sum of equal exponents
        ({"tie"}, set(), one, half_ulp),
        ({"tie"}, set(), pattern(fmt, bias, 1), half_ulp),
        ({"tie"}, set(), pattern(fmt, bias, ones), half_ulp),
        ({"tie"}, set(), one | SIGN, pattern(fmt, bias - frac_bits - 2)),
        ({"tie"}, set(), pattern(fmt, 2), pattern(fmt, 0, 1)),
        ({"tie"}, set(), pattern(fmt, 2, 1, True), pattern(fmt, 0, 1, True)),
        ({"tie"}, set(), pattern(fmt, bias + 3, 0x34 << shift), pattern(fmt, bias + 3, 0x22 << shift | 1)),
    ]


def edge_add(fmt, required, forbidden, a, b):
    """a + b, after checking that the add shows the events of its edge case"""
    events = add_events(a, b, fmt)
    if not required <= events or events & forbidden:
        raise SystemExit(f"edge case {fmt} {a:04x} + {b:04x} shows {sorted(events)}")
    return fold.add(a, b, fmt)


# member slots of the two operands, meeting at the first, a middle and the last level
EDGE_SLOTS = [(0, 1), (5, 40), (62, 63), (22, 23), (31, 32)]


def edge_hub1(fmt):
    lines = []
    for index, (required, forbidden, a, b) in enumerate(edge_pairs(fmt)):
        low, high = EDGE_SLOTS[index % len(EDGE_SLOTS)]
        values = [0] * NUM_MEMBERS
        values[low], values[high] = a, b
        line = hub1_line("edge", fmt, 1 << low | 1 << high, values)
        assert int(line.split()[3], 16) == edge_add(fmt, required, forbidden, a, b)
        lines.append(line)

    # overflow only in the last add of 64 members, in either sign, and after the first level, where the
    # fixed order gives infinity for a sum whose exact value is finite, or a NaN from both infinities
    exp_bits, _, inf, top, _ = FORMATS[fmt]
    large = pattern(fmt, (1 << exp_bits) - 2 - 5)
    for values, result in (([large] * NUM_MEMBERS, inf), ([large | SIGN] * NUM_MEMBERS, inf | SIGN),
                           ([top, top, top | SIGN] + [0] * (NUM_MEMBERS - 3), inf),
                           ([top, top, top | SIGN, top | SIGN] + [0] * (NUM_MEMBERS - 4), fold.FORMATS[fmt][0])):
        mask = sum(1 << i for i in range(NUM_MEMBERS) if values[i])
        line = hub1_line("edge", fmt, mask, values)
        assert int(line.split()[3], 16) == result
        lines.append(line)
    return lines


# one hub


def hub1_line(name, fmt, mask, values):
    return f"{name} {fmt} {mask:016x} {fold.local_sum(mask, values, fmt=fmt):04x} {hexwords(values)}"


def max_line(name, fmt, mask, values):
    present = [values[i] for i in range(NUM_MEMBERS) if mask >> i & 1]
    return f"{name} {fmt} {mask:016x} {maximum(present, fmt):04x} {hexwords(values)}"


def cases_hub1(rng):
    lines = []
    for fmt in (fold.BF16, fold.F16):
        # random masks, three episodes each
        for index in range(8):
            mask = random_mask(rng)
            for _ in range(3):
                lines.append(hub1_line("random", fmt, mask, operands(rng, fmt, mask, KINDS[index % len(KINDS)])))

        # +inf with -inf and +0 with -0 in slots that meet at the first, a middle and the last level
        for a, b in ((pos_inf(fmt), neg_inf(fmt)), (POS_ZERO, NEG_ZERO), (NEG_ZERO, NEG_ZERO),
                     (NEG_ZERO, POS_ZERO), (neg_inf(fmt), pos_inf(fmt))):
            for low, high in ((0, 1), (5, 40), (62, 63)):
                values = [0] * NUM_MEMBERS
                values[low], values[high] = a, b
                lines.append(hub1_line("inf_zero", fmt, 1 << low | 1 << high, values))
                lines.append(max_line("max_inf_zero", fmt, 1 << low | 1 << high, values))
        values = [pos_inf(fmt) if i % 2 else NEG_ZERO for i in range(NUM_MEMBERS - 1)] + [neg_inf(fmt)]
        lines.append(hub1_line("inf_zero", fmt, ALL_MEMBERS, values))
        lines.append(max_line("max_inf_zero", fmt, ALL_MEMBERS, values))

        # a lone NaN that is not canonical, in several slots
        for slot, nan in zip((0, 17, 42, 63), nans(fmt)):
            values = [0] * NUM_MEMBERS
            values[slot] = nan
            lines.append(hub1_line("nan", fmt, 1 << slot, values))
            lines.append(max_line("max_nan", fmt, 1 << slot, values))

    # BADD on members 0 to 15 and HADD on members 16 to 31, episode after episode beside other groups
    for _ in range(8):
        lines.append(hub1_line("mixed", fold.BF16, 0xFFFF, operands(rng, fold.BF16, 0xFFFF, ["near", "subnormal"])))
        lines.append(hub1_line("mixed", fold.F16, 0xFFFF << 16,
                               operands(rng, fold.F16, 0xFFFF << 16, ["near", "subnormal"])))

    # BADD bursts of every member, each aborted, and the episode after each
    for _ in range(8):
        lines.append(hub1_line("fold_burst", fold.BF16, ALL_MEMBERS, operands(rng, fold.BF16, ALL_MEMBERS, ["near"])))
        lines.append(hub1_line("fold_next", fold.BF16, ALL_MEMBERS,
                               operands(rng, fold.BF16, ALL_MEMBERS, ["near", "subnormal"])))

    # the same for HADD, then the edges of both formats
    for _ in range(8):
        lines.append(hub1_line("fold_burst", fold.F16, ALL_MEMBERS, operands(rng, fold.F16, ALL_MEMBERS, ["near"])))
        lines.append(hub1_line("fold_next", fold.F16, ALL_MEMBERS,
                               operands(rng, fold.F16, ALL_MEMBERS, ["near", "subnormal"])))
    for fmt in (fold.BF16, fold.F16):
        lines += edge_hub1(fmt)
    return lines


# tree groups, on the wiring of gen_fp32.py


def cases_tree(rng):
    lines = []
    for fmt in (fold.BF16, fold.F16):
        for bench, count in (("hub5", 4), ("hub21", 3)):
            for index in range(count):
                hubs, masks = random_tree(rng, bench)
                episodes = []
                for _ in range(4):
                    kinds = rng.choice(KINDS)
                    episodes.append({h: operands(rng, fmt, masks[h], kinds) for h in hubs})
                lines += tree_config(bench, f"random{index}", hubs, masks, episodes, fmt)

        # a lone NaN at a leaf, passed up by hubs without members
        for name, masks in (("nan_leaf", {0: 0, 1: 1 << 21}), ("nan_chain", {0: 0, 1: 0, 4: 1 << 58})):
            leaf = max(masks)
            slot = masks[leaf].bit_length() - 1
            episodes = []
            for nan in nans(fmt):
                values = {h: [0] * NUM_MEMBERS for h in masks}
                values[leaf][slot] = nan
                episodes.append(values)
            lines += tree_config("hub5", name, set(masks), masks, episodes, fmt)

    # the HADD episodes of a group over hubs 0, 1 and 4 after an operator mismatch
    masks = {0: 0b11 << 10, 1: 0b101 << 30, 4: 0b111 << 50}
    episodes = [{h: operands(rng, fold.F16, masks[h], ["near", "subnormal"]) for h in masks} for _ in range(4)]
    lines += tree_config("hub5", "mismatch", set(masks), masks, episodes, fold.F16)

    # the HADD episodes of a group over the root and a full hub 1, after its FADD episode was aborted
    masks = {0: 0b1001, 1: ALL_MEMBERS}
    episodes = [{h: operands(rng, fold.F16, masks[h], ["near"]) for h in masks} for _ in range(8)]
    lines += tree_config("hub5", "rewrite", set(masks), masks, episodes, fold.F16)

    for fmt in (fold.BF16, fold.F16):
        lines += edge_tree(fmt)
    return lines


# The edges of the top tree in the five-hub bench, one member at every hub. The two operands meet in
# L + C0 or C1 + C2 at the root, in the root's join, or in L + C0 at hub 1, and every other member adds -0.
EDGE_TREE_MASKS = {0: 1 << 3, 1: 1 << 9, 2: 1 << 20, 3: 1 << 41, 4: 1 << 60}
EDGE_TREE_MEETS = [(0, 1), (2, 3), (0, 2), (1, 4)]


def edge_tree(fmt):
    pairs = [edge_pairs(fmt)[i] for i in (1, 2, 4, 6, 15)]
    hubs = set(EDGE_TREE_MASKS)
    episodes = []
    for index, (required, forbidden, a, b) in enumerate(pairs * len(EDGE_TREE_MEETS)):
        first, second = EDGE_TREE_MEETS[index // len(pairs)]
        values = {h: special_operands(EDGE_TREE_MASKS[h], [NEG_ZERO]) for h in hubs}
        values[first] = special_operands(EDGE_TREE_MASKS[first], [a])
        values[second] = special_operands(EDGE_TREE_MASKS[second], [b])
        episodes.append((values, edge_add(fmt, required, forbidden, a, b)))
    lines = tree_config("hub5", "edge", hubs, EDGE_TREE_MASKS, [values for values, _ in episodes], fmt)
    roots = [int(line.split()[2], 16) for line in lines if line.startswith("value 0 ")]
    assert roots == [result for _, result in episodes]
    return lines


# one non-root hub whose four children are far ends, with the partial that each child sends


def far_line(name, fmt, mask, child_mask, partials, values):
    total = fold.fold(mask, values, child_mask, partials, fmt)
    present = [values[i] for i in range(NUM_MEMBERS) if mask >> i & 1]
    present += [partials[p] for p in range(NUM_CHILDREN) if child_mask >> p & 1]
    return (f"{name} {fmt} {mask:016x} {child_mask:x} {total:04x} {maximum(present, fmt):04x} "
            f"{hexwords(partials)} {hexwords(values)}")


# The edges of the top tree ((L + C0) + (C1 + C2)) + C3 with every child present and one member at slot 12:
# the operands meet in L + C0, in C1 + C2, in the join and in the last add, and every other input is -0.
FAR_MEETS = [("member", 0), (1, 2), ("member", 1), ("member", 3)]
FAR_MEMBER = 12


def cases_far(rng):
    lines = []
    for fmt in (fold.BF16, fold.F16):
        for index in range(8):
            child_mask = rng.randint(1, (1 << NUM_CHILDREN) - 1)
            mask = 0
            if index % 4 != 3:
                for _ in range(rng.randint(1, 6)):
                    mask |= 1 << rng.randrange(NUM_MEMBERS)
            kinds = KINDS[index % len(KINDS)]
            partials = [operand(rng, fmt, rng.choice(kinds)) if child_mask >> p & 1 else 0
                        for p in range(NUM_CHILDREN)]
            lines.append(far_line("random", fmt, mask, child_mask, partials, operands(rng, fmt, mask, kinds)))

        # a NaN that is not canonical from one child alone, passed on without an add
        for port, nan in enumerate(nans(fmt)):
            partials = [nan if p == port else 0 for p in range(NUM_CHILDREN)]
            lines.append(far_line("nan", fmt, 0, 1 << port, partials, [0] * NUM_MEMBERS))

        for first, second in FAR_MEETS:
            for required, forbidden, a, b in [edge_pairs(fmt)[i] for i in (2, 4, 6, 16)]:
                inputs = {"member": NEG_ZERO, **{p: NEG_ZERO for p in range(NUM_CHILDREN)}}
                inputs[first], inputs[second] = a, b
                values = special_operands(1 << FAR_MEMBER, [inputs["member"]])
                partials = [inputs[p] for p in range(NUM_CHILDREN)]
                line = far_line("edge", fmt, 1 << FAR_MEMBER, (1 << NUM_CHILDREN) - 1, partials, values)
                assert int(line.split()[4], 16) == edge_add(fmt, required, forbidden, a, b)
                lines.append(line)
    return lines


# 21-hub latency episodes, on the tree of gen_fp32.py
def tree_episodes(out, name, seed, fmt):
    rng = random.Random(seed)
    lines = []
    # without specials at the full leaves, so that the sum is not almost always a NaN
    weights = {"full": [9, 0, 1, 0]}
    for kind, count in (("random", 40), ("single", 8), ("burst", 8), ("full", 8)):
        masks = hub21_masks(rng, kind)
        lines.append(f"group {kind} {count}")
        lines += [f"{h} {masks[h]:016x}" for h in range(21)]
        for _ in range(count):
            mix = weights.get(kind, [6, 2, 1, 1])
            values = [operands(rng, fmt, masks[h], ["near", "normal", "subnormal", "special"], mix) for h in range(21)]
            sums = [0] * 21
            for h in reversed(range(21)):
                kids = hub21_children(h)
                partials = [sums[c] for c in kids] + [0] * (NUM_CHILDREN - len(kids))
                sums[h] = fold.fold(masks[h], values[h], (1 << len(kids)) - 1, partials, fmt)
            for h in range(21):
                present = [m for m in range(NUM_MEMBERS) if masks[h] >> m & 1]
                lines.append(" ".join([str(h), f"{sums[h]:04x}", str(len(present))]
                                      + [f"{m} {values[h][m]:04x}" for m in present]))
    write(out, name, f"# generated by {{}} (seed {seed:#x}, {fmt}); do not edit\n"
          "# group <kind> <episodes>, then per hub: <hub> <member_mask>\n"
          "# each episode: per hub <hub> <expected> <count> then <member> <operand> pairs, hex", lines)


def named_cases(out, seed, name, cases, header):
    rng = random.Random(seed)
    write(out, name, f"# generated by {{}} (seed {seed:#x}); do not edit\n" + header, cases(rng))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases",
                        help="folder for the generated files")
    out = parser.parse_args().out
    out.mkdir(parents=True, exist_ok=True)
    named_cases(out, 0xB16F, "half_hub1_cases.txt", cases_hub1,
                "# name format member_mask expected operand[0..63], hex, absent members 0")
    named_cases(out, 0x7E16, "half_tree_cases.txt", cases_tree,
                "# config bench name format hubs episodes / hub h member_mask child_mask / episode / "
                "value h expected operand[0..63], hex")
    named_cases(out, 0xFA16, "half_far_cases.txt", cases_far,
                "# name format member_mask child_mask sum maximum partial[0..3] operand[0..63], hex, "
                "absent members and children 0")
    tree_episodes(out, "badd_tree_episodes.txt", 0xBADD, fold.BF16)
    tree_episodes(out, "hadd_tree_episodes.txt", 0x4ADD, fold.F16)


if __name__ == "__main__":
    main()
