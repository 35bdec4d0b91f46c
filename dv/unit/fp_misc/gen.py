#!/usr/bin/env python3
"""Vectors for dequantize, maximum, widen, narrow and divide, with softfloat results, in hex."""

import os
import random
import sys

import softfloatpy as sf

FP32_NAN = 0x7FC00000
FP16_NAN = 0x7E00
BF16_NAN = 0x7FC0
SEED = 20261221
MAX_DIVISOR = 1 << 24


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def bf16(bits):
    return sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def f32_bits(value):
    return FP32_NAN if value.is_nan() else bits_of(value)


def pack(sign, exponent, mantissa):
    return (sign << 31) | (exponent << 23) | mantissa


def exponent_of(bits):
    return (bits >> 23) & 0xFF


def normal(rng, low=1, high=254):
    return pack(rng.getrandbits(1), rng.randint(low, high), rng.getrandbits(23))


def subnormal(rng):
    return pack(rng.getrandbits(1), 0, rng.randint(1, (1 << 23) - 1))


def from_integer(value):
    return sf.ui32_to_f32(sf.UInt32.from_int(value))


SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001,
    0xFFBFFFFF, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000,
    0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3B800000, 0x37800000,
]


def any_value(rng):
    return rng.choice([rng.getrandbits(32), normal(rng), subnormal(rng), rng.choice(SPECIALS)])


# dequantize: every code against each scale and bias pair

def dequant_pairs(rng):
    for scale in SPECIALS:
        for bias in rng.sample(SPECIALS, 6) + [normal(rng), subnormal(rng)]:
            yield scale, bias
    for _ in range(60):
        yield rng.getrandbits(32), rng.getrandbits(32)
    for _ in range(60):
        # bias near the products, so they cancel or tie
        scale = normal(rng, 80, 174)
        exponent = exponent_of(scale) + rng.randint(-2, 9)
        yield scale, pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
        yield scale, bits_of(-(from_integer(rng.randint(1, 255)) * f32(scale)))
    for _ in range(40):
        # power-of-two scale, bias far below: the sum sits just under a power of two
        scale = pack(rng.getrandbits(1), rng.randint(60, 200), 0)
        exponent = exponent_of(scale) - rng.randint(20, 40)
        yield scale, pack(rng.getrandbits(1), exponent, rng.getrandbits(23))
        # power-of-two scale, bias a few binades below with its low bits at the sticky position
        scale = pack(rng.getrandbits(1), rng.randint(60, 200), 0)
        mantissa = sum(1 << bit for bit in range(23) if rng.random() < 0.2)
        exponent = exponent_of(scale) - rng.randint(3, 12)
        yield scale, pack((scale >> 31) ^ (rng.random() < 0.8), exponent, mantissa)
        # power-of-two bias of the other sign, products a fraction of its ulp
        bias = pack(rng.getrandbits(1), rng.randint(60, 200), rng.choice([0, 0, 1, (1 << 23) - 1]))
        exponent = exponent_of(bias) - rng.randint(30, 35)
        sign = (bias >> 31) ^ (rng.random() < 0.8)
        yield pack(sign, exponent, rng.getrandbits(23)), bias
    for _ in range(30):
        yield subnormal(rng), rng.choice([subnormal(rng), 0, 0x80000000, normal(rng, 1, 20)])
        yield normal(rng, 1, 20), rng.choice([subnormal(rng), normal(rng, 1, 10)])
        yield normal(rng, 240, 254), rng.choice([normal(rng, 240, 254), 0x7F7FFFFF, 0xFF7FFFFF])
        yield normal(rng, 150, 254), normal(rng, 1, 100)
        yield normal(rng, 1, 100), normal(rng, 150, 254)
        # FP16 values widened, as INT4 rows carry them
        yield bits_of(sf.f16_to_f32(f16(rng.getrandbits(16)))), bits_of(
            sf.f16_to_f32(f16(rng.getrandbits(16))))


def dequant(rng):
    for scale, bias in dequant_pairs(rng):
        for code in range(256):
            expected = sf.f32_mul_add(from_integer(code), f32(scale), f32(bias))
            yield f"{code:02x} {scale:08x} {bias:08x} {f32_bits(expected):08x}"


# IEEE 754-2019 maximum from softfloat comparisons

def maximum(a, b):
    if f32(a).is_nan() or f32(b).is_nan():
        return FP32_NAN
    if sf.f32_eq(f32(a), f32(b)):
        return a if not a >> 31 else b
    return b if sf.f32_lt_quiet(f32(a), f32(b)) else a


def maximum_vectors(rng):
    pairs = [(a, b) for a in SPECIALS for b in SPECIALS]
    for _ in range(40000):
        a = any_value(rng)
        pairs.append((a, rng.choice([any_value(rng), a, a ^ 0x80000000, a + 1, a - 1])))
    for a, b in pairs:
        a &= 0xFFFFFFFF
        b &= 0xFFFFFFFF
        yield f"{a:08x} {b:08x} {maximum(a, b):08x}"


