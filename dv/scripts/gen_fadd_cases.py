#!/usr/bin/env python3
"""Write the FP32 sum cases of the one-hub storage tests and the tree FADD tests.

fadd_hub1_cases.txt holds named one-hub episodes without children. Each line
is a case name, the member mask, the expected sum and the 64 member operands.

fadd_tree_cases.txt holds group configurations of the five-hub and 21-hub
benches. A config line names the bench, the case and the number of hubs and
episodes. It is followed by one hub line per hub of the group (member mask and
child mask) and, for every episode, one value line per hub of the group with
the hub's expected value (its ARRIVE operand, or the release at the root) and
its 64 member operands.

Every sum follows the fixed order through fp32_fold.py.
"""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fp32_fold as fold  # noqa: E402

SEED = 0xB0DD
POS_ZERO = 0x00000000
NEG_ZERO = 0x80000000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
NUM_MEMBERS = 64
NUM_CHILDREN = 4
NUM_GROUPS = 256
HUB1_FILE = "fadd_hub1_cases.txt"
TREE_FILE = "fadd_tree_cases.txt"
SCRIPT = "dv/scripts/gen_fadd_cases.py"

# children by port of every hub, as wired in tb_hub5.sv and tb_hub21.sv
TREES = {
    "hub5": {0: {0: 1, 1: 2, 2: 3}, 1: {0: 4}},
    "hub21": {
        0: {p: 1 + p for p in range(4)},
        **{mid: {p: 5 + 4 * (mid - 1) + p for p in range(4)} for mid in range(1, 5)},
    },
}
TREE_HUBS = {"hub5": 5, "hub21": 21}


def local_sum(mask, operands):
    return fold.local_sum(mask, operands)


def hub_value(local, partials):
    present = sum(1 << p for p, partial in enumerate(partials) if partial is not None)
    return fold.hub_value(local, present, [partial or 0 for partial in partials])


def random_operand(rng, kind):
    if kind == "normal":
        return rng.getrandbits(1) << 31 | rng.randrange(1, 0xFF) << 23 | rng.getrandbits(23)
    if kind == "near":
        # similar magnitudes, so that order changes the rounding
        return rng.getrandbits(1) << 31 | rng.randrange(120, 134) << 23 | rng.getrandbits(23)
    if kind == "subnormal":
        return rng.getrandbits(1) << 31 | rng.randrange(1, 1 << 23)
    return rng.choice([POS_ZERO, NEG_ZERO, POS_INF, NEG_INF, 0x7F800001, 0xFFC00001, 0x7F7FFFFF, 0xFF7FFFFF])


def random_operands(rng, mask, kinds):
    return [random_operand(rng, rng.choice(kinds)) if mask >> i & 1 else 0 for i in range(NUM_MEMBERS)]


def words(values):
    return " ".join(f"{x:08x}" for x in values)


# one hub


def hub1_line(name, mask, operands):
    return f"{name} {mask:016x} {local_sum(mask, operands):08x} {words(operands)}"


