#!/usr/bin/env python3
"""Write released row beats and the steps that unpack must make of them."""

import os
import random
import sys

import numpy as np
import softfloatpy as sf

SEED = 20261222
SEGMENTS = 70
ROWS_PER_SEGMENT = 40
LANES = 64
BEAT_BYTES = 64
CANONICAL_NAN = 0x7FC00000
FP32, FP16, BF16, INT8, INT4 = range(5)
ENTRY_GATHER, ENTRY_GRADIENT, ENTRY_OPEN, ENTRY_JOIN = range(4)
ENTRY_MOMENTUM, ENTRY_PARK, ENTRY_RUN_GRADIENT = range(4, 7)
DIMS = [8, 9, 12, 15, 16, 17, 24, 31, 32, 33, 47, 63, 64, 65, 96, 100, 127, 128, 129, 200,
        255, 256, 257, 384, 511, 512, 513, 640, 777, 1000, 1023, 1024]
FP32_SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
                 0x7F800001, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF, 0x3F800000]
FP16_SPECIALS = [0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x7C01, 0x0001, 0x83FF, 0x0400,
                 0x7BFF, 0x3C00, 0xBC00]


def row_bytes(dim, fmt):
    return [4 * dim, 2 * dim, 2 * dim, dim + 8, (dim + 1) // 2 + 4][fmt]


def data_bytes(dim, fmt):
    return [4 * dim, 2 * dim, 2 * dim, dim, (dim + 1) // 2][fmt]


def tail_offset(dim, fmt):
    return data_bytes(dim, fmt) if fmt in (INT8, INT4) else 0


def step_elements(fmt):
    return [16, 32, 32, 64, 64][fmt]


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def decode32(bits):
    """Finite FP32 bits as (integer significand with sign, exponent of its last bit)."""
    exponent = (bits >> 23) & 0xFF
    significand = bits & 0x7FFFFF
    if exponent == 0:
        scale = -149
    else:
        significand |= 0x800000
        scale = exponent - 150
    return (-significand if bits >> 31 else significand), scale


def round32(value, scale):
    """Round value * 2**scale (value a nonzero integer) to FP32, nearest even, subnormals kept and
    overflow to infinity."""
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.bit_length() - 1 + scale
    quantum = max(exponent, -126) - 23
    shift = quantum - scale
    if shift <= 0:
        whole = magnitude << -shift
    else:
        whole = magnitude >> shift
        rest = magnitude & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and whole & 1):
            whole += 1
    if exponent < -126:
        bits = whole
    else:
        bits = ((quantum + 23 + 127) << 23) + whole - (1 << 23)
    if bits >= 0x7F800000:
        bits = 0x7F800000
    return sign | bits


def dequant(code, scale, bias):
    """fma(code, scale, bias) on FP32 bits, exact before the one rounding."""
    if is_nan32(scale) or is_nan32(bias):
        return CANONICAL_NAN
    scale_inf = (scale & 0x7FFFFFFF) == 0x7F800000
    bias_inf = (bias & 0x7FFFFFFF) == 0x7F800000
    if scale_inf:
        if code == 0:
            return CANONICAL_NAN
        if bias_inf and (bias >> 31) != (scale >> 31):
            return CANONICAL_NAN
        return scale & 0xFF800000
    if bias_inf:
        return bias
    product, product_scale = decode32(scale)
    product *= code
    addend, addend_scale = decode32(bias)
    low = min(product_scale, addend_scale)
    total = (product << (product_scale - low)) + (addend << (addend_scale - low))
    if total == 0:
        if product == 0 and addend == 0:
            return 0x80000000 if (scale >> 31) and (bias >> 31) else 0
        return 0
    return round32(total, low)


def softfloat_dequant(code, scale, bias):
    def f32(bits):
        return sf.Float32.from_bytes(bits.to_bytes(4, "big"))

    result = sf.f32_mul_add(sf.ui32_to_f32(sf.UInt32.from_int(code)), f32(scale), f32(bias))
    if result.is_nan():
        return CANONICAL_NAN
    return int.from_bytes(result.to_bytes(), "big")


def widen16_table():
    """FP16 to FP32 for every code, exact, with NaN made canonical."""
    halves = np.arange(1 << 16, dtype=np.uint32).astype(np.uint16)
    singles = halves.view(np.float16).astype(np.float32).view(np.uint32)
    return [CANONICAL_NAN if is_nan32(int(bits)) else int(bits) for bits in singles]


WIDEN16 = widen16_table()


def widen16(bits):
    return WIDEN16[bits]


def widen_bf16(bits):
    result = bits << 16
    return CANONICAL_NAN if is_nan32(result) else result


class Rows:
    def __init__(self, rng):
        self.rng = rng

    def fp32(self):
        if self.rng.random() < 0.1:
            return self.rng.choice(FP32_SPECIALS)
        return self.rng.getrandbits(32)

    def fp16(self):
        if self.rng.random() < 0.1:
            return self.rng.choice(FP16_SPECIALS)
        return self.rng.getrandbits(16)

    def scale32(self):
        pick = self.rng.random()
        if pick < 0.15:
            return self.rng.choice(FP32_SPECIALS)
        if pick < 0.25:
            return self.rng.getrandbits(32)
        exponent = self.rng.randint(100, 150)
        return (self.rng.getrandbits(1) << 31) | (exponent << 23) | self.rng.getrandbits(23)

    def scale16(self):
        pick = self.rng.random()
        if pick < 0.15:
            return self.rng.choice(FP16_SPECIALS)
        if pick < 0.25:
            return self.rng.getrandbits(16)
        exponent = self.rng.randint(5, 25)
        return (self.rng.getrandbits(1) << 15) | (exponent << 10) | self.rng.getrandbits(10)

    def row(self, dim, fmt):
        """Row bytes and the FP32 value of every element."""
        out = bytearray()
        values = []
        if fmt == FP32:
            for _ in range(dim):
                bits = self.fp32()
                out += bits.to_bytes(4, "little")
                values.append(bits)
        elif fmt in (FP16, BF16):
            for _ in range(dim):
                bits = self.fp16()
                out += bits.to_bytes(2, "little")
                values.append(widen16(bits) if fmt == FP16 else widen_bf16(bits))
        elif fmt == INT8:
            codes = [self.rng.getrandbits(8) for _ in range(dim)]
            scale, bias = self.scale32(), self.scale32()
            out += bytes(codes) + scale.to_bytes(4, "little") + bias.to_bytes(4, "little")
            table = {code: checked_dequant(code, scale, bias) for code in set(codes)}
            values = [table[code] for code in codes]
        else:
            codes = [self.rng.getrandbits(4) for _ in range(dim)]
            if dim % 2:
                codes_padded = codes + [self.rng.getrandbits(4)]
            else:
                codes_padded = codes
            for k in range(0, len(codes_padded), 2):
                out.append(codes_padded[k] | (codes_padded[k + 1] << 4))
            scale, bias = self.scale16(), self.scale16()
            out += scale.to_bytes(2, "little") + bias.to_bytes(2, "little")
            table = {code: checked_dequant(code, widen16(scale), widen16(bias)) for code in set(codes)}
            values = [table[code] for code in codes]
        assert len(out) == row_bytes(dim, fmt)
        return bytes(out), values


def checked_dequant(code, scale, bias):
    """The exact computation here and softfloatpy must agree."""
    result = dequant(code, scale, bias)
    reference = softfloat_dequant(code, scale, bias)
    assert result == reference, (code, hex(scale), hex(bias), hex(result), hex(reference))
    return result


def hex_bits(value, width):
    return format(value, "0{}x".format((width + 3) // 4))


def steps_of_row(dim, fmt, row, values, zero):
    steps = []
    per_step = step_elements(fmt)
    count = (dim + per_step - 1) // per_step
    for k in range(count):
        first = k * per_step
        elements = min(per_step, dim - first)
        lane0 = first % LANES
        groups = 0
        for g in range(lane0 // 8, (lane0 + elements + 7) // 8):
            groups |= 1 << g
        # every lane of an enabled group is checked, those past the row must be +0.0
        mask = 0
        for g in range(8):
            if groups >> g & 1:
                mask |= 0xFF << (8 * g)
        lanes = 0
        for e in range(first, first + elements):
            lanes |= (0 if zero else values[e]) << (32 * (e % LANES))
        last = k == count - 1
        steps.append(dict(word=(row["bag"] + first // LANES) % 128, groups=groups, mask=mask,
                          values=lanes, row_end=int(last),
                          bag_end=int(last and row["last_row"]), discard=0))
    return steps


def main():
    out_dir = sys.argv[1]
    os.makedirs(out_dir, exist_ok=True)
    rng = random.Random(SEED)
    rows = Rows(rng)
    tags = random.Random(SEED + 1)
    lines = []
    beat_count = step_count = 0
    offset_turn = 0
    for segment in range(SEGMENTS):
        slots = []
        for slot in range(4):
            fmt = rng.randrange(5)
            dim = rng.choice(DIMS) if segment >= 5 else DIMS[(segment * 4 + slot) % len(DIMS)]
            slots.append((dim, fmt))
            lines.append("J {} {} {}".format(slot, dim, fmt))
        for _ in range(ROWS_PER_SEGMENT):
            slot = rng.randrange(4)
            dim, fmt = slots[slot]
            offset_turn += 1
            row = dict(slot=slot, bag=rng.randrange(128), first_row=rng.getrandbits(1),
                       last_row=rng.getrandbits(1), offset=4 * (offset_turn % 16),
                       weight=rng.getrandbits(32), zero=0, marker=0, discard=0, error=0)
            kind = rng.random()
            if kind < 0.07:
                row["zero"] = 1
            elif kind < 0.14:
                row["error"] = 1
            elif kind < 0.19:
                row["marker"] = 1
            elif kind < 0.25:
                row["discard"] = 1
            elif kind < 0.27:
                row["discard"] = row["zero"] = 1
            elif kind < 0.29:
                row["discard"] = row["error"] = 1
            # Scatter tags ride on the rows unchanged, joins and dropped positions only on rows
            # without beats. A momentum entry is one fp32 element whatever the table.
            tag = tags.random()
            scatter = [ENTRY_GATHER, tags.randrange(64), tags.randrange(64)]
            if fmt in (FP32, FP16, BF16) and not row["marker"]:
                if row["zero"] and tag < 0.4:
                    scatter[0] = ENTRY_JOIN
                elif row["zero"] and tag < 0.8:
                    scatter[0] = ENTRY_RUN_GRADIENT
                elif not row["zero"] and tag < 0.15:
                    scatter[0] = ENTRY_GRADIENT
                elif not row["zero"] and tag < 0.3:
                    scatter[0] = ENTRY_OPEN
                elif not row["zero"] and tag < 0.45:
                    scatter[0] = ENTRY_PARK
                elif not row["zero"] and tag < 0.6:
                    scatter[0] = ENTRY_RUN_GRADIENT
            if not row["marker"] and not row["zero"] and tag > 0.9:
                scatter[0] = ENTRY_MOMENTUM
            scatter_fields = " ".join(str(field) for field in scatter)
            momentum = scatter[0] == ENTRY_MOMENTUM
            drop = scatter[0] == ENTRY_RUN_GRADIENT and row["zero"]
            if momentum:
                fmt = FP32
            row_dim = 1 if momentum else dim
            data, values = rows.row(row_dim, fmt)
            size = row_bytes(row_dim, fmt)
            beats = (row["offset"] + size + BEAT_BYTES - 1) // BEAT_BYTES
            if row["zero"] or row["marker"]:
                beats = 1
            buffer = bytearray(rng.getrandbits(8) for _ in range((beats + 1) * BEAT_BYTES))
            if not (row["zero"] or row["marker"]):
                buffer[row["offset"]:row["offset"] + size] = data
            start = row["offset"] + tail_offset(dim, fmt)
            tail = int.from_bytes(buffer[start:start + 8], "little")
            if fmt in (INT8, INT4) and not (row["zero"] or row["marker"]):
                assert buffer[start:start + 8][:size - tail_offset(dim, fmt)] == \
                    data[tail_offset(dim, fmt):]
            # a step leaves with the beat that holds its last byte, so a full-rate stream takes
            # one cycle a beat, or one a step where a beat completes several
            per_beat = [0] * beats
            if row["marker"] or row["discard"] or drop:
                per_beat[-1] = 1
            else:
                unit = 32 if fmt == INT4 else 64
                size_data = data_bytes(row_dim, fmt)
                count = (row_dim + step_elements(fmt) - 1) // step_elements(fmt)
                for k in range(count):
                    end = row["offset"] + min((k + 1) * unit, size_data) - 1
                    per_beat[0 if row["zero"] else end // BEAT_BYTES] += 1
            for b in range(beats):
                word = int.from_bytes(buffer[b * BEAT_BYTES:(b + 1) * BEAT_BYTES], "little")
                lines.append("B {} {} {} {} {} {} {} {} {} {} {} {} {} {} {} {} {} {}".format(
                    int(b == 0), int(b == beats - 1), slot, row["bag"], row["first_row"],
                    row["last_row"], row["offset"], size, fmt, hex_bits(row["weight"], 32),
                    row["zero"], row["marker"], row["discard"], row["error"], per_beat[b],
                    hex_bits(tail, 64), hex_bits(word, 512), scatter_fields))
                beat_count += 1
            if row["marker"] or row["discard"] or drop:
                steps = [dict(word=row["bag"], groups=0, mask=0, values=0, row_end=1,
                              bag_end=row["last_row"], discard=int(not drop or row["discard"]))]
            else:
                steps = steps_of_row(row_dim, fmt, row, values, row["zero"] or row["error"])
            for step in steps:
                lines.append("S {} {} {} {} {} {} {} {} {} {} {} {} {}".format(
                    step["word"], hex_bits(step["groups"], 8), slot, row["bag"],
                    hex_bits(row["weight"], 32), row["first_row"], step["row_end"],
                    step["bag_end"], step["discard"], hex_bits(step["mask"], 64),
                    hex_bits(step["values"], 2048), scatter_fields, row["error"]))
                step_count += 1
        lines.append("G")
    with open(os.path.join(out_dir, "unpack.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\nE\n")
    print("{} beats, {} steps in {} segments".format(beat_count, step_count, SEGMENTS))


if __name__ == "__main__":
    main()
