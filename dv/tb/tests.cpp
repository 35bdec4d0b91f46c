#include "tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "fp.h"

namespace tb {

namespace {

using Bags = std::vector<std::vector<uint64_t>>;

void start(Env& env, bool cache = false, uint32_t sq_log = 8, uint32_t cq_log = 8) {
  env.boot();
  env.configure(sq_log, cq_log, cache);
}

JobSpec spec_for(const Table& table, const Bags& bags, uint32_t pooling = mk::kSum,
                 uint32_t output_format = mk::kOutFp32) {
  JobSpec spec;
  spec.table = &table;
  spec.bags = bags;
  spec.pooling = pooling;
  spec.output_format = output_format;
  return spec;
}

uint32_t submit(Env& env, const JobSpec& spec) { return env.submit(env.build_job(spec)); }

void run_and_check(Env& env) {
  env.wait_all();
  env.check_all();
}

void expect_status(Env& env, uint32_t seq, uint32_t status) {
  const mk::CompletionRecord& record = env.record(seq);
  if (record.code() != status)
    fail(format("job %u completed with %s, expected %s", seq, mk::status_name(record.code()),
                mk::status_name(status)));
}

void expect_both_ports(Env& env) {
  if (env.h.row[0].bursts_accepted == 0 || env.h.row[1].bursts_accepted == 0)
    fail(format("rows read on one port only (%llu and %llu bursts)",
                (unsigned long long)env.h.row[0].bursts_accepted, (unsigned long long)env.h.row[1].bursts_accepted));
}

uint64_t rows_in_flight(Env& env) { return env.h.row[0].outstanding() + env.h.row[1].outstanding(); }

// basic pooling

void test_fp32_sum_one_bag(Env& env) {
  start(env);
  const Table table = env.create_table(0, 64, 64, mk::kFp32);
  submit(env, spec_for(table, {{3, 17, 17, 40, 63}}));
  run_and_check(env);
  expect_status(env, 0, mk::kStatusOk);
}

void test_fp32_many_bags(Env& env, uint32_t pooling) {
  start(env);
  const Table table = env.create_table(1, 1000, 128, mk::kFp32);
  for (int job = 0; job < 2; job++)
    submit(env, spec_for(table, env.random_bags(120, 1, 30, table.rows()), pooling));
  run_and_check(env);
  expect_both_ports(env);
}

void test_fp32_sum_many_bags(Env& env) { test_fp32_many_bags(env, mk::kSum); }
void test_fp32_wsum_many_bags(Env& env) { test_fp32_many_bags(env, mk::kWeightedSum); }

void test_dims(Env& env) {
  start(env);
  const uint32_t dims[] = {8, 9, 16, 33, 64, 100, 127, 128, 255, 513, 1023, 1024};
  std::vector<Table> tables;
  uint32_t index = 2;
  for (uint32_t dim : dims)
    for (uint32_t format : {mk::kFp32, mk::kFp16, mk::kInt8, mk::kInt4})
      tables.push_back(env.create_table(index++, 24, dim, format));
  for (size_t i = 0; i < tables.size(); i++) {
    const uint32_t dim = tables[i].dim();
    const uint32_t bags = dim >= 512 ? 3 : 8;
    submit(env, spec_for(tables[i], env.random_bags(bags, 0, dim >= 512 ? 5 : 9, tables[i].rows()),
                         static_cast<uint32_t>(i % 4), static_cast<uint32_t>(i % 3)));
  }
  run_and_check(env);
}

void test_pitch(Env& env) {
  start(env);
  struct Case {
    uint32_t dim, format, extra, offset;
  };
  const Case cases[] = {{64, mk::kFp32, 4, 4},     {33, mk::kFp16, 60, 12},  {100, mk::kBf16, 200, 36},
                        {60, mk::kInt8, 4, 8},      {32, mk::kInt4, 44, 20},  {1023, mk::kInt4, 1000, 60},
                        {1024, mk::kFp32, 68, 52},  {9, mk::kInt8, 3000, 44}, {17, mk::kFp32, 8, 28}};
  uint32_t index = 100;
  std::vector<Table> tables;
  for (const Case& c : cases) {
    const uint32_t pitch = ((mk::row_bytes(c.format, c.dim) + 3) / 4) * 4 + c.extra;
    tables.push_back(env.create_table(index++, 40, c.dim, c.format, pitch, Values::kSmall, false, c.offset));
  }
  for (const Table& table : tables)
    submit(env, spec_for(table, env.random_bags(6, 1, 8, table.rows()), mk::kWeightedSum));
  run_and_check(env);
}

void test_index_widths(Env& env) {
  start(env);
  const Table table = env.create_table(5, 300, 48, mk::kBf16);
  for (bool wide : {false, true})
    for (uint32_t pooling : {mk::kSum, mk::kWeightedSum, mk::kMax}) {
      JobSpec spec = spec_for(table, env.random_bags(20, 0, 12, table.rows()), pooling, mk::kOutFp16);
      spec.index64 = wide;
      spec.first_position = 5;
      if (wide) spec.bags[3].push_back((1ull << 40) + 7);
      if (wide) spec.bags[4].push_back(1ull << 32);
      submit(env, spec);
    }
  run_and_check(env);
}

void test_bag_sizes(Env& env) {
  start(env);
  const Table table = env.create_table(6, 500, 32, mk::kFp32);
  for (uint32_t pooling = 0; pooling < 4; pooling++) {
    Bags bags = {{}, {7}, {}, env.random_bags(1, 300, 300, table.rows())[0], {1}, {}, {499, 0}};
    submit(env, spec_for(table, bags, pooling));
  }
  run_and_check(env);
}

void test_empty_bags(Env& env) {
  start(env);
  const Table table = env.create_table(7, 16, 40, mk::kInt8);
  for (uint32_t pooling = 0; pooling < 4; pooling++)
    for (uint32_t output_format = 0; output_format < 3; output_format++)
      submit(env, spec_for(table, Bags(9), pooling, output_format));
  submit(env, spec_for(table, Bags(), mk::kSum));
  run_and_check(env);
  for (uint32_t seq = 0; seq < env.posted(); seq++) expect_status(env, seq, mk::kStatusOk);
}

void test_queue(Env& env) {
  // small rings wrap several times and the doorbell is rung in pieces
  start(env, false, 2, 2);
  std::vector<Table> tables;
  for (uint32_t format = 0; format < 5; format++)
    tables.push_back(env.create_table(10 + format, 200, 24 + 40 * format, format));
  for (int round = 0; round < 4; round++) {
    for (int job = 0; job < 3; job++) {
      const Table& table = tables[env.h.rng.range(0, 4)];
      JobSpec spec = spec_for(table, env.random_bags(10, 0, 12, table.rows()),
                              static_cast<uint32_t>(env.h.rng.range(0, 3)),
                              static_cast<uint32_t>(env.h.rng.range(0, 2)));
      env.post(env.build_job(spec));
    }
    env.ring();
    env.h.run(env.h.rng.range(0, 300));
  }
  run_and_check(env);
}

void test_formats(Env& env) {
  start(env);
  std::vector<Table> tables;
  for (uint32_t format = 0; format < 5; format++)
    tables.push_back(env.create_table(20 + format, 64, format == mk::kInt4 ? 67 : 70, format));
  for (const Table& table : tables)
    for (uint32_t pooling = 0; pooling < 4; pooling++)
      for (uint32_t output_format = 0; output_format < 3; output_format++)
        submit(env, spec_for(table, env.random_bags(4, 0, 7, table.rows()), pooling, output_format));
  run_and_check(env);
}

void test_specials(Env& env) {
  start(env);
  std::vector<Table> tables;
  for (uint32_t format = 0; format < 5; format++)
    tables.push_back(env.create_table(30 + format, 64, 40, format, 0, Values::kSpecials));
  for (const Table& table : tables)
    for (uint32_t pooling = 0; pooling < 4; pooling++)
      for (uint32_t output_format = 0; output_format < 3; output_format++) {
        JobSpec spec = spec_for(table, env.random_bags(5, 1, 6, table.rows()), pooling, output_format);
        spec.weights = Values::kSpecials;
        submit(env, spec);
      }
  run_and_check(env);
}

// error rules

void test_range_zero(Env& env) {
  start(env);
  const Table table = env.create_table(40, 100, 64, mk::kFp16);
  for (uint32_t pooling : {mk::kSum, mk::kMean, mk::kMax, mk::kWeightedSum}) {
    Bags bags = {{1, 2, 100, 3}, {4, 5}, {200000, 7, 99}, {}, {0xFFFFFFFF}};
    JobSpec spec = spec_for(table, bags, pooling);
    if (pooling == mk::kWeightedSum) spec.weights = Values::kSpecials;
    submit(env, spec);
  }
  run_and_check(env);
  for (uint32_t seq = 0; seq < 4; seq++) expect_status(env, seq, mk::kStatusOkFlagged);
}

void test_range_abort(Env& env) {
  // +empty_first gives the job an empty first bag and the out-of-range index in its second bag
  start(env);
  const bool empty_first = env.h.options.has("empty_first");
  const Table table = env.create_table(41, 100, static_cast<uint32_t>(env.h.options.number("dim", 64)), mk::kFp32);
  JobSpec bad = spec_for(table, env.random_bags(empty_first ? 2 : 30, 2, 20, table.rows()));
  const size_t bad_bag = empty_first ? 1 : 12;
  if (empty_first) bad.bags[0].clear();
  bad.bags[bad_bag].insert(bad.bags[bad_bag].begin() + 1, 150);
  bad.abort_rule = true;
  submit(env, bad);
  JobSpec good = spec_for(table, env.random_bags(30, 2, 20, table.rows()));
  good.abort_rule = true;
  submit(env, good);
  run_and_check(env);
  expect_status(env, 0, mk::kStatusIndexError);
  expect_status(env, 1, mk::kStatusOk);
}

void add_row_error(Env& env, const Table& table, uint64_t row, uint8_t response) {
  mk::ErrorRange range;
  range.base = table.base() + row * table.pitch();
  range.size = 1;
  range.response = response;
  env.h.errors.push_back(range);
  env.model.add_error(range);
}

void test_row_error(Env& env, bool abort_rule) {
  start(env);
  const Table table = env.create_table(42, 200, 96, mk::kBf16);
  add_row_error(env, table, 77, 2);
  add_row_error(env, table, 150, 3);
  JobSpec first = spec_for(table, env.random_bags(20, 3, 10, 70));
  first.abort_rule = abort_rule;
  JobSpec failing = spec_for(table, env.random_bags(20, 3, 10, 70), mk::kMean);
  failing.bags[7].insert(failing.bags[7].begin() + 2, 77);
  failing.bags[15].push_back(150);
  failing.abort_rule = abort_rule;
  JobSpec last = spec_for(table, env.random_bags(20, 3, 10, 70), mk::kWeightedSum);
  last.abort_rule = abort_rule;
  submit(env, first);
  submit(env, failing);
  submit(env, last);
  run_and_check(env);
  expect_status(env, 0, mk::kStatusOk);
  expect_status(env, 1, abort_rule ? mk::kStatusReadError : mk::kStatusOkFlagged);
  expect_status(env, 2, mk::kStatusOk);
}

void test_slverr_zero(Env& env) { test_row_error(env, false); }
void test_slverr_abort(Env& env) { test_row_error(env, true); }

void test_array_error(Env& env) {
  start(env);
  const Table table = env.create_table(43, 100, 32, mk::kFp32);
  for (int which = 0; which < 3; which++) {
    JobSpec spec = spec_for(table, env.random_bags(40, 1, 10, table.rows()), mk::kWeightedSum);
    const mk::JobDescriptor d = env.build_job(spec);
    mk::ErrorRange range;
    range.response = which == 1 ? 3 : 2;
    if (which == 0) range.base = d.offset_base + 20 * 4;
    if (which == 1) range.base = d.index_base + 30 * 4;
    if (which == 2) range.base = d.weight_base + 20 * 4;
    range.size = 4;
    env.h.errors.push_back(range);
    env.model.add_error(range);
    env.submit(d);
  }
  submit(env, spec_for(table, env.random_bags(10, 1, 10, table.rows())));
  run_and_check(env);
  for (uint32_t seq = 0; seq < 3; seq++) expect_status(env, seq, mk::kStatusArrayError);
  expect_status(env, 3, mk::kStatusOk);
}

void test_offset_error(Env& env) {
  start(env);
  const Table table = env.create_table(44, 100, 32, mk::kFp16);
  JobSpec spec = spec_for(table, env.random_bags(20, 1, 6, table.rows()));
  mk::JobDescriptor decreasing = env.build_job(spec);
  const uint64_t at = decreasing.offset_base + 4 * 11;
  env.h.memory.write32(at, env.h.memory.read32(at - 4) - 1);
  env.submit(decreasing);

  mk::JobDescriptor oversized = env.build_job(spec);
  env.h.memory.write32(oversized.offset_base + 4 * 6, env.h.memory.read32(oversized.offset_base + 4 * 5) + (1u << 24) + 1);
  for (uint32_t b = 7; b <= 20; b++) env.h.memory.write32(oversized.offset_base + 4 * b, 0x7FFFFFFF);
  env.submit(oversized);

  submit(env, spec_for(table, env.random_bags(5, 1, 6, table.rows())));
  run_and_check(env);
  expect_status(env, 0, mk::kStatusOffsetError);
  expect_status(env, 1, mk::kStatusOffsetError);
  expect_status(env, 2, mk::kStatusOk);
}

void test_invalid(Env& env) {
  start(env);
  const Table good = env.create_table(50, 50, 16, mk::kFp32);
  env.write_table(51, mk::TableDescriptor::make(good.base(), 50, 64, 7, mk::kFp32, false));
  env.write_table(52, mk::TableDescriptor::make(good.base(), 50, 4100, 1025, mk::kFp32, false));
  env.write_table(53, mk::TableDescriptor::make(good.base(), 50, 64, 16, 5, false));
  env.write_table(54, mk::TableDescriptor::make(good.base() + 2, 50, 64, 16, mk::kFp32, false));
  env.write_table(55, mk::TableDescriptor::make(good.base(), 50, 60, 16, mk::kFp32, false));
  env.write_table(56, mk::TableDescriptor::make(0xFFFFFFFF0000ull, 1ull << 20, 64, 16, mk::kFp32, false));
  env.write_table(57, mk::TableDescriptor::make(good.base(), 50, 66, 16, mk::kFp32, false));

  const JobSpec base = spec_for(good, env.random_bags(4, 1, 4, good.rows()), mk::kWeightedSum);
  auto variant = [&](auto change) {
    mk::JobDescriptor d = env.build_job(base);
    change(d);
    env.post(d);
  };
  for (uint32_t table : {51u, 52u, 53u, 54u, 55u, 56u, 57u})
    variant([&](mk::JobDescriptor& d) { d.control = (d.control & ~0x3FFu) | table; });
  variant([](mk::JobDescriptor& d) { d.index_base += 2; });
  variant([](mk::JobDescriptor& d) { d.offset_base += 1; });
  variant([](mk::JobDescriptor& d) { d.weight_base += 2; });
  variant([](mk::JobDescriptor& d) { d.output_base += 2; });
  variant([](mk::JobDescriptor& d) { d.output_stride = 60; });
  variant([](mk::JobDescriptor& d) { d.output_stride += 2; });
  variant([](mk::JobDescriptor& d) { d.index_base |= 1ull << 50; });
  variant([](mk::JobDescriptor& d) { d.output_base |= 1ull << 63; });
  variant([](mk::JobDescriptor& d) { d.control |= 3u << 18; });
  variant([](mk::JobDescriptor& d) { d.control |= 1u << 23; });
  variant([](mk::JobDescriptor& d) { d.control |= 1u << 12; });
  variant([](mk::JobDescriptor& d) { d.index_base += 1, d.control |= 3u << 18; });
  // weights are not read outside weighted sum, so their alignment does not matter there
  variant([](mk::JobDescriptor& d) { d.control &= ~(3u << 16), d.weight_base += 2; });
  env.post(env.build_job(base));
  env.ring();
  run_and_check(env);
  for (uint32_t seq = 0; seq + 2 < env.posted(); seq++) expect_status(env, seq, mk::kStatusInvalid);
  expect_status(env, env.posted() - 2, mk::kStatusOk);
  expect_status(env, env.posted() - 1, mk::kStatusOk);
}

void test_write_error(Env& env) {
  start(env);
  const Table table = env.create_table(60, 100, 200, mk::kFp32);
  const mk::JobDescriptor d = env.build_job(spec_for(table, env.random_bags(12, 1, 5, table.rows())));
  mk::ErrorRange range;
  range.base = d.output_base + 5 * d.output_stride + 300;
  range.size = 4;
  range.on_read = false;
  range.on_write = true;
  env.h.errors.push_back(range);
  env.model.add_error(range);
  env.submit(d);
  submit(env, spec_for(table, env.random_bags(12, 1, 5, table.rows())));
  run_and_check(env);
  expect_status(env, 0, mk::kStatusWriteError);
  expect_status(env, 1, mk::kStatusOk);
}

void test_descriptor_error(Env& env) {
  start(env);
  const Table table = env.create_table(61, 100, 64, mk::kFp32);
  for (int i = 0; i < 4; i++) env.post(env.build_job(spec_for(table, env.random_bags(10, 1, 8, table.rows()))));
  mk::ErrorRange range;
  range.base = env.sq_base() + 64 * 2 + 40;
  range.size = 4;
  env.h.errors.push_back(range);
  env.ring();

  env.halted = true;
  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 200000, "BUSY to fall");
  env.h.run(200);
  if (env.record_count() > 2) fail(format("%zu records written past a failed descriptor fetch", env.record_count()));
  const size_t written = env.record_count();
  const uint32_t irq = env.read(reg::kIrqStatus);
  if (!(irq & reg::kIrqQueueHalt)) fail("QUEUE_HALT not set after a descriptor read error");

