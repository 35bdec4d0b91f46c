#!/usr/bin/env python3
"""Vectors for the adder, square root, divider, fold tree and scalar path, with softfloat results, in hex."""

import os
import random
import sys

import softfloatpy as sf

FP32_NAN = 0x7FC00000
SEED = 20261222
LANES = 64
GROUP_LANES = 8
MIN_DIM = 8
MAX_DIM = 1024


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical(value):
    return FP32_NAN if value.is_nan() else bits_of(value)


def pack(sign, exponent, mantissa):
    return (sign << 31) | (exponent << 23) | mantissa


def exponent_of(bits):
    return (bits >> 23) & 0xFF


def normal(rng, low=1, high=254, sign=None):
    sign = rng.getrandbits(1) if sign is None else sign
    return pack(sign, rng.randint(low, high), rng.getrandbits(23))


def subnormal(rng, sign=None):
    sign = rng.getrandbits(1) if sign is None else sign
    return pack(sign, 0, rng.randint(1, (1 << 23) - 1))


def from_integer(value):
    return sf.ui32_to_f32(sf.UInt32.from_int(value))


# quiet and signalling NaNs of both signs, infinities, zeros, subnormals and the normal limits
SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001,
    0xFFBFFFFF, 0x7FA00000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000,
    0x80800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800001, 0x40000000,
    0x00400000,
]


def any_value(rng):
    return rng.choice([rng.getrandbits(32), normal(rng), subnormal(rng), rng.choice(SPECIALS)])


def add_bits(a, b):
    return canonical(sf.f32_add(f32(a), f32(b)))


# adder

def add_inputs(rng):
    for a in SPECIALS:
        for b in SPECIALS:
            yield a, b
    for _ in range(40000):
        yield any_value(rng), any_value(rng)
    for _ in range(8000):
        a = normal(rng)
        # cancellation: the same magnitude, a neighbour or a close exponent of the other sign
        yield a, a ^ 0x80000000
        yield a, (a ^ 0x80000000) + rng.choice([-2, -1, 1, 2])
        exponent = min(254, max(1, exponent_of(a) + rng.randint(-3, 3)))
        yield a, pack(1 - (a >> 31), exponent, rng.getrandbits(23))
        # far apart, down to the sticky bit alone
        exponent = max(0, exponent_of(a) - rng.randint(20, 30))
        yield a, pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
        # ties: the addend holds exactly half an ulp of the result, or just either side of it
        distance = rng.randint(1, 24)
        if exponent_of(a) > distance:
            half = pack(rng.getrandbits(1), exponent_of(a) - distance, 0)
            low = pack(half >> 31, exponent_of(a) - 24, rng.getrandbits(23))
            yield a, half
            yield a, rng.choice([half, low])
        # subnormal sums, the step into the normal range and overflow
        yield subnormal(rng), subnormal(rng)
        yield subnormal(rng), normal(rng, 1, 2)
        yield normal(rng, 253, 254, 0), normal(rng, 253, 254, 0)
        yield pack(0, 254, (1 << 23) - 1), pack(0, rng.randint(228, 232), rng.getrandbits(23))


def add_vectors(rng):
    for a, b in add_inputs(rng):
        a &= 0xFFFFFFFF
        b &= 0xFFFFFFFF
        yield f"{a:08x} {b:08x} {add_bits(a, b):08x}"


# square root

def sqrt_bits(value):
    return canonical(sf.f32_sqrt(f32(value)))


def sqrt_inputs(rng):
    yield from SPECIALS
    yield from (value ^ 0x80000000 for value in SPECIALS)
    for _ in range(40000):
        yield rng.choice([rng.getrandbits(32), normal(rng, sign=0), subnormal(rng, 0),
                          subnormal(rng), normal(rng)])
    for _ in range(5000):
        # exact squares
        root = pack(0, rng.randint(64, 190), rng.getrandbits(23) & ~0xFFF)
        yield bits_of(sf.f32_mul(f32(root), f32(root)))
        # roots near the midpoint between two neighbours, in both binade parities
        midpoint = (rng.getrandbits(24) << 1) | 1 | (1 << 24)
        square = midpoint * midpoint
        exponent = rng.randint(40, 210)
        top = square.bit_length()
        mantissa = (square >> (top - 24)) & 0x7FFFFF
        yield pack(0, exponent, mantissa)
        yield pack(0, exponent, (mantissa + 1) & 0x7FFFFF)
        yield pack(0, exponent, (mantissa - 1) & 0x7FFFFF)
        # small subnormals and powers of two
        yield pack(0, 0, rng.randint(1, 64))
        yield pack(0, rng.randint(1, 254), 0)


