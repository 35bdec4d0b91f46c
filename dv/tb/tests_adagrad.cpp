#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "adagrad.h"
#include "fp.h"
#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

const uint32_t kTableFormats[] = {mk::kFp32, mk::kFp16, mk::kBf16};
const uint32_t kGradientFormats[] = {mk::kOutFp32, mk::kOutFp16, mk::kOutBf16};
constexpr uint32_t kF32Infinity = 0x7F800000u;
constexpr uint32_t kF32SignallingNan = 0x7F800001u;
constexpr uint32_t kF32QuietNan = 0x7FC00001u;

// rows whose index parity sends them to one port
std::vector<uint64_t> port_rows(uint32_t port, size_t count, uint64_t first = 0) {
  std::vector<uint64_t> rows;
  for (uint64_t row = first; rows.size() < count; row++)
    if (mk::row_port(row) == port) rows.push_back(row);
  return rows;
}

Table adagrad_table(Env& env, Adagrad& adagrad, uint32_t index, uint64_t rows, uint32_t dim, uint32_t format,
                    Values values = Values::kSmall, uint32_t pitch = 0, uint32_t base_offset = 0, uint64_t align = 64) {
  Table table = env.create_table(index, rows, dim, format, pitch, values, false, base_offset, align);
  adagrad.add_momentum(table, values == Values::kHashed ? Values::kHashed : Values::kSmall);
  return table;
}

// positions over a few rows, sorted by index unless asked otherwise, with indices past the rows and bag
// numbers past the bags mixed in
AdagradSpec random_spec(Env& env, const Table& table, uint32_t positions, uint32_t bags, bool sorted,
                        uint32_t out_of_range_percent = 0, uint32_t bag_range_percent = 0) {
  Rng& rng = env.h.rng;
  std::vector<uint64_t> pool(rng.range(1, std::min<uint64_t>(table.rows(), positions)));
  for (auto& row : pool) row = rng.range(0, table.rows() - 1);
  std::vector<std::pair<uint64_t, uint64_t>> pairs(positions);
  for (auto& [index, bag] : pairs) {
    index = pool[rng.range(0, pool.size() - 1)];
    bag = rng.range(0, bags - 1);
  }
  if (sorted) std::sort(pairs.begin(), pairs.end());
  AdagradSpec spec;
  spec.table = &table;
  spec.bags = bags;
  for (const auto& [index, bag] : pairs) {
    if (out_of_range_percent && rng.chance(out_of_range_percent)) {
      spec.indices.push_back(table.rows() + rng.range(0, 100));
      spec.bag_numbers.push_back(0);
    }
    spec.indices.push_back(index);
    spec.bag_numbers.push_back(bag_range_percent && rng.chance(bag_range_percent) ? bags + rng.range(0, 3) : bag);
  }
  return spec;
}

void finish(Env& env, Adagrad& adagrad, const char* name) {
  check_finished(env, name);
  adagrad.check(name);
  adagrad.report(name);
}

AbortResult abort_adagrad(Env& env, Adagrad& adagrad, uint32_t seq) {
  const AbortResult result = env.abort_job(seq);
  if (result.outcome == reg::kAbortTaken) adagrad.note_abort(seq, result.cycle);
  return result;
}

void expect_runs(Adagrad& adagrad, uint32_t seq, size_t runs, const char* name) {
  const size_t predicted = adagrad.prediction(seq).adagrad.runs.size();
  if (predicted != runs)
    fail(format("%s: the model forms %zu runs in job %u, expected %zu", name, predicted, seq, runs));
}

void expect_flagged(Env& env, uint32_t seq, uint32_t flagged, const char* name) {
  if (env.record(seq).flagged_rows != flagged)
    fail(format("%s: job %u FLAGGED_ROWS %u, expected %u", name, seq, env.record(seq).flagged_rows, flagged));
}

void expect_momentum(Env& env, const Table& table, uint64_t row, uint32_t bits, const char* name) {
  const uint32_t seen = env.h.memory.read32(table.descriptor.momentum_base() + 4 * row);
  if (seen != bits)
    fail(format("%s: momentum of row %llu 0x%08x, expected 0x%08x", name, (unsigned long long)row, seen, bits));
}

// formats and shapes

void test_adagrad_formats(Env& env) {
  const char* name = "adagrad_formats";
  start(env);
  Adagrad adagrad(env);
  uint32_t index = 500;
  for (uint32_t table_format : kTableFormats)
    for (uint32_t gradient_format : kGradientFormats) {
      const uint32_t dim =
          static_cast<uint32_t>(env.h.rng.chance(50) ? env.h.rng.range(8, 40) : env.h.rng.range(60, 140));
      const Values values = env.h.rng.chance(30) ? Values::kSpecials : Values::kSmall;
      const Table table = adagrad_table(env, adagrad, index++, 48, dim, table_format, values);
      for (uint32_t pooling : {mk::kSum, mk::kWeightedSum}) {
        AdagradSpec spec = random_spec(env, table, static_cast<uint32_t>(env.h.rng.range(1, 60)), 8, true);
        spec.pooling = pooling;
        spec.gradient_format = gradient_format;
        spec.weight_values = env.h.rng.chance(30) ? Values::kSpecials : Values::kSmall;
        spec.gradient_values = values;
        spec.index64 = env.h.rng.chance(50);
        spec.stride_extra = env.h.rng.chance(30) ? 4 * static_cast<uint32_t>(env.h.rng.range(1, 8)) : 0;
        adagrad.submit(spec);
      }
    }
  finish(env, adagrad, name);
  for (uint32_t seq = 0; seq < env.posted(); seq++) expect_status(env, seq, mk::kStatusOk);
  expect_both_ports(env);
}