  // records written before the halt must be right
  for (size_t k = 0; k < written; k++) {
    const std::string problem = env.prediction(static_cast<uint32_t>(k)).check_record(env.record(k));
    if (!problem.empty()) fail(format("record %zu: %s", k, problem.c_str()));
  }
  const LogContents log = env.drain_log();
  bool halt_logged = false;
  for (const auto& entry : log.entries)
    if (entry.code == mk::kLogQueueHalted && entry.source == mk::kSourceJobEngine) {
      if (entry.detail < env.sq_base() || entry.detail > env.sq_base() + 64 * 2 + 40)
        fail("queue halt logged with detail " + entry.text());
      halt_logged = true;
    } else {
      fail("unexpected log entry after a descriptor error: " + entry.text());
    }
  if (!halt_logged) fail("queue halt not logged");

  // recovery: the ring is disabled and enabled again
  env.h.errors.clear();
  env.disable_ring();
  env.write(reg::kIrqStatus, reg::kIrqAll);
  env.enable_ring();
  submit(env, spec_for(table, env.random_bags(10, 1, 8, table.rows())));
  run_and_check(env);
}

void test_cq_full(Env& env) {
  start(env, false, 4, 1);
  env.auto_consume = false;
  const Table table = env.create_table(62, 100, 32, mk::kFp32);
  for (int i = 0; i < 9; i++) env.post(env.build_job(spec_for(table, env.random_bags(4, 1, 5, table.rows()))));
  env.ring();
  env.wait_records(2);
  env.h.run(3000);
  if (env.record_count() != 2) fail(format("%zu records with a ring of two and none consumed", env.record_count()));
  const uint32_t head = env.read(reg::kSqHead);
  if (head > 8) fail(format("SQ_HEAD %u: more than two descriptors fetched beyond four held slots", head));
  // HELD_FULL counts held aborts, so a full completion ring leaves it clear
  const uint32_t status = env.read(reg::kStatus);
  if (status & reg::kStatusHeldFull)
    fail(format("STATUS 0x%08x: HELD_FULL set with no abort held (SQ_HEAD %u)", status, head));
  env.set_cq_head(1);
  env.wait_records(3);
  env.h.run(500);
  if (env.record_count() != 3) fail("more than one record written after one was consumed");
  env.auto_consume = true;
  run_and_check(env);
}

// aborts

void test_abort_running(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env);
  const Table table = env.create_table(63, 2000, 64, mk::kFp32);
  const uint32_t victim = submit(env, spec_for(table, env.random_bags(100, 20, 40, table.rows())));
  submit(env, spec_for(table, env.random_bags(20, 1, 10, table.rows())));
  env.h.run_until([&] { return rows_in_flight(env) > 40; }, 20000, "row reads");
  const AbortResult result = env.abort_job(victim);
  if (result.outcome != reg::kAbortTaken) fail(format("abort of a running job: outcome %u", result.outcome));
  run_and_check(env);
  expect_status(env, victim, mk::kStatusAborted);
  expect_status(env, victim + 1, mk::kStatusOk);
}

