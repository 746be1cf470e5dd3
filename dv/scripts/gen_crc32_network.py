#!/usr/bin/env python3
"""Prints the XOR2 network of one 32-bit step of zlib's CRC-32 for rtl/ddb_crc32.sv.

Each output bit of a word step is the XOR of a fixed set of the 32 bits of state XOR data. Pairs of
terms shared by the most output bits are factored out first (Paar's greedy method), taking the
shallowest pair on a tie, and what is left of each output bit is summed as a balanced tree.
"""

import argparse
import itertools
import random
import sys

WIDTH = 32
POLY = 0xEDB88320
LINE_ITEMS = 16


def word_step(value):
    for _ in range(WIDTH):
        value = (value >> 1) ^ (POLY if value & 1 else 0)
    return value


def build():
    columns = [word_step(1 << bit) for bit in range(WIDTH)]
    rows = [{bit for bit in range(WIDTH) if (columns[bit] >> row) & 1} for row in range(WIDTH)]
    gates = []
    depth = [0] * WIDTH

    def add(left, right):
        gates.append((left, right))
        depth.append(max(depth[left], depth[right]) + 1)
        return WIDTH + len(gates) - 1

    while True:
        counts = {}
        for row in rows:
            for pair in itertools.combinations(sorted(row), 2):
                counts[pair] = counts.get(pair, 0) + 1
        best = max(counts.values(), default=0)
        if best < 2:
            break
        left, right = min((pair for pair, count in counts.items() if count == best),
                          key=lambda pair: (max(depth[pair[0]], depth[pair[1]]), pair))
        term = add(left, right)
        for row in rows:
            if left in row and right in row:
                row -= {left, right}
                row.add(term)

    taps = []
    for row in rows:
        items = sorted(row, key=lambda term: (depth[term], term))
        while len(items) > 1:
            left, right = items.pop(0), items.pop(0)
            items.append(add(left, right))
            items.sort(key=lambda term: (depth[term], term))
        taps.append(items[0])
    return gates, taps, max(depth)


def check(gates, taps):
    rng = random.Random(1)
    for value in [1 << bit for bit in range(WIDTH)] + [rng.getrandbits(WIDTH) for _ in range(1000)]:
        terms = [(value >> bit) & 1 for bit in range(WIDTH)]
        for left, right in gates:
            terms.append(terms[left] ^ terms[right])
        if sum(terms[tap] << bit for bit, tap in enumerate(taps)) != word_step(value):
            sys.exit("network does not match the CRC step")


def table(name, values):
    lines = [f"  localparam int unsigned {name}[{len(values)}] = '{{"]
    for start in range(0, len(values), LINE_ITEMS):
        chunk = ", ".join(str(value) for value in values[start:start + LINE_ITEMS])
        end = "," if start + LINE_ITEMS < len(values) else ""
        lines.append(f"      {chunk}{end}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    gates, taps, levels = build()
    check(gates, taps)
    print(f"  // {len(gates)} gates in {levels} levels, written by dv/scripts/gen_crc32_network.py")
    print("  // verilog_format: off")
    print(f"  localparam int unsigned GATES = {len(gates)};")
    print(table("GATE_LEFT", [left for left, _ in gates]))
    print(table("GATE_RIGHT", [right for _, right in gates]))
    print(table("TAP", taps))
    print("  // verilog_format: on")


if __name__ == "__main__":
    main()
