#!/usr/bin/env python3
"""Check pooled bags against float64 within the specified bound: the reference model's by default,
or with --rtl FILE the bags that a top-level test dumped from an RTL run."""

import argparse
import ctypes
import math
import pathlib
import subprocess
import sys
import tempfile

import ml_dtypes
import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
SOURCES = [MODEL / "fp.cpp", MODEL / "model.cpp", MODEL / "capi.cpp"]

FP32, FP16, BF16, INT8, INT4 = range(5)
SUM, WEIGHTED, MEAN, MAX = range(4)
OUT_FP32, OUT_FP16, OUT_BF16 = range(3)
FORMAT_NAMES = ["fp32", "fp16", "bf16", "int8", "int4"]
POOLING_NAMES = ["sum", "weighted", "mean", "max"]
OUTPUT_NAMES = ["fp32", "fp16", "bf16"]
BAGS_PER_CASE = 40


def build_library(directory):
    library = pathlib.Path(directory) / "libmkmodel.so"
    command = ["g++", "-O2", "-std=c++17", "-shared", "-fPIC", f"-I{MODEL}", "-o", str(library)]
    subprocess.run(command + [str(source) for source in SOURCES], check=True)
    handle = ctypes.CDLL(str(library))
    handle.mk_pool_bag.argtypes = [ctypes.c_uint32] * 6 + [ctypes.c_char_p, ctypes.c_void_p, ctypes.c_void_p]
    handle.mk_pool_bag.restype = ctypes.c_int
    return handle