// Row r's runs are split by one run of a row s of the other port, so port 0 sees r twice in a row and
// must not join the second run to the first.
void test_adagrad_rsr(Env& env) {
  const char* name = "adagrad_rsr";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 510, 64, 64, mk::kFp32);
  const Table half = adagrad_table(env, adagrad, 511, 64, 128, mk::kFp16);
  for (int round = 0; round < 6; round++) {
    const uint32_t port = round & 1;
    const uint64_t r = port_rows(port, 8)[env.h.rng.range(0, 7)];
    const uint64_t s = port_rows(1 - port, 8)[env.h.rng.range(0, 7)];
    const Table& target = round < 3 ? table : half;
    AdagradSpec single = Adagrad::spec_for(target, {r, s, r}, 3);
    single.pooling = round % 3 == 2 ? mk::kWeightedSum : mk::kSum;
    expect_runs(adagrad, adagrad.submit(single), 3, name);
    AdagradSpec runs = Adagrad::spec_for(target, {r, r, r, s, r, r}, 4);
    runs.pooling = mk::kWeightedSum;
    expect_runs(adagrad, adagrad.submit(runs), 3, name);
    finish(env, adagrad, name);
  }
}

void test_adagrad_unsorted(Env& env) {
  const char* name = "adagrad_unsorted";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 512, 8, 48, mk::kFp16);
  AdagradSpec spec;
  spec.table = &table;
  spec.bags = 12;
  spec.pooling = mk::kWeightedSum;
  for (int p = 0; p < 200; p++) {
    spec.indices.push_back(env.h.rng.range(0, 5));
    spec.bag_numbers.push_back(env.h.rng.range(0, 11));
  }
  const uint32_t seq = adagrad.submit(spec);
  const size_t runs = adagrad.prediction(seq).adagrad.runs.size();
  printf("%s: 200 positions on 6 rows form %zu runs\n", name, runs);
  if (runs < 100) fail(format("%s: only %zu runs, the job is too sorted to test repeated runs of a row", name, runs));
  finish(env, adagrad, name);
  expect_status(env, seq, mk::kStatusOk);
}

void test_adagrad_same_row(Env& env) {
  const char* name = "adagrad_same_row";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 513, 40, 96, mk::kBf16);
  AdagradSpec spec = Adagrad::spec_for(table, std::vector<uint64_t>(300, 5), 20);
  spec.pooling = mk::kWeightedSum;
  spec.gradient_format = mk::kOutFp16;
  expect_runs(adagrad, adagrad.submit(spec), 1, name);
  AdagradSpec sum = Adagrad::spec_for(table, std::vector<uint64_t>(64, 6), 3);
  expect_runs(adagrad, adagrad.submit(sum), 1, name);
  finish(env, adagrad, name);
}

// FP32 rows of dimension 1,024 across 4 KB, with W held back for most cycles while the runs apply
void test_adagrad_wide_rows(Env& env) {
  const char* name = "adagrad_wide_rows";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 514, 24, 1024, mk::kFp32, Values::kSmall, 4160, 32, 4096);
  std::vector<uint64_t> indices;
  for (int k = 0; k < 16; k++) indices.push_back(env.h.rng.range(0, table.rows() - 1));
  std::sort(indices.begin(), indices.end());
  indices.insert(indices.end(), {3, 3, 4, 3});
  AdagradSpec spec = Adagrad::spec_for(table, indices, 6);
  spec.pooling = mk::kWeightedSum;
  adagrad.submit(spec);
  while (env.record_count() < env.posted()) {
    for (auto& write : env.h.row_write) write.hold_data = true;
    env.h.run(700);
    for (auto& write : env.h.row_write) write.hold_data = false;
    env.h.run(150);
  }
  finish(env, adagrad, name);
  expect_status(env, 0, mk::kStatusOk);
  if (adagrad.runs_written() < 10)
    fail(format("%s: only %llu runs written", name, (unsigned long long)adagrad.runs_written()));
}

// aborts, timed by the row write channels

std::function<void(RowWriteBurst&, uint64_t)> watch_addresses(Env& env, int port,
                                                              std::function<void(RowWriteBurst&, uint64_t)> action) {
  auto previous = env.h.row_write[port].on_address;
  env.h.row_write[port].on_address = [previous, action](RowWriteBurst& burst, uint64_t cycle) {
    if (previous) previous(burst, cycle);
    action(burst, cycle);
  };
  return previous;
}

