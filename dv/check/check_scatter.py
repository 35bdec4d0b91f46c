#!/usr/bin/env python3
"""Check the rows left by scatter-add jobs against float64 within the specified bound: the reference
model's by default, or with --rtl FILE the rows that a top-level test dumped from an RTL run."""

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

FP32, FP16, BF16 = range(3)
SUM, WEIGHTED, MEAN = range(3)
STATUS_OK, STATUS_OK_FLAGGED, STATUS_WRITE_ERROR = 0, 1, 8
TABLE_READ, GRADIENT_READ, TABLE_WRITE = range(3)
BEAT = 64
FORMAT_NAMES = ["fp32", "fp16", "bf16"]
POOLING_NAMES = ["sum", "weighted", "mean"]
DTYPES = {FP32: np.float32, FP16: np.float16, BF16: ml_dtypes.bfloat16}
JOBS_PER_CASE = 6

# unit roundoff and half the smallest subnormal of each table format, as the bound of the specification
# uses them
TABLE_ROUNDING = {FP32: (0.0, 0.0), FP16: (2.0 ** -11, 2.0 ** -25), BF16: (2.0 ** -8, 2.0 ** -134)}


def build_library(directory):
    library = pathlib.Path(directory) / "libmkmodel.so"
    command = ["g++", "-O2", "-std=c++17", "-shared", "-fPIC", f"-I{MODEL}", "-o", str(library)]
    subprocess.run(command + [str(source) for source in SOURCES], check=True)
    handle = ctypes.CDLL(str(library))
    handle.mk_scatter_job.argtypes = [ctypes.c_uint32] * 6 + [ctypes.c_void_p, ctypes.c_uint32] + \
        [ctypes.c_void_p] * 4 + [ctypes.c_uint32] * 2 + [ctypes.c_void_p, ctypes.POINTER(ctypes.c_uint32)]
    handle.mk_scatter_job.restype = ctypes.c_int
    return handle


def largest(element_format):
    return float(ml_dtypes.finfo(DTYPES[element_format]).max)


def bound(table_format, updates, magnitude):
    """Largest distance of a row element after the given number of updates from its float64 value."""
    u, h = TABLE_ROUNDING[table_format]
    step = (1.0 + 2.0 ** -24) * (1.0 + u)
    return (step ** updates - 1.0) * magnitude + updates * (2.0 ** -149 + h)


def check_element(table_format, start, terms, seen):
    """Return a description of the problem with one element, or None."""
    count = len(terms)
    finite = [term for term in terms if math.isfinite(term)]
    magnitude = (abs(start) if math.isfinite(start) else 0.0) + math.fsum(abs(term) for term in finite)
    limit = bound(table_format, count, magnitude)

    # a partial sum near the largest value of the table format may overflow and then meet an infinity of
    # either sign, so any infinity or NaN is accepted
    if not math.isfinite(seen) and math.isfinite(start):
        running = start
        for term in finite:
            running += term
            if abs(running) + limit >= largest(table_format):
                return None

    values = [start] + list(terms)
    if any(math.isnan(value) for value in values) or not all(math.isfinite(value) for value in values):
        expected = start
        for term in terms:
            expected += term
        if math.isnan(expected):
            return None if math.isnan(seen) else f"expected NaN, got {seen!r}"
        if math.isinf(expected):
            return None if seen == expected else f"expected {expected}, got {seen!r}"
    exact = math.fsum(values)
    if abs(exact) + limit >= largest(table_format) and math.isinf(seen):
        return None
    if not abs(seen - exact) <= limit:
        return f"exact {exact!r}, got {seen!r}, error {abs(seen - exact):.3g} above bound {limit:.3g}"
    return None


def check_row(table_format, initial, coefficients, gradients, final):
    """initial and final as float64 vectors, gradients as an n x dim float64 array."""
    for e in range(len(initial)):
        with np.errstate(invalid="ignore", over="ignore"):
            terms = [float(c) * float(g[e]) for c, g in zip(coefficients, gradients)]
        problem = check_element(table_format, float(initial[e]), terms, float(final[e]))
        if problem:
            return f"element {e}: {problem}"
    return None


def random_elements(rng, element_format, shape, scale, specials):
    values = rng.standard_normal(shape) * scale
    if element_format == FP32 and scale < 1e-30:
        values = values.astype(np.float32)
    values = values.astype(DTYPES[element_format])
    if specials:
        spots = rng.random(shape) < 0.01
        values[spots] = np.array(rng.choice([np.inf, -np.inf, np.nan], int(spots.sum()))).astype(values.dtype)
    return values


