#!/usr/bin/env python3
"""Writes the bfloat16 and binary16 test inputs of dv/tests/cases.

half_hub1_cases.txt holds named one-hub BADD and HADD episodes, half_tree_cases.txt
the group configurations of the five-hub and 21-hub benches with the sum of every
hub, and badd_tree_episodes.txt and hadd_tree_episodes.txt the 21-hub latency
episodes in the layout of fadd_tree_episodes.txt. Every sum is taken in the fixed
fold order of fp32_fold.py. Each file has its own seed.
"""

import argparse
import pathlib
import random
import sys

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
    tree_episodes(out, "badd_tree_episodes.txt", 0xBADD, fold.BF16)
    tree_episodes(out, "hadd_tree_episodes.txt", 0x4ADD, fold.F16)


if __name__ == "__main__":
    main()