void adagrad_abort(Env& env, bool drain) {
  const char* name = drain ? "adagrad_abort_drain" : "adagrad_abort_apply";
  env.h.set_knobs(knobs_for(drain ? "long" : "short"));
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 515, 400, 512, mk::kFp32, Values::kSmall, 0, 32);
  if (drain)
    for (auto& write : env.h.row_write) {
      write.knobs.latency_min = 300;
      write.knobs.latency_max = 500;
    }
  std::vector<uint64_t> rows = permutation(env, 0, table.rows());
  rows.resize(240);
  std::sort(rows.begin(), rows.end());
  const std::vector<uint64_t> again(rows.begin() + 10, rows.begin() + 40);
  rows.insert(rows.begin() + 120, again.begin(), again.end());
  AdagradSpec spec = Adagrad::spec_for(table, rows, 16);
  spec.pooling = mk::kWeightedSum;
  const uint64_t momentum_base = table.descriptor.momentum_base();
  const uint64_t momentum_end = momentum_base + 4 * table.rows();
  uint64_t first_row_address = UINT64_MAX;
  uint32_t momentum_addresses = 0;
  std::function<void(RowWriteBurst&, uint64_t)> previous[2];
  for (int port = 0; port < 2; port++)
    previous[port] = watch_addresses(env, port, [&](RowWriteBurst& burst, uint64_t cycle) {
      const bool momentum = burst.address >= (momentum_base & ~63ull) && burst.address < momentum_end;
      if (momentum)
        momentum_addresses++;
      else if (first_row_address == UINT64_MAX)
        first_row_address = cycle;
    });
  const uint32_t seq = adagrad.submit(spec);
  // a job that ends early is caught by the abort's outcome
  auto momentum_outstanding = [&] {
    const uint64_t issued = adagrad.traffic[0].momentum_writes + adagrad.traffic[1].momentum_writes;
    return momentum_addresses >= 6 && issued > adagrad.runs_written();
  };
  if (drain)
    env.h.run_until([&] { return momentum_outstanding() || env.record_count() > seq; }, 400000,
                    "momentum writes outstanding");
  else
    env.h.run_until([&] { return first_row_address != UINT64_MAX || env.record_count() > seq; }, 400000,
                    "the first row write address");
  const AbortResult result = abort_adagrad(env, adagrad, seq);
  printf(
      "%s: abort in cycle %llu, first row address in cycle %llu, %u momentum addresses, %zu and %zu write bursts "
      "outstanding\n",
      name, (unsigned long long)result.cycle, (unsigned long long)first_row_address, momentum_addresses,
      env.h.row_write[0].outstanding(), env.h.row_write[1].outstanding());
  if (result.outcome != reg::kAbortTaken) fail(format("%s: abort outcome %u", name, result.outcome));
  finish(env, adagrad, name);
  expect_status(env, seq, mk::kStatusAborted);
  for (int port = 0; port < 2; port++) env.h.row_write[port].on_address = previous[port];

  // the next job starts from the rows and momenta that the aborted one left
  env.h.set_knobs(knobs_for("short"));
  AdagradSpec next = Adagrad::spec_for(table, std::vector<uint64_t>(rows.begin(), rows.begin() + 60), 5);
  adagrad.submit(next);
  finish(env, adagrad, name);
  expect_status(env, seq + 1, mk::kStatusOk);
}

void test_adagrad_abort_apply(Env& env) { adagrad_abort(env, false); }
void test_adagrad_abort_drain(Env& env) { adagrad_abort(env, true); }

// dropped positions

void test_adagrad_weighted_infinity(Env& env) {
  const char* name = "adagrad_weighted_infinity";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 516, 32, 16, mk::kFp32);
  const uint64_t r = 9;
  const uint64_t s = 12;
  AdagradSpec spec = Adagrad::spec_for(table, {r, r, r, s, s}, 3);
  spec.bag_numbers = {0, 1, 2, 0, 3};
  spec.pooling = mk::kWeightedSum;
  spec.weights = {0x3FC00000u, kF32Infinity, 0x3F000000u, 0x3F800000u, kF32Infinity};
  spec.stride_extra = 128;
  const mk::JobDescriptor descriptor = adagrad.build(spec);
  add_read_error(env, descriptor.gradient_address(1) + 4, kRespSlverr);
  const uint32_t seq = adagrad.post(descriptor);
  env.ring();
  for (const mk::AdagradRow& row : adagrad.prediction(seq).adagrad.rows)
    for (uint32_t e = 0; e < table.dim(); e++) {
      uint32_t bits = 0;
      std::copy(&row.values.back()[4 * e], &row.values.back()[4 * e] + 4, reinterpret_cast<uint8_t*>(&bits));
      if (mk::f32_is_nan(bits)) fail(format("%s: the model makes row %llu NaN", name, (unsigned long long)row.index));
    }
  finish(env, adagrad, name);
  expect_status(env, seq, mk::kStatusOkFlagged);
  expect_flagged(env, seq, 2, name);
  clear_errors(env);
}

