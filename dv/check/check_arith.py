#!/usr/bin/env python3
"""Check the reference model's arithmetic against Berkeley SoftFloat."""

import ctypes
import pathlib
import random
import subprocess
import sys
import tempfile

import softfloatpy as sf

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL_SOURCES = [ROOT / "dv" / "model" / "fp.cpp"]

F32_NAN = 0x7FC00000
F16_NAN = 0x7E00
BF16_NAN = 0x7FC0
RANDOM_COUNT = 40000

F32_SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0xFFBFFFFF, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF,
    0x33800000, 0x34000000, 0x3F7FFFFF, 0x3F800001, 0x4B800000, 0x4B7FFFFF,
    0x0C800000, 0x1F800000, 0x5F800000, 0x7E800000, 0x00400000, 0x477FE000,
    0x477FF000, 0x477FEFFF, 0x387FC000, 0x38800000, 0x33000000, 0x33000001,
]


def build_library(directory):
    library = pathlib.Path(directory) / "libmkfp.so"
    command = ["g++", "-O2", "-std=c++17", "-shared", "-fPIC", "-o", str(library)]
    command += [str(source) for source in MODEL_SOURCES]
    subprocess.run(command, check=True)
    handle = ctypes.CDLL(str(library))
    for name, arguments in [
        ("mk_f32_fma", 3), ("mk_f32_div", 2), ("mk_f32_maximum", 2),
        ("mk_f32_dequantize", 3), ("mk_f16_to_f32", 1), ("mk_bf16_to_f32", 1),
        ("mk_f32_to_f16", 1), ("mk_f32_to_bf16", 1),
    ]:
        function = getattr(handle, name)
        function.argtypes = [ctypes.c_uint32] * arguments
        function.restype = ctypes.c_uint32
    return handle


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def bf16(bits):
    return sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def canonical32(value):
    return F32_NAN if value.is_nan() else bits_of(value)


def ref_fma(a, b, c):
    return canonical32(sf.f32_mul_add(f32(a), f32(b), f32(c)))


def ref_div(a, b):
    return canonical32(sf.f32_div(f32(a), f32(b)))


def ref_dequantize(code, scale, bias):
    return canonical32(sf.f32_mul_add(sf.ui32_to_f32(sf.UInt32.from_int(code)), f32(scale), f32(bias)))


def ref_maximum(a, b):
    x, y = f32(a), f32(b)
    if x.is_nan() or y.is_nan():
        return F32_NAN
    if sf.f32_eq(x, y):
        if (a & 0x7FFFFFFF) == 0:
            return a & b
        return a
    return b if sf.f32_lt(x, y) else a


def ref_f16_to_f32(value):
    return canonical32(sf.f16_to_f32(f16(value)))


def ref_bf16_to_f32(value):
    return canonical32(sf.bf16_to_f32(bf16(value)))


def ref_f32_to_f16(value):
    result = sf.f32_to_f16(f32(value))
    return F16_NAN if result.is_nan() else bits_of(result)


def ref_f32_to_bf16(value):
    result = sf.f32_to_bf16(f32(value))
    return BF16_NAN if sf.bf16_is_nan(result) else bits_of(result)


def random_f32(rng):
    kind = rng.random()
    sign = rng.getrandbits(1) << 31
    if kind < 0.05:
        return rng.choice(F32_SPECIALS) ^ (sign if rng.random() < 0.5 else 0)
    if kind < 0.15:
        return sign | rng.randint(1, 0x7FFFFF)
    if kind < 0.25:
        return sign | (rng.randint(1, 40) << 23) | rng.getrandbits(23)
    if kind < 0.35:
        return sign | (rng.randint(215, 254) << 23) | rng.getrandbits(23)
    if kind < 0.45:
        mantissa = rng.getrandbits(rng.randint(1, 6)) << rng.randint(0, 17)
        return sign | (rng.randint(100, 154) << 23) | (mantissa & 0x7FFFFF)
    return sign | (rng.randint(1, 254) << 23) | rng.getrandbits(23)


def near(rng, value):
    """A value close to value in magnitude, to exercise cancellation."""
    exponent = (value >> 23) & 0xFF
    shift = rng.randint(-30, 30)
    exponent = min(max(exponent + shift, 0), 254)
    return ((value & 0x807FFFFF) ^ (rng.getrandbits(rng.randint(0, 23)))) | (exponent << 23)