def hub1_cases(rng):
    lines = []
    kinds = [["near"], ["near", "subnormal"], ["normal"], ["normal", "special"]]

    # +inf with -inf, +0 with -0, -0 with -0, and a lone NaN
    for a, b in ((POS_INF, NEG_INF), (POS_ZERO, NEG_ZERO), (NEG_ZERO, NEG_ZERO), (NEG_INF, POS_INF)):
        for low, high in ((0, 1), (5, 40), (62, 63)):
            operands = [0] * NUM_MEMBERS
            operands[low], operands[high] = a, b
            lines.append(hub1_line("inf_zero", 1 << low | 1 << high, operands))
    operands = [0] * NUM_MEMBERS
    operands[17] = 0x7F800001
    lines.append(hub1_line("inf_zero", 1 << 17, operands))
    operands = [0] * NUM_MEMBERS
    for i in range(NUM_MEMBERS):
        operands[i] = POS_INF if i % 2 else NEG_ZERO
    operands[63] = NEG_INF
    lines.append(hub1_line("inf_zero", (1 << NUM_MEMBERS) - 1, operands))

    # a pending member's group, and a second group of the same members
    for _ in range(6):
        mask = rng.getrandbits(NUM_MEMBERS) | 0b11
        lines.append(hub1_line("busy", mask, random_operands(rng, mask, rng.choice(kinds))))

    # FADD traffic of four groups over disjoint members 32 to 63, each group keeping its mask
    masks = [0xFF << (32 + 8 * group) for group in range(4)]
    for episode in range(16):
        for group in range(4):
            lines.append(hub1_line(f"traffic{group}", masks[group], random_operands(rng, masks[group], ["near"])))

    # the group that completes after an aborted burst, and the group that the aborted members enter at once
    for _ in range(8):
        mask = (1 << NUM_MEMBERS) - 1
        lines.append(hub1_line("chain_burst", mask, random_operands(rng, mask, ["near"])))
        lines.append(hub1_line("chain_next", mask, random_operands(rng, mask, ["near"])))

    # the episode that completes after the epoch has wrapped, in several masks
    for mask in ((1 << NUM_MEMBERS) - 1, 0xFF, 0xF0F0_F0F0_F0F0_F0F0, 0x8000_0000_0000_0003):
        lines.append(hub1_line("wrap", mask, random_operands(rng, mask, ["near", "subnormal"])))

    # members 0 to 7, for arrival orders that leave partials of several levels in one row
    for _ in range(4):
        mask = 0xFF
        lines.append(hub1_line("levels", mask, random_operands(rng, mask, ["near"])))

    # 32 groups of one hub open at once, each with one member counted and one to come
    for group in range(NUM_MEMBERS // 2):
        mask = 1 << group | 1 << (group + NUM_MEMBERS // 2)
        lines.append(hub1_line("open32", mask, random_operands(rng, mask, rng.choice(kinds))))
    return lines


# trees


def subtree_hubs(tree, hubs):
    order = []

    def visit(h):
        for p in sorted(TREES[tree].get(h, {})):
            child = TREES[tree][h][p]
            if child in hubs:
                visit(child)
        order.append(h)

    visit(0)
    return order


def child_mask(tree, h, hubs):
    return sum(1 << p for p, child in TREES[tree].get(h, {}).items() if child in hubs)


def tree_episode(tree, hubs, masks, operands):
    """Hub values, children before parents."""
    values = {}
    for h in subtree_hubs(tree, hubs):
        partials = [None] * NUM_CHILDREN
        for p, child in TREES[tree].get(h, {}).items():
            if child in hubs:
                partials[p] = values[child]
        values[h] = hub_value(local_sum(masks[h], operands[h]), partials)
    return values


def tree_config(tree, name, hubs, masks, episodes):
    """episodes: list of {hub: operands}."""
    order = sorted(hubs)
    lines = [f"config {tree} {name} {len(order)} {len(episodes)}"]
    for h in order:
        lines.append(f"hub {h} {masks[h]:016x} {child_mask(tree, h, hubs):x}")
    for operands in episodes:
        values = tree_episode(tree, hubs, masks, operands)
        lines.append("episode")
        for h in order:
            lines.append(f"value {h} {values[h]:08x} {words(operands[h])}")
    return lines


def random_subtree(rng, tree):
    hubs = {0}
    for h in range(1, TREE_HUBS[tree]):
        parent = next(p for p, children in TREES[tree].items() if h in children.values())
        if parent in hubs and rng.random() < 0.7:
            hubs.add(h)
    return hubs


def random_masks(rng, tree, hubs, max_members):
    masks = {}
    for h in hubs:
        leaf = child_mask(tree, h, hubs) == 0
        mask = 0
        if leaf or rng.random() < 0.7:
            for _ in range(rng.randint(1, max_members)):
                mask |= 1 << rng.randrange(NUM_MEMBERS)
        masks[h] = mask
    return masks


def special_operands(mask, values):
    """Operands of the members of mask, taken from values in slot order."""
    operands = [0] * NUM_MEMBERS
    slots = [i for i in range(NUM_MEMBERS) if mask >> i & 1]
    for slot, value in zip(slots, values):
        operands[slot] = value
    return operands


def tree_cases(rng):
    lines = []
    kinds = [["near"], ["near", "subnormal"], ["normal", "special"]]
    for tree, count in (("hub5", 6), ("hub21", 4)):
        for index in range(count):
            hubs = random_subtree(rng, tree)
            masks = random_masks(rng, tree, hubs, 6)
            episodes = []
            for _ in range(4):
                choice = rng.choice(kinds)
                episodes.append({h: random_operands(rng, masks[h], choice) for h in hubs})
            lines += tree_config(tree, f"random{index}", hubs, masks, episodes)

    # +inf and -inf, and +0 and -0, meeting as child partials at the root and at the mid hub
    hubs = {0, 1, 2, 3, 4}
    masks = {0: 1 << 9, 1: 0, 2: 1 << 3, 3: 1 << 60, 4: 1 << 20 | 1 << 21}
    episodes = []
    for root, leaf2, leaf3, leaf4 in (
        ((NEG_ZERO,), (POS_INF,), (NEG_INF,), (NEG_ZERO, NEG_ZERO)),
        ((NEG_ZERO,), (POS_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, NEG_ZERO)),
        ((POS_INF,), (POS_ZERO,), (NEG_ZERO,), (NEG_INF, NEG_ZERO)),
        ((NEG_ZERO,), (POS_INF,), (POS_ZERO,), (NEG_INF, NEG_INF)),
        ((POS_ZERO,), (NEG_ZERO,), (NEG_ZERO,), (NEG_ZERO, POS_ZERO)),
    ):
        episodes.append({
            0: special_operands(masks[0], root),
            1: [0] * NUM_MEMBERS,
            2: special_operands(masks[2], leaf2),
            3: special_operands(masks[3], leaf3),
            4: special_operands(masks[4], leaf4),
        })
    lines += tree_config("hub5", "inf_zero", hubs, masks, episodes)

    # every group of the five-hub tree: one member at a hub below the root, one member at the root
    for group in range(NUM_GROUPS):
        leaf = 1 + group // NUM_MEMBERS
        slot = group % NUM_MEMBERS
        hubs = {0, leaf} if leaf < 4 else {0, 1, 4}
        masks = {h: 0 for h in hubs}
        masks[leaf] = 1 << slot
        masks[0] = 1 << (group % 8)
        operands = {h: random_operands(rng, masks[h], rng.choice(kinds)) for h in hubs}
        lines += tree_config("hub5", f"all{group}", hubs, masks, [operands])

    # an abort during the fold at the mid hub and at the root, then episodes that must be exact
    hubs = {0, 1, 4}
    masks = {0: (1 << NUM_MEMBERS) - 1, 1: (1 << NUM_MEMBERS) - 1, 4: 0b1111}
    episodes = [{h: random_operands(rng, masks[h], ["near"]) for h in hubs} for _ in range(4)]
    lines += tree_config("hub5", "fold_abort", hubs, masks, episodes)

    # the root-only group that the root members enter at once after the abort
    hubs = {0}
    masks = {0: (1 << NUM_MEMBERS) - 1}
    episodes = [{0: random_operands(rng, masks[0], ["near"])} for _ in range(4)]
    lines += tree_config("hub5", "fold_next", hubs, masks, episodes)
    return lines


def write_cases(out, script, seed, hub1_file, hub1_lines, tree_file, tree_lines):
    """Write a one-hub case file and a tree case file in the formats the benches read."""
    header = f"# generated by {script} (seed {seed:#x}); do not edit\n"
    with (out / hub1_file).open("w") as hub1:
        hub1.write(header)
        hub1.write("# name member_mask expected operand[0..63], hex, absent members 0\n")
        for line in hub1_lines:
            hub1.write(line + "\n")
    with (out / tree_file).open("w") as tree:
        tree.write(header)
        tree.write("# config bench name hubs episodes / hub h member_mask child_mask / episode / "
                   "value h expected operand[0..63], hex\n")
        for line in tree_lines:
            tree.write(line + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    args = parser.parse_args()

    rng = random.Random(SEED)
    hub1_lines = hub1_cases(rng)
    tree_lines = tree_cases(rng)
    write_cases(pathlib.Path(args.out), SCRIPT, SEED, HUB1_FILE, hub1_lines, TREE_FILE, tree_lines)


if __name__ == "__main__":
    main()