// A run whose every gradient read fails, and one whose every bag number is past BAGS, keep NaN momenta
// that a step would have made canonical.
void test_adagrad_all_dropped(Env& env) {
  const char* name = "adagrad_all_dropped";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 517, 32, 40, mk::kFp16);
  const uint64_t q = 4;
  const uint64_t t = 7;
  adagrad.set_momentum(table, q, kF32SignallingNan);
  adagrad.set_momentum(table, t, kF32QuietNan);
  AdagradSpec spec = Adagrad::spec_for(table, {2, q, q, q, t, t, 11}, 3);
  spec.bag_numbers = {0, 1, 2, 1, 3, 9, 0};
  spec.stride_extra = 128;
  const mk::JobDescriptor descriptor = adagrad.build(spec);
  add_read_error(env, descriptor.gradient_address(1), kRespSlverr);
  add_read_error(env, descriptor.gradient_address(2) + 20, kRespDecerr);
  const uint32_t seq = adagrad.post(descriptor);
  env.ring();
  finish(env, adagrad, name);
  expect_status(env, seq, mk::kStatusOkFlagged);
  expect_flagged(env, seq, 5, name);
  expect_momentum(env, table, q, kF32SignallingNan, name);
  expect_momentum(env, table, t, kF32QuietNan, name);
  clear_errors(env);
}

void test_adagrad_bag_range(Env& env) {
  const char* name = "adagrad_bag_range";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 518, 64, 32, mk::kBf16);
  for (bool abort_rule : {false, true})
    for (bool index64 : {false, true}) {
      AdagradSpec spec = Adagrad::spec_for(table, {1, 1, 2, 3, 3, 3, 8, 9}, 4);
      spec.bag_numbers = {0, 4, 1, 5, 2, index64 ? (1ull << 40) : 0xFFFFFFFFull, 3, 4};
      spec.abort_rule = abort_rule;
      spec.index64 = index64;
      spec.pooling = mk::kWeightedSum;
      const uint32_t seq = adagrad.submit(spec);
      finish(env, adagrad, name);
      expect_status(env, seq, abort_rule ? mk::kStatusIndexError : mk::kStatusOkFlagged);
      if (!abort_rule) expect_flagged(env, seq, 4, name);
    }

  // BAGS of zero flags every position
  AdagradSpec none = Adagrad::spec_for(table, {5, 6, 6}, 1);
  none.bags = 0;
  const uint32_t seq = adagrad.submit(none);
  finish(env, adagrad, name);
  expect_status(env, seq, mk::kStatusOkFlagged);
  expect_flagged(env, seq, 3, name);
}

void test_adagrad_invalid(Env& env) {
  const char* name = "adagrad_invalid";
  start(env);
  Adagrad adagrad(env);
  Table fp32 = adagrad_table(env, adagrad, 519, 20, 16, mk::kFp32);
  Table int8 = adagrad_table(env, adagrad, 520, 20, 16, mk::kInt8);
  Table int4 = adagrad_table(env, adagrad, 521, 20, 16, mk::kInt4);
  Table misaligned = adagrad_table(env, adagrad, 522, 20, 16, mk::kFp32);
  misaligned.descriptor.set_momentum_base(misaligned.descriptor.momentum_base() + 2);
  env.write_table(misaligned.index, misaligned.descriptor);
  Table high = adagrad_table(env, adagrad, 523, 20, 16, mk::kFp32);
  high.descriptor.set_momentum_base((1ull << 48) - 4 * 20);
  env.write_table(high.index, high.descriptor);
  Table top = adagrad_table(env, adagrad, 524, 20, 16, mk::kFp32);
  top.descriptor.set_momentum_base((1ull << 48) - 4 * 21);
  env.write_table(top.index, top.descriptor);

  const std::vector<uint64_t> indices = {1, 1, 4, 7, 7};
  struct Case {
    const Table* table;
    uint32_t pooling;
    uint32_t control_extra;
    uint32_t causes;
  };
  const Case cases[] = {
      {&misaligned, mk::kSum, 0, mk::kCauseAlign},
      {&high, mk::kSum, 0, mk::kCauseAddress},
      {&fp32, mk::kMean, 0, mk::kCauseMode},
      {&fp32, mk::kMax, 0, mk::kCauseMode},
      {&int8, mk::kSum, 0, mk::kCauseFormat},
      {&int4, mk::kWeightedSum, 0, mk::kCauseFormat},
      {&int8, mk::kMax, 0, mk::kCauseFormat | mk::kCauseMode},
      {&fp32, mk::kSum, mk::kControlScatter, mk::kCauseMode},
  };
  for (const Case& c : cases) {
    AdagradSpec spec = Adagrad::spec_for(*c.table, indices, 3);
    spec.pooling = c.pooling;
    spec.control_extra = c.control_extra;
    adagrad.submit(spec);
  }
  AdagradSpec empty = Adagrad::spec_for(fp32, {}, 3);
  const uint32_t empty_job = adagrad.submit(empty);
  const uint32_t last = adagrad.submit(Adagrad::spec_for(top, indices, 3));
  finish(env, adagrad, name);
  for (uint32_t seq = 0; seq < sizeof cases / sizeof cases[0]; seq++) {
    expect_status(env, seq, mk::kStatusInvalid);
    if (env.record(seq).causes() != cases[seq].causes)
      fail(format("%s: job %u causes 0x%02x, expected 0x%02x", name, seq, env.record(seq).causes(), cases[seq].causes));
  }
  expect_status(env, empty_job, mk::kStatusOk);
  expect_status(env, last, mk::kStatusOk);
}