def sqrt_vectors(rng):
    for value in sqrt_inputs(rng):
        value &= 0xFFFFFFFF
        yield f"{value:08x} {sqrt_bits(value):08x}"


# divider

def quotient_bits(dividend, divisor):
    return canonical(sf.f32_div(f32(dividend), f32(divisor)))


def quotient_inputs(rng):
    for a in SPECIALS:
        for b in SPECIALS:
            yield a, b
    for _ in range(40000):
        yield any_value(rng), any_value(rng)
    for _ in range(6000):
        # subnormal divisors and dividends
        yield normal(rng), subnormal(rng)
        yield subnormal(rng), subnormal(rng)
        yield subnormal(rng), normal(rng, 100, 160)
        # results at the overflow and underflow edges
        yield normal(rng, 200, 254), normal(rng, 1, 80)
        yield normal(rng, 1, 60), normal(rng, 170, 254)
        yield normal(rng, 1, 30), normal(rng, 120, 154)
        # exact quotients
        multiple = rng.randint(1, 1 << 12)
        divisor = rng.choice([3, 5, 7, 9, 11, 13, 1000])
        yield (bits_of(from_integer(multiple * divisor)) | (rng.getrandbits(1) << 31),
               bits_of(from_integer(divisor)))
        # ties, which only a subnormal result can hold: an odd multiple of 2^-149 halved
        odd = 2 * rng.randint(0, (1 << 22) - 1) + 1
        yield pack(rng.getrandbits(1), 0, odd), pack(rng.getrandbits(1), 128, 0)
        yield pack(rng.getrandbits(1), 1, odd), pack(rng.getrandbits(1), rng.randint(129, 131), 0)
        # lr / d as the scalar path sees it
        yield pack(0, rng.randint(100, 126), rng.getrandbits(23)), normal(rng, 90, 160, 0)


def quotient_vectors(rng):
    for dividend, divisor in quotient_inputs(rng):
        dividend &= 0xFFFFFFFF
        divisor &= 0xFFFFFFFF
        yield f"{dividend:08x} {divisor:08x} {quotient_bits(dividend, divisor):08x}"


# fold tree, by halves in the defined order, lanes of inactive groups taken as +0

