#!/usr/bin/env python3
"""Check the reference model's Adagrad arithmetic against Berkeley SoftFloat, and the rows and momenta of
generated Adagrad jobs against float64 intervals."""

import ctypes
import math
import pathlib
import random
import subprocess
import sys
import tempfile

import ml_dtypes
import numpy as np
import softfloatpy as sf

from check_arith import (F32_NAN, F32_ONE, F32_SPECIALS, bits_of, canonical32, f32, narrow, near, random_element,
                         random_f32, ref_div, ref_fma, widen)

ROOT = pathlib.Path(__file__).resolve().parents[2]
MODEL = ROOT / "dv" / "model"
SOURCES = [MODEL / "fp.cpp", MODEL / "model.cpp", MODEL / "capi.cpp"]

FP32, FP16, BF16 = range(3)
SUM, WEIGHTED = range(2)
STATUS_OK, STATUS_OK_FLAGGED, STATUS_WRITE_ERROR = 0, 1, 8
TABLE_READ, GRADIENT_READ, TABLE_WRITE, MOMENTUM_READ, MOMENTUM_WRITE = range(5)
LANES = 64
BEAT = 64
RANDOM_COUNT = 20000
FOLD_COUNT = 600
JOBS_PER_CASE = 8
FORMAT_NAMES = ["fp32", "fp16", "bf16"]
DTYPES = {FP32: np.float32, FP16: np.float16, BF16: ml_dtypes.bfloat16}
F32_LARGEST = float(np.finfo(np.float32).max)

# Every FP32 result lies within a relative 2^-24 and an absolute 2^-150 of the exact operation on its
# operands, and a 16-bit row element within a relative u and an absolute h of its FP32 value. The float64
# intervals add 2^-50 to the relative term to cover their own rounding.
F32_RELATIVE = 2.0 ** -24 + 2.0 ** -50
F32_ABSOLUTE = 2.0 ** -150
NARROW = {FP32: (0.0, 0.0), FP16: (2.0 ** -11 + 2.0 ** -50, 2.0 ** -25), BF16: (2.0 ** -8 + 2.0 ** -50, 2.0 ** -134)}
NARROW_LARGEST = {FP32: F32_LARGEST, FP16: 65504.0, BF16: float(ml_dtypes.finfo(ml_dtypes.bfloat16).max)}


def build_library(directory):
    library = pathlib.Path(directory) / "libmkadagrad.so"
    command = ["g++", "-O2", "-std=c++17", "-shared", "-fPIC", f"-I{MODEL}", "-o", str(library)]
    subprocess.run(command + [str(source) for source in SOURCES], check=True)
    handle = ctypes.CDLL(str(library))
    for name, arguments in [("mk_f32_sqrt", 1), ("mk_f32_add", 2), ("mk_f32_div", 2), ("mk_adagrad_momentum", 3),
                            ("mk_adagrad_step", 3), ("mk_adagrad_element", 4)]:
        function = getattr(handle, name)
        function.argtypes = [ctypes.c_uint32] * arguments
        function.restype = ctypes.c_uint32
    handle.mk_adagrad_sum_of_squares.argtypes = [ctypes.c_void_p, ctypes.c_uint32]
    handle.mk_adagrad_sum_of_squares.restype = ctypes.c_uint32
    handle.mk_adagrad_job.argtypes = [ctypes.c_uint32] * 6 + [ctypes.c_void_p] * 2 + [ctypes.c_uint32] * 2 + \
        [ctypes.c_void_p] * 4 + [ctypes.c_uint32] * 4 + [ctypes.c_void_p] * 4
    handle.mk_adagrad_job.restype = ctypes.c_int
    return handle


# softfloat references

def ref_sqrt(a):
    return canonical32(sf.f32_sqrt(f32(a)))


def ref_add(a, b):
    return canonical32(sf.f32_add(f32(a), f32(b)))