// out-of-range indices inside runs, removed before runs form
void test_adagrad_range(Env& env) {
  const char* name = "adagrad_range";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 525, 32, 24, mk::kFp32);
  for (bool abort_rule : {false, true}) {
    AdagradSpec spec = Adagrad::spec_for(table, {3, 3, 40, 3, 6, 1000, 6, 6, 0xFFFFFFFFull, 3}, 4);
    spec.abort_rule = abort_rule;
    spec.pooling = mk::kWeightedSum;
    const uint32_t seq = adagrad.submit(spec);
    expect_runs(adagrad, seq, 3, name);
    finish(env, adagrad, name);
    expect_status(env, seq, abort_rule ? mk::kStatusIndexError : mk::kStatusOkFlagged);
    if (!abort_rule) expect_flagged(env, seq, 3, name);
  }
  AdagradSpec wide = random_spec(env, table, 120, 6, true, 10);
  wide.index64 = true;
  adagrad.submit(wide);
  finish(env, adagrad, name);
}

// read and write errors

void adagrad_read_errors(Env& env, bool abort_rule) {
  const char* name = abort_rule ? "adagrad_read_errors_abort" : "adagrad_read_errors";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 526, 96, 40, mk::kFp16, Values::kSmall, 0, 0);
  const uint64_t row_a = port_rows(0, 4)[3];
  const uint64_t row_b = port_rows(1, 30)[29];
  add_read_error(env, row_address(table, row_a) + 6, kRespSlverr);
  add_read_error(env, table.descriptor.momentum_base() + 4 * row_b, kRespDecerr);
  for (int round = 0; round < 3; round++) {
    AdagradSpec spec = random_spec(env, table, 80, 10, round != 1);
    spec.abort_rule = abort_rule;
    spec.pooling = mk::kWeightedSum;
    spec.indices.insert(spec.indices.begin() + 5, {row_a, row_a, row_b});
    spec.bag_numbers.insert(spec.bag_numbers.begin() + 5, {1, 2, 3});
    spec.indices.insert(spec.indices.end() - 3, {row_b, row_a});
    spec.bag_numbers.insert(spec.bag_numbers.end() - 3, {4, 5});
    const mk::JobDescriptor descriptor = adagrad.build(spec);
    if (round == 2) add_read_error(env, descriptor.gradient_address(7) + 60, kRespSlverr);
    const uint32_t seq = adagrad.post(descriptor);
    env.ring();
    finish(env, adagrad, name);
    expect_status(env, seq, abort_rule ? mk::kStatusReadError : mk::kStatusOkFlagged);
  }
  clear_errors(env);
}

void test_adagrad_read_errors(Env& env) { adagrad_read_errors(env, false); }
void test_adagrad_read_errors_abort(Env& env) { adagrad_read_errors(env, true); }

void test_adagrad_write_errors(Env& env) {
  const char* name = "adagrad_write_errors";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 527, 64, 80, mk::kBf16);
  for (bool abort_rule : {false, true}) {
    const uint64_t base = abort_rule ? 32 : 0;
    const uint64_t row_a = port_rows(0, 2, base)[1];
    const uint64_t row_b = port_rows(1, 3, base)[2];
    add_error(env, error_at(row_address(table, row_a) + 100, abort_rule ? kRespDecerr : kRespSlverr, true));
    add_error(env, error_at(table.descriptor.momentum_base() + 4 * row_b + 1, kRespSlverr, true));
    std::vector<uint64_t> indices;
    for (uint64_t k = 0; k < 24; k++) indices.push_back(base + k);
    AdagradSpec spec = Adagrad::spec_for(table, indices, 5);
    spec.abort_rule = abort_rule;
    const uint32_t seq = adagrad.submit(spec);
    finish(env, adagrad, name);
    expect_status(env, seq, mk::kStatusWriteError);
    clear_errors(env);
  }
}

// reset

