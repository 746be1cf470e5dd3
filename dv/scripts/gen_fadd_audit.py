#!/usr/bin/env python3
"""Write the FP32 sum cases of the FADD audit tests at one hub and in the five-hub tree.

fadd_audit_hub1.txt has the line format of fadd_hub1_cases.txt and
fadd_audit_tree.txt the format of fadd_tree_cases.txt. Sums come from
fp32_fold.py.
"""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import fp32_fold as fold  # noqa: E402
import gen_fadd_cases as cases  # noqa: E402

SEED = 0xA0D1
HUB1_FILE = "fadd_audit_hub1.txt"
TREE_FILE = "fadd_audit_tree.txt"
SCRIPT = "dv/scripts/gen_fadd_audit.py"

POS_ZERO = cases.POS_ZERO
NEG_ZERO = cases.NEG_ZERO
POS_INF = cases.POS_INF
NEG_INF = cases.NEG_INF

# groups opened at once at one hub, each by one member, and completed by eight other members
WAVE_GROUPS = 56
COMPLETERS = 8


def hub1_cases(rng):
    lines = []
    kinds = [["near"], ["near", "subnormal"], ["normal", "special"]]

    # every group, one opener and one completer each
    for group in range(fold.NUM_MEMBERS * 4):
        opener = group % WAVE_GROUPS
        mask = 1 << opener | 1 << (WAVE_GROUPS + opener % COMPLETERS)
        lines.append(cases.hub1_line("all256", mask, cases.random_operands(rng, mask, rng.choice(kinds))))

    # busy arrivals queued right behind a member's own arrival
    for _ in range(8):
        mask = rng.getrandbits(fold.NUM_MEMBERS) | 0b11
        lines.append(cases.hub1_line("busy_queued", mask, cases.random_operands(rng, mask, rng.choice(kinds))))

    # members 0 to 7 in the orders of the level check, arriving in consecutive cycles
    for _ in range(8):
        lines.append(cases.hub1_line("levels_burst", 0xFF, cases.random_operands(rng, 0xFF, ["near"])))

    # the episode after a quiesce of an aborted group
    for mask in (0xFF, (1 << fold.NUM_MEMBERS) - 1):
        lines.append(cases.hub1_line("after_quiesce", mask, cases.random_operands(rng, mask, ["near", "subnormal"])))
    return lines


def tree_cases(rng):
    lines = []

    # infinities and zeros meeting a local sum at the mid hub and at the root
    hubs = {0, 1, 2, 3, 4}
    masks = {0: 1 << 9, 1: 1 << 12, 2: 1 << 3, 3: 1 << 60, 4: 1 << 20 | 1 << 21}
    episodes = []
    for root, mid, leaf2, leaf3, leaf4 in (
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
        episodes.append({
            0: cases.special_operands(masks[0], root),
            1: cases.special_operands(masks[1], mid),
            2: cases.special_operands(masks[2], leaf2),
            3: cases.special_operands(masks[3], leaf3),
            4: cases.special_operands(masks[4], leaf4),
        })
    lines += cases.tree_config("hub5", "inf_zero_local", hubs, masks, episodes)

    # a full mid hub with its leaf, for aborts during its own fold, and the group its members enter next
    hubs = {0, 1, 4}
    masks = {0: 0b11, 1: (1 << fold.NUM_MEMBERS) - 1, 4: 0b1111}
    episodes = [{h: cases.random_operands(rng, masks[h], ["near"]) for h in hubs} for _ in range(6)]
    lines += cases.tree_config("hub5", "mid_abort", hubs, masks, episodes)
    hubs = {0, 1}
    masks = {0: 0, 1: (1 << fold.NUM_MEMBERS) - 1}
    episodes = [{h: cases.random_operands(rng, masks[h], ["near"]) for h in hubs} for _ in range(6)]
    lines += cases.tree_config("hub5", "mid_next", hubs, masks, episodes)
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases", help="output folder")
    args = parser.parse_args()

    rng = random.Random(SEED)
    hub1_lines = hub1_cases(rng)
    tree_lines = tree_cases(rng)
    cases.write_cases(pathlib.Path(args.out), SCRIPT, SEED, HUB1_FILE, hub1_lines, TREE_FILE,
                      tree_lines)


if __name__ == "__main__":
    main()