def fold(lanes, groups):
    values = [lanes[lane] if groups >> (lane // GROUP_LANES) & 1 else 0 for lane in range(LANES)]
    half = LANES // 2
    while half:
        values = [add_bits(values[lane], values[lane + half]) for lane in range(half)]
        half //= 2
    return values[0]


def fold_groups(rng):
    pick = rng.randint(0, 4)
    if pick == 0:
        return rng.getrandbits(8)
    if pick == 1:
        return 0xFF
    return (1 << rng.randint(1, 8)) - 1


def lane_sum(rng, scale, specials):
    pick = rng.randint(0, 29)
    if pick == 0 and specials:
        return rng.choice(SPECIALS)
    if pick == 1:
        return subnormal(rng, 0)
    if pick < 5:
        return 0
    if pick == 5 and specials:
        return rng.getrandbits(32)
    return pack(0, max(1, min(254, scale + rng.randint(-4, 4))), rng.getrandbits(23))


def fold_vectors(rng):
    for index in range(6000):
        groups = fold_groups(rng) if index % 50 else rng.choice([0, 1, 0x80, 0x10])
        pick = rng.randint(0, 9)
        if pick == 0:
            scale = rng.randint(250, 254)
        elif pick == 1:
            scale = rng.randint(1, 6)
        else:
            scale = rng.randint(60, 190)
        # most folds hold finite lane sums only, so that their rounding shows in the result
        specials = rng.random() < 0.3
        lanes = [lane_sum(rng, scale, specials) for _ in range(LANES)]
        if pick == 2:
            # one large lane and a run of small ones that only matter through rounding
            lanes = [pack(0, scale - 24, rng.getrandbits(23)) for _ in range(LANES)]
            lanes[rng.randrange(LANES)] = pack(0, scale, rng.getrandbits(23))
        if pick == 4:
            # subnormal lane sums, whose fold may stay subnormal or reach the normal range
            lanes = [rng.choice([subnormal(rng, 0) >> rng.randint(0, 8), 0]) for _ in range(LANES)]
        if pick == 3:
            # zeros of both signs, so the sign of an all-zero fold shows which adds ran
            lanes = [rng.choice([0x80000000, 0x80000000, 0x80000000, 0]) for _ in range(LANES)]
        text = " ".join(f"{lane:08x}" for lane in lanes)
        yield f"{groups:02x} {fold(lanes, groups):08x} {text}"


# scalar path: m' = m + s / D, k = lr / (sqrt(m') + eps), rounded step by step

def scalar(s, momentum, dim, lr, eps):
    share = sf.f32_div(f32(s), from_integer(dim))
    following = sf.f32_add(f32(momentum), share)
    root = sf.f32_sqrt(following)
    denominator = sf.f32_add(root, f32(eps))
    step = sf.f32_div(f32(lr), denominator)
    return canonical(following), canonical(step)


def scalar_dim(rng):
    pick = rng.randint(0, 3)
    if pick == 0:
        return rng.choice([MIN_DIM, 64, 128, 1000, MAX_DIM])
    if pick == 1:
        return 1 << rng.randint(3, 10)
    return rng.randint(MIN_DIM, MAX_DIM)


def scalar_inputs(rng):
    for value in SPECIALS:
        yield value, normal(rng, 100, 140, 0), 64, 0x3C23D70A, 0x322BCC77
        yield normal(rng, 100, 140, 0), value, 128, 0x3C23D70A, 0x322BCC77
        yield normal(rng, 100, 140, 0), normal(rng, 100, 140, 0), 8, value, 0x322BCC77
        yield normal(rng, 100, 140, 0), normal(rng, 100, 140, 0), 1024, 0x3C23D70A, value
    for _ in range(20000):
        pick = rng.randint(0, 4)
        if pick == 0:
            yield any_value(rng), any_value(rng), scalar_dim(rng), any_value(rng), any_value(rng)
            continue
        # training-like magnitudes: a positive sum of squares and momentum, small lr and eps
        s = rng.choice([normal(rng, 60, 200, 0), subnormal(rng, 0), 0])
        momentum = rng.choice([normal(rng, 60, 200, 0), 0, normal(rng, 1, 30, 0)])
        lr = normal(rng, 100, 130, 0)
        eps = rng.choice([normal(rng, 80, 115, 0), 0, subnormal(rng, 0)])
        yield s, momentum, scalar_dim(rng), lr, eps


def scalar_vectors(rng):
    for s, momentum, dim, lr, eps in scalar_inputs(rng):
        following, step = scalar(s, momentum, dim, lr, eps)
        yield f"{s:08x} {momentum:08x} {dim:03x} {lr:08x} {eps:08x} {following:08x} {step:08x}"


UNITS = [
    ("add", add_vectors),
    ("sqrt", sqrt_vectors),
    ("quotient", quotient_vectors),
    ("fold", fold_vectors),
    ("scalar", scalar_vectors),
]


def main():
    outdir = sys.argv[1]
    os.makedirs(outdir, exist_ok=True)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rng = random.Random(SEED)
    for name, generator in UNITS:
        count = 0
        with open(os.path.join(outdir, f"{name}.hex"), "w", encoding="ascii") as out:
            for line in generator(rng):
                out.write(line + "\n")
                count += 1
        print(f"{name}: {count} vectors")


if __name__ == "__main__":
    main()
