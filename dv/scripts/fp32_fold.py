"""FP32 sum of one hub in the fixed FADD order, shared by the vector generators.

The local sum is a balanced pairwise tree over the member slots, in which an
absent member is -0. The hub value is ((L + C0) + (C1 + C2)) + C3 over the
local sum and the child partials in port order, with -0 for an absent child.
Every addition is softfloatpy's f32_add with round to nearest even, and a NaN
result is the canonical quiet NaN.
"""

import softfloatpy as sf

NUM_MEMBERS = 64
NUM_CHILDREN = 4
QNAN = 0x7FC00000
NEG_ZERO = 0x80000000

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


def to_float(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def to_bits(f):
    return int.from_bytes(f.to_bytes(), "big")


def is_nan(x):
    return (x >> 23) & 0xFF == 0xFF and x & 0x007FFFFF != 0


def canonical(x):
    return QNAN if is_nan(x) else x


def add(a, b):
    return canonical(to_bits(sf.f32_add(to_float(a), to_float(b))))


def pairwise(values):
    while len(values) > 1:
        values = [add(values[2 * i], values[2 * i + 1]) for i in range(len(values) // 2)]
    return canonical(values[0])


def local_sum(mask, operands, slots=NUM_MEMBERS):
    return pairwise([operands[i] if mask >> i & 1 else NEG_ZERO for i in range(slots)])


def hub_value(local, child_mask, partials):
    c = [partials[p] if child_mask >> p & 1 else NEG_ZERO for p in range(NUM_CHILDREN)]
    return add(add(add(local, c[0]), add(c[1], c[2])), c[3])


def fold(mask, operands, child_mask=0, partials=(0,) * NUM_CHILDREN):
    return hub_value(local_sum(mask, operands), child_mask, partials)