def random_job(rng, table_format, pooling, gradient_format, job):
    """A table and the arrays of one job, with rows that recur within and across bags."""
    dim = int(rng.choice([8, 9, 16, 33, 64]))
    rows = int(rng.choice([4, 16, 64]))
    bags = int(rng.integers(1, 24))
    element_bytes = 4 if table_format == FP32 else 2
    pitch = (dim * element_bytes + 3) // 4 * 4 + 4 * int(rng.integers(0, 3))
    specials = job % 6 == 5
    tiny = job % 6 == 4
    large = job % 6 == 3

    scale = {FP32: 1e-38, FP16: 1e-6, BF16: 1e-38}[table_format] if tiny else 4.0
    if large:
        scale = largest(table_format) / 8
    table = random_elements(rng, table_format, (rows, dim), scale, specials)
    raw = np.zeros((rows, pitch), dtype=np.uint8)
    raw[:, :dim * element_bytes] = table.view(np.uint8).reshape(rows, dim * element_bytes)
    pad = rng.integers(0, 256, (rows, pitch - dim * element_bytes), dtype=np.uint8)
    raw[:, dim * element_bytes:] = pad

    sizes = rng.integers(0, 12, bags)
    offsets = np.concatenate([[0], np.cumsum(sizes)]).astype(np.uint32)
    indices = rng.integers(0, rows, int(offsets[-1])).astype(np.uint32)
    outside = rng.random(len(indices)) < 0.05
    indices[outside] = rows + rng.integers(0, 1000, int(outside.sum()))
    weights = (rng.standard_normal(len(indices)) * 2).astype(np.float32)
    gradient_bytes = 4 if gradient_format == FP32 else 2
    stride = (dim * gradient_bytes + 3) // 4 * 4
    gradient_scale = scale if tiny else (largest(table_format) / 4 if large else 1.0)
    gradients = random_elements(rng, gradient_format, (bags, dim), gradient_scale, specials)
    gradient_raw = np.zeros((bags, stride), dtype=np.uint8)
    gradient_raw[:, :dim * gradient_bytes] = gradients.view(np.uint8).reshape(bags, dim * gradient_bytes)

    # error responses by address: kind, offset from the table or gradient base, size
    errors = []
    if job % 6 in (1, 2):
        for _ in range(int(rng.integers(1, 4))):
            kind = int(rng.integers(0, 3))
            region = bags * stride if kind == GRADIENT_READ else rows * pitch
            errors.append((kind, int(rng.integers(0, region)), int(rng.integers(1, 9))))
    return dim, rows, pitch, raw, offsets, indices, weights, gradients, gradient_raw, stride, errors


def overlaps(errors, kinds, start, end):
    return any(kind in kinds and offset < end and start < offset + size for kind, offset, size in errors)


def beats_of(start, size):
    return start // BEAT * BEAT, (start + size + BEAT - 1) // BEAT * BEAT


def expected_job(pooling, table_format, dim, rows, pitch, offsets, indices, weights, gradients, stride, errors):
    """Status, flagged count, the rows left undefined by a write error, and the updates of every row, from
    the specification's rules."""
    element_bytes = 4 if table_format == FP32 else 2
    row_size = dim * element_bytes
    gradient_size = dim * gradients.itemsize
    read_fails = [overlaps(errors, (TABLE_READ,), *beats_of(r * pitch, row_size)) for r in range(rows)]
    write_fails = [overlaps(errors, (TABLE_WRITE,), r * pitch, r * pitch + row_size) for r in range(rows)]
    flagged = 0
    updates = [([], []) for _ in range(rows)]
    for b in range(len(offsets) - 1):
        count = int(offsets[b + 1] - offsets[b])
        gradient_fails = overlaps(errors, (GRADIENT_READ,), *beats_of(b * stride, gradient_size))
        for position in range(offsets[b], offsets[b + 1]):
            index = int(indices[position])
            if index >= rows:
                flagged += 1
                continue
            if read_fails[index] or gradient_fails:
                flagged += 1
                continue
            updates[index][0].append(coefficient(pooling, weights[position], count))
            updates[index][1].append(gradients[b].astype(np.float64))

    # a row is written back only when one of its indices updated it
    unknown = [bool(updates[r][0]) and write_fails[r] for r in range(rows)]
    status = STATUS_WRITE_ERROR if any(unknown) else STATUS_OK_FLAGGED if flagged else STATUS_OK
    return status, flagged, unknown, updates


def coefficient(pooling, weight, count):
    if pooling == WEIGHTED:
        return float(weight)
    if pooling == MEAN:
        return float(np.float32(1.0) / np.float32(count))
    return 1.0


def table_values(raw, table_format, dim):
    element_bytes = 4 if table_format == FP32 else 2
    data = np.ascontiguousarray(raw[:, :dim * element_bytes])
    return data.view(DTYPES[table_format]).astype(np.float64)