def fma_vectors(rng):
    for a in F32_SPECIALS:
        for b in F32_SPECIALS[:12]:
            yield a, b, rng.choice(F32_SPECIALS)
    for _ in range(RANDOM_COUNT):
        a = random_f32(rng)
        b = random_f32(rng)
        if rng.random() < 0.4:
            product = bits_of(sf.f32_mul(f32(a), f32(b)))
            c = near(rng, product) ^ (0x80000000 if rng.random() < 0.7 else 0)
        else:
            c = random_f32(rng)
        yield a, b, c


def dequantize_vectors(rng):
    for _ in range(RANDOM_COUNT):
        code = rng.randint(0, 255)
        kind = rng.random()
        if kind < 0.3:
            scale = random_f32(rng)
            bias = random_f32(rng)
        elif kind < 0.6:
            scale = f16_as_f32(rng)
            bias = f16_as_f32(rng)
        else:
            scale = (rng.randint(100, 130) << 23) | rng.getrandbits(23)
            scale |= rng.getrandbits(1) << 31
            product = bits_of(sf.f32_mul(sf.ui32_to_f32(sf.UInt32.from_int(code)), f32(scale)))
            bias = near(rng, product) ^ (0x80000000 if rng.random() < 0.7 else 0)
        yield code, scale, bias


def f16_as_f32(rng):
    return ref_f16_to_f32(rng.getrandbits(16))


def narrow_vectors(rng):
    yield from F32_SPECIALS
    for _ in range(RANDOM_COUNT):
        kind = rng.random()
        sign = rng.getrandbits(1) << 31
        if kind < 0.3:
            yield sign | (rng.randint(96, 145) << 23) | rng.getrandbits(23)
        elif kind < 0.5:
            # ties and near ties at the 16-bit rounding points
            low = rng.choice([0x1000, 0x0FFF, 0x1001, 0x8000, 0x7FFF, 0x8001, 0x2000, 0x3000])
            mantissa = (rng.getrandbits(23) & ~0xFFFF) | low
            yield sign | (rng.randint(100, 145) << 23) | (mantissa & 0x7FFFFF)
        else:
            yield random_f32(rng)


def maximum_vectors(rng):
    for a in F32_SPECIALS:
        for b in F32_SPECIALS:
            yield a, b
    for _ in range(RANDOM_COUNT):
        a = random_f32(rng)
        b = a ^ rng.getrandbits(rng.randint(0, 31)) if rng.random() < 0.5 else random_f32(rng)
        yield a, b


def division_vectors(rng):
    for a in F32_SPECIALS:
        for b in F32_SPECIALS:
            yield a, b
    for _ in range(RANDOM_COUNT):
        a = random_f32(rng)
        if rng.random() < 0.6:
            count = rng.choice([rng.randint(1, 64), rng.randint(1, 1 << 24)])
            b = bits_of(sf.ui32_to_f32(sf.UInt32.from_int(count)))
        else:
            b = random_f32(rng)
        yield a, b


def run_check(name, vectors, model, reference, width=8):
    failures = 0
    count = 0
    for operands in vectors:
        count += 1
        expected = reference(*operands)
        seen = model(*operands)
        if expected != seen:
            failures += 1
            if failures <= 10:
                text = " ".join(f"{value:0{width}x}" for value in operands)
                print(f"  {name} {text}: expected {expected:0{width}x}, model {seen:0{width}x}")
    print(f"{name}: {count} vectors, {failures} mismatches")
    return failures


def main():
    rng = random.Random(7001)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    with tempfile.TemporaryDirectory() as directory:
        model = build_library(directory)
        failures = 0
        failures += run_check("fma", fma_vectors(rng), model.mk_f32_fma, ref_fma)
        failures += run_check("dequantize", dequantize_vectors(rng), model.mk_f32_dequantize, ref_dequantize)
        failures += run_check("widen_f16", ((v,) for v in range(1 << 16)), model.mk_f16_to_f32, ref_f16_to_f32)
        failures += run_check("widen_bf16", ((v,) for v in range(1 << 16)), model.mk_bf16_to_f32, ref_bf16_to_f32)
        failures += run_check("narrow_f16", ((v,) for v in narrow_vectors(rng)), model.mk_f32_to_f16, ref_f32_to_f16)
        failures += run_check("narrow_bf16", ((v,) for v in narrow_vectors(rng)), model.mk_f32_to_bf16, ref_f32_to_bf16)
        failures += run_check("maximum", maximum_vectors(rng), model.mk_f32_maximum, ref_maximum)
        failures += run_check("division", division_vectors(rng), model.mk_f32_div, ref_div)
    if failures:
        print(f"check_arith: FAIL ({failures} mismatches)")
        return 1
    print("check_arith: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