void test_abort_inflight(Env& env) {
  env.h.set_knobs(knobs_for("lat264"));
  start(env);
  const Table table = env.create_table(64, 4096, 16, mk::kFp32);
  const Table other = env.create_table(65, 64, 16, mk::kFp32);
  const uint32_t victim = submit(env, spec_for(table, env.random_bags(200, 40, 40, table.rows())));
  // wait for the reorder buffer to fill, or for the number in flight to stop growing
  size_t peak = 0;
  uint64_t peak_cycle = env.h.cycle;
  env.h.run_until([&] {
    const size_t now = std::max(env.h.row[0].outstanding(), env.h.row[1].outstanding());
    if (now > peak) {
      peak = now;
      peak_cycle = env.h.cycle;
    }
    return now >= 250 || (peak >= 128 && env.h.cycle - peak_cycle > 1500);
  }, 30000, "row reads in flight");
  printf("abort with %zu and %zu row reads in flight (peak %zu)\n", env.h.row[0].outstanding(),
         env.h.row[1].outstanding(), peak);
  const AbortResult result = env.abort_job(victim);
  if (result.outcome != reg::kAbortTaken) fail(format("abort with reads in flight: outcome %u", result.outcome));
  submit(env, spec_for(other, env.random_bags(20, 1, 10, other.rows())));
  env.h.run_until([&] { return env.record_count() > victim; }, 200000, "the aborted job's record");
  const size_t left = env.h.row[0].outstanding_in(table.base(), table.region_bytes) +
                      env.h.row[1].outstanding_in(table.base(), table.region_bytes);
  if (left) fail(format("aborted job completed with %zu of its row reads outstanding", left));
  run_and_check(env);
  expect_status(env, victim, mk::kStatusAborted);
}

