"""Floating-point sum of one hub in the fixed fold order, shared by the vector generators.

The local sum is a balanced pairwise tree over the member slots, in which an
absent member is -0. The hub value is ((L + C0) + (C1 + C2)) + C3 over the
local sum and the child partials in port order, with -0 for an absent child.
Every addition rounds once to nearest even in the operator's format, and a NaN
result is that format's canonical quiet NaN.

FP32 (FADD) adds with softfloatpy's f32_add and binary16 (HADD) with f16_add.
bfloat16 (BADD) widens both operands to FP32, adds them with f32_add and
converts the sum with f32_to_bf16. A sum rounded to 24 bits and then to 8 bits
equals the sum rounded once to 8 bits, because 24 >= 2 x 8 + 1.
"""

import softfloatpy as sf

NUM_MEMBERS = 64
NUM_CHILDREN = 4
QNAN = 0x7FC00000
NEG_ZERO = 0x80000000

F32 = "f32"
BF16 = "bf16"
F16 = "f16"

# per format: canonical NaN, -0, exponent mask, fraction mask
FORMATS = {
    F32: (0x7FC00000, 0x80000000, 0x7F800000, 0x007FFFFF),
    BF16: (0x7FC0, 0x8000, 0x7F80, 0x007F),
    F16: (0x7E00, 0x8000, 0x7C00, 0x03FF),
}

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)


def to_float(x):
    return sf.Float32.from_bytes(x.to_bytes(4, "big"))


def to_bits(f):
    return int.from_bytes(f.to_bytes(), "big")


def neg_zero(fmt=F32):
    return FORMATS[fmt][1]


def is_nan(x, fmt=F32):
    _, _, exp_mask, frac_mask = FORMATS[fmt]
    return x & exp_mask == exp_mask and x & frac_mask != 0


def canonical(x, fmt=F32):
    return FORMATS[fmt][0] if is_nan(x, fmt) else x


def add(a, b, fmt=F32):
    if fmt == F32:
        total = to_bits(sf.f32_add(to_float(a), to_float(b)))
    elif fmt == F16:
        total = to_bits(sf.f16_add(sf.Float16.from_bytes(a.to_bytes(2, "big")),
                                   sf.Float16.from_bytes(b.to_bytes(2, "big"))))
    else:
        total = to_bits(sf.f32_to_bf16(sf.f32_add(to_float(a << 16), to_float(b << 16))))
    return canonical(total, fmt)


def pairwise(values, fmt=F32):
    while len(values) > 1:
        values = [add(values[2 * i], values[2 * i + 1], fmt) for i in range(len(values) // 2)]
    return canonical(values[0], fmt)


def local_sum(mask, operands, slots=NUM_MEMBERS, fmt=F32):
    return pairwise([operands[i] if mask >> i & 1 else neg_zero(fmt) for i in range(slots)], fmt)


def hub_value(local, child_mask, partials, fmt=F32):
    c = [partials[p] if child_mask >> p & 1 else neg_zero(fmt) for p in range(NUM_CHILDREN)]
    return add(add(add(local, c[0], fmt), add(c[1], c[2], fmt), fmt), c[3], fmt)


def fold(mask, operands, child_mask=0, partials=(0,) * NUM_CHILDREN, fmt=F32):
    return hub_value(local_sum(mask, operands, fmt=fmt), child_mask, partials, fmt)
