#!/usr/bin/env python3
"""Fused multiply-add vectors: a, b, c and the softfloat result, in hex, one per line."""

import os
import random
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
FP_ONE = 0x3F800000
SEED = 20261220
RANDOM_COUNT = 60000
CLASS_COUNT = 8000


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def fma(a, b, c):
    result = sf.f32_mul_add(to_float(a), to_float(b), to_float(c))
    if result.is_nan():
        return CANONICAL_NAN
    return to_bits(result)


def product(a, b):
    return to_bits(sf.f32_mul(to_float(a), to_float(b)))


def negate(bits):
    return bits ^ 0x80000000


def pack(sign, exponent, mantissa):
    return (sign << 31) | (exponent << 23) | mantissa


def exponent_of(bits):
    return (bits >> 23) & 0xFF


def normal(rng, low=1, high=254):
    return pack(rng.getrandbits(1), rng.randint(low, high), rng.getrandbits(23))


def subnormal(rng):
    return pack(rng.getrandbits(1), 0, rng.randint(1, (1 << 23) - 1))


def short_significand(rng, exponent, bits):
    """A normal value whose significand has at most `bits` significant bits."""
    mantissa = rng.getrandbits(bits - 1) << (24 - bits) if bits > 1 else 0
    return pack(rng.getrandbits(1), exponent, mantissa)


SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0xFFBFFFFF, 0x7FA5A5A5, 0x00000001, 0x80000001, 0x007FFFFF,
    0x807FFFFF, 0x00800000, 0x80800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF,
    0xFF7FFFFF, 0x00400000, 0x3F800001, 0x33800000, 0x4B800000, 0x3FFFFFFF,
]


def random_patterns(rng):
    for _ in range(RANDOM_COUNT):
        yield rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)


def special_operands(rng):
    for a in SPECIALS:
        for b in SPECIALS:
            for c in rng.sample(SPECIALS, 8):
                yield a, b, c
    for _ in range(CLASS_COUNT):
        pick = [rng.choice(SPECIALS), normal(rng), subnormal(rng)]
        yield rng.choice(pick), rng.choice(pick), rng.choice(pick)


def subnormal_inputs(rng):
    for _ in range(CLASS_COUNT):
        a = subnormal(rng)
        b = normal(rng, 100, 254)
        c = rng.choice([subnormal(rng), normal(rng, 1, 40), normal(rng), 0, 0x80000000])
        yield a, b, c
        yield b, a, c
        yield normal(rng), normal(rng), subnormal(rng)
        yield subnormal(rng), subnormal(rng), rng.choice([subnormal(rng), 0x80000000, 0])


def short_product_far_addend(rng):
    """A subnormal operand leaves leading zeros in the product, and the addend lies far below."""
    for _ in range(CLASS_COUNT):
        a = pack(rng.getrandbits(1), 0, rng.randint(1, 1 << rng.randint(0, 22)))
        if rng.getrandbits(1):
            a = pack(a >> 31, 0, 1)
        b = pack(rng.getrandbits(1), rng.randint(150, 254), rng.choice([0, rng.getrandbits(23)]))
        p = product(a, b)
        if exponent_of(p) in (0, 0xFF):
            continue
        exponent = max(1, exponent_of(p) - rng.randint(20, 60))
        c = pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
        yield a, b, c
        yield b, a, c


def addend_above_product(rng):
    """Addend a power of two or near one, product a fraction of its ulp, around the pinning point."""
    for _ in range(CLASS_COUNT):
        ec = rng.randint(60, 200)
        mantissa = rng.choice([0, 0, rng.getrandbits(23), (1 << 23) - 1, 1])
        c = pack(rng.getrandbits(1), ec, mantissa)
        ea = rng.randint(60, 194)
        eb = ec - rng.randint(20, 30) - ea + 127
        if not 1 <= eb <= 254:
            continue
        a = pack(rng.getrandbits(1), ea, rng.getrandbits(23))
        b = pack(rng.getrandbits(1), eb, rng.getrandbits(23))
        yield a, b, c
        yield a, b, negate(c)


def near_subnormal_results(rng):
    for _ in range(CLASS_COUNT):
        # product exponent around the bottom of the normal range
        ea = rng.randint(1, 254)
        eb = min(254, max(1, rng.randint(-33, 27) - ea + 127))
        a = pack(rng.getrandbits(1), ea, rng.getrandbits(23))
        b = pack(rng.getrandbits(1), eb, rng.getrandbits(23))
        c = rng.choice([0, 0x80000000, subnormal(rng), normal(rng, 1, 3), negate(product(a, b))])
        yield a, b, c
        # just below the smallest normal: cancel against a near-minimal normal addend
        c = pack(rng.getrandbits(1), 1, rng.getrandbits(23))
        yield a, b, c