void wait_fetched(Env& env, uint32_t count) {
  env.h.run_until([&] { return env.read(reg::kSqHead) >= count; }, 50000, "descriptor fetches");
  env.h.run(50);
  const uint32_t head = env.read(reg::kSqHead);
  if (head != count) fail(format("SQ_HEAD %u with %u job slots full", head, count));
}

// four jobs with long rows fill the slots so that the later ones stay unfetched
std::vector<uint32_t> fill_slots(Env& env, const Table& table) {
  std::vector<uint32_t> seqs;
  for (int i = 0; i < 4; i++) seqs.push_back(env.post(env.build_job(spec_for(table, env.random_bags(60, 40, 40, table.rows())))));
  return seqs;
}

void test_abort_unfetched(Env& env) {
  env.h.set_knobs(knobs_for("perf"));
  start(env);
  const Table table = env.create_table(66, 4096, 256, mk::kFp32);
  const Table small = env.create_table(67, 64, 16, mk::kFp32);
  fill_slots(env, table);
  const uint32_t held = env.post(env.build_job(spec_for(small, env.random_bags(8, 1, 4, small.rows()))));
  const uint32_t after = env.post(env.build_job(spec_for(small, env.random_bags(8, 1, 4, small.rows()))));
  env.ring();
  wait_fetched(env, 4);
  const AbortResult result = env.abort_job(held);
  if (result.outcome != reg::kAbortHeld) fail(format("abort of an unfetched job: outcome %u", result.outcome));
  if (result.held != 1) fail(format("ABORT_STATUS counts %u held aborts, expected 1", result.held));
  for (uint32_t seq = 0; seq < 4; seq++) env.abort_job(seq);
  run_and_check(env);
  expect_status(env, held, mk::kStatusAborted);
  expect_status(env, after, mk::kStatusOk);
}

void test_abort_held_four(Env& env) {
  env.h.set_knobs(knobs_for("perf"));
  start(env);
  const Table table = env.create_table(68, 4096, 256, mk::kFp32);
  const Table small = env.create_table(69, 64, 16, mk::kFp32);
  fill_slots(env, table);
  std::vector<uint32_t> later;
  for (int i = 0; i < 6; i++) later.push_back(env.post(env.build_job(spec_for(small, env.random_bags(4, 1, 4, small.rows())))));
  env.ring();
  wait_fetched(env, 4);
  for (int i = 0; i < 4; i++) {
    const AbortResult result = env.abort_job(later[i]);
    if (result.outcome != reg::kAbortHeld || result.held != static_cast<uint32_t>(i + 1))
      fail(format("abort %d of an unfetched job: outcome %u with %u held", i, result.outcome, result.held));
  }
  const AbortResult fifth = env.abort_job(later[4]);
  if (!fifth.error || fifth.outcome != reg::kAbortRejected || fifth.held != 4)
    fail(format("fifth held abort: pslverr %d outcome %u held %u", fifth.error, fifth.outcome, fifth.held));
  for (uint32_t seq = 0; seq < 4; seq++) env.abort_job(seq);
  run_and_check(env);
  for (int i = 0; i < 4; i++) expect_status(env, later[i], mk::kStatusAborted);
  expect_status(env, later[4], mk::kStatusOk);
  expect_status(env, later[5], mk::kStatusOk);
}

void test_abort_race(Env& env) {
  env.h.set_knobs(knobs_for("fast"));
  start(env);
  const Table table = env.create_table(70, 64, 32, mk::kFp32);
  const Bags bags = {{1, 2, 3}, {4}, {5, 6}};
  auto first_read = [&] {
    env.h.row[0].clear_statistics();
    env.h.row[1].clear_statistics();
    env.h.run_until([&] { return env.h.row[0].bursts_accepted + env.h.row[1].bursts_accepted > 0; }, 5000,
                    "the first row read");
    return env.h.cycle;
  };

  // the unaborted run gives the distance from the first row read to the record
  const uint32_t reference = submit(env, spec_for(table, bags));
  const uint64_t begin = first_read();
  env.wait_records(reference + 1);
  const uint64_t length = env.h.cycle - begin;
  if (env.h.verbose) printf("job takes %llu cycles from its first row read\n", (unsigned long long)length);
  env.h.run(20);
  env.check_all();

  // the abort write takes two cycles, so sweep its start across the commit point
  uint32_t taken = 0;
  uint32_t ignored = 0;
  const uint64_t from = env.h.options.number("race_from", length > 40 ? length - 40 : 0);
  for (uint64_t delay = from; delay < length + 8; delay++) {
    const uint32_t seq = submit(env, spec_for(table, bags));
    const uint64_t at = first_read();
    if (env.h.cycle < at + delay) env.h.run(at + delay - env.h.cycle);
    const AbortResult result = env.abort_job(seq);
    if (result.outcome == reg::kAbortTaken) taken++;
    else if (result.outcome == reg::kAbortIgnored) ignored++;
    else fail(format("abort near completion: outcome %u", result.outcome));
    run_and_check(env);
  }
  printf("abort race: %u taken, %u ignored over %llu cycles of a %llu-cycle job\n", taken, ignored,
         (unsigned long long)(length + 8 - from), (unsigned long long)length);
  if (!taken || !ignored) fail("the sweep did not reach both sides of the commit point");
}

