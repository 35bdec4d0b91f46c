#!/usr/bin/env python3
"""Write Adagrad runs for the reduction datapath and their results, computed with softfloatpy."""

import os
import random
import sys

import softfloatpy as sf

SEED = 20261222
CANONICAL_NAN = 0x7FC00000
POSITIVE_ZERO = 0x00000000
ONE = 0x3F800000
INFINITY = 0x7F800000
LANES = 64
GRADIENT_WORDS = 64
ACC_WORDS = 128
DESTINATIONS = 64
FP32, FP16, BF16 = 0, 1, 2
RANGE_ZERO, RANGE_ABORT = 0, 1
MOMENTUM, PARK, RUN, CLOSE = 4, 5, 6, 7
NO_ITEM = 0xFFFFFFFF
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
    if value.is_nan():
        return CANONICAL_NAN
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def fma(a, b, c):
    return to_bits(sf.f32_mul_add(to_float(a), to_float(b), to_float(c)))


def add(a, b):
    return to_bits(sf.f32_add(to_float(a), to_float(b)))


def divide(a, b):
    return to_bits(sf.f32_div(to_float(a), to_float(b)))


def root(a):
    return to_bits(sf.f32_sqrt(to_float(a)))


def integer(value):
    return to_bits(sf.ui32_to_f32(sf.UInt32.from_int(value)))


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
    return to_bits(value)


def to_format(bits, fmt):
    return bits if fmt == FP32 else widen(narrow(bits, fmt), fmt)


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


def adagrad(dim, gradient_sum, momentum, lr, eps, row):
    """One row-wise step in the order of the specification: lanes, fold, scalar, apply."""
    sums = [POSITIVE_ZERO] * LANES
    for element in range(dim):
        lane = element % LANES
        sums[lane] = fma(gradient_sum[element], gradient_sum[element], sums[lane])
    half = LANES // 2
    while half >= 1:
        for lane in range(half):
            sums[lane] = add(sums[lane], sums[lane + half])
        half //= 2
    momentum_next = add(momentum, divide(sums[0], integer(dim)))
    step = divide(lr, add(root(momentum_next), eps))
    negative = step ^ 0x80000000
    return momentum_next, step, [fma(negative, g, x) for g, x in zip(gradient_sum, row)]


def lane_sums(dim, gradient_sum):
    sums = [POSITIVE_ZERO] * LANES
    for element in range(dim):
        lane = element % LANES
        sums[lane] = fma(gradient_sum[element], gradient_sum[element], sums[lane])
    return sums