def ref_from_u32(value):
    return bits_of(sf.ui32_to_f32(sf.UInt32.from_int(value)))


def ref_momentum(momentum, total, dim):
    return ref_add(momentum, ref_div(total, ref_from_u32(dim)))


def ref_step(momentum, lr, eps):
    return ref_div(lr, ref_add(ref_sqrt(momentum), eps))


def ref_element(table_format, step, gradient, value):
    return narrow(ref_fma(step ^ 0x80000000, gradient, widen(value, table_format)), table_format)


def ref_sum_of_squares(values):
    lanes = [0] * LANES
    for e, value in enumerate(values):
        lanes[e % LANES] = ref_fma(value, value, lanes[e % LANES])
    half = LANES // 2
    while half:
        for lane in range(half):
            lanes[lane] = ref_add(lanes[lane], lanes[lane + half])
        half //= 2
    return lanes[0]


# vectors

def sqrt_vectors(rng):
    yield from ((value,) for value in F32_SPECIALS)
    for _ in range(RANDOM_COUNT):
        kind = rng.random()
        if kind < 0.2:
            # squares and their neighbours, where the root is exact or a tie is closest
            root = rng.randint(1, (1 << 24) - 1)
            value = ref_fma(ref_from_u32(root), ref_from_u32(root), 0)
            yield ((value + rng.choice([-1, 0, 0, 1])) & 0xFFFFFFFF,)
        elif kind < 0.35:
            yield (rng.randint(1, 0x7FFFFF) | (rng.getrandbits(1) << 31 if rng.random() < 0.2 else 0),)
        else:
            yield (random_f32(rng),)


def add_vectors(rng):
    for a in F32_SPECIALS:
        for b in F32_SPECIALS:
            yield a, b
    for _ in range(RANDOM_COUNT):
        a = random_f32(rng)
        yield a, (near(rng, a) ^ (0x80000000 if rng.random() < 0.5 else 0)) if rng.random() < 0.5 \
            else random_f32(rng)


def divide_vectors(rng):
    for a in F32_SPECIALS:
        for b in F32_SPECIALS:
            yield a, b
    for _ in range(RANDOM_COUNT):
        yield random_f32(rng), random_f32(rng)


def momentum_vectors(rng):
    dims = [8, 9, 63, 64, 65, 100, 127, 128, 768, 1000, 1023, 1024]
    for momentum in F32_SPECIALS[:18]:
        for total in F32_SPECIALS[:18]:
            yield momentum, total, rng.choice(dims)
    for _ in range(RANDOM_COUNT):
        total = random_f32(rng) & 0x7FFFFFFF if rng.random() < 0.9 else random_f32(rng)
        momentum = random_f32(rng) & 0x7FFFFFFF if rng.random() < 0.8 else random_f32(rng)
        if rng.random() < 0.3:
            momentum = near(rng, total) & 0x7FFFFFFF
        yield momentum, total, rng.choice(dims) if rng.random() < 0.5 else rng.randint(8, 1024)


def step_vectors(rng):
    for momentum in F32_SPECIALS:
        yield momentum, rng.choice([0x3C23D70A, 0x3F800000, random_f32(rng)]), rng.choice(F32_SPECIALS)
    for _ in range(RANDOM_COUNT):
        momentum = random_f32(rng) & 0x7FFFFFFF if rng.random() < 0.9 else random_f32(rng)
        lr = random_f32(rng) & 0x7FFFFFFF if rng.random() < 0.8 else random_f32(rng)
        eps = rng.choice([0x322BCC77, 0x2EDBE6FF, 0x3089705F, 0, random_f32(rng)])
        yield momentum, lr, eps