void test_abort_completed(Env& env) {
  start(env);
  const Table table = env.create_table(71, 64, 32, mk::kFp32);
  const uint32_t seq = submit(env, spec_for(table, env.random_bags(3, 1, 3, table.rows())));
  env.wait_all();
  const AbortResult result = env.abort_job(seq);
  if (result.outcome != reg::kAbortIgnored) fail(format("abort of a completed job: outcome %u", result.outcome));
  const AbortResult unposted = env.abort_job(seq + 5);
  if (unposted.outcome != reg::kAbortIgnored) fail(format("abort of an unposted job: outcome %u", unposted.outcome));
  env.check_all();
}

void test_abort_queue(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env);
  const Table table = env.create_table(72, 2000, 64, mk::kFp16);
  for (int i = 0; i < 8; i++) env.post(env.build_job(spec_for(table, env.random_bags(30, 5, 30, table.rows()))));
  env.ring();
  env.h.run_until([&] { return rows_in_flight(env) > 100; }, 20000, "row reads");
  env.abort_queue();
  for (int i = 0; i < 3; i++) env.post(env.build_job(spec_for(table, env.random_bags(10, 1, 10, table.rows()))));
  env.ring();
  run_and_check(env);
  // jobs commit out of order, so any mix of normal and aborted records is allowed
  bool aborted = false;
  for (uint32_t seq = 0; seq < 8; seq++) aborted |= env.record(seq).code() == mk::kStatusAborted;
  if (!aborted) fail("no job of the queue was aborted");
  for (uint32_t seq = 8; seq < 11; seq++) expect_status(env, seq, mk::kStatusOk);
}

// coalescing and cache

void test_coalesce(Env& env) {
  env.h.set_knobs(knobs_for("perf"));
  start(env);
  const Table table = env.create_table(73, 64, 1024, mk::kFp32);
  const Table small = env.create_table(74, 64, 24, mk::kInt8, 16 * 3);
  Bags bags = {{5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5, 5}, {1, 2, 1, 2, 1, 2, 3, 1}, {9, 10, 11, 12, 13, 14, 15, 16, 9, 9}};
  submit(env, spec_for(table, bags, mk::kMean));
  submit(env, spec_for(small, {{0, 1, 0, 1, 0, 0, 0, 2}, {3, 3}}, mk::kWeightedSum));
  run_and_check(env);
  const uint64_t coalesced = env.read_counter(reg::kCountCoalesced);
  printf("coalesced rows: %llu\n", (unsigned long long)coalesced);
  // the leader of row 5 is in flight for 200 cycles while its repeats are allocated
  if (coalesced == 0) fail("no row coalesced with a row repeated inside the window");
}

void test_cache_tails(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env, true);
  const Table int8_dense = env.create_table(75, 64, 8, mk::kInt8, 16, Values::kSmall, true);
  const Table int8_split = env.create_table(76, 64, 60, mk::kInt8, 68, Values::kSmall, true, 8);
  const Table int4 = env.create_table(77, 64, 32, mk::kInt4, 20, Values::kSmall, true, 4);
  for (int round = 0; round < 3; round++) {
    submit(env, spec_for(int8_dense, {{0, 1}, {1, 0, 2, 3}, {4, 5, 6, 7, 8}}));
    submit(env, spec_for(int8_split, {{0, 1, 2, 3}, {1, 3, 5, 7, 9}, {2, 2}}));
    submit(env, spec_for(int4, {{0, 1, 2}, {3, 2, 1, 0}, {10, 11, 12, 13}}, mk::kMax));
    env.h.run(500);
  }
  run_and_check(env);
  const uint64_t hits = env.read_counter(reg::kCountHits);
  printf("cache hits: %llu coalesced: %llu\n", (unsigned long long)hits,
         (unsigned long long)env.read_counter(reg::kCountCoalesced));
  if (hits == 0) fail("no cache hit on rows read again in later rounds");
}

void test_cache_results(Env& env) {
  // hot rows, with the cache on and the way mask and invalidate changed under traffic
  env.h.set_knobs(knobs_for("short"));
  start(env, true);
  const Table table = env.create_table(78, 300, 1024, mk::kFp32, 0, Values::kSmall, true);
  const Table narrow = env.create_table(79, 2000, 40, mk::kBf16, 0, Values::kSmall, true);
  for (int round = 0; round < 6; round++) {
    submit(env, spec_for(table, env.random_bags(6, 2, 6, 12), mk::kSum));
    submit(env, spec_for(narrow, env.random_bags(30, 1, 12, 64), mk::kMax, mk::kOutBf16));
    env.h.run(400);
    if (round == 2) env.write(reg::kCacheControl, 0x0F01);
    if (round == 3) env.write(reg::kCacheInvalidate, 1);
    if (round == 4) {
      env.h.run_until([&] { return (env.read(reg::kCacheStatus) & 1) == 0; }, 50000, "the way change");
      env.write(reg::kCacheControl, 0xF001);
    }
  }
  run_and_check(env);
  const uint64_t hits = env.read_counter(reg::kCountHits);
  printf("cache hits: %llu\n", (unsigned long long)hits);
  if (hits == 0) fail("no cache hit on hot rows");
}

void test_long_rows(Env& env) {
  // fp32 dim 1024 rows with hits and a follower far behind its leader
  env.h.set_knobs(knobs_for("fast"));
  start(env, true);
  const Table table = env.create_table(80, 32, 1024, mk::kFp32, 0, Values::kSmall, true);
  Bags bags;
  for (int b = 0; b < 12; b++) bags.push_back({0, 1, 2, 3, 4, 5, 6, 7, uint64_t(b % 4)});
  submit(env, spec_for(table, bags, mk::kWeightedSum));
  submit(env, spec_for(table, bags, mk::kMax, mk::kOutFp16));
  run_and_check(env);
}