def row_bytes(row_format, dim):
    return {FP32: 4 * dim, FP16: 2 * dim, BF16: 2 * dim, INT8: dim + 8, INT4: (dim + 1) // 2 + 4}[row_format]


def random_rows(rng, row_format, dim, count, specials):
    """Rows as bytes and their exact element values as float64."""
    size = row_bytes(row_format, dim)
    pitch = (size + 3) // 4 * 4
    raw = np.zeros((count, pitch), dtype=np.uint8)
    values = np.zeros((count, dim), dtype=np.float64)
    if row_format in (FP32, FP16, BF16):
        dtype = {FP32: np.float32, FP16: np.float16, BF16: ml_dtypes.bfloat16}[row_format]
        scale = {FP32: 4.0, FP16: 4.0, BF16: 4.0}[row_format]
        elements = (rng.standard_normal((count, dim)) * scale).astype(dtype)
        if row_format == FP32:
            tiny = rng.random((count, dim)) < 0.05
            elements[tiny] = (rng.standard_normal(int(tiny.sum())) * 1e-39).astype(np.float32)
        if specials:
            spots = rng.random((count, dim)) < 0.02
            elements[spots] = np.array(rng.choice([np.inf, -np.inf, np.nan], int(spots.sum()))).astype(dtype)
        raw[:, :size] = elements.view(np.uint8).reshape(count, size)
        values[:] = elements.astype(np.float64)
    elif row_format == INT8:
        codes = rng.integers(0, 256, (count, dim), dtype=np.uint8)
        scales = (rng.standard_normal(count) * 0.01).astype(np.float32)
        biases = (rng.standard_normal(count) * 0.5).astype(np.float32)
        raw[:, :dim] = codes
        raw[:, dim:dim + 4] = scales.view(np.uint8).reshape(count, 4)
        raw[:, dim + 4:dim + 8] = biases.view(np.uint8).reshape(count, 4)
        values[:] = codes * scales.astype(np.float64)[:, None] + biases.astype(np.float64)[:, None]
    else:
        codes = rng.integers(0, 16, (count, dim + (dim & 1)), dtype=np.uint8)
        packed = codes[:, 0::2] | (codes[:, 1::2] << 4)
        tail = (dim + 1) // 2
        scales = (rng.standard_normal(count) * 0.05).astype(np.float16)
        biases = (rng.standard_normal(count) * 0.5).astype(np.float16)
        raw[:, :tail] = packed
        raw[:, tail:tail + 2] = scales.view(np.uint8).reshape(count, 2)
        raw[:, tail + 2:tail + 4] = biases.view(np.uint8).reshape(count, 2)
        values[:] = codes[:, :dim] * scales.astype(np.float64)[:, None] + biases.astype(np.float64)[:, None]
    return raw, pitch, values


def unit_in_last_place(value, output_format):
    mantissa, min_exponent = {OUT_FP32: (23, -126), OUT_FP16: (10, -14), OUT_BF16: (7, -126)}[output_format]
    exponent = max(math.frexp(value)[1] - 1, min_exponent) if value else min_exponent
    return 2.0 ** (exponent - mantissa)


def largest(output_format):
    return {OUT_FP32: float(np.finfo(np.float32).max), OUT_FP16: 65504.0,
            OUT_BF16: float(ml_dtypes.finfo(ml_dtypes.bfloat16).max)}[output_format]


def decode(out, output_format, dim):
    dtype = {OUT_FP32: np.float32, OUT_FP16: np.float16, OUT_BF16: ml_dtypes.bfloat16}[output_format]
    return np.frombuffer(bytes(out), dtype=dtype, count=dim).astype(np.float64)


def check_bag(row_format, pooling, output_format, values, weights, result):
    """Return a description of the first element outside the bound, or None."""
    count, dim = values.shape
    quantized = row_format in (INT8, INT4)
    for e in range(dim):
        column = values[:, e]
        terms = weights * column
        seen = result[e]
        # a running sum that overflows FP32 gives an infinity, or NaN against an infinite term, even where the
        # exact result is finite
        if pooling != MAX and (math.isinf(seen) or math.isnan(seen)):
            finite = terms[np.isfinite(terms)]
            if len(finite):
                running = max(abs(math.fsum(finite[:k + 1])) for k in range(len(finite)))
                slack = (count + 2) * 2.0 ** -24 * math.fsum(np.abs(finite))
                if running + slack >= largest(OUT_FP32):
                    continue
        if np.isnan(terms).any() or (pooling != MAX and np.isposinf(terms).any() and np.isneginf(terms).any()):
            if not math.isnan(seen):
                return f"element {e}: expected NaN, got {seen}"
            continue
        if np.isinf(terms).any():
            expected = float(np.max(terms)) if pooling == MAX else float(terms[np.isinf(terms)][0])
            if math.isinf(expected):
                if seen != expected:
                    return f"element {e}: expected {expected}, got {seen}"
                continue
            terms = terms[np.isfinite(terms)]
            column = column[np.isfinite(column)]
        if pooling == MAX:
            exact = float(np.max(terms))
            bound = 2.0 ** -24 * float(np.max(np.abs(column))) if quantized else 0.0
        else:
            exact = math.fsum(terms)
            magnitude = math.fsum(np.abs(terms))
            bound = (count + 1) * 2.0 ** -24 * magnitude + count * 2.0 ** -149
            if quantized:
                bound += 2.0 ** -24 * magnitude
            if pooling == MEAN:
                exact /= count
                bound = bound / count + 2.0 ** -24 * abs(exact) + 2.0 ** -150
        if output_format != OUT_FP32:
            bound += 0.5 * unit_in_last_place(abs(exact) + bound, output_format)
        if abs(exact) + bound >= largest(output_format) and math.isinf(seen):
            continue
        if not abs(seen - exact) <= bound:
            return (f"element {e}: exact {exact!r}, got {seen!r}, error {abs(seen - exact):.3g} "
                    f"above bound {bound:.3g}")
    return None


def row_values(row_format, dim, raw):
    """Exact element values of one row, as float64, from its bytes."""
    raw = np.frombuffer(raw, dtype=np.uint8)
    if row_format in (FP32, FP16, BF16):
        dtype = {FP32: np.float32, FP16: np.float16, BF16: ml_dtypes.bfloat16}[row_format]
        return raw[:row_bytes(row_format, dim)].view(dtype).astype(np.float64)
    if row_format == INT8:
        scale, bias = raw[dim:dim + 8].view(np.float32).astype(np.float64)
        return raw[:dim].astype(np.float64) * scale + bias
    tail = (dim + 1) // 2
    scale, bias = raw[tail:tail + 4].view(np.float16).astype(np.float64)
    codes = np.empty(2 * tail, dtype=np.uint8)
    codes[0::2] = raw[:tail] & 0xF
    codes[1::2] = raw[:tail] >> 4
    return codes[:dim].astype(np.float64) * scale + bias


def check_dump(path):
    """Each line: format, pooling, output format, dim, count, weights, rows ('-' for a zeroed row), output."""
    failures = 0
    checked = 0
    lines = pathlib.Path(path).read_text().splitlines()
    for number, line in enumerate(lines, 1):
        fields = line.split()
        if len(fields) != 8:
            print(f"  line {number}: cannot parse")
            failures += 1
            continue
        row_format, pooling, output_format, dim, count = (int(field) for field in fields[:5])
        result = decode(bytes.fromhex(fields[7]), output_format, dim)
        checked += 1
        name = (f"line {number}: {FORMAT_NAMES[row_format]} {POOLING_NAMES[pooling]} "
                f"-> {OUTPUT_NAMES[output_format]} dim {dim} n {count}")
        if count == 0:
            if np.any(result != 0) or np.any(np.signbit(result)):
                failures += 1
                print(f"  {name}: empty bag not +0.0")
            continue
        weights = np.array([int(word, 16) for word in fields[5].split(",")], dtype=np.uint32)
        weights = weights.view(np.float32).astype(np.float64)
        values = np.zeros((count, dim), dtype=np.float64)
        for k, row in enumerate(fields[6].split(",")):
            if row != "-":
                values[k] = row_values(row_format, dim, bytes.fromhex(row))
        problem = check_bag(row_format, pooling, output_format, values, weights, result)
        if problem:
            failures += 1
            if failures <= 10:
                print(f"  {name}: {problem}")
    print(f"check_pooling: {checked} RTL bags from {path}, {failures} outside the bound")
    if failures or not checked:
        print("check_pooling: FAIL")
        return 1
    print("check_pooling: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", help="bags dumped from an RTL run")
    arguments = parser.parse_args()
    if arguments.rtl:
        with np.errstate(invalid="ignore", over="ignore"):
            return check_dump(arguments.rtl)
    rng = np.random.default_rng(4242)
    failures = 0
    checked = 0
    with tempfile.TemporaryDirectory() as directory:
        model = build_library(directory)
        for row_format in range(5):
            for pooling in range(4):
                for output_format in range(3):
                    for bag in range(BAGS_PER_CASE):
                        specials = bag % 8 == 7 and row_format in (FP32, FP16, BF16)
                        dim = int(rng.choice([8, 9, 16, 33, 64]))
                        count = int(rng.integers(1, 80))
                        raw, pitch, values = random_rows(rng, row_format, dim, count, specials)
                        if pooling == WEIGHTED:
                            weights = (rng.standard_normal(count) * 2).astype(np.float32)
                        else:
                            weights = np.ones(count, dtype=np.float32)
                        out = ctypes.create_string_buffer(4 * dim)
                        status = model.mk_pool_bag(row_format, pooling, output_format, dim, pitch, count,
                                                   raw.tobytes(), weights.ctypes.data, out)
                        checked += 1
                        name = (f"{FORMAT_NAMES[row_format]} {POOLING_NAMES[pooling]} "
                                f"-> {OUTPUT_NAMES[output_format]} dim {dim} n {count}")
                        if status != 0:
                            failures += 1
                            print(f"  {name}: model returned {status}")
                            continue
                        result = decode(out.raw, output_format, dim)
                        problem = check_bag(row_format, pooling, output_format, values,
                                            weights.astype(np.float64), result)
                        if problem:
                            failures += 1
                            if failures <= 10:
                                print(f"  {name}: {problem}")
    print(f"check_pooling: {checked} bags, {failures} outside the bound")
    if failures:
        print("check_pooling: FAIL")
        return 1
    print("check_pooling: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