def check_model():
    rng = np.random.default_rng(5151)
    failures = 0
    checked = 0
    with tempfile.TemporaryDirectory() as directory:
        model = build_library(directory)
        for table_format in (FP32, FP16, BF16):
            for pooling in (SUM, WEIGHTED, MEAN):
                for gradient_format in (FP32, FP16, BF16):
                    for job in range(JOBS_PER_CASE):
                        dim, rows, pitch, raw, offsets, indices, weights, gradients, gradient_raw, stride, \
                            errors = random_job(rng, table_format, pooling, gradient_format, job)
                        bags = len(offsets) - 1
                        name = (f"{FORMAT_NAMES[table_format]} table {POOLING_NAMES[pooling]} "
                                f"{FORMAT_NAMES[gradient_format]} gradients dim {dim} rows {rows} job {job}")
                        final = raw.copy()
                        flagged = ctypes.c_uint32(0)
                        error_words = np.array(errors, dtype=np.uint64).reshape(-1)
                        status = model.mk_scatter_job(
                            table_format, pooling, gradient_format, dim, pitch, rows, final.ctypes.data, bags,
                            offsets.ctypes.data, indices.ctypes.data, weights.ctypes.data,
                            gradient_raw.ctypes.data, stride, len(errors), error_words.ctypes.data,
                            ctypes.byref(flagged))

                        expected_status, expected_flagged, unknown, updates = expected_job(
                            pooling, table_format, dim, rows, pitch, offsets, indices, weights, gradients, stride,
                            errors)
                        if status != expected_status or flagged.value != expected_flagged:
                            failures += 1
                            print(f"  {name}: status {status} flagged {flagged.value}, expected "
                                  f"{expected_status} and {expected_flagged} (errors {errors})")
                            continue
                        before = table_values(raw, table_format, dim)
                        after = table_values(final, table_format, dim)
                        element_bytes = 4 if table_format == FP32 else 2
                        for row in range(rows):
                            checked += 1
                            if not np.array_equal(raw[row, dim * element_bytes:], final[row, dim * element_bytes:]):
                                failures += 1
                                print(f"  {name} row {row}: bytes past the row changed")
                                continue
                            if unknown[row]:
                                continue
                            coefficients, vectors = updates[row]
                            if not coefficients:
                                if not np.array_equal(raw[row], final[row]):
                                    failures += 1
                                    print(f"  {name} row {row}: changed without an update")
                                continue
                            problem = check_row(table_format, before[row], coefficients, np.array(vectors),
                                                after[row])
                            if problem:
                                failures += 1
                                if failures <= 10:
                                    print(f"  {name} row {row} ({len(coefficients)} updates): {problem}")
    print(f"check_scatter: {checked} rows, {failures} failures")
    return failures


def element_values(hex_text, element_format, dim):
    data = np.frombuffer(bytes.fromhex(hex_text), dtype=np.uint8)
    size = 4 if element_format == FP32 else 2
    return data[:dim * size].view(DTYPES[element_format]).astype(np.float64)


def check_dump(path):
    """Each line: table format, dim, n, initial row, coefficients, gradients, gradient format, final row."""
    failures = 0
    checked = 0
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 8:
            print(f"  line {number}: cannot parse")
            failures += 1
            continue
        table_format, dim, count = (int(field) for field in fields[:3])
        gradient_format = int(fields[6])
        checked += 1
        initial = element_values(fields[3], table_format, dim)
        final = element_values(fields[7], table_format, dim)
        words = fields[4].split(",") if count else []
        vectors = fields[5].split(",") if count else []
        if len(words) != count or len(vectors) != count:
            print(f"  line {number}: {count} updates with {len(words)} coefficients and {len(vectors)} gradients")
            failures += 1
            continue
        coefficients = np.array([int(word, 16) for word in words], dtype=np.uint32).view(np.float32).tolist()
        gradients = np.zeros((count, dim))
        for k, text in enumerate(vectors):
            gradients[k] = element_values(text, gradient_format, dim)
        problem = check_row(table_format, initial, coefficients, gradients, final)
        if problem:
            failures += 1
            if failures <= 10:
                print(f"  line {number}: {FORMAT_NAMES[table_format]} dim {dim} n {count}: {problem}")
    print(f"check_scatter: {checked} RTL rows from {path}, {failures} outside the bound")
    if not checked:
        failures += 1
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", help="rows dumped from an RTL run")
    arguments = parser.parse_args()
    with np.errstate(invalid="ignore", over="ignore"):
        failures = check_dump(arguments.rtl) if arguments.rtl else check_model()
    print("check_scatter: FAIL" if failures else "check_scatter: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