void rewrite_after_read(Env& env, bool cache) {
  const Table table = env.create_table(cache ? 88 : 87, 500, 16, mk::kFp32, 0, Values::kSmall, cache);
  const uint64_t row = 7;
  const uint64_t address = table.base() + row * table.pitch();
  bool requested = false;
  for (auto& port : env.h.row)
    port.on_request = [&](const ReadBurst& burst, uint64_t) {
      if (burst.address <= address && address < burst.address + 64ull * burst.beats) requested = true;
    };
  Bags first = env.random_bags(30, 20, 20, table.rows());
  for (auto& bag : first)
    for (auto& index : bag) index = 100 + index % 400;
  first[3][10] = row;
  submit(env, spec_for(table, first));
  env.h.run_until([&] {
    return requested && env.h.row[0].outstanding_in(address, 64) == 0 && env.h.row[1].outstanding_in(address, 64) == 0;
  }, 50000, "the row read to return");
  for (auto& port : env.h.row) port.on_request = nullptr;

  // the row changes under the first job after its only read, so the second job must see the new data
  env.fill_row(table, row, Values::kSmall);
  env.write(reg::kCacheInvalidate, 1);
  submit(env, spec_for(table, {{row, row}, {row, 1, row}, {2, row}}));
  run_and_check(env);
}

void test_invalidate_rewrite(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env, true);
  rewrite_after_read(env, false);
  rewrite_after_read(env, true);
}

// reset and power

void check_reset_values(Env& env) {
  struct Expected {
    uint32_t address, value;
  };
  const Expected values[] = {{reg::kControl, 0},       {reg::kSqTail, 0},        {reg::kSqHead, 0},
                             {reg::kCqTail, 0},        {reg::kIrqStatus, 0},     {reg::kIrqEnable, 0},
                             {reg::kLogStatus, 0},     {reg::kCacheControl, 0xFF00}, {reg::kPowerControl, 1},
                             {reg::kSqSize, 1},        {reg::kCqSize, 1},        {reg::kLogEntry0, 0}};
  for (const Expected& e : values) {
    const uint32_t value = env.read(e.address);
    if (value != e.value) fail(format("register 0x%04x reads 0x%08x after reset, expected 0x%08x", e.address, value, e.value));
  }
}

void first_access_after_reset(Env& env) {
  env.reset_bookkeeping();
  env.h.release_reset();
  env.h.apb_start(false, reg::kId, 0);
  for (int i = 0; i < 12; i++) {
    env.h.step();
    if (env.h.pready()) fail("pready high while the block is stopped after reset");
    if (!env.h.qactive()) fail("qactive low with an APB access waiting");
  }
  env.h.set_qreqn(true);
  env.h.run_until([&] { return !env.h.apb_busy(); }, 2000, "the first APB access after reset");
  if (env.h.apb_last().data != reg::kIdValue || env.h.apb_last().error)
    fail(format("first access after reset read 0x%08x", env.h.apb_last().data));
  env.h.run_until([&] { return env.h.qacceptn(); }, 2000, "qacceptn after reset");
  check_reset_values(env);
}

void test_reset_running(Env& env) {
  start(env);
  const Table table = env.create_table(81, 500, 128, mk::kFp32);
  for (int i = 0; i < 3; i++) submit(env, spec_for(table, env.random_bags(40, 5, 20, table.rows())));
  env.h.run_until([&] { return rows_in_flight(env) > 20 && env.h.row[0].beats_returned > 50; }, 20000, "traffic");
  env.h.assert_reset();
  env.h.run(6);
  first_access_after_reset(env);
  env.configure();
  env.write_table(table.index, table.descriptor);
  submit(env, spec_for(table, env.random_bags(20, 1, 10, table.rows())));
  run_and_check(env);
}

void test_reset_stopped(Env& env) {
  start(env);
  const Table table = env.create_table(82, 100, 64, mk::kFp16);
  submit(env, spec_for(table, env.random_bags(10, 1, 10, table.rows())));
  run_and_check(env);
  if (!env.h.request_quiescence()) fail("quiescence denied with the block idle");
  env.h.apb_start(false, reg::kStatus, 0);
  env.h.run(20);
  env.h.assert_reset();
  env.h.run(6);
  first_access_after_reset(env);
  env.configure();
  env.write_table(table.index, table.descriptor);
  submit(env, spec_for(table, env.random_bags(10, 1, 10, table.rows())));
  run_and_check(env);
}

void test_qchannel(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env);
  const Table table = env.create_table(83, 500, 64, mk::kFp32);

  // accept when idle, and an APB access while stopped waits for the clock
  env.auto_consume = true;
  if (!env.h.request_quiescence()) fail("quiescence denied with the block idle");
  if (env.h.qactive()) fail("qactive high while stopped with nothing to do");
  env.h.apb_start(false, reg::kPowerStatus, 0);
  for (int i = 0; i < 30; i++) {
    env.h.step();
    if (env.h.pready()) fail("APB access completed while stopped");
    if (!env.h.qactive()) fail("qactive low with an APB access waiting while stopped");
  }
  env.h.release_quiescence();
  env.h.run_until([&] { return !env.h.apb_busy(); }, 2000, "the APB access after leaving stopped");
  if (env.h.apb_last().data & 1) fail("POWER_STATUS reads STOPPED while running");

  // a doorbell while stopped waits for the clock and then starts the job
  env.post(env.build_job(spec_for(table, env.random_bags(5, 1, 5, table.rows()))));
  if (!env.h.request_quiescence()) fail("quiescence denied with the block idle");
  env.ring_start();
  for (int i = 0; i < 30; i++) {
    env.h.step();
    if (!env.h.apb_busy()) fail("doorbell completed while stopped");
    if (!env.h.qactive()) fail("qactive low with a doorbell waiting while stopped");
  }
  env.h.release_quiescence();
  run_and_check(env);

  // deny when busy
  submit(env, spec_for(table, env.random_bags(30, 10, 30, table.rows())));
  env.h.run_until([&] { return rows_in_flight(env) > 10; }, 20000, "row reads");
  if (env.h.request_quiescence()) fail("quiescence accepted with a job running");
  if (!(env.read(reg::kPowerStatus) & 2)) fail("POWER_STATUS does not show DENIED");
  env.h.release_quiescence();
  run_and_check(env);

  // accepted again once idle, then a job after leaving stopped
  if (!env.h.request_quiescence()) fail("quiescence denied after the job completed");
  env.h.run(50);
  env.h.release_quiescence();
  submit(env, spec_for(table, env.random_bags(10, 1, 10, table.rows())));
  run_and_check(env);
}

// registers

