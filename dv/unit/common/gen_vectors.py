#!/usr/bin/env python3
"""Writes the common-cell test vectors: one line per case, 'op a b expected expected2' in hex."""

import argparse
import random

import fp_ref as ref

OP_ADD = 0
OP_LANE_MUL = 1
OP_MUL = 2
OP_MAX = 3
OP_RANKS_ABOVE = 4
OP_BF16_TO_FP32 = 5
OP_FP32_TO_BF16 = 6
OP_RESCALE = 7
OP_CEIL_CLAMP = 8
OP_INT_TO_FP32 = 9
OP_BF16_MIN = 10
OP_BF16_MAX = 11

FP32_SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFFFFFFF,
    0x00000001, 0x807FFFFF, 0x00400000, 0x00800000, 0x80800000, 0x00800001, 0x7F7FFFFF,
    0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x3F7FFFFF, 0x3FFFFFFF, 0x4B800000,
]
BF16_SPECIALS = [
    0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0x7F81, 0xFFFF, 0x0001, 0x807F, 0x0080, 0x8080,
    0x7F7F, 0xFF7F, 0x3F80, 0xBF80, 0x3FFF,
]


def fp32_from(sign, exponent, fraction):
    return (sign << 31) | (exponent << 23) | fraction


def rand_fp32(rng, exponent_centre=127, spread=40):
    roll = rng.random()
    if roll < 0.06:
        return rng.choice(FP32_SPECIALS)
    if roll < 0.14:
        exponent = rng.choice([0, 1, 2, 3, 125, 126, 127, 128, 252, 253, 254, 255])
    else:
        exponent = max(1, min(254, int(rng.gauss(exponent_centre, spread))))
    fraction = rng.getrandbits(23)
    if rng.random() < 0.1:
        fraction = rng.choice([0, 1, 0x7FFFFF, 0x400000, 0x7FFFFE, 0x000001 << rng.randrange(23)])
    return fp32_from(rng.getrandbits(1), exponent, fraction)


def rand_bf16(rng):
    roll = rng.random()
    if roll < 0.06:
        return rng.choice(BF16_SPECIALS)
    return rand_fp32(rng) >> 16


def add_cases(rng, count):
    cases = []
    directed = [
        (0x00000000, 0x80000000), (0x80000000, 0x80000000), (0x80000000, 0x00000000),
        (0x00000000, 0x00000000), (0x3F800000, 0xBF800000), (0xBF800000, 0x3F800000),
        (0x7F800000, 0xFF800000), (0xFF800000, 0xFF800000), (0x7F800000, 0x3F800000),
        (0x7FC00000, 0x3F800000), (0x3F800000, 0x7F800001), (0x00000001, 0x80000000),
        (0x807FFFFF, 0x3F800000), (0x007FFFFF, 0x00000001), (0x7F7FFFFF, 0x7F7FFFFF),
        (0x7F7FFFFF, 0x73800000), (0x7F7FFFFF, 0x73000000), (0xFF7FFFFF, 0xF3800000),
        (0x00C00000, 0x80800000), (0x00800001, 0x80800000), (0x01000000, 0x80800001),
        (0x3F800000, 0x33800000), (0x3F800001, 0x33800000), (0x3F800000, 0x33800001),
        (0x3F800000, 0xB3800000), (0x3F800000, 0xB3000000), (0x3F800000, 0x00800000),
        (0x4B800000, 0xBF800000), (0x3F800000, 0xBF7FFFFF), (0x3FFFFFFF, 0xBFFFFFFE),
    ]
    cases += directed
    for _ in range(count):
        a = rand_fp32(rng)
        roll = rng.random()
        if roll < 0.35:
            b = rand_fp32(rng)
        elif roll < 0.75:
            sign, exponent, _ = ref.fields(a, ref.FP32)
            near = max(0, min(255, exponent - rng.randrange(0, 30)))
            b = fp32_from(rng.getrandbits(1), near, rng.getrandbits(23))
        else:
            # cancellation: the negated operand a few ulps away
            b = (a ^ 0x80000000) + rng.randrange(-4, 5)
            b &= 0xFFFFFFFF
        if rng.random() < 0.5:
            a, b = b, a
        cases.append((a, b))
    return [(OP_ADD, a, b, ref.add(a, b), 0) for a, b in cases]


