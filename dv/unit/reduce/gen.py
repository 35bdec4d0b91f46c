#!/usr/bin/env python3
"""Write accumulator test phases and the expected drain words, computed with softfloatpy."""

import os
import random
import sys

import softfloatpy as sf

SEED = 20261221
CANONICAL_NAN = 0x7FC00000
POSITIVE_ZERO = 0x00000000
NEGATIVE_ZERO = 0x80000000
ONE = 0x3F800000
LANES = 64

SUM, WEIGHTED_SUM, MEAN, MAX = 0, 1, 2, 3
NO_ABORT = 4
FP32, FP16, BF16 = 0, 1, 2
GRADIENT, OPEN, JOIN, CLOSE = 1, 2, 3, 4
RANGE_ZERO, RANGE_ABORT = 0, 1
NO_ITEM = 0xFFFFFFFF
GRADIENT_WORDS = 64
ACC_WORDS = 128
DESTINATIONS = 64
HALF_CANONICAL_NAN = 0x7E00
BRAIN_CANONICAL_NAN = 0x7FC0

SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0xFFBFFFFF, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000,
]


def to_float(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def fma(a, b, c):
    result = sf.f32_mul_add(to_float(a), to_float(b), to_float(c))
    if result.is_nan():
        return CANONICAL_NAN
    return to_bits(result)


def narrow(bits, fmt):
    """The output rule for 16-bit formats: nearest even, overflow to infinity, one NaN."""
    if is_nan(bits):
        return HALF_CANONICAL_NAN if fmt == FP16 else BRAIN_CANONICAL_NAN
    if fmt == FP16:
        return int.from_bytes(sf.f32_to_f16(to_float(bits)).to_bytes(), "big")
    return int.from_bytes(sf.f32_to_bf16(to_float(bits)).to_bytes(), "big")


def widen(bits, fmt):
    if fmt == FP16:
        value = sf.f16_to_f32(sf.Float16.from_bytes(bits.to_bytes(2, "big")))
    else:
        value = sf.bf16_to_f32(sf.BFloat16.from_bytes(bits.to_bytes(2, "big")))
    if value.is_nan():
        return CANONICAL_NAN
    return to_bits(value)


def to_table(bits, fmt):
    return bits if fmt == FP32 else widen(narrow(bits, fmt), fmt)


def maximum(a, b):
    """IEEE 754-2019 maximum: a NaN operand wins, +0 is above -0."""
    if is_nan(a) or is_nan(b):
        return CANONICAL_NAN
    if (a & 0x7FFFFFFF) == 0 and (b & 0x7FFFFFFF) == 0:
        return a & b
    if sf.f32_lt(to_float(a), to_float(b)):
        return b
    return a


class Values:
    def __init__(self, rng, special_share, exponent_low=110, exponent_high=140):
        self.rng = rng
        self.special_share = special_share
        self.exponent_low = exponent_low
        self.exponent_high = exponent_high

    def __call__(self):
        rng = self.rng
        draw = rng.random()
        if draw < self.special_share:
            return rng.choice(SPECIALS)
        if draw < self.special_share * 1.5:
            return (rng.getrandbits(1) << 31) | rng.randint(1, (1 << 23) - 1)
        exponent = rng.randint(self.exponent_low, self.exponent_high)
        return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


class Phase:
    def __init__(self, modes, max_open=8, drain_percent=100, gap_percent=0,
                 abort_slot=NO_ABORT, reset_cycle=0, hold_drain=0):
        self.modes = modes
        self.max_open = max_open
        self.drain_percent = drain_percent
        self.gap_percent = gap_percent
        self.abort_slot = abort_slot
        self.reset_cycle = reset_cycle
        self.hold_drain = hold_drain
        self.bags = []


class Generator:
    def __init__(self, rng):
        self.rng = rng
        self.numbers = [0, 0, 0, 0]

    def bag(self, phase, slot, dim, rows, width, values, weights,
            discard_from=None, discard_only=False):
        """Rows from discard_from on are discard steps, or only that row with discard_only."""
        rng = self.rng
        number = self.numbers[slot]
        self.numbers[slot] += 1
        address = rng.getrandbits(40) << 6
        row_list = []
        for row in range(rows):
            if discard_from is not None and (row == discard_from or
                                             (row > discard_from and not discard_only)):
                row_list.append((ONE, 1, []))
            else:
                row_list.append((weights(), 0, [values() for _ in range(dim)]))
        drained = discard_from is None
        expected = []
        if drained and dim > 0:
            expected = self.reduce(phase.modes[slot], row_list, dim)
        count = rows if drained else rows + rng.randint(0, 3)
        phase.bags.append((slot, number, count, address, dim, width, row_list,
                           int(drained), expected))

    @staticmethod
    def reduce(mode, row_list, dim):
        result = []
        for element in range(dim):
            if mode == MAX:
                acc = None
                for weight, _, row in row_list:
                    product = fma(weight, row[element], NEGATIVE_ZERO)
                    acc = product if acc is None else maximum(acc, product)
            else:
                acc = POSITIVE_ZERO
                for weight, _, row in row_list:
                    acc = fma(weight, row[element], acc)
            result.append(acc)
        return result


class ScatterPhase:
    """One scatter-add job as the update table would feed it: loads, opens, joins and closes."""

    def __init__(self, rng, slot, table_format, dim, rule=RANGE_ZERO, row_percent=100,
                 word_percent=100, gap_percent=0, abort_share=None, reset_cycle=0):
        self.rng = rng
        self.abort_share = abort_share
        self.abort_item = NO_ITEM
        self.reset_cycle = reset_cycle
        self.slot = slot
        self.table_format = table_format
        self.dim = dim
        self.rule = rule
        self.row_percent = row_percent
        self.word_percent = word_percent
        self.gap_percent = gap_percent
        self.words = (dim + LANES - 1) // LANES
        self.destinations = min(DESTINATIONS, ACC_WORDS // self.words)
        self.gradient_slots = GRADIENT_WORDS // self.words
        self.items = []
        self.flags = 0
        self.closing = 0
        self.open_rows = {}
        self.rows = {}
        self.values = {}
        self.failed = {}
        self.updated = {}
        self.recency = []
        self.gradients = {}
        self.gradient_failed = {}
        self.bag_count = 0

    def row_values(self, source):
        if self.table_format == FP32:
            return [source() for _ in range(self.dim)]
        return [to_table(source(), self.table_format) for _ in range(self.dim)]

    def close(self, destination):
        row = self.rows.pop(destination)
        del self.open_rows[row]
        self.recency.remove(destination)
        failed = self.failed[destination] or not self.updated[destination]
        self.items.append((CLOSE, destination, self.closing, row * 64, int(failed),
                           [] if failed else list(self.values[destination])))
        self.closing = (self.closing + 1) % 64

    def bag(self, rows, gradient_format, coefficient, source, gradient_error=False,
            row_errors=()):
        rng = self.rng
        base = (self.bag_count % self.gradient_slots) * self.words
        self.bag_count += 1
        if gradient_format == FP32:
            gradient = [source() for _ in range(self.dim)]
        else:
            gradient = [widen(narrow(source(), gradient_format), gradient_format)
                        for _ in range(self.dim)]
        # a failed load carries whatever the lanes held, and no update may use it
        if gradient_error:
            gradient = [rng.getrandbits(32) for _ in range(self.dim)]
        self.items.append((GRADIENT, base, 16 if gradient_format == FP32 else 32,
                           int(gradient_error), gradient))
        width = 16 if self.table_format == FP32 else 32
        for index, row in enumerate(rows):
            bag_end = int(index == len(rows) - 1)
            if row in self.open_rows:
                destination = self.open_rows[row]
                failed = self.failed[destination] or gradient_error
                if not failed:
                    self.values[destination] = [
                        to_table(fma(coefficient, g, x), self.table_format)
                        for g, x in zip(gradient, self.values[destination])]
                    self.updated[destination] = True
                self.recency.remove(destination)
                self.recency.append(destination)
                self.items.append((JOIN, destination, base, coefficient, width, bag_end))
            else:
                free = [d for d in range(self.destinations) if d not in self.rows]
                if free:
                    destination = rng.choice(free)
                else:
                    destination = self.recency[0]
                    self.close(destination)
                error = row in row_errors
                values = [POSITIVE_ZERO] * self.dim if error else self.row_values(source)
                failed = error or gradient_error
                if failed:
                    self.values[destination] = list(values)
                else:
                    self.values[destination] = [
                        to_table(fma(coefficient, g, x), self.table_format)
                        for g, x in zip(gradient, values)]
                self.failed[destination] = error
                self.updated[destination] = not failed
                self.rows[destination] = row
                self.open_rows[row] = destination
                self.recency.append(destination)
                self.items.append((OPEN, destination, base, coefficient, width, bag_end,
                                   int(error), values))
            if failed and self.rule == RANGE_ZERO:
                self.flags += 1

    def finish(self):
        for destination in list(self.recency):
            self.close(destination)
        if self.abort_share is not None:
            self.abort_item = int(len(self.items) * self.abort_share)


def write_scatter(out, phases):
    out.write(f"{len(phases):x}\n")
    for phase in phases:
        fields = [phase.slot, phase.table_format, phase.dim, phase.words, phase.rule,
                  phase.row_percent, phase.word_percent, phase.gap_percent, phase.flags,
                  phase.abort_item, phase.reset_cycle, len(phase.items)]
        out.write(" ".join(f"{field:x}" for field in fields) + "\n")
        for item in phase.items:
            kind = item[0]
            if kind == GRADIENT:
                _, base, width, error, values = item
                head = [kind, 0, base, 0, width, 0, error, 0]
            elif kind == OPEN:
                _, destination, base, coefficient, width, bag_end, error, values = item
                head = [kind, destination, base, coefficient, width, bag_end, error, 0]
            elif kind == JOIN:
                _, destination, base, coefficient, width, bag_end = item
                head = [kind, destination, base, coefficient, width, bag_end, 0, 0]
                values = []
            else:
                _, destination, closing, address, failed, values = item
                head = [kind, destination, closing, address, 0, 0, failed, 0]
            head[7] = len(values)
            out.write(" ".join(f"{field:x}" for field in head))
            for value in values:
                out.write(f" {value:x}")
            out.write("\n")


def write(path, phases, scatter_phases):
    with open(path, "w") as out:
        out.write(f"{len(phases):x}\n")
        for phase in phases:
            fields = list(phase.modes) + [phase.max_open, phase.drain_percent,
                                          phase.gap_percent, phase.abort_slot,
                                          phase.reset_cycle, phase.hold_drain, len(phase.bags)]
            out.write(" ".join(f"{field:x}" for field in fields) + "\n")
            for slot, number, count, address, dim, width, rows, drained, expected in phase.bags:
                out.write(f"{slot:x} {number:x} {count:x} {address:x} {dim:x} {width:x} "
                          f"{len(rows):x} {drained:x}\n")
                for weight, discard, values in rows:
                    out.write(f"{weight:x} {discard:x}")
                    for value in values:
                        out.write(f" {value:x}")
                    out.write("\n")
                if expected:
                    out.write(" ".join(f"{value:x}" for value in expected) + "\n")
        write_scatter(out, scatter_phases)


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(SEED)
    generator = Generator(rng)
    ordinary = Values(rng, 0.02)
    specials = Values(rng, 0.25)
    one = lambda: ONE
    weights = Values(rng, 0.05, 100, 150)
    phases = []

    def dim_between(low, high):
        return rng.randint(low, high)

    # fp32-style steps of 16 lanes, bags of many rows
    phase = Phase([SUM, SUM, MEAN, WEIGHTED_SUM])
    for _ in range(40):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 256), rng.randint(1, 12), 16, ordinary,
                      weights if slot == 3 else one)
    phases.append(phase)

    # full-width steps, weighted
    phase = Phase([WEIGHTED_SUM] * 4, gap_percent=20)
    for _ in range(24):
        generator.bag(phase, rng.randrange(4), dim_between(8, 1024), rng.randint(1, 8), 64,
                      ordinary, weights)
    phases.append(phase)

    # half-width steps
    phase = Phase([SUM, MEAN, WEIGHTED_SUM, SUM], drain_percent=60)
    for _ in range(30):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 300), rng.randint(1, 10), 32, ordinary,
                      weights if slot == 2 else one)
    phases.append(phase)

    # max pooling with nan, infinities and signed zeros
    phase = Phase([MAX] * 4, drain_percent=70)
    for _ in range(40):
        generator.bag(phase, rng.randrange(4), dim_between(8, 200), rng.randint(1, 10),
                      rng.choice([16, 32, 64]), specials, one)
    for _ in range(8):
        generator.bag(phase, rng.randrange(4), dim_between(8, 64), rng.randint(1, 6),
                      64, specials, weights)
    phases.append(phase)

    # single-row bags
    phase = Phase([SUM, MAX, WEIGHTED_SUM, MEAN])
    for _ in range(60):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 130), 1, rng.choice([16, 32, 64]), specials,
                      weights if slot == 2 else one)
    phases.append(phase)

    # long bags of one word, one bag at a time
    phase = Phase([SUM, MAX, WEIGHTED_SUM, SUM], max_open=1)
    for _ in range(12):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 64), rng.randint(20, 60),
                      rng.choice([16, 64]), ordinary, weights if slot == 2 else one)
    phases.append(phase)

    # two bags at a time, sum and max alternating on one word
    phase = Phase([SUM, MAX, SUM, MAX], max_open=2, gap_percent=10)
    for _ in range(16):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 64), rng.randint(10, 30),
                      rng.choice([16, 32, 64]), specials if slot % 2 else ordinary, one)
    phases.append(phase)

    # eight bags interleaved, every mode
    phase = Phase([SUM, WEIGHTED_SUM, MEAN, MAX], drain_percent=50, gap_percent=5)
    for _ in range(48):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 512), rng.randint(1, 16),
                      rng.choice([16, 32, 64]), specials if slot == 3 else ordinary,
                      weights if slot == 1 else one)
    phases.append(phase)

    # discarded rows and marker rows
    phase = Phase([SUM, MAX, WEIGHTED_SUM, MEAN], drain_percent=80)
    for index in range(48):
        slot = rng.randrange(4)
        rows = rng.randint(1, 8)
        discard_from = None
        discard_only = False
        if index % 4 == 0:
            discard_from = rng.randint(0, rows - 1)
        elif index % 4 == 1:
            rows += 1
            discard_from = rows - 1
        elif index % 4 == 2:
            rows += 2
            discard_from = rng.randint(0, rows - 2)
            discard_only = True
        generator.bag(phase, slot, dim_between(8, 200), rows, rng.choice([16, 32, 64]),
                      ordinary, weights if slot == 2 else one, discard_from, discard_only)
    phases.append(phase)

    # short bags under a slow drain
    phase = Phase([SUM, MAX, WEIGHTED_SUM, MEAN], drain_percent=40)
    for _ in range(24):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 200), rng.randint(1, 6),
                      rng.choice([16, 64]), ordinary, weights if slot == 2 else one)
    phases.append(phase)

    # many one- and two-row bags, so claims meet closes
    phase = Phase([SUM, MAX, SUM, MAX])
    for _ in range(60):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 64), rng.randint(1, 2), 64, ordinary, one)
    phases.append(phase)

    # widest rows, the region ring runs full
    phase = Phase([SUM, WEIGHTED_SUM, MAX, MEAN], drain_percent=15)
    for _ in range(20):
        slot = rng.randrange(4)
        generator.bag(phase, slot, rng.choice([1024, 1000, 961]), rng.randint(1, 4), 64,
                      ordinary, weights if slot == 1 else one)
    phases.append(phase)

    # abort of one slot in mid-phase
    phase = Phase([SUM, WEIGHTED_SUM, MAX, MEAN], abort_slot=1, drain_percent=60)
    for _ in range(40):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 300), rng.randint(1, 10),
                      rng.choice([16, 32, 64]), ordinary, weights if slot == 1 else one)
    phases.append(phase)

    # abort while closed bags wait for a drain held until the abort
    phase = Phase([MAX, SUM, WEIGHTED_SUM, MEAN], abort_slot=2, drain_percent=30, hold_drain=1)
    for _ in range(40):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 200), rng.randint(1, 4),
                      rng.choice([16, 32, 64]), ordinary, weights if slot == 2 else one)
    phases.append(phase)

    # reset in mid-traffic, results not checked
    phase = Phase([SUM, MAX, WEIGHTED_SUM, MEAN], reset_cycle=700, drain_percent=50)
    for _ in range(30):
        slot = rng.randrange(4)
        generator.bag(phase, slot, dim_between(8, 300), rng.randint(1, 10),
                      rng.choice([16, 32, 64]), ordinary, one)
    phases.append(phase)

    # random mix under backpressure
    phase = Phase([MEAN, MAX, WEIGHTED_SUM, SUM], drain_percent=30, gap_percent=15)
    for index in range(60):
        slot = rng.randrange(4)
        kind = rng.random()
        rows = rng.randint(1, 12)
        discard_from = rng.randint(0, rows - 1) if kind < 0.2 else None
        generator.bag(phase, slot, dim_between(8, 1024), rows, rng.choice([16, 32, 64]),
                      specials if slot == 1 else ordinary, weights if slot == 2 else one,
                      discard_from)
    phases.append(phase)

    scatter_phases = []
    scatter_rng = random.Random(SEED + 1)
    scatter_values = Values(scatter_rng, 0.02)
    scatter_specials = Values(scatter_rng, 0.25)
    coefficients = Values(scatter_rng, 0.05, 100, 150)

    def scatter_job(phase, bags, rows_per_bag, row_space, source, gradient_errors=0.0,
                    row_errors=0.0):
        for _ in range(bags):
            rows = [scatter_rng.randrange(row_space) for _ in range(rows_per_bag())]
            errors = {row for row in rows if scatter_rng.random() < row_errors}
            coefficient = scatter_rng.choice([ONE, coefficients(), coefficients()])
            phase.bag(rows, scatter_rng.choice([FP32, FP16, BF16]), coefficient, source,
                      scatter_rng.random() < gradient_errors, errors)
        phase.finish()
        scatter_phases.append(phase)

    # fp16 rows of two words, few rows so that joins are common
    scatter_job(ScatterPhase(scatter_rng, 1, FP16, 128), 30, lambda: scatter_rng.randint(1, 12),
                40, scatter_values)

    # fp32 rows, more rows than destinations, so destinations close and reopen
    scatter_job(ScatterPhase(scatter_rng, 2, FP32, 200, row_percent=60, word_percent=50,
                             gap_percent=10),
                24, lambda: scatter_rng.randint(1, 10), 90, scatter_values)

    # bf16 rows of one word and every row the same, a chain of joins on one word
    scatter_job(ScatterPhase(scatter_rng, 0, BF16, 40), 6, lambda: 20, 1, scatter_values)

    # widest rows, eight destinations
    scatter_job(ScatterPhase(scatter_rng, 3, FP16, 1024, word_percent=70), 6,
                lambda: scatter_rng.randint(1, 6), 12, scatter_values)

    # failed row and gradient reads under both rules, with nan, infinities and subnormals
    scatter_job(ScatterPhase(scatter_rng, 1, BF16, 100, row_percent=50), 30,
                lambda: scatter_rng.randint(1, 8), 30, scatter_specials, 0.15, 0.1)
    scatter_job(ScatterPhase(scatter_rng, 2, FP32, 33, rule=RANGE_ABORT, gap_percent=20), 30,
                lambda: scatter_rng.randint(1, 8), 30, scatter_specials, 0.15, 0.1)
    scatter_job(ScatterPhase(scatter_rng, 0, FP16, 64, word_percent=30), 30,
                lambda: scatter_rng.randint(1, 8), 20, scatter_specials, 0.1, 0.1)

    # abort in mid-job, the stream goes on as discarded steps and closes
    scatter_job(ScatterPhase(scatter_rng, 3, FP16, 128, row_percent=40, abort_share=0.4), 20,
                lambda: scatter_rng.randint(1, 10), 60, scatter_values, 0.1, 0.1)
    scatter_job(ScatterPhase(scatter_rng, 0, FP32, 300, abort_share=0.7, gap_percent=10), 12,
                lambda: scatter_rng.randint(1, 10), 50, scatter_values)

    # reset in mid-job, results not checked
    scatter_job(ScatterPhase(scatter_rng, 1, BF16, 64, word_percent=50, reset_cycle=300), 30,
                lambda: scatter_rng.randint(1, 10), 100, scatter_values)

    # a clean job after the reset
    scatter_job(ScatterPhase(scatter_rng, 2, FP16, 500), 8, lambda: scatter_rng.randint(1, 6),
                20, scatter_values, 0.1, 0.1)

    write(os.path.join(outdir, "reduce.vec"), phases, scatter_phases)


if __name__ == "__main__":
    main()