void test_counters(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env);
  const Table table = env.create_table(84, 4000, 96, mk::kFp16, 256);
  env.write(reg::kCountClear, 1);
  env.h.row[0].clear_statistics();
  env.h.row[1].clear_statistics();
  // distinct rows, so no read is coalesced
  std::vector<uint64_t> rows(table.rows());
  for (uint64_t i = 0; i < rows.size(); i++) rows[i] = i;
  for (uint64_t i = rows.size() - 1; i > 0; i--) std::swap(rows[i], rows[env.h.rng.range(0, i)]);
  Bags bags(50);
  size_t next = 0;
  for (auto& bag : bags)
    for (int i = 0; i < 20; i++) bag.push_back(rows[next++]);
  submit(env, spec_for(table, bags));
  run_and_check(env);
  const uint64_t bytes = env.read_counter(reg::kCountBytes);
  const uint64_t expected = env.prediction(0).row_beats * 64;
  if (env.row_beats_returned() * 64 != expected)
    fail(format("memory returned %llu row beats, the model expects %llu",
                (unsigned long long)env.row_beats_returned(), (unsigned long long)(expected / 64)));
  if (bytes != expected) fail(format("COUNT_BYTES %llu, expected %llu", (unsigned long long)bytes, (unsigned long long)expected));
  if (env.read_counter(reg::kCountHits) != 0) fail("COUNT_HITS nonzero with the cache off");
  if (env.read_counter(reg::kCountCoalesced) != 0) fail("COUNT_COALESCED nonzero with distinct rows");
  printf("stall cycles: %llu\n", (unsigned long long)env.read_counter(reg::kCountStalls));
  env.write(reg::kCountClear, 1);
  if (env.read_counter(reg::kCountBytes) != 0) fail("COUNT_BYTES not cleared");
}

void test_error_log(Env& env) {
  start(env);
  const Table table = env.create_table(85, 50, 16, mk::kFp32);
  Bags bags(10);
  std::vector<uint64_t> order;
  for (auto& bag : bags)
    for (int i = 0; i < 4; i++) {
      bag.push_back(50 + order.size());
      order.push_back(50 + order.size());
    }
  submit(env, spec_for(table, bags));
  env.wait_all();
  const LogContents log = env.drain_log();
  if (log.entries.size() != 32 || !log.overflow || log.dropped != 8)
    fail(format("log with 40 events: %zu entries, overflow %d, %u dropped", log.entries.size(), log.overflow,
                log.dropped));
  for (size_t i = 0; i < 32; i++)
    if (log.entries[i].code != mk::kLogIndexRange || log.entries[i].detail != order[i])
      fail(format("log entry %zu: %s, expected index %llu", i, log.entries[i].text().c_str(),
                  (unsigned long long)order[i]));
  if (env.read(reg::kLogStatus) != 0) fail("LOG_STATUS not clear after popping and clearing OVERFLOW");
  env.check_all(false);
  submit(env, spec_for(table, {{1, 2, 60}, {3}}));
  run_and_check(env);
}

void test_interrupts(Env& env) {
  start(env);
  const Table table = env.create_table(86, 50, 16, mk::kFp32);
  env.write(reg::kIrqEnable, 0);
  JobSpec spec = spec_for(table, {{1, 2}});
  spec.irq = true;
  submit(env, spec);
  env.wait_all();
  if (env.h.irq()) fail("irq high with every cause disabled");
  if (!(env.read(reg::kIrqStatus) & reg::kIrqCompletion)) fail("COMPLETION not set");
  env.write(reg::kIrqEnable, reg::kIrqCompletion);
  env.h.run(3);
  if (!env.h.irq()) fail("irq low with COMPLETION set and enabled");
  env.write(reg::kIrqEnable, reg::kIrqAll);
  env.check_all();

  submit(env, spec_for(table, {{1, 2}}));
  JobSpec error = spec_for(table, {{1, 60}});
  error.abort_rule = true;
  submit(env, error);
  run_and_check(env);
  if (env.h.irq_rises < 2) fail(format("irq rose %llu times, expected at least 2", (unsigned long long)env.h.irq_rises));
}

// random traffic and performance

void test_random(Env& env) {
  static const char* const profiles[] = {"zero", "short", "long", "fast"};
  env.h.set_knobs(knobs_for(env.h.options.get("latency", profiles[env.h.options.seed % 4])));
  const bool cache = env.h.options.seed % 3 == 0;
  start(env, cache, static_cast<uint32_t>(env.h.rng.range(2, 6)), static_cast<uint32_t>(env.h.rng.range(1, 6)));
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 6; t++) {
    const uint32_t format = static_cast<uint32_t>(env.h.rng.range(0, 4));
    uint32_t dim = static_cast<uint32_t>(env.h.rng.chance(70) ? env.h.rng.range(8, 160) : env.h.rng.range(8, 1024));
    const uint32_t size = mk::row_bytes(format, dim);
    const uint32_t pitch = ((size + 3) / 4) * 4 + 4 * static_cast<uint32_t>(env.h.rng.chance(50) ? 0 : env.h.rng.range(0, 40));
    const Values values = env.h.rng.chance(25) ? Values::kSpecials : Values::kSmall;
    tables.push_back(env.create_table(200 + 17 * t, env.h.rng.range(1, 400), dim, format, pitch, values,
                                      env.h.rng.chance(60), 4 * static_cast<uint32_t>(env.h.rng.range(0, 15))));
  }
  uint64_t rows = 0;
  const uint32_t jobs = static_cast<uint32_t>(env.h.rng.range(6, 12));
  for (uint32_t j = 0; j < jobs && rows < 4000; j++) {
    const Table& table = tables[env.h.rng.range(0, tables.size() - 1)];
    const uint32_t max_bag = table.dim() > 256 ? 8 : 30;
    JobSpec spec = spec_for(table,
                            env.random_bags(static_cast<uint32_t>(env.h.rng.range(0, 40)), 0, max_bag,
                                            table.rows(), env.h.rng.chance(30) ? 3 : 0),
                            static_cast<uint32_t>(env.h.rng.range(0, 3)), static_cast<uint32_t>(env.h.rng.range(0, 2)));
    spec.index64 = env.h.rng.chance(40);
    spec.abort_rule = env.h.rng.chance(20);
    spec.irq = env.h.rng.chance(50);
    spec.weights = env.h.rng.chance(20) ? Values::kSpecials : Values::kSmall;
    spec.stride_extra = env.h.rng.chance(30) ? 4 * static_cast<uint32_t>(env.h.rng.range(1, 20)) : 0;
    spec.first_position = env.h.rng.range(0, 5);
    for (const auto& bag : spec.bags) rows += bag.size();
    env.post(env.build_job(spec));
    if (env.h.rng.chance(40)) {
      env.ring();
      env.h.run(env.h.rng.range(0, 400));
    }
  }
  env.ring();
  run_and_check(env);
}

void test_idle(Env& env) {
  // a job, then an idle stretch whose activity is the idle-power case
  start(env);
  const Table table = env.create_table(90, 200, 128, mk::kFp16);
  submit(env, spec_for(table, env.random_bags(20, 10, 20, table.rows())));
  run_and_check(env);
  env.h.run(200);
  env.h.trace_start();
  env.h.run(env.h.options.number("idle_cycles", 2000));
  env.h.trace_stop();
  submit(env, spec_for(table, env.random_bags(5, 1, 5, table.rows())));
  run_and_check(env);
}