// A doorbell in the first cycle after reset waits while the block is stopped, then completes with
// pslverr, because reset cleared RING_ENABLE.
void doorbell_first_after_reset(Env& env) {
  env.reset_bookkeeping();
  env.h.release_reset();
  const uint64_t reads = env.h.control_read.bursts_accepted;
  env.h.apb_start(true, reg::kSqTail, 1);
  for (int i = 0; i < 12; i++) {
    env.h.step();
    if (env.h.pready()) fail("pready high while the block is stopped after reset");
  }
  env.h.set_qreqn(true);
  env.h.run_until([&] { return !env.h.apb_busy(); }, 2000, "the doorbell after reset");
  if (!env.h.apb_last().error) fail("doorbell with RING_ENABLE cleared by reset completed without pslverr");
  env.h.run_until([&] { return env.h.qacceptn(); }, 2000, "qacceptn after reset");
  env.h.run(100);
  if (env.h.control_read.bursts_accepted != reads) fail("descriptor read after a doorbell refused after reset");
  check_reset_values(env);
}

void test_adagrad_reset(Env& env) {
  const char* name = "adagrad_reset";
  env.h.set_knobs(knobs_for("long"));
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 528, 600, 128, mk::kFp32, Values::kHashed, 576, 32);
  for (int round = 0; round < 2; round++) {
    const size_t records = env.record_count();
    adagrad.submit(random_spec(env, table, 600, 30, true));
    env.h.run_until(
        [&] {
          bool address = false, data = false, response = false;
          for (const RowWriteSubordinate& write : env.h.row_write) {
            address |= write.address_waiting();
            data |= write.wants_data();
            response |= write.responses_pending() > 0;
          }
          return (address && data && response) || env.record_count() > records;
        },
        400000, "row and momentum writes in flight on AW, W and B");
    if (env.record_count() > records)
      fail(format("%s: the job completed before writes were in flight on AW, W and B", name));
    env.h.assert_reset();
    env.h.run(6);
    adagrad.reset();
    if (round == 0)
      first_access_after_reset(env);
    else
      doorbell_first_after_reset(env);
    env.configure();
    env.write_table(table.index, table.descriptor);
    env.clear_counters();
    adagrad.submit(random_spec(env, table, 200, 12, true));
    finish(env, adagrad, name);
    expect_status(env, 0, mk::kStatusOk);
  }
}

// Gather and scatter-add jobs before and after Adagrad jobs on one table, in one ring: each sees the
// table before or after the whole Adagrad job, in ring order.
void test_adagrad_mixed_jobs(Env& env) {
  const char* name = "adagrad_mixed_jobs";
  start(env, true);
  Adagrad adagrad(env);
  Table table = env.create_table(529, 80, 48, mk::kFp16, 0, Values::kSmall, true);
  adagrad.add_momentum(table);
  const Bags bags = env.random_bags(10, 1, 10, 40);
  env.post(env.build_job(spec_for(table, bags)));
  env.post(env.build_job(scatter_spec(table, env.random_bags(8, 1, 8, 40), mk::kWeightedSum)));
  env.post(env.build_job(spec_for(table, bags, mk::kMean)));
  AdagradSpec first = random_spec(env, table, 50, 6, true);
  for (auto& index : first.indices) index = 40 + index % 40;
  std::sort(first.indices.begin(), first.indices.end());
  adagrad.post(adagrad.build(first));
  Bags all = env.random_bags(12, 1, 12, 80);
  env.post(env.build_job(spec_for(table, all, mk::kWeightedSum)));
  env.ring();
  finish(env, adagrad, name);

  adagrad.post(adagrad.build(random_spec(env, table, 60, 8, true)));
  env.post(env.build_job(spec_for(table, all)));
  adagrad.post(adagrad.build(random_spec(env, table, 40, 4, false)));
  env.post(env.build_job(spec_for(table, all, mk::kMax)));
  env.ring();
  finish(env, adagrad, name);

  env.post(env.build_job(scatter_spec(table, env.random_bags(8, 1, 8, 80), mk::kMean, mk::kOutBf16)));
  env.post(env.build_job(spec_for(table, all, mk::kWeightedSum, mk::kOutFp16)));
  env.ring();
  finish(env, adagrad, name);
  for (uint32_t seq = 0; seq < env.posted(); seq++) expect_status(env, seq, mk::kStatusOk);
}