def element_vectors(rng):
    specials = {FP32: F32_SPECIALS, FP16: [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E01, 0x0001, 0x83FF, 0x7BFF],
                BF16: [0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC1, 0x0001, 0x807F, 0x7F7F]}
    for table_format in (FP32, FP16, BF16):
        for value in specials[table_format]:
            for step in F32_SPECIALS[:12]:
                yield table_format, step, rng.choice(F32_SPECIALS), value
    for _ in range(2 * RANDOM_COUNT):
        table_format = rng.randrange(3)
        value = random_element(rng, table_format)
        step = random_f32(rng) & 0x7FFFFFFF if rng.random() < 0.8 else random_f32(rng)
        if rng.random() < 0.4:
            # the step cancels most of the row value
            gradient = ref_div(widen(value, table_format), step)
            gradient = near(rng, gradient) if rng.random() < 0.5 else gradient
        else:
            gradient = random_f32(rng)
        yield table_format, step, gradient, value


def fold_vectors(rng):
    dims = [8, 31, 32, 33, 63, 64, 65, 127, 128, 129, 200, 512, 1023, 1024]
    for count in range(FOLD_COUNT):
        dim = dims[count % len(dims)]
        kind = count % 5
        if kind == 0:
            values = [random_f32(rng) for _ in range(dim)]
        elif kind == 1:
            # subnormal squares and sums
            values = [rng.getrandbits(1) << 31 | (rng.randint(20, 70) << 23) | rng.getrandbits(23) for _ in range(dim)]
        elif kind == 2:
            # sums at the edge of overflow
            values = [rng.getrandbits(1) << 31 | (rng.randint(186, 191) << 23) | rng.getrandbits(23)
                      for _ in range(dim)]
        elif kind == 3:
            values = [rng.getrandbits(1) << 31 | (rng.randint(110, 140) << 23) | rng.getrandbits(23)
                      for _ in range(dim)]
        else:
            values = [random_f32(rng) if rng.random() < 0.5 else rng.choice(F32_SPECIALS) for _ in range(dim)]
        yield values


def run_check(name, vectors, model, reference):
    failures = 0
    count = 0
    for operands in vectors:
        count += 1
        expected = reference(*operands)
        seen = model(*operands)
        if expected != seen:
            failures += 1
            if failures <= 10:
                text = " ".join(f"{value:08x}" for value in operands)
                print(f"  {name} {text}: expected {expected:08x}, model {seen:08x}")
    print(f"{name}: {count} vectors, {failures} mismatches")
    return failures


def check_fold(model, rng):
    failures = 0
    count = 0
    for values in fold_vectors(rng):
        count += 1
        array = np.array(values, dtype=np.uint32)
        seen = model.mk_adagrad_sum_of_squares(array.ctypes.data, len(values))
        expected = ref_sum_of_squares(values)
        if seen != expected:
            failures += 1
            if failures <= 10:
                print(f"  fold dim {len(values)}: expected {expected:08x}, model {seen:08x}")
    print(f"fold: {count} vectors, {failures} mismatches")
    return failures


# float64 intervals

def widen_interval(low, high, relative=F32_RELATIVE, absolute=F32_ABSOLUTE):
    return low - np.abs(low) * relative - absolute, high + np.abs(high) * relative + absolute


def multiply_interval(a_low, a_high, b_low, b_high):
    products = np.array([a_low * b_low, a_low * b_high, a_high * b_low, a_high * b_high])
    return products.min(axis=0), products.max(axis=0)


def square_interval(low, high):
    squares_low = np.where(low >= 0, low * low, np.where(high <= 0, high * high, 0.0))
    return squares_low, np.maximum(low * low, high * high)


def bounded(*values):
    return all(np.all(np.isfinite(value)) and np.all(np.abs(value) < F32_LARGEST) for value in values)


