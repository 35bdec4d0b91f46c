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
MODEL = ROOT / "dv" / "model"
MODEL_SOURCES = [MODEL / "fp.cpp", MODEL / "model.cpp", MODEL / "capi.cpp"]

F32_NAN = 0x7FC00000
F16_NAN = 0x7E00
BF16_NAN = 0x7FC0
F32_ONE = 0x3F800000
RANDOM_COUNT = 40000
FP32, FP16, BF16 = range(3)
SUM, WEIGHTED, MEAN = range(3)

F32_SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0xFFBFFFFF, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF,
    0x33800000, 0x34000000, 0x3F7FFFFF, 0x3F800001, 0x4B800000, 0x4B7FFFFF,
    0x0C800000, 0x1F800000, 0x5F800000, 0x7E800000, 0x00400000, 0x477FE000,
    0x477FF000, 0x477FEFFF, 0x387FC000, 0x38800000, 0x33000000, 0x33000001,
]

F16_SPECIALS = [
    0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7C01, 0x7DFF, 0x0001, 0x8001,
    0x03FF, 0x83FF, 0x0400, 0x8400, 0x3C00, 0xBC00, 0x7BFF, 0xFBFF, 0x3BFF, 0x3C01,
    0x0200, 0x5BFF, 0x6400,
]

BF16_SPECIALS = [
    0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0xFFC0, 0x7F81, 0x7FBF, 0x0001, 0x8001,
    0x007F, 0x807F, 0x0080, 0x8080, 0x3F80, 0xBF80, 0x7F7F, 0xFF7F, 0x3F7F, 0x3F81,
    0x0040, 0x4B80,
]

# largest finite value and smallest normal of each table format, as fp32 bits
LARGEST = {FP32: 0x7F7FFFFF, FP16: 0x477FE000, BF16: 0x7F7F0000}
SMALLEST_NORMAL = {FP32: 0x00800000, FP16: 0x38800000, BF16: 0x00800000}
SUBNORMAL_MASK = {FP16: 0x83FF, BF16: 0x807F}
EXPONENT_MASK = {FP32: 0x7F800000, FP16: 0x7C00, BF16: 0x7F80}