// random jobs with read errors, backpressure and out-of-order responses
void test_adagrad_random(Env& env) {
  const char* name = "adagrad_random";
  start(env);
  Adagrad adagrad(env);
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 4; t++) {
    const uint32_t format = kTableFormats[env.h.rng.range(0, 2)];
    const uint32_t dim =
        static_cast<uint32_t>(env.h.rng.chance(30) ? env.h.rng.range(8, 24) : env.h.rng.range(24, 300));
    const uint32_t pitch = static_cast<uint32_t>((mk::row_bytes(format, dim) + 3) / 4 * 4 + 4 * env.h.rng.range(0, 2));
    tables.push_back(adagrad_table(env, adagrad, 530 + t, env.h.rng.range(20, 300), dim, format,
                                   env.h.rng.chance(20) ? Values::kSpecials : Values::kSmall, pitch));
  }
  for (int round = 0; round < 3; round++) {
    // The jobs are posted only once every error of the round is in place, because each job's
    // prediction sees the errors present when it is posted and the ring runs with all of them.
    std::vector<mk::JobDescriptor> descriptors;
    for (int job = 0; job < 4; job++) {
      const Table& table = tables[env.h.rng.range(0, tables.size() - 1)];
      AdagradSpec spec = random_spec(env, table, static_cast<uint32_t>(env.h.rng.range(1, 150)),
                                     static_cast<uint32_t>(env.h.rng.range(1, 16)), env.h.rng.chance(75), 3, 3);
      spec.pooling = env.h.rng.chance(50) ? mk::kWeightedSum : mk::kSum;
      spec.gradient_format = kGradientFormats[env.h.rng.range(0, 2)];
      spec.index64 = env.h.rng.chance(30);
      spec.weight_values = env.h.rng.chance(20) ? Values::kSpecials : Values::kSmall;
      const mk::JobDescriptor descriptor = adagrad.build(spec);
      if (env.h.rng.chance(40)) {
        const uint64_t row = spec.indices[env.h.rng.range(0, spec.indices.size() - 1)];
        if (row < table.rows()) add_read_error(env, row_address(table, row) + env.h.rng.range(0, 3), kRespSlverr);
      }
      if (env.h.rng.chance(30) && descriptor.bags)
        add_read_error(env, descriptor.gradient_address(static_cast<uint32_t>(env.h.rng.range(0, descriptor.bags - 1))),
                       kRespDecerr);
      descriptors.push_back(descriptor);
    }
    for (const mk::JobDescriptor& descriptor : descriptors) adagrad.post(descriptor);
    env.ring();
    finish(env, adagrad, name);
    clear_errors(env);
  }
  expect_both_ports(env);
}

// performance

uint64_t data_cycles_window(const Harness::PortActivity& activity) {
  return activity.first_request_cycle == UINT64_MAX ? 0 : activity.last_data_cycle - activity.first_request_cycle + 1;
}

void report_activity(Env& env, const char* name) {
  for (int port = 0; port < 2; port++) {
    const Harness::PortActivity& a = env.h.activity[port];
    printf("%s: port %d data cycles %.1f%% (%llu read and %llu write beats in %llu cycles)\n", name, port,
           100 * a.fraction(), (unsigned long long)a.read_beats, (unsigned long long)a.write_beats,
           (unsigned long long)data_cycles_window(a));
  }
}

// positions of bags of 40 unique rows each, sorted by index as a framework passes them
AdagradSpec batch(const Table& table, const std::vector<uint64_t>& rows, uint32_t bags) {
  std::vector<std::pair<uint64_t, uint64_t>> pairs;
  for (size_t p = 0; p < rows.size(); p++) pairs.push_back({rows[p], p % bags});
  std::sort(pairs.begin(), pairs.end());
  AdagradSpec spec;
  spec.table = &table;
  spec.bags = bags;
  for (const auto& [index, bag] : pairs) {
    spec.indices.push_back(index);
    spec.bag_numbers.push_back(bag);
  }
  return spec;
}

std::vector<uint64_t> unique_rows(Env& env, uint64_t rows, size_t count) {
  const uint64_t offset = env.h.rng.range(0, rows - 1);
  std::vector<uint64_t> chosen(count);
  for (size_t k = 0; k < count; k++) chosen[k] = (offset + k * 0x9E3779B1ull) % rows;
  return chosen;
}

void report_runs(Env& env, Adagrad& adagrad, uint32_t seq, const char* name) {
  const mk::AdagradPrediction& a = adagrad.prediction(seq).adagrad;
  uint64_t beats = 0;
  for (int port = 0; port < 2; port++) beats += env.h.activity[port].read_beats + env.h.activity[port].write_beats;
  printf("%s: %zu positions in %zu runs (%.2f a run), %.2f memory beats a position\n", name, a.gradients.size(),
         a.runs.size(), a.runs.empty() ? 0.0 : double(a.gradients.size()) / double(a.runs.size()),
         a.gradients.empty() ? 0.0 : double(beats) / double(a.gradients.size()));
}

void throughput(Env& env, const char* name, uint32_t table_format, uint32_t dim, uint32_t bags, bool shared,
                double target) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  env.h.shared_bandwidth = shared || env.h.options.has("shared");
  target = env.h.options.has("target") ? env.h.options.number("target", 0) / 100.0 : target;
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 540, 1u << 20, dim, table_format, Values::kHashed);
  bags = static_cast<uint32_t>(env.h.options.number("bags", bags));
  env.clear_counters();
  const uint32_t seq = adagrad.submit(batch(table, unique_rows(env, table.rows(), bags * 40ull), bags));
  finish(env, adagrad, name);
  report_activity(env, name);
  report_runs(env, adagrad, seq, name);
  const double port0 = env.h.activity[0].fraction();
  const double port1 = env.h.activity[1].fraction();
  if (target > 0 && (port0 < target || port1 < target))
    fail(format("%s: data-cycle fraction %.1f%% and %.1f%%, below %.0f%%", name, 100 * port0, 100 * port1,
                100 * target));
}