def run_interval(table_format, dim, row_low, row_high, momentum_low, momentum_high, terms, lr, eps):
    """Intervals of the row and momentum after one step, or None when a value may overflow or is not a number.
    terms: per contributing position, the coefficient times the widened gradient, exact in float64."""
    total_low = np.zeros(dim)
    total_high = np.zeros(dim)
    for term in terms:
        total_low, total_high = widen_interval(total_low + term, total_high + term)
    square_low, square_high = square_interval(total_low, total_high)
    lanes_low = np.zeros(LANES)
    lanes_high = np.zeros(LANES)
    for word in range((dim + LANES - 1) // LANES):
        part = slice(word * LANES, min(dim, (word + 1) * LANES))
        width = part.stop - part.start
        lanes_low[:width], lanes_high[:width] = widen_interval(lanes_low[:width] + square_low[part],
                                                               lanes_high[:width] + square_high[part])
    half = LANES // 2
    while half:
        lanes_low[:half], lanes_high[:half] = widen_interval(lanes_low[:half] + lanes_low[half:2 * half],
                                                             lanes_high[:half] + lanes_high[half:2 * half])
        half //= 2
    sum_low, sum_high = lanes_low[0], lanes_high[0]
    if not bounded(total_low, total_high, sum_low, sum_high):
        return None
    quotient_low, quotient_high = widen_interval(sum_low / dim, sum_high / dim)
    new_momentum_low, new_momentum_high = widen_interval(momentum_low + quotient_low, momentum_high + quotient_high)
    if new_momentum_high < 0 or not bounded(new_momentum_low, new_momentum_high):
        return None
    root_low, root_high = widen_interval(math.sqrt(max(new_momentum_low, 0.0)), math.sqrt(new_momentum_high))
    divisor_low, divisor_high = widen_interval(root_low + eps, root_high + eps)
    if divisor_low <= 0:
        return None
    quotients = (lr / divisor_high, lr / divisor_low)
    step_low, step_high = widen_interval(min(quotients), max(quotients))
    if not bounded(step_low, step_high):
        return None
    # a NaN row element stays NaN and touches no other element
    nan = np.isnan(row_low) | np.isnan(row_high)
    row_low = np.where(nan, 0.0, row_low)
    row_high = np.where(nan, 0.0, row_high)
    product_low, product_high = multiply_interval(-step_high, -step_low, total_low, total_high)
    value_low, value_high = widen_interval(row_low + product_low, row_high + product_high)
    relative, absolute = NARROW[table_format]
    value_low, value_high = widen_interval(value_low, value_high, relative, absolute)
    if not bounded(value_low, value_high) or max(np.max(np.abs(value_low)), np.max(np.abs(value_high))) >= \
            NARROW_LARGEST[table_format]:
        return None
    value_low[nan] = np.nan
    value_high[nan] = np.nan
    return value_low, value_high, new_momentum_low, new_momentum_high


# generated jobs

def random_values(rng, element_format, shape, scale, nans):
    values = (rng.standard_normal(shape) * scale).astype(np.float32).astype(DTYPES[element_format])
    if nans:
        spots = rng.random(shape) < 0.01
        values[spots] = np.nan
    return values


def overlaps(errors, kinds, start, end):
    return any(kind in kinds and offset < end and start < offset + size for kind, offset, size in errors)


def beats_of(start, size):
    return start // BEAT * BEAT, (start + size + BEAT - 1) // BEAT * BEAT


def random_job(rng, table_format, pooling, gradient_format, job):
    dim = int(rng.choice([8, 9, 33, 64, 65, 128, 200]))
    rows = int(rng.choice([4, 16, 64]))
    bags = int(rng.integers(1, 12))
    positions = int(rng.integers(1, 48))
    element_bytes = 4 if table_format == FP32 else 2
    pitch = (dim * element_bytes + 3) // 4 * 4 + 4 * int(rng.integers(0, 3))
    kind = job % JOBS_PER_CASE
    nans = kind == 7
    tiny = kind == 6
    scale = {FP32: 1e-36, FP16: 1e-5, BF16: 1e-36}[table_format] if tiny else 2.0
    table = random_values(rng, table_format, (rows, dim), scale, nans)
    raw = rng.integers(0, 256, (rows, pitch), dtype=np.uint8)
    raw[:, :dim * element_bytes] = table.view(np.uint8).reshape(rows, dim * element_bytes)
    momenta = np.abs(rng.standard_normal(rows) * (1e-38 if tiny else 3.0)).astype(np.float32)
    if kind == 5:
        momenta[rng.random(rows) < 0.3] = 0.0
    if nans:
        momenta[rng.random(rows) < 0.05] = np.float32(np.nan)
        momenta.view(np.uint32)[rng.random(rows) < 0.05] = 0x7F800001

    # indices sorted by value, with unsorted jobs, repeats and values past the rows
    indices = rng.integers(0, rows, positions).astype(np.uint32)
    if kind not in (2, 4):
        indices.sort()
    if kind == 3:
        indices[:] = indices[0]
    outside = rng.random(positions) < 0.05
    indices[outside] = rows + rng.integers(0, 1000, int(outside.sum()))
    bag_numbers = rng.integers(0, bags, positions).astype(np.uint32)
    beyond = rng.random(positions) < 0.05
    bag_numbers[beyond] = bags + rng.integers(0, 4, int(beyond.sum()))
    weights = (rng.standard_normal(positions) * 2).astype(np.float32)
    gradient_bytes = 4 if gradient_format == FP32 else 2
    stride = (dim * gradient_bytes + 3) // 4 * 4
    gradients = random_values(rng, gradient_format, (bags, dim), scale if tiny else 1.0, nans)
    gradient_raw = np.zeros((bags, stride), dtype=np.uint8)
    gradient_raw[:, :dim * gradient_bytes] = gradients.view(np.uint8).reshape(bags, dim * gradient_bytes)
    lr = np.float32(rng.choice([0.01, 0.1, 1.0, 3.5]))
    eps = np.float32(rng.choice([1e-8, 1e-10, 0.0, 1e-3]))

    errors = []
    if kind in (1, 2):
        for _ in range(int(rng.integers(1, 4))):
            error_kind = int(rng.integers(0, 5))
            region = {GRADIENT_READ: bags * stride, MOMENTUM_READ: 4 * rows, MOMENTUM_WRITE: 4 * rows}.get(
                error_kind, rows * pitch)
            errors.append((error_kind, int(rng.integers(0, region)), int(rng.integers(1, 9))))
    return dict(dim=dim, rows=rows, bags=bags, pitch=pitch, raw=raw, momenta=momenta, indices=indices,
                bag_numbers=bag_numbers, weights=weights, gradients=gradients, gradient_raw=gradient_raw,
                stride=stride, lr=lr, eps=eps, errors=errors)


def expected_runs(job, table_format, pooling):
    """Flagged count, status and the runs, each (row, contributing positions, writes), from the rules alone."""
    dim, rows, bags, pitch, errors = job["dim"], job["rows"], job["bags"], job["pitch"], job["errors"]
    row_size = dim * (4 if table_format == FP32 else 2)
    gradient_size = dim * job["gradients"].itemsize
    flagged = 0
    kept = []
    for position, index in enumerate(job["indices"].tolist()):
        if index >= rows:
            flagged += 1
        else:
            kept.append(position)
    # out-of-range positions are gone, so a run is a group of equal neighbours in what is left
    runs = []
    write_failed = set()
    for position in kept:
        index = int(job["indices"][position])
        if runs and runs[-1][0] == index:
            runs[-1][1].append(position)
        else:
            runs.append((index, [position]))
    result = []
    for index, members in runs:
        failed = overlaps(errors, (TABLE_READ,), *beats_of(index * pitch, row_size)) or \
            overlaps(errors, (MOMENTUM_READ,), *beats_of(4 * index, 4))
        contributing = []
        for position in members:
            bag = int(job["bag_numbers"][position])
            dropped = bag >= bags or overlaps(errors, (GRADIENT_READ,), *beats_of(bag * job["stride"], gradient_size))
            if failed or dropped:
                flagged += 1
            else:
                contributing.append(position)
        writes = bool(contributing) and not failed
        if writes and (overlaps(errors, (TABLE_WRITE,), index * pitch, index * pitch + row_size)
                       or overlaps(errors, (MOMENTUM_WRITE,), 4 * index, 4 * index + 4)):
            write_failed.add(index)
        result.append((index, contributing, writes))
    status = STATUS_WRITE_ERROR if write_failed else STATUS_OK_FLAGGED if flagged else STATUS_OK
    return flagged, status, result, write_failed


def row_values(raw, table_format, dim):
    element_bytes = 4 if table_format == FP32 else 2
    return np.ascontiguousarray(raw[:dim * element_bytes]).view(DTYPES[table_format]).astype(np.float64)


def check_job(model, rng, table_format, pooling, gradient_format, number):
    job = random_job(rng, table_format, pooling, gradient_format, number)
    dim, rows, pitch = job["dim"], job["rows"], job["pitch"]
    name = (f"{FORMAT_NAMES[table_format]} table, {'weighted' if pooling else 'sum'}, "
            f"{FORMAT_NAMES[gradient_format]} gradients, dim {dim}, rows {rows}, job {number}")
    positions = len(job["indices"])
    final = job["raw"].copy()
    momenta = job["momenta"].copy()
    flagged = ctypes.c_uint32(0)
    run_count = ctypes.c_uint32(0)
    steps = np.zeros(3 * positions + 3, dtype=np.uint32)
    error_words = np.array(job["errors"], dtype=np.uint64).reshape(-1)
    weights = job["weights"] if pooling == WEIGHTED else np.ones(positions, dtype=np.float32)
    status = model.mk_adagrad_job(
        table_format, pooling, gradient_format, dim, pitch, rows, final.ctypes.data, momenta.ctypes.data,
        job["bags"], positions, job["indices"].ctypes.data, job["bag_numbers"].ctypes.data,
        job["weights"].ctypes.data, job["gradient_raw"].ctypes.data, job["stride"],
        int(job["lr"].view(np.uint32)), int(job["eps"].view(np.uint32)), len(job["errors"]),
        error_words.ctypes.data, ctypes.byref(flagged), ctypes.byref(run_count), steps.ctypes.data)

    expected_flagged, expected_status, runs, write_failed = expected_runs(job, table_format, pooling)
    problems = []
    if status != expected_status or flagged.value != expected_flagged:
        problems.append(f"status {status} flagged {flagged.value}, expected {expected_status} and {expected_flagged}")
    seen_runs = [(int(steps[3 * k]), int(steps[3 * k + 1]), bool(steps[3 * k + 2])) for k in range(run_count.value)]
    if seen_runs != [(index, len(contributing), writes) for index, contributing, writes in runs]:
        problems.append(f"runs {seen_runs}, expected {[(i, len(c), w) for i, c, w in runs]}")
    if problems:
        return 0, 0, [f"{name}: {problem}" for problem in problems]

    element_bytes = 4 if table_format == FP32 else 2
    written = {index for index, _, writes in runs if writes}
    intervals = {}
    unknown = set(write_failed)
    checked = skipped = 0
    gradients = job["gradients"].astype(np.float64)
    for index, contributing, writes in runs:
        if not writes or index in unknown:
            continue
        if index not in intervals:
            value = row_values(job["raw"][index], table_format, dim)
            momentum = float(job["momenta"][index])
            intervals[index] = (value, value.copy(), momentum, momentum)
        row_low, row_high, momentum_low, momentum_high = intervals[index]
        terms = [float(weights[position]) * gradients[int(job["bag_numbers"][position])] for position in contributing]
        nan = math.isnan(momentum_low) or any(np.isnan(term).any() for term in terms)
        result = None if nan else run_interval(table_format, dim, row_low, row_high, momentum_low, momentum_high,
                                               terms, float(job["lr"]), float(job["eps"]))
        if result is None:
            unknown.add(index)
            continue
        intervals[index] = result

    # a row whose gradient sum or momentum went NaN holds the canonical NaN in every element and momentum
    nan_rows = set()
    for index, contributing, writes in runs:
        if not writes or index in write_failed:
            continue
        terms_nan = any(np.isnan(gradients[int(job["bag_numbers"][p])]).any() for p in contributing)
        if terms_nan or np.isnan(job["momenta"][index]):
            nan_rows.add(index)

    for index in range(rows):
        if not np.array_equal(job["raw"][index, dim * element_bytes:], final[index, dim * element_bytes:]):
            problems.append(f"row {index}: bytes past the row changed")
            continue
        if index in write_failed:
            continue
        if index not in written:
            checked += 1
            if not np.array_equal(job["raw"][index], final[index]) or \
                    job["momenta"].view(np.uint32)[index] != momenta.view(np.uint32)[index]:
                problems.append(f"row {index}: changed without a step")
            continue
        if index in nan_rows:
            checked += 1
            seen = momenta.view(np.uint32)[index]
            if seen != F32_NAN:
                problems.append(f"row {index}: momentum {seen:08x}, expected the canonical NaN")
            continue
        if index in unknown:
            skipped += 1
            continue
        checked += 1
        row_low, row_high, momentum_low, momentum_high = intervals[index]
        value = row_values(final[index], table_format, dim)
        momentum = float(momenta[index])
        if not momentum_low <= momentum <= momentum_high:
            problems.append(f"row {index}: momentum {momentum!r} outside [{momentum_low!r}, {momentum_high!r}]")
        for e in range(dim):
            if math.isnan(row_low[e]):
                if not math.isnan(value[e]):
                    problems.append(f"row {index} element {e}: {value[e]!r}, expected NaN")
                    break
                continue
            if not row_low[e] <= value[e] <= row_high[e]:
                problems.append(f"row {index} element {e}: {value[e]!r} outside [{row_low[e]!r}, {row_high[e]!r}]")
                break
    return checked, skipped, [f"{name}: {problem}" for problem in problems]


def check_jobs(model):
    rng = np.random.default_rng(2024)
    failures = 0
    checked = 0
    skipped = 0
    for table_format in (FP32, FP16, BF16):
        for pooling in (SUM, WEIGHTED):
            for gradient_format in (FP32, FP16, BF16):
                for number in range(JOBS_PER_CASE):
                    rows_checked, rows_skipped, problems = check_job(model, rng, table_format, pooling,
                                                                     gradient_format, number)
                    checked += rows_checked
                    skipped += rows_skipped
                    for problem in problems:
                        failures += 1
                        if failures <= 10:
                            print(f"  {problem}")
    print(f"jobs: {checked} rows checked, {skipped} left to the softfloat vectors, {failures} failures")
    if checked < 20 * skipped:
        print("  too many rows left unchecked")
        failures += 1
    return failures


def main():
    rng = random.Random(9203)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    failures = 0
    with tempfile.TemporaryDirectory() as directory:
        model = build_library(directory)
        failures += run_check("square_root", sqrt_vectors(rng), model.mk_f32_sqrt, ref_sqrt)
        failures += run_check("add", add_vectors(rng), model.mk_f32_add, ref_add)
        failures += run_check("divide", divide_vectors(rng), model.mk_f32_div, ref_div)
        failures += run_check("divide_by_dim", momentum_vectors(rng), model.mk_adagrad_momentum, ref_momentum)
        failures += run_check("step", step_vectors(rng), model.mk_adagrad_step, ref_step)
        failures += run_check("apply", element_vectors(rng), model.mk_adagrad_element, ref_element)
        failures += check_fold(model, rng)
        with np.errstate(invalid="ignore", over="ignore"):
            failures += check_jobs(model)
    print("check_adagrad: FAIL" if failures else "check_adagrad: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