def cancellation(rng):
    for _ in range(CLASS_COUNT):
        a = normal(rng, 60, 194)
        b = normal(rng, 60, 194)
        p = product(a, b)
        c = negate(p)
        yield a, b, c
        # one or a few ulps away from exact cancellation
        yield a, b, (c + rng.randint(-3, 3)) & 0xFFFFFFFF
        # addend within a few binades of the product
        exponent = max(1, min(254, exponent_of(p) + rng.randint(-3, 3)))
        yield a, b, pack(1 ^ (p >> 31), exponent, rng.getrandbits(23))


def exact_ties(rng):
    for _ in range(CLASS_COUNT):
        # addend plus an odd multiple of its half ulp
        ec = rng.randint(30, 220)
        c = pack(rng.getrandbits(1), ec, rng.getrandbits(23))
        odd = 2 * rng.randint(0, 7) + 1
        a = to_bits(sf.ui32_to_f32(sf.UInt32.from_int(odd)))
        b = pack(rng.getrandbits(1), ec - 24, 0)
        yield a, b, c
        yield b, a, c
        # short significands whose product ends exactly at the guard bit
        a = short_significand(rng, rng.randint(100, 154), 13)
        b = short_significand(rng, rng.randint(100, 154), 13)
        yield a, b, rng.choice([0x80000000, 0])
        # the same in the subnormal range
        a = short_significand(rng, rng.randint(1, 30), 6)
        b = pack(rng.getrandbits(1), rng.randint(100, 110), rng.getrandbits(3) << 20)
        yield a, b, rng.choice([0x80000000, 0, 0x00000001, 0x80000001])
        # subnormal addend with an odd half ulp
        yield 0x00000001 | (rng.getrandbits(1) << 31), 0x3F000000, subnormal(rng)


def overflow(rng):
    for _ in range(CLASS_COUNT // 2):
        a = normal(rng, 180, 254)
        b = normal(rng, 180, 254)
        yield a, b, rng.choice([0, normal(rng), negate(product(a, b))])
        yield 0x7F7FFFFF, 0x3F800000 | rng.getrandbits(10), rng.choice([0, 0x73800000, 0xF3800000])
        yield (pack(rng.getrandbits(1), 254, rng.getrandbits(23)), FP_ONE,
               pack(rng.getrandbits(1), 254, rng.getrandbits(23)))


def underflowing_product(rng):
    for _ in range(CLASS_COUNT):
        a = rng.choice([subnormal(rng), normal(rng, 1, 40)])
        b = rng.choice([subnormal(rng), normal(rng, 1, 60)])
        c = rng.choice([normal(rng), normal(rng, 1, 10), 0x00800000, 0x80800000, 0x00000001,
                        pack(rng.getrandbits(1), rng.randint(1, 254), 0)])
        yield a, b, c


def product_only(rng):
    for _ in range(CLASS_COUNT):
        yield rng.getrandbits(32), rng.getrandbits(32), 0x80000000
        yield normal(rng), normal(rng), 0x80000000
        yield subnormal(rng), normal(rng, 120, 160), 0x80000000


def plain_add(rng):
    for _ in range(CLASS_COUNT):
        yield FP_ONE, rng.getrandbits(32), rng.getrandbits(32)
        b = normal(rng)
        exponent = max(1, min(254, exponent_of(b) + rng.randint(-30, 30)))
        yield FP_ONE, b, pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
        yield FP_ONE, subnormal(rng), subnormal(rng)


GROUPS = [
    random_patterns, special_operands, subnormal_inputs, short_product_far_addend,
    addend_above_product, near_subnormal_results, cancellation,
    exact_ties, overflow, underflowing_product, product_only, plain_add,
]


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(SEED)
    count = 0
    with open(os.path.join(outdir, "fma.hex"), "w", encoding="ascii") as out:
        for group in GROUPS:
            for a, b, c in group(rng):
                out.write(f"{a:08x} {b:08x} {c:08x} {fma(a, b, c):08x}\n")
                count += 1
    print(f"fma: {count} vectors")


if __name__ == "__main__":
    main()