class Phase:
    """One Adagrad job as the update table would feed one port: per run the momentum, the parked
    row and the positions' gradients, then the close."""

    def __init__(self, rng, slot, table_format, dim, rule=RANGE_ZERO, row_percent=100,
                 word_percent=100, gap_percent=0, abort_share=None, reset_cycle=0,
                 lr=0x3C23D70A, eps=0x322BCC77):
        self.rng = rng
        self.slot = slot
        self.table_format = table_format
        self.dim = dim
        self.rule = rule
        self.row_percent = row_percent
        self.word_percent = word_percent
        self.gap_percent = gap_percent
        self.abort_share = abort_share
        self.abort_item = NO_ITEM
        self.reset_cycle = reset_cycle
        self.lr = lr
        self.eps = eps
        self.words = (dim + LANES - 1) // LANES
        self.destinations = min(DESTINATIONS, ACC_WORDS // self.words)
        self.park_slots = GRADIENT_WORDS // self.words
        self.items = []
        self.flags = 0
        self.runs = 0
        self.closing = 0

    def widened_row(self, source):
        if self.table_format == FP32:
            return [source() for _ in range(self.dim)]
        return [to_format(source(), self.table_format) for _ in range(self.dim)]

    def run(self, row, positions, momentum, source, momentum_error=False, park_error=False):
        """positions: (coefficient, gradient format, kind) with kind 'ok', 'drop' or 'error'."""
        rng = self.rng
        destination = self.runs % self.destinations
        base = destination * self.words
        park = (self.runs % self.park_slots) * self.words
        self.runs += 1
        values = self.widened_row(source)
        self.items.append((MOMENTUM, destination, base, park, int(momentum_error),
                           rng.getrandbits(32) if momentum_error else momentum))
        self.items.append((PARK, destination, base, park, int(park_error),
                           16 if self.table_format == FP32 else 32,
                           [rng.getrandbits(32) for _ in values] if park_error else values))
        failed = momentum_error or park_error
        gradient_sum = [POSITIVE_ZERO] * self.dim
        contributed = False
        for coefficient, gradient_format, kind in positions:
            width = 16 if gradient_format == FP32 else 32
            if kind == "drop":
                self.items.append((RUN, destination, base, park, coefficient, width, 0, 1, []))
                continue
            gradient = [to_format(source(), gradient_format) for _ in range(self.dim)]
            if kind == "error":
                # a failed read leaves whatever the lanes held
                gradient = [rng.getrandbits(32) for _ in range(self.dim)]
            self.items.append((RUN, destination, base, park, coefficient, width,
                               int(kind == "error"), 0, gradient))
            if (kind == "error" or failed) and self.rule == RANGE_ZERO:
                self.flags += 1
            if kind == "ok":
                gradient_sum = [fma(coefficient, g, x) for g, x in zip(gradient, gradient_sum)]
                contributed = True
        skip = failed or not contributed
        address = row * 256
        momentum_address = 0x10000000 + row * 4
        if skip:
            self.items.append((CLOSE, destination, base, park, self.closing, address,
                               momentum_address, 1, 0, [], [], []))
        else:
            momentum_next, step, updated = adagrad(self.dim, gradient_sum, momentum, self.lr,
                                                   self.eps, values)
            self.items.append((CLOSE, destination, base, park, self.closing, address,
                               momentum_address, 0, momentum_next,
                               [to_format(value, self.table_format) for value in updated],
                               lane_sums(self.dim, gradient_sum),
                               [step] + gradient_sum + values))
        self.closing = (self.closing + 1) % 64

    def finish(self):
        if self.abort_share is not None:
            self.abort_item = int(len(self.items) * self.abort_share)


def write(path, phases):
    with open(path, "w") as out:
        out.write(f"{len(phases):x}\n")
        for phase in phases:
            fields = [phase.slot, phase.table_format, phase.dim, phase.words, phase.rule,
                      phase.lr, phase.eps, phase.row_percent, phase.word_percent,
                      phase.gap_percent, phase.flags, phase.abort_item, phase.reset_cycle,
                      phase.runs, len(phase.items)]
            out.write(" ".join(f"{field:x}" for field in fields) + "\n")
            for item in phase.items:
                kind = item[0]
                # kind destination base park weight width error flag value closing address
                # momentum_address, then the counts and the values
                lists = []
                if kind == MOMENTUM:
                    _, destination, base, park, error, value = item
                    head = [kind, destination, base, park, 0, 16, error, 0, value, 0, 0, 0]
                elif kind == PARK:
                    _, destination, base, park, error, width, values = item
                    head = [kind, destination, base, park, 0, width, error, 0, 0, 0, 0, 0]
                    lists = [values]
                elif kind == RUN:
                    _, destination, base, park, coefficient, width, error, drop, values = item
                    head = [kind, destination, base, park, coefficient, width, error, drop, 0, 0,
                            0, 0]
                    lists = [values]
                else:
                    (_, destination, base, park, closing, address, momentum_address, failed,
                     momentum_next, values, sums, scalars) = item
                    head = [kind, destination, base, park, 0, 0, 0, failed, momentum_next,
                            closing, address, momentum_address]
                    lists = [values, sums, scalars]
                while len(lists) < 3:
                    lists.append([])
                head += [len(values) for values in lists]
                out.write(" ".join(f"{field:x}" for field in head))
                for values in lists:
                    for value in values:
                        out.write(f" {value:x}")
                out.write("\n")


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(outdir, exist_ok=True)
    rng = random.Random(SEED)
    ordinary = Values(rng, 0.0, 112, 132)
    specials = Values(rng, 0.25)
    small = Values(rng, 0.0, 100, 124)
    coefficients = Values(rng, 0.05, 100, 150)
    phases = []

    def job(phase, runs, length, source, momenta, drops=0.0, errors=0.0, run_errors=0.0,
            formats=(FP32, FP16, BF16), weights=True):
        for index in range(runs):
            positions = []
            for _ in range(length()):
                draw = rng.random()
                kind = "drop" if draw < drops else "error" if draw < drops + errors else "ok"
                coefficient = rng.choice([ONE, coefficients()]) if weights else ONE
                positions.append((coefficient, rng.choice(formats), kind))
            momentum_error = rng.random() < run_errors
            park_error = rng.random() < run_errors
            phase.run(index, positions, momenta(), source, momentum_error, park_error)
        phase.finish()
        phases.append(phase)

    positive = lambda: rng.randint(0x30000000, 0x3F000000)

    # fp16 rows of two words, runs of one to three positions
    job(Phase(rng, 1, FP16, 128), 40, lambda: rng.randint(1, 3), ordinary, positive)

    # fp32 rows of dimension 8, the smallest run
    job(Phase(rng, 0, FP32, 8), 60, lambda: rng.randint(1, 2), ordinary, positive)

    # dimension 64, one full word, and 100, a partial second word
    job(Phase(rng, 2, BF16, 64, gap_percent=20), 30, lambda: rng.randint(1, 4), ordinary,
        positive)
    job(Phase(rng, 3, FP32, 100, row_percent=50, word_percent=60), 30,
        lambda: rng.randint(1, 4), ordinary, positive)

    # short runs back to back, so that folds wait for the fold tree
    job(Phase(rng, 2, FP16, 64), 48, lambda: 1, ordinary, positive, formats=(FP16, BF16))

    # a last word whose last lane group is partly used
    job(Phase(rng, 0, FP16, 61), 12, lambda: rng.randint(1, 3), ordinary, positive)
    job(Phase(rng, 1, FP32, 185), 12, lambda: rng.randint(1, 3), ordinary, positive)

    # the widest rows, square steps of two runs interleaved, the drain held back
    job(Phase(rng, 1, FP32, 1024, row_percent=30, word_percent=40), 8,
        lambda: rng.randint(1, 3), ordinary, positive)
    job(Phase(rng, 0, BF16, 1024), 8, lambda: rng.randint(1, 2), small, positive)

    # nan, infinities and subnormals in gradients, weights and momenta, fp16 overflow
    job(Phase(rng, 2, FP16, 72), 40, lambda: rng.randint(1, 3), specials,
        lambda: rng.choice(SPECIALS + [0x3F000000] * 6))
    job(Phase(rng, 3, BF16, 40, lr=0x7F000000), 30, lambda: rng.randint(1, 3), ordinary,
        positive)

    # dropped positions, failed gradient reads and failed momentum and row reads, both rules
    job(Phase(rng, 1, FP16, 100, row_percent=60), 50, lambda: rng.randint(1, 4), ordinary,
        positive, drops=0.2, errors=0.2, run_errors=0.1)
    job(Phase(rng, 2, FP32, 33, rule=RANGE_ABORT, gap_percent=10), 40,
        lambda: rng.randint(1, 4), specials, positive, drops=0.25, errors=0.25, run_errors=0.1)

    # an infinite weight on a failed read and on a dropped position meets no +0, and a run
    # without a contributing position keeps a signalling nan momentum
    phase = Phase(rng, 0, FP32, 48)
    for index in range(12):
        first = ("error", "drop")[index % 2]
        positions = [(INFINITY, FP32, first), (ONE, FP16, "ok"), (INFINITY, FP32, first)]
        phase.run(index, positions, positive(), ordinary)
        phase.run(100 + index, [(INFINITY, FP32, first)] * rng.randint(1, 3), 0x7F800001,
                  ordinary)
    phase.finish()
    phases.append(phase)

    # abort in mid-job: the rest of the stream is discarded and every run still frees its slot
    job(Phase(rng, 3, FP16, 128, abort_share=0.5, row_percent=40), 30,
        lambda: rng.randint(1, 3), ordinary, positive)

    # reset in mid-job, results not checked, then a clean job
    job(Phase(rng, 1, BF16, 200, reset_cycle=400), 30, lambda: rng.randint(1, 3), ordinary,
        positive)
    job(Phase(rng, 2, FP32, 300), 12, lambda: rng.randint(1, 5), ordinary, positive,
        drops=0.1, errors=0.1)

    write(os.path.join(outdir, "optimizer.vec"), phases)


if __name__ == "__main__":
    main()