def build_library(directory):
    library = pathlib.Path(directory) / "libmkfp.so"
    command = ["g++", "-O2", "-std=c++17", "-shared", "-fPIC", f"-I{MODEL}", "-o", str(library)]
    command += [str(source) for source in MODEL_SOURCES]
    subprocess.run(command, check=True)
    handle = ctypes.CDLL(str(library))
    for name, arguments in [
        ("mk_f32_fma", 3), ("mk_f32_div", 2), ("mk_f32_maximum", 2),
        ("mk_f32_dequantize", 3), ("mk_f16_to_f32", 1), ("mk_bf16_to_f32", 1),
        ("mk_f32_to_f16", 1), ("mk_f32_to_bf16", 1), ("mk_scatter_element", 5),
        ("mk_scatter_coefficient", 3),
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


def widen(value, element_format):
    if element_format == FP16:
        return ref_f16_to_f32(value)
    if element_format == BF16:
        return ref_bf16_to_f32(value)
    return value


def narrow(value, element_format):
    if element_format == FP16:
        return ref_f32_to_f16(value)
    if element_format == BF16:
        return ref_f32_to_bf16(value)
    return value


def ref_scatter(table_format, gradient_format, coefficient, gradient, value):
    total = ref_fma(coefficient, widen(gradient, gradient_format), widen(value, table_format))
    return narrow(total, table_format)


def ref_coefficient(pooling, weight, count):
    if pooling == WEIGHTED:
        return weight
    if pooling == MEAN:
        return ref_div(F32_ONE, bits_of(sf.ui32_to_f32(sf.UInt32.from_int(count))))
    return F32_ONE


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


def random_element(rng, element_format):
    if element_format == FP32:
        return random_f32(rng)
    specials = F16_SPECIALS if element_format == FP16 else BF16_SPECIALS
    kind = rng.random()
    if kind < 0.1:
        return rng.choice(specials)
    if kind < 0.2:
        # subnormal
        return (rng.getrandbits(1) << 15) | rng.randint(1, 0x3FF if element_format == FP16 else 0x7F)
    return narrow(random_f32(rng), element_format) if kind < 0.5 else rng.getrandbits(16)


def random_coefficient(rng):
    kind = rng.random()
    if kind < 0.2:
        return F32_ONE
    if kind < 0.4:
        return ref_coefficient(MEAN, 0, rng.choice([rng.randint(1, 64), rng.randint(1, 1 << 24)]))
    if kind < 0.5:
        return rng.choice(F32_SPECIALS)
    return random_f32(rng)


def tie(rng, table_format, sign):
    """An fp32 value that lies halfway between two neighbours of the table format, or next to such a point."""
    low = {FP32: 0, FP16: 0x1000, BF16: 0x8000}[table_format]
    step = rng.choice([0, 0, 0, 1, -1])
    if table_format == FP16 and rng.random() < 0.3:
        # below the fp16 normal range the rounding point moves up one bit per binade
        exponent = rng.randint(103, 112)
        shift = 113 - exponent
        low = 0x1000 << shift
        mantissa = (rng.getrandbits(23) & ~((low << 1) - 1)) | low
    else:
        exponent = rng.randint(113, 142) if table_format == FP16 else rng.randint(1, 254)
        mantissa = (rng.getrandbits(23) & ~((low << 1) - 1)) | low
    return sign | (exponent << 23) | ((mantissa + step) & 0x7FFFFF)


def scatter_vectors(rng):
    """(table format, gradient format, c, g, x) with g and x in their own encodings."""
    specials = {FP32: F32_SPECIALS, FP16: F16_SPECIALS, BF16: BF16_SPECIALS}
    for table_format in (FP32, FP16, BF16):
        for gradient_format in (FP32, FP16, BF16):
            for value in specials[table_format]:
                for gradient in specials[gradient_format][:12]:
                    yield table_format, gradient_format, rng.choice([F32_ONE, random_coefficient(rng)]), \
                        gradient, value
    for _ in range(2 * RANDOM_COUNT):
        table_format = rng.randrange(3)
        gradient_format = rng.randrange(3)
        sign = rng.getrandbits(1) << 31
        kind = rng.random()
        if kind < 0.3:
            coefficient = random_coefficient(rng)
            gradient = random_element(rng, gradient_format)
            value = random_element(rng, table_format)
        elif kind < 0.5:
            # the product cancels most of the row value
            value = random_element(rng, table_format)
            coefficient = random_coefficient(rng)
            quotient = ref_div(widen(value, table_format), coefficient) ^ 0x80000000
            gradient = narrow(near(rng, quotient) if rng.random() < 0.5 else quotient, gradient_format)
        elif kind < 0.7:
            # the sum lands on or next to a rounding tie of the table format
            value = 0 if rng.random() < 0.5 else (0x8000 if table_format != FP32 else 0x80000000)
            gradient_format = FP32
            coefficient = F32_ONE
            gradient = tie(rng, table_format, sign)
            if rng.random() < 0.5:
                shift = rng.randint(1, 20)
                coefficient = (127 + shift) << 23
                gradient = max(((gradient >> 23) & 0xFF) - shift, 1) << 23 | (gradient & 0x807FFFFF)
        elif kind < 0.85:
            # overflow of the table format
            value = narrow(LARGEST[table_format], table_format) ^ (sign >> (16 if table_format != FP32 else 0))
            coefficient = random_coefficient(rng) if rng.random() < 0.3 else F32_ONE
            magnitude = near(rng, LARGEST[table_format]) & 0x7FFFFFFF
            gradient = narrow(magnitude | sign, gradient_format)
        else:
            # subnormal rows and results
            value = narrow(near(rng, SMALLEST_NORMAL[table_format]) & 0x807FFFFF, table_format)
            if rng.random() < 0.5:
                value = narrow(rng.getrandbits(1) << 31 | rng.randint(1, 0x7FFFFF), table_format) \
                    if table_format == FP32 else random_element(rng, table_format) & SUBNORMAL_MASK[table_format]
            coefficient = rng.choice([F32_ONE, 0x3F000000, 0x40000000, random_coefficient(rng)])
            gradient = narrow(near(rng, SMALLEST_NORMAL[table_format]) ^ sign, gradient_format)
        yield table_format, gradient_format, coefficient, gradient, value


def scatter_kinds(vectors):
    """Count the results that are NaN, overflow, subnormal or a rounding tie, per table format."""
    kinds = {table_format: dict.fromkeys(("nan", "overflow", "subnormal", "tie"), 0) for table_format in range(3)}
    for table_format, gradient_format, coefficient, gradient, value in vectors:
        total = ref_fma(coefficient, widen(gradient, gradient_format), widen(value, table_format))
        result = narrow(total, table_format)
        exponent = result & EXPONENT_MASK[table_format]
        mantissa = result & (EXPONENT_MASK[table_format] - 1) & ~EXPONENT_MASK[table_format]
        count = kinds[table_format]
        finite_inputs = all((widen(operand, element_format) & 0x7F800000) != 0x7F800000 for operand, element_format
                            in ((coefficient, FP32), (gradient, gradient_format), (value, table_format)))
        if exponent == EXPONENT_MASK[table_format]:
            count["nan" if mantissa else "overflow"] += mantissa != 0 or finite_inputs
        elif exponent == 0 and mantissa:
            count["subnormal"] += 1
        elif table_format != FP32 and total & 0x7FFFFFFF and widen(result, table_format) != total:
            count["tie"] += narrow(total - 1, table_format) != narrow(total + 1, table_format)
    return kinds


def coefficient_vectors(rng):
    for count in list(range(1, 300)) + [1 << k for k in range(25)] + [(1 << 24) - 1, 3 << 20, 5 * 7 * 11 * 13]:
        yield MEAN, rng.getrandbits(32), count
    for _ in range(RANDOM_COUNT // 4):
        pooling = rng.randrange(3)
        weight = rng.choice(F32_SPECIALS) if rng.random() < 0.2 else random_f32(rng)
        yield pooling, weight, rng.randint(1, 1 << 24)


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
        vectors = list(scatter_vectors(rng))
        failures += run_check("scatter_update", vectors, model.mk_scatter_element, ref_scatter)
        for table_format, count in scatter_kinds(vectors).items():
            wanted = [kind for kind in count if not (table_format == FP32 and kind == "tie")]
            print(f"  {['fp32', 'fp16', 'bf16'][table_format]} table: "
                  + ", ".join(f"{count[kind]} {kind}" for kind in wanted))
            missing = [kind for kind in wanted if count[kind] == 0]
            if missing:
                print(f"  no {' or '.join(missing)} result among the scatter vectors")
                failures += 1
        failures += run_check("scatter_coefficient", coefficient_vectors(rng), model.mk_scatter_coefficient,
                              ref_coefficient)
    if failures:
        print(f"check_arith: FAIL ({failures} mismatches)")
        return 1
    print("check_arith: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