def near_flush_products(rng, stream_bits, count):
    """Significand pairs whose product lies just below a power of two, so rounding decides
    whether a result at the flush boundary survives."""
    pairs = []
    precision = 24
    for _ in range(count):
        m_a = rng.randrange(1 << (stream_bits - 1), 1 << stream_bits)
        top = 1 << (stream_bits + precision - 1)
        m_b = -(-(top - rng.randrange(1, 1 << (stream_bits + 2))) // m_a)
        if (1 << (precision - 1)) <= m_b < (1 << precision):
            pairs.append((m_a, m_b))
    return pairs


def lane_mul_cases(rng, count):
    cases = [
        (0x0000, 0x7F800000), (0x7F80, 0x00000000), (0x8000, 0x3F800000), (0x3F80, 0x80000000),
        (0x7FC0, 0x3F800000), (0x3F80, 0x7FC00001), (0x7F7F, 0x7F7FFFFF), (0x0080, 0x00800000),
        (0x0001, 0x3F800000), (0x3F80, 0x00400000), (0xFF80, 0xBF800000),
    ]
    for _ in range(count):
        stream = rand_bf16(rng)
        coeff = rand_fp32(rng)
        if rng.random() < 0.3:
            coeff = rand_bf16(rng) << 16
        cases.append((stream, coeff))
    # flush boundary: exponents placed so the product straddles 2^-126
    for m_a, m_b in near_flush_products(rng, 8, 200):
        exponent_a = rng.randrange(1, 127)
        sign = rng.getrandbits(1)
        stream = (sign << 15) | (exponent_a << 7) | (m_a & 0x7F)
        coeff = fp32_from(rng.getrandbits(1), 127 - exponent_a, m_b & 0x7FFFFF)
        cases.append((stream, coeff))
    return [(OP_LANE_MUL, s, c, ref.lane_mul(s, c), 0) for s, c in cases]


def mul_cases(rng, count):
    cases = [
        (0x00000000, 0x7F800000), (0x7F800000, 0x80000000), (0x80000000, 0x80000000),
        (0x7FC00000, 0x00000000), (0x7F7FFFFF, 0x3F800001), (0x7F7FFFFF, 0x40000000),
        (0x00800000, 0x3F000000), (0x00800000, 0x3F7FFFFF), (0x00FFFFFF, 0x3F000000),
        (0x3F800001, 0x3F800001), (0x3F808000, 0x3F800000), (0x3F818000, 0x3F800000),
        (0x3F808001, 0x3F800000), (0x7F7F8000, 0x3F800000), (0x7F7F7FFF, 0x3F800000),
        (0x7F7FFFFF, 0x3F800000),
    ]
    for _ in range(count):
        a = rand_fp32(rng)
        b = rand_fp32(rng, exponent_centre=rng.choice([127, 10, 240]))
        cases.append((a, b))
    for m_a, m_b in near_flush_products(rng, 24, 150) + near_flush_products(rng, 8, 100):
        exponent_a = rng.randrange(1, 127)
        a = fp32_from(rng.getrandbits(1), exponent_a, (m_a << (24 - m_a.bit_length())) & 0x7FFFFF)
        b = fp32_from(rng.getrandbits(1), 127 - exponent_a, m_b & 0x7FFFFF)
        cases.append((a, b))
    return [(OP_MUL, a, b, ref.mul(a, b), ref.mul_bf16(a, b)) for a, b in cases]


def function_cases(rng, count):
    rows = []
    for a, b in [(0, 0x80000000), (0x80000000, 0), (0x7FC00000, 0x3F800000),
                 (0x3F800000, 0x7F800001), (0x00000001, 0x80000001), (0xFF800000, 0x80000000)]:
        rows.append((OP_MAX, a, b, ref.fp32_max(a, b), 0))
        rows.append((OP_RANKS_ABOVE, a, b, ref.ranks_above(a, b), 0))
    for _ in range(count):
        a = rand_fp32(rng)
        b = rand_fp32(rng) if rng.random() < 0.6 else (a ^ rng.choice([0, 0x80000000, 1]))
        rows.append((OP_MAX, a, b, ref.fp32_max(a, b), 0))
        rows.append((OP_RANKS_ABOVE, a, b, ref.ranks_above(a, b), 0))
        x = rand_bf16(rng)
        rows.append((OP_BF16_TO_FP32, x, 0, ref.bf16_to_fp32(x), 0))
        y = rand_fp32(rng)
        if rng.random() < 0.3:
            y = (y & 0xFFFF0000) | rng.choice([0x8000, 0x7FFF, 0x8001, 0xFFFF])
        rows.append((OP_FP32_TO_BF16, y, 0, ref.fp32_to_bf16(y), 0))
        shift = rng.choice([0, 1, rng.randrange(256), 255, 126, 127])
        rows.append((OP_RESCALE, a, shift, ref.rescale(a, shift), 0))
        c = rand_fp32(rng, exponent_centre=130, spread=6)
        if rng.random() < 0.2:
            c = ref.int_to_fp32(rng.randrange(-520, 520))
        rows.append((OP_CEIL_CLAMP, c, 0, ref.ceil_clamp(c) & 0x3FF, 0))
        n = rng.randrange(-512, 512)
        rows.append((OP_INT_TO_FP32, n & 0x3FF, 0, ref.int_to_fp32(n), 0))
        p, q = rand_bf16(rng), rand_bf16(rng)
        if rng.random() < 0.2:
            q = p ^ 0x8000
        rows.append((OP_BF16_MIN, p, q, ref.bf16_min(p, q), 0))
        rows.append((OP_BF16_MAX, p, q, ref.bf16_max(p, q), 0))
    for c in [0x7F800000, 0xFF800000, 0x7FC00000, 0x44000000, 0xC4000000, 0x43FF8000, 0x43FFFFFF,
              0xC3FFFFFF, 0x3F000000, 0xBF000000, 0x00000001, 0x80000000, 0x3F800000]:
        rows.append((OP_CEIL_CLAMP, c, 0, ref.ceil_clamp(c) & 0x3FF, 0))
    for n in (-512, 511, 0, -1, 1, 256, -256):
        rows.append((OP_INT_TO_FP32, n & 0x3FF, 0, ref.int_to_fp32(n), 0))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    rows = add_cases(rng, 6000) + lane_mul_cases(rng, 3000) + mul_cases(rng, 3000)
    rows += function_cases(rng, 600)
    rng.shuffle(rows)
    with open(args.out, 'w') as handle:
        for op, a, b, expected, expected2 in rows:
            handle.write(f'{op:x} {a:08x} {b:08x} {expected:08x} {expected2:08x}\n')


if __name__ == '__main__':
    main()