double data_fraction(const ReadSubordinate& port) {
  if (port.first_request_cycle == UINT64_MAX || port.last_data_cycle < port.first_request_cycle) return 0.0;
  return double(port.data_cycles) / double(port.last_data_cycle - port.first_request_cycle + 1);
}

void throughput(Env& env, uint32_t row_format, uint32_t dim, uint32_t bags, uint32_t pooling_factor, bool index64,
                uint32_t pooling, const char* name, double target) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  target = env.h.options.has("target") ? env.h.options.number("target", 0) / 100.0 : target;
  start(env);
  const Table table = env.create_table(300, 1u << 20, dim, row_format, 0, Values::kHashed);
  env.write(reg::kCountClear, 1);
  env.h.row[0].clear_statistics();
  env.h.row[1].clear_statistics();
  JobSpec spec = spec_for(table, env.random_bags(static_cast<uint32_t>(env.h.options.number("bags", bags)),
                                                 pooling_factor, pooling_factor, table.rows()),
                          pooling, mk::kOutFp32);
  spec.index64 = index64;
  submit(env, spec);
  env.h.run_until([&] { return env.h.row[0].beats_returned > 2000; }, 100000, "steady traffic");
  env.h.trace_start();
  env.h.run(env.h.options.number("trace_cycles", 2000));
  env.h.trace_stop();
  run_and_check(env);
  const double port0 = data_fraction(env.h.row[0]);
  const double port1 = data_fraction(env.h.row[1]);
  printf("%s: data cycles port 0 %.1f%% port 1 %.1f%% (%llu and %llu beats, %llu cycles)\n", name, 100 * port0,
         100 * port1, (unsigned long long)env.h.row[0].data_cycles, (unsigned long long)env.h.row[1].data_cycles,
         (unsigned long long)(env.h.row[0].last_data_cycle - env.h.row[0].first_request_cycle + 1));
  printf("%s: stall cycles %llu, most reads in flight %zu and %zu\n", name,
         (unsigned long long)env.read_counter(reg::kCountStalls), env.h.row[0].max_outstanding,
         env.h.row[1].max_outstanding);
  if (target > 0 && (port0 < target || port1 < target))
    fail(format("%s: data-cycle fraction below %.0f%%", name, 100 * target));
}

void test_perf_fp16_d128(Env& env) {
  throughput(env, mk::kFp16, 128, 160, 40, false, mk::kSum, "perf_fp16_d128", 0.85);
}

void test_perf_fp32_d64(Env& env) { throughput(env, mk::kFp32, 64, 160, 40, false, mk::kSum, "perf_fp32_d64", 0); }

void test_perf_single_beat(Env& env) {
  throughput(env, mk::kFp32, 16, 300, 40, true, mk::kWeightedSum, "perf_single_beat", 0);
}

void test_traffic_zipf(Env& env) {
  env.h.set_knobs(knobs_for("perf"));
  start(env, true);
  const uint64_t rows = 1000000;
  const Table table = env.create_table(301, rows, 64, mk::kInt8, 0, Values::kHashed, true);
  // inverse-cdf sampling of a zipf law with s = 1.05
  const double s = 1.05;
  std::vector<double> cdf(rows);
  double total = 0;
  for (uint64_t k = 0; k < rows; k++) {
    total += 1.0 / std::pow(double(k + 1), s);
    cdf[k] = total;
  }
  std::vector<uint64_t> permutation(rows);
  for (uint64_t k = 0; k < rows; k++) permutation[k] = (k * 0x9E3779B1ull + 12345) % rows;
  Bags bags(static_cast<uint32_t>(env.h.options.number("bags", 500)));
  for (auto& bag : bags)
    for (int i = 0; i < 40; i++) {
      const double u = env.h.rng.uniform() * total;
      const uint64_t rank = std::lower_bound(cdf.begin(), cdf.end(), u) - cdf.begin();
      bag.push_back(permutation[std::min(rank, rows - 1)]);
    }
  env.write(reg::kCountClear, 1);
  submit(env, spec_for(table, bags));
  run_and_check(env);
  const uint64_t hits = env.read_counter(reg::kCountHits);
  const uint64_t coalesced = env.read_counter(reg::kCountCoalesced);
  const double served = double(hits + coalesced) / double(bags.size() * 40);
  printf("traffic_zipf: %.1f%% of row reads served by the cache (%llu) or coalescing (%llu)\n", 100 * served,
         (unsigned long long)hits, (unsigned long long)coalesced);
  if (served < 0.40) fail("traffic_zipf: below 40%");
}

}  // namespace

const std::map<std::string, TestFunction>& test_registry() {
  static const std::map<std::string, TestFunction> tests = {
      {"fp32_sum_one_bag", test_fp32_sum_one_bag},
      {"fp32_sum_many_bags", test_fp32_sum_many_bags},
      {"fp32_wsum_many_bags", test_fp32_wsum_many_bags},
      {"dims", test_dims},
      {"pitch", test_pitch},
      {"index_widths", test_index_widths},
      {"bag_sizes", test_bag_sizes},
      {"empty_bags", test_empty_bags},
      {"queue", test_queue},
      {"formats", test_formats},
      {"specials", test_specials},
      {"range_zero", test_range_zero},
      {"range_abort", test_range_abort},
      {"slverr_zero", test_slverr_zero},
      {"slverr_abort", test_slverr_abort},
      {"array_error", test_array_error},
      {"offset_error", test_offset_error},
      {"invalid", test_invalid},
      {"write_error", test_write_error},
      {"descriptor_error", test_descriptor_error},
      {"cq_full", test_cq_full},
      {"abort_running", test_abort_running},
      {"abort_inflight", test_abort_inflight},
      {"abort_unfetched", test_abort_unfetched},
      {"abort_held_four", test_abort_held_four},
      {"abort_race", test_abort_race},
      {"abort_completed", test_abort_completed},
      {"abort_queue", test_abort_queue},
      {"coalesce", test_coalesce},
      {"cache_tails", test_cache_tails},
      {"cache_results", test_cache_results},
      {"long_rows", test_long_rows},
      {"invalidate_rewrite", test_invalidate_rewrite},
      {"reset_running", test_reset_running},
      {"reset_stopped", test_reset_stopped},
      {"qchannel", test_qchannel},
      {"counters", test_counters},
      {"error_log", test_error_log},
      {"interrupts", test_interrupts},
      {"random", test_random},
      {"idle", test_idle},
      {"perf_fp16_d128", test_perf_fp16_d128},
      {"perf_fp32_d64", test_perf_fp32_d64},
      {"perf_single_beat", test_perf_single_beat},
      {"traffic_zipf", test_traffic_zipf},
  };
  return tests;
}

}  // namespace tb