void test_perf_adagrad_fp16_d128(Env& env) {
  throughput(env, "perf_adagrad_fp16_d128", mk::kFp16, 128, 100, true, 0.80);
}

void test_perf_adagrad_fp16_d128_separate(Env& env) {
  throughput(env, "perf_adagrad_fp16_d128_separate", mk::kFp16, 128, 100, false, 0);
}

void test_perf_adagrad_fp32_d8(Env& env) { throughput(env, "perf_adagrad_fp32_d8", mk::kFp32, 8, 100, true, 0); }

void test_perf_adagrad_bf16_d1024(Env& env) {
  throughput(env, "perf_adagrad_bf16_d1024", mk::kBf16, 1024, 10, true, 0);
}

void test_perf_adagrad_zipf(Env& env) {
  const char* name = "perf_adagrad_zipf";
  env.h.set_knobs(knobs_for("perf"));
  env.h.shared_bandwidth = true;
  start(env);
  Adagrad adagrad(env);
  const uint64_t rows = 1000000;
  const Table table = adagrad_table(env, adagrad, 541, rows, 64, mk::kFp32, Values::kHashed);
  const double s = 1.05;
  std::vector<double> cdf(rows);
  double total = 0;
  for (uint64_t k = 0; k < rows; k++) {
    total += 1.0 / std::pow(double(k + 1), s);
    cdf[k] = total;
  }
  const uint32_t bags = static_cast<uint32_t>(env.h.options.number("bags", 150));
  std::vector<uint64_t> drawn;
  for (uint32_t k = 0; k < bags * 40; k++) {
    const double u = env.h.rng.uniform() * total;
    const uint64_t rank = std::lower_bound(cdf.begin(), cdf.end(), u) - cdf.begin();
    drawn.push_back((std::min(rank, rows - 1) * 0x9E3779B1ull + 12345) % rows);
  }
  env.clear_counters();
  AdagradSpec spec = batch(table, drawn, bags);
  spec.pooling = mk::kWeightedSum;
  const uint32_t seq = adagrad.submit(spec);
  finish(env, adagrad, name);
  report_activity(env, name);
  report_runs(env, adagrad, seq, name);
}

void test_perf_adagrad_one_row(Env& env) {
  const char* name = "perf_adagrad_one_row";
  env.h.set_knobs(knobs_for("perf"));
  env.h.shared_bandwidth = true;
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 542, 1u << 20, 128, mk::kFp16, Values::kHashed);
  const uint32_t bags = static_cast<uint32_t>(env.h.options.number("bags", 40));
  env.clear_counters();
  const uint64_t doorbell = env.h.cycle;
  const uint32_t seq = adagrad.submit(batch(table, std::vector<uint64_t>(bags * 40ull, 31337), bags));
  finish(env, adagrad, name);
  report_activity(env, name);
  report_runs(env, adagrad, seq, name);
  printf("%s: %u positions of one row in %llu cycles from the doorbell\n", name, bags * 40,
         (unsigned long long)(env.h.cycle - doorbell));
}

const TestRegistration registrations[] = {
    {"adagrad_formats", test_adagrad_formats},
    {"adagrad_rsr", test_adagrad_rsr},
    {"adagrad_unsorted", test_adagrad_unsorted},
    {"adagrad_same_row", test_adagrad_same_row},
    {"adagrad_wide_rows", test_adagrad_wide_rows},
    {"adagrad_abort_apply", test_adagrad_abort_apply},
    {"adagrad_abort_drain", test_adagrad_abort_drain},
    {"adagrad_weighted_infinity", test_adagrad_weighted_infinity},
    {"adagrad_all_dropped", test_adagrad_all_dropped},
    {"adagrad_bag_range", test_adagrad_bag_range},
    {"adagrad_invalid", test_adagrad_invalid},
    {"adagrad_range", test_adagrad_range},
    {"adagrad_read_errors", test_adagrad_read_errors},
    {"adagrad_read_errors_abort", test_adagrad_read_errors_abort},
    {"adagrad_write_errors", test_adagrad_write_errors},
    {"adagrad_reset", test_adagrad_reset},
    {"adagrad_mixed_jobs", test_adagrad_mixed_jobs},
    {"adagrad_random", test_adagrad_random},
    {"perf_adagrad_fp16_d128", test_perf_adagrad_fp16_d128},
    {"perf_adagrad_fp16_d128_separate", test_perf_adagrad_fp16_d128_separate},
    {"perf_adagrad_fp32_d8", test_perf_adagrad_fp32_d8},
    {"perf_adagrad_bf16_d1024", test_perf_adagrad_bf16_d1024},
    {"perf_adagrad_zipf", test_perf_adagrad_zipf},
    {"perf_adagrad_one_row", test_perf_adagrad_one_row},
};

}  // namespace

}  // namespace tb