# widen every FP16 and BF16 pattern

def widen(_rng):
    for value in range(1 << 16):
        result = sf.f16_to_f32(f16(value))
        yield f"{value:04x} 0 {f32_bits(result):08x}"
    for value in range(1 << 16):
        result = sf.bf16_to_f32(bf16(value))
        yield f"{value:04x} 1 {f32_bits(result):08x}"


# narrow to FP16 and BF16

def narrow_value(value, is_bf16):
    if is_bf16:
        result = sf.f32_to_bf16(f32(value))
        return BF16_NAN if result.is_nan() else bits_of(result)
    result = sf.f32_to_f16(f32(value))
    return FP16_NAN if result.is_nan() else bits_of(result)


def narrow_inputs(rng):
    for value in SPECIALS:
        yield value
    for _ in range(30000):
        yield rng.getrandbits(32)
    for _ in range(4000):
        sign = rng.getrandbits(1)
        # ties and near ties for FP16 (13 dropped bits) and BF16 (16 dropped bits)
        for dropped in (13, 16):
            base = rng.getrandbits(23) & ~((1 << dropped) - 1)
            half = 1 << (dropped - 1)
            exponent = rng.randint(100, 150)
            for offset in (half, half - 1, half + 1):
                yield pack(sign, exponent, base | offset)
        # FP16 overflow threshold around 65504 and 65520
        yield (0x477FE000 + rng.randint(-4096, 4096)) | (sign << 31)
        yield (0x477FF000 + rng.randint(-2, 2)) | (sign << 31)
        # BF16 overflow threshold
        yield (0x7F7F8000 + rng.randint(-2, 2)) | (sign << 31)
        yield pack(sign, 254, rng.getrandbits(23))
        # FP16 subnormal outputs and the region below them
        yield pack(sign, rng.randint(96, 113), rng.getrandbits(23))
        yield pack(sign, rng.randint(96, 113), rng.getrandbits(23) & ~0xFFF | 0x1000)
        yield pack(sign, 102, 0)
        # BF16 subnormal outputs
        yield subnormal(rng)
        yield pack(sign, 0, (rng.getrandbits(7) << 16) | 0x8000)
        yield pack(sign, rng.choice([0, 1]), rng.getrandbits(23))


def narrow(rng):
    for value in narrow_inputs(rng):
        for is_bf16 in (0, 1):
            yield f"{value:08x} {is_bf16} {narrow_value(value, is_bf16):04x}"


# divide by an integer n, 1 <= n <= 2^24

def divisor_choice(rng):
    pick = rng.randint(0, 5)
    if pick == 0:
        return rng.randint(1, MAX_DIVISOR)
    if pick == 1:
        return 1 << rng.randint(0, 24)
    if pick == 2:
        return rng.choice([1, 2, 3, 5, 7, 9, 11, 13, 40, 100, MAX_DIVISOR - 1, MAX_DIVISOR])
    return rng.randint(1, 1 << rng.randint(1, 24))


def divide_inputs(rng):
    for value in SPECIALS:
        for divisor in (1, 2, 3, 7, 1000, MAX_DIVISOR - 1, MAX_DIVISOR):
            yield value, divisor
    for _ in range(50000):
        yield any_value(rng), divisor_choice(rng)
    for _ in range(10000):
        # subnormal and near-subnormal quotients
        yield rng.choice([subnormal(rng), normal(rng, 1, 30)]), divisor_choice(rng)
        # Ties need an even n: x = odd * (n / 2) * 2^-149, so x / n is an odd multiple of 2^-150.
        divisor = 2 * rng.choice([1, 2, 3, 7, 1 << rng.randint(1, 10), rng.randint(1, 999)])
        odd = 2 * rng.randint(0, max(0, ((1 << 24) // divisor - 1) // 2)) + 1
        numerator = odd * (divisor // 2)
        if numerator < (1 << 24):
            dividend = bits_of(from_integer(numerator) * f32(0x00000001))
            yield dividend | (rng.getrandbits(1) << 31), divisor
        # exact quotients
        multiple = rng.randint(1, 1 << 12)
        yield bits_of(from_integer(multiple * 3)) | (rng.getrandbits(1) << 31), 3
        yield bits_of(from_integer(multiple * 7)), 7


def divide(rng):
    for dividend, divisor in divide_inputs(rng):
        quotient = sf.f32_div(f32(dividend), from_integer(divisor))
        yield f"{dividend:08x} {divisor:07x} {f32_bits(quotient):08x}"


UNITS = [
    ("dequant", dequant),
    ("max", maximum_vectors),
    ("widen", widen),
    ("narrow", narrow),
    ("divide", divide),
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
