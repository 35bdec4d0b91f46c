#include "tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "fp.h"
#include "test_steps.h"

namespace tb {

namespace {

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
  add_read_error(env, row_address(table, row), response);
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
  if (!env.row_error_beats()) fail("no error beat was returned");
  env.check_count_bytes("rows with error responses");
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
  variant([](mk::JobDescriptor& d) { d.control |= 3u << 23; });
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

// small and empty bags of one job fill the address generator, the reorder buffer and the reduction
// datapath of both ports when the job is aborted, so that the discards of its bags meet in one cycle;
// each round aborts at a deeper point, and the largest count seen in one cycle must reach two
void test_abort_small_bags(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  start(env);
  const Table table = env.create_table(91, 4096, 16, mk::kFp32);
  const Table other = env.create_table(92, 64, 16, mk::kFp32);
  const uint64_t rounds = env.h.options.number("rounds", 24);
  for (uint64_t round = 0; round < rounds; round++) {
    Bags bags(static_cast<uint32_t>(env.h.options.number("bags", 600)));
    for (auto& bag : bags) {
      const uint64_t size = env.h.rng.chance(50) ? 0 : env.h.rng.range(1, 3);
      for (uint64_t i = 0; i < size; i++) bag.push_back(env.h.rng.range(0, table.rows() - 1));
    }
    const uint32_t victim = submit(env, spec_for(table, bags));
    const uint32_t after = submit(env, spec_for(other, env.random_bags(20, 0, 3, other.rows())));
    const size_t depth = 4 + 4 * round;
    const uint64_t begin = env.h.cycle;
    env.h.run_until([&] {
      return (env.h.row[0].outstanding() >= depth && env.h.row[1].outstanding() >= depth) ||
             env.h.cycle - begin > 1500;
    }, 50000, "row reads on both ports");
    const AbortResult result = env.abort_job(victim);
    if (result.outcome != reg::kAbortTaken)
      fail(format("abort of a job of small bags in round %llu: outcome %u", (unsigned long long)round, result.outcome));
    run_and_check(env);
    expect_status(env, victim, mk::kStatusAborted);
    expect_status(env, after, mk::kStatusOk);
  }

  const EventPeaks& peaks = event_peaks;
  printf("abort_small_bags: most bags of one slot discarded in a cycle, port 0 %d (address %d, reduction %d), "
         "port 1 %d (address %d, reduction %d), closed at the job engine %d\n",
         peaks.port[0][0], peaks.port[0][1], peaks.port[0][2], peaks.port[1][0], peaks.port[1][1], peaks.port[1][2],
         peaks.engine_closed);
  // Empty bags go straight to the output writer, so a port discards at most one bag of a slot in
  // its address generator and one in its reduction datapath in a cycle.
  const int least = static_cast<int>(env.h.options.number("least_discards", 2));
  if (std::max(peaks.port[0][0], peaks.port[1][0]) < least)
    fail(format("no port discarded %d bags of one slot in one cycle", least));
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

void rewrite_behind_slow_rows(Env& env, uint32_t index, bool enable, bool cacheable) {
  // rows 0 to 7 answer late, so leaders of row 20 behind them stay unreleased in their windows
  write_cache_enable(env, enable);
  for (auto& port : env.h.row) port.snapshot_at_request = true;
  const Table table = env.create_table(index, 500, 16, mk::kFp32, 0, Values::kSmall, cacheable);
  const uint64_t row = 20;
  delay_rows(env, table, 0, 8, 5000);
  RowTraffic traffic(env);
  Bags first;
  for (uint64_t b = 0; b < 8; b++) first.push_back({b, row, 100 + 3 * b, 101 + 3 * b});
  first.push_back({row, 300});
  const uint32_t before = submit(env, spec_for(table, first));
  env.h.run_until([&] { return traffic.row_read(table, 300); }, 20000, "the last row of the first job");
  env.h.run(300);
  if (outstanding_rows(env, table, 0, 8) == 0) fail("the slow rows returned before the rewrite");

  // reads requested before the rewrite return the old contents, so the first job's outputs are free
  env.fill_row(table, row, Values::kSmall);
  env.release_outputs(before);
  env.write(reg::kCacheInvalidate, 1);
  submit(env, spec_for(table, {{row, row}, {row, 1 + 8, row}, {2 + 8, row}, {row}, {row, 3 + 8}, {row, row, row}}));
  if (outstanding_rows(env, table, 0, 8) == 0) fail("the slow rows returned before the second job was posted");
  run_and_check(env);
  clear_delays(env);
  for (auto& port : env.h.row) port.snapshot_at_request = false;
}

void test_invalidate_rewrite(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  rewrite_behind_slow_rows(env, 87, false, true);
  rewrite_behind_slow_rows(env, 88, true, true);
  rewrite_behind_slow_rows(env, 89, true, false);
}

void test_cache_pending_repeat(Env& env) {
  // repeats of a row, and rows sharing its line, looked up while the first fill is pending
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "long")));
  start(env, true);
  const Table wide = env.create_table(120, 64, 48, mk::kFp32, 196, Values::kSmall, true);
  const Table dense = env.create_table(121, 64, 8, mk::kInt8, 16, Values::kSmall, true);
  const Table half = env.create_table(122, 64, 100, mk::kBf16, 0, Values::kSmall, true, 20);
  env.clear_counters();
  for (int round = 0; round < 2; round++) {
    submit(env, spec_for(wide, {{3, 3, 3, 9, 3, 3}, {3}, {9, 9, 3, 10, 9}, {3, 3}}, mk::kMean));
    submit(env, spec_for(dense, {{0, 1, 2, 3, 0, 1, 2, 3}, {5, 4, 5, 7, 6, 5}, {1, 1, 1}}, mk::kWeightedSum));
    submit(env, spec_for(half, {{12, 12, 13, 12}, {12}, {13, 12, 12}}, mk::kMax, mk::kOutBf16));
  }
  run_and_check(env);
  env.check_count_bytes("repeated rows");

  // every line is valid and alone in its set, so each row read once more hits
  env.h.run(200);
  env.clear_counters();
  RowTraffic traffic(env);
  submit(env, spec_for(wide, {{3, 9, 10}}));
  submit(env, spec_for(dense, {{0, 1, 2, 3, 4, 5, 6, 7}}));
  submit(env, spec_for(half, {{12, 13}}));
  run_and_check(env);
  expect_all_hits(env, traffic, 13, "rows read again after their fills");
}

void test_cache_two_port_way(Env& env) {
  // with only way 0 enabled, hits of both ports on lines of different banks meet on one way
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, true);
  set_ways(env, 0x01);
  // rows 0 to 223 stay in way 0, and rows 224 to 255 plus multiples of 256 share the last 32 sets and miss
  const Table table = env.create_table(123, 1024, 16, mk::kFp32, 64, Values::kSmall, true);
  submit(env, spec_for(table, split_bags(permutation(env, 0, 224), 8)));
  run_and_check(env);
  env.h.run(200);

  for (uint64_t round = 1; round <= 3; round++) {
    env.clear_counters();
    RowTraffic traffic(env);
    const std::vector<uint64_t> hot = permutation(env, 0, 224);
    const std::vector<uint64_t> cold = permutation(env, 256 * round + 224, 32);
    Bags bags;
    for (size_t b = 0; b < 32; b++) {
      std::vector<uint64_t> bag(hot.begin() + 7 * b, hot.begin() + 7 * b + 7);
      bag.insert(bag.begin() + env.h.rng.range(0, 7), cold[b]);
      bags.push_back(bag);
    }
    submit(env, spec_for(table, bags, round == 2 ? mk::kMax : mk::kSum));
    run_and_check(env);
    expect_both_ports(env);
    const Counts counts = read_counts(env);
    if (counts.hits != 224 || counts.coalesced != 0)
      fail(format("round %llu: %s, expected 224 hits and no coalesced row", (unsigned long long)round,
                  counts.text().c_str()));
    env.check_count_bytes("hits on one way");
    for (uint64_t row : hot)
      if (traffic.row_read(table, row)) fail(format("hot row %llu read from memory", (unsigned long long)row));
  }
}

void add_line_error(Env& env, const Table& table, uint64_t row, uint32_t line, uint8_t response) {
  mk::ErrorRange range;
  range.base = row_address(table, row) + 64 * line + 8;
  range.size = 4;
  range.response = response;
  env.h.errors.push_back(range);
  env.model.add_error(range);
}

void expect_read_again(const RowTraffic& traffic, const Table& table, uint64_t row, std::initializer_list<uint32_t> lines) {
  for (uint32_t line : lines)
    if (!traffic.reads_of(row_lines(table, row).first + line))
      fail(format("row %llu line %u failed earlier but was not read from memory again", (unsigned long long)row, line));
}

void test_cache_miss_error(Env& env) {
  // error responses on missed lines leave them invalid, and each job applies its own rule
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  const Table table = env.create_table(125, 200, 32, mk::kFp32, 128, Values::kSmall, true);
  add_line_error(env, table, 10, 0, 2);
  add_line_error(env, table, 20, 1, 3);
  add_line_error(env, table, 30, 0, 2);
  add_line_error(env, table, 30, 1, 3);
  env.clear_counters();

  JobSpec zero = spec_for(table, {{10, 1, 10}, {20, 2}, {30, 3, 30, 10}, {4}});
  JobSpec abort = spec_for(table, {{4, 5}, {6, 10, 7}, {8}});
  abort.abort_rule = true;
  JobSpec later = spec_for(table, {{20, 20, 30}, {9}, {10}}, mk::kMax);
  env.post(env.build_job(zero));
  env.post(env.build_job(abort));
  env.post(env.build_job(later));
  env.ring();
  run_and_check(env);
  expect_status(env, 0, mk::kStatusOkFlagged);
  expect_status(env, 1, mk::kStatusReadError);
  expect_status(env, 2, mk::kStatusOkFlagged);

  // the failed lines are read again, long after their fills
  env.h.run(300);
  {
    RowTraffic traffic(env);
    JobSpec again = spec_for(table, {{10, 20, 30}, {1, 2}});
    JobSpec again_abort = spec_for(table, {{1}, {30}});
    again_abort.abort_rule = true;
    submit(env, again);
    submit(env, again_abort);
    run_and_check(env);
    expect_status(env, 3, mk::kStatusOkFlagged);
    expect_status(env, 4, mk::kStatusReadError);
    expect_read_again(traffic, table, 10, {0});
    expect_read_again(traffic, table, 20, {1});
    expect_read_again(traffic, table, 30, {0, 1});
  }

  // memory answers without error now, and nothing from the failed reads may be used
  env.h.errors.clear();
  env.model.clear_errors();
  env.h.run(300);
  {
    RowTraffic traffic(env);
    submit(env, spec_for(table, {{10, 20, 30, 1}, {30}}, mk::kWeightedSum));
    JobSpec abort_rule = spec_for(table, {{20, 10}});
    abort_rule.abort_rule = true;
    submit(env, abort_rule);
    run_and_check(env);
    expect_status(env, 5, mk::kStatusOk);
    expect_status(env, 6, mk::kStatusOk);
    expect_read_again(traffic, table, 10, {0});
    expect_read_again(traffic, table, 20, {1});
    expect_read_again(traffic, table, 30, {0, 1});
  }
  env.check_count_bytes("reads with error responses");
}

void abort_with_followers(Env& env, uint32_t index, bool cacheable) {
  const Table table = env.create_table(index, 2000, 64, mk::kFp16, 0, Values::kSmall, cacheable);
  const std::vector<uint64_t> hot = {5, 6, 7, 8};
  delay_rows(env, table, 5, 4, 3000);
  RowTraffic traffic(env);

  // the victim's leaders of rows 5 to 8 sit on both ports for 3,000 cycles
  Bags victim_bags;
  for (uint64_t b = 0; b < 6; b++) victim_bags.push_back({5, 100 + 2 * b, 6, 7, 101 + 2 * b, 8});
  const uint32_t victim = submit(env, spec_for(table, victim_bags));
  env.h.run_until([&] {
    for (uint64_t row = 100; row < 112; row++)
      if (!traffic.row_read(table, row)) return false;
    return true;
  }, 20000, "the victim's rows to issue");
  std::map<uint64_t, uint32_t> before;
  for (uint64_t row : hot) before[row] = traffic.reads_of(row_lines(table, row).first);

  // the running job reads the same rows on one port
  const uint32_t running = submit(env, spec_for(table, {{5, 900, 6, 901, 7, 902, 8}}, mk::kWeightedSum));
  env.h.run_until([&] {
    return traffic.row_read(table, 900) && traffic.row_read(table, 901) && traffic.row_read(table, 902);
  }, 20000, "the running job's rows to issue");
  env.h.run(100);
  uint32_t reread = 0;
  for (uint64_t row : hot) reread += traffic.reads_of(row_lines(table, row).first) != before[row];
  if (!cacheable && reread == hot.size())
    fail("no row of the running job followed a leader of the victim (scenario not reached)");
  if (outstanding_rows(env, table, 5, 4) == 0) fail("the victim's leaders returned before the abort");
  printf("abort with followers: %u of 4 rows of the running job read again\n", reread);

  const AbortResult result = env.abort_job(victim);
  if (result.outcome != reg::kAbortTaken) fail(format("abort of the victim: outcome %u", result.outcome));
  run_and_check(env);
  expect_status(env, victim, mk::kStatusAborted);
  expect_status(env, running, mk::kStatusOk);
  clear_delays(env);
}

void test_abort_leader_followers(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  abort_with_followers(env, 126, false);
  abort_with_followers(env, 127, true);
}

void test_cache_way_change(Env& env) {
  // way masks changed under traffic, down to no way and back
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  const Table wide = env.create_table(128, 300, 64, mk::kFp32, 0, Values::kSmall, true);
  const Table narrow = env.create_table(129, 2000, 40, mk::kBf16, 0, Values::kSmall, true, 12);
  env.clear_counters();
  const uint32_t masks[] = {0x0F, 0x0F, 0x00, 0xF0, 0xFC, 0x3C, 0x00, 0x81, 0xFF, 0x7E, 0xFF, 0xFF};
  for (uint32_t mask : masks) {
    submit(env, spec_for(wide, env.random_bags(8, 2, 8, 24)));
    submit(env, spec_for(narrow, env.random_bags(20, 1, 12, 64), mk::kMax, mk::kOutBf16));
    env.h.run(env.h.rng.range(100, 400));
    set_ways(env, mask);
  }
  run_and_check(env);
  env.check_count_bytes("way changes under traffic");

  // nothing hits with every way off
  set_ways(env, 0x00);
  env.clear_counters();
  const Bags once = split_bags(permutation(env, 0, 24), 6);
  submit(env, spec_for(wide, once));
  run_and_check(env);
  if (read_counts(env).hits) fail("cache hit with every way off");

  // ways turned on again come back invalid
  set_ways(env, 0xFF);
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(wide, once));
    run_and_check(env);
    if (read_counts(env).hits) fail("cache hit on a way just turned on");
    for (uint64_t row = 0; row < 24; row++)
      if (!traffic.row_read(wide, row)) fail(format("row %llu not read after the ways came back", (unsigned long long)row));
  }
  env.h.run(200);
  env.clear_counters();
  RowTraffic traffic(env);
  submit(env, spec_for(wide, once, mk::kMean));
  run_and_check(env);
  expect_all_hits(env, traffic, 24, "rows read again after the ways came back");
}

void test_cache_invalidate_traffic(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "fast")));
  start(env, true);
  const Table half = env.create_table(130, 400, 96, mk::kFp16, 0, Values::kSmall, true);
  const Table quarter = env.create_table(131, 400, 50, mk::kInt4, 32, Values::kSmall, true, 8);
  env.clear_counters();
  for (int job = 0; job < 10; job++) {
    const Table& table = job % 2 ? quarter : half;
    env.post(env.build_job(spec_for(table, env.random_bags(16, 1, 16, 40), static_cast<uint32_t>(job % 4))));
    env.ring();
    for (int i = 0; i < 3; i++) {
      env.h.run(env.h.rng.range(0, 120));
      env.write(reg::kCacheInvalidate, 1);
    }
  }
  run_and_check(env);
  env.check_count_bytes("invalidates under traffic");

  // after an invalidate every row is read from memory, and then hits
  env.write(reg::kCacheInvalidate, 1);
  env.h.run(50);
  env.clear_counters();
  const Bags once = split_bags(permutation(env, 0, 40), 5);
  {
    RowTraffic traffic(env);
    submit(env, spec_for(half, once));
    run_and_check(env);
    if (read_counts(env).hits) fail("cache hit after an invalidate");
    for (uint64_t row = 0; row < 40; row++)
      if (!traffic.row_read(half, row)) fail(format("row %llu not read after the invalidate", (unsigned long long)row));
  }
  env.h.run(200);
  env.clear_counters();
  RowTraffic traffic(env);
  submit(env, spec_for(half, once, mk::kMax));
  run_and_check(env);
  expect_all_hits(env, traffic, 40, "rows read again after the invalidate");
}

void test_m1_fill_cancel(Env& env) {
  // a fill pending across many invalidates and a table update must leave its line invalid
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  for (auto& port : env.h.row) port.snapshot_at_request = true;
  const Table table = env.create_table(132, 100, 16, mk::kFp32, 0, Values::kSmall, true);
  const uint64_t row = 9;
  delay_rows(env, table, row, 1, 3000);
  RowTraffic traffic(env);
  const uint32_t first = submit(env, spec_for(table, {{row, 1, 2}, {3, row}, {4, 5, row}}));
  env.h.run_until([&] { return traffic.row_read(table, row); }, 20000, "the read of row 9");
  env.h.run(200);

  // memory answers the pending read with the old contents, so the first job's outputs are free
  env.fill_row(table, row, Values::kSmall);
  env.release_outputs(first);
  const uint32_t invalidates = static_cast<uint32_t>(env.h.options.number("invalidates", 300));
  for (uint32_t i = 0; i < invalidates; i++) env.write(reg::kCacheInvalidate, 1);
  if (outstanding_rows(env, table, row, 1) == 0) fail("the read of row 9 returned before the invalidates ended");
  run_and_check(env);
  clear_delays(env);

  env.h.run(200);
  const uint32_t before = traffic.reads_of(row_lines(table, row).first);
  submit(env, spec_for(table, {{row, 1}, {row}, {2, row, row}}));
  run_and_check(env);
  if (traffic.reads_of(row_lines(table, row).first) == before)
    fail("row 9 was not read from memory after the invalidates");
}

void test_m3_same_set_misses(Env& env) {
  // missing lookups of one set on consecutive cycles
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, true);
  const Table same_set = env.create_table(133, 8, 16, mk::kFp32, 16384, Values::kSmall, true);
  const uint64_t set = (same_set.base() / 64) % 256;
  Table shared_line;
  for (uint32_t offset = 0;; offset += 512) {
    shared_line = env.create_table(134, 16, 8, mk::kInt8, 16, Values::kSmall, true, offset);
    bool clear = true;
    for (uint64_t line = row_lines(shared_line, 0).first; line <= row_lines(shared_line, 15).second; line++)
      clear &= line % 256 != set;
    if (clear) break;
  }
  submit(env, spec_for(same_set, {{0, 1, 2, 3}, {4, 5, 6, 7}}));
  submit(env, spec_for(shared_line, {{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15}}, mk::kWeightedSum));
  submit(env, spec_for(same_set, {{7, 6, 5, 4, 3, 2, 1, 0}}, mk::kMax));
  run_and_check(env);

  // eight lines in one set of eight ways, so every one of them is valid now
  env.h.run(200);
  env.clear_counters();
  RowTraffic traffic(env);
  submit(env, spec_for(same_set, {{3, 1, 7, 5}, {0, 2, 4, 6}}));
  submit(env, spec_for(shared_line, {{15, 14, 13, 12, 11, 10, 9, 8, 7, 6, 5, 4, 3, 2, 1, 0}}));
  run_and_check(env);
  expect_all_hits(env, traffic, 24, "lines of one set read again");
}

void test_m4_way_off_hit(Env& env) {
  // way 0 holds every line and is turned off while its hits are in the bank pipelines
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, true);
  const Table table = env.create_table(135, 256, 16, mk::kFp32, 64, Values::kSmall, true);
  const uint64_t offsets[] = {10, 30, 50, 80, 120, 180};
  for (uint64_t offset : offsets) {
    set_ways(env, 0x01);
    submit(env, spec_for(table, split_bags(permutation(env, 0, 256), 8)));
    run_and_check(env);
    env.h.run(100);
    env.clear_counters();
    submit(env, spec_for(table, split_bags(permutation(env, 0, 256), 8), mk::kWeightedSum));
    env.h.run(offset);
    set_ways(env, 0xFE);
    run_and_check(env);
    env.check_count_bytes("way 0 turned off under hits");
  }
}

void test_dr2_window_recheck(Env& env) {
  // matches held while allocation stalls, whose leaders are released before the row allocates
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "lat264")));
  start(env);
  const Table single = env.create_table(136, 600, 16, mk::kFp32);
  std::vector<uint64_t> full(255, 10);
  full.push_back(11);
  full.push_back(10);
  for (uint64_t row = 12; row < 40; row++) full.push_back(row);
  std::vector<uint64_t> alternating;
  for (int i = 0; i < 100; i++) alternating.insert(alternating.end(), {20, 20, 21, 20});
  submit(env, spec_for(single, {full}));
  submit(env, spec_for(single, {alternating, {20, 21}}, mk::kMean));
  run_and_check(env);
  env.check_count_bytes("full reorder buffer");

  // fp32 dim 1024 rows take 64 of the 512 beat slots, so allocation stalls on beat space
  const Table wide = env.create_table(137, 16, 1024, mk::kFp32);
  Bags bags = {{0, 1, 2, 3, 4, 5, 6, 7, 8, 0, 9, 0, 0, 10}, {1, 1, 2, 3, 4, 5, 6, 7, 8, 9, 1}};
  for (int b = 0; b < 6; b++) bags.push_back(env.random_bags(1, 10, 20, 12)[0]);
  for (const char* profile : {"fast", "long"}) {
    env.h.set_knobs(knobs_for(profile));
    submit(env, spec_for(wide, bags, mk::kWeightedSum));
    run_and_check(env);
  }
}

// rows whose quantized tail spans two lines, each paired with a neighbour covering one of those lines only
std::vector<std::pair<uint64_t, uint64_t>> tail_cases(const Table& table, bool neighbour_has_scale,
                                                       std::set<uint64_t>& used, size_t limit) {
  const uint32_t tail = table.format() == mk::kInt8 ? table.dim() : (table.dim() + 1) / 2;
  const uint32_t tail_bytes = table.format() == mk::kInt8 ? 8 : 4;
  std::vector<std::pair<uint64_t, uint64_t>> cases;
  for (uint64_t row = 1; row + 1 < table.rows() && cases.size() < limit; row++) {
    const uint64_t first = (row_address(table, row) + tail) / 64;
    const uint64_t last = (row_address(table, row) + tail + tail_bytes - 1) / 64;
    if (first == last) continue;
    const uint64_t want = neighbour_has_scale ? first : last;
    const uint64_t avoid = neighbour_has_scale ? last : first;
    for (uint64_t neighbour : {row - 1, row + 1}) {
      const auto lines = row_lines(table, neighbour);
      if (want < lines.first || want > lines.second || (avoid >= lines.first && avoid <= lines.second)) continue;
      const auto own = row_lines(table, row);
      bool free = true;
      for (uint64_t line = std::min(own.first, lines.first); line <= std::max(own.second, lines.second); line++)
        free &= !used.count(line);
      if (!free) continue;
      for (uint64_t line = std::min(own.first, lines.first); line <= std::max(own.second, lines.second); line++)
        used.insert(line);
      cases.push_back({row, neighbour});
      break;
    }
  }
  return cases;
}

void test_dr3_tails(Env& env) {
  // scale and bias split across a hit line and a missed line, in both orders
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  std::vector<Table> tables = {env.create_table(138, 64, 56, mk::kInt8, 64, Values::kSmall, true, 4),
                               env.create_table(139, 64, 116, mk::kInt4, 64, Values::kSmall, true, 4),
                               env.create_table(140, 64, 117, mk::kInt4, 64, Values::kSmall, true, 4)};
  std::vector<Bags> neighbours(tables.size());
  std::vector<Bags> targets(tables.size());
  size_t found[2] = {0, 0};
  for (size_t t = 0; t < tables.size(); t++) {
    std::set<uint64_t> used;
    for (bool scale_first : {true, false}) {
      const auto cases = tail_cases(tables[t], scale_first, used, 4);
      found[scale_first] += cases.size();
      std::vector<uint64_t> rows;
      std::vector<uint64_t> helpers;
      for (const auto& [row, helper] : cases) {
        rows.push_back(row);
        helpers.push_back(helper);
      }
      if (!rows.empty()) targets[t].push_back(rows);
      if (!helpers.empty()) neighbours[t].push_back(helpers);
    }
  }
  if (!found[0] || !found[1]) fail("no split-tail case found for one of the two orders");

  // neighbours fill one tail line, then the rows read the other from memory
  for (size_t t = 0; t < tables.size(); t++) submit(env, spec_for(tables[t], neighbours[t]));
  run_and_check(env);
  env.h.run(200);
  for (size_t t = 0; t < tables.size(); t++) submit(env, spec_for(tables[t], targets[t], mk::kMax));
  run_and_check(env);
  env.h.run(200);

  // whole tails from the cache, and followers of hits
  for (size_t t = 0; t < tables.size(); t++) {
    Bags again = targets[t];
    for (auto& bag : again) bag.insert(bag.end(), bag.begin(), bag.end());
    submit(env, spec_for(tables[t], again, mk::kWeightedSum));
  }
  run_and_check(env);

  // rows 0 and 1 share a beat and keep their own tails
  const Table dense = env.create_table(141, 16, 8, mk::kInt8, 16, Values::kSmall, true);
  for (int round = 0; round < 2; round++) {
    submit(env, spec_for(dense, {{0, 1}, {1, 0}, {2, 3, 2}, {0, 1, 0, 1}}));
    run_and_check(env);
  }
  env.check_count_bytes("split tails");
}

// counters

void test_counter_stalls(Env& env) {
  // fp32 dim 1024 rows of one 64-beat burst each, so a port holds 8 in its beat buffer and then waits
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "lat264")));
  start(env);
  const Table table = env.create_table(142, 256, 1024, mk::kFp32, 4096, Values::kHashed, false, 0, 4096);
  const uint64_t slack = 16;
  auto bounds = [&](const std::vector<uint64_t>& cycles, uint64_t* low, uint64_t* high) {
    *low = 0;
    *high = 0;
    if (cycles.size() < 2) return;
    for (size_t k = 1; k < cycles.size(); k++) *low += cycles[k] - cycles[k - 1] > slack ? cycles[k] - cycles[k - 1] - slack : 0;
    *high = cycles.back() - cycles.front() - (cycles.size() - 1) + slack;
  };
  std::vector<uint64_t> rows = permutation(env, 0, 256);

  // one bag, so one port
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(table, {std::vector<uint64_t>(rows.begin(), rows.begin() + 64)}));
    run_and_check(env);
    const int port = traffic.bursts(0) ? 0 : 1;
    if (traffic.bursts(1 - port) || traffic.bursts(port) != 64)
      fail(format("one bag of 64 rows gave %zu and %zu bursts", traffic.bursts(0), traffic.bursts(1)));
    uint64_t low = 0;
    uint64_t high = 0;
    bounds(traffic.cycles(port), &low, &high);
    const uint64_t stalls = env.read_counter(reg::kCountStalls);
    printf("one port: COUNT_STALLS %llu, bounds %llu to %llu\n", (unsigned long long)stalls, (unsigned long long)low,
           (unsigned long long)high);
    if (stalls < low || stalls > high)
      fail(format("COUNT_STALLS %llu outside %llu to %llu for one port", (unsigned long long)stalls,
                  (unsigned long long)low, (unsigned long long)high));
    if (low < 1000) fail("the port hardly waited, so the case does not test the counter");
  }

  // both ports busy, and a cycle in which both wait counts twice
  env.h.run(100);
  env.clear_counters();
  RowTraffic traffic(env);
  submit(env, spec_for(table, {std::vector<uint64_t>(rows.begin() + 64, rows.begin() + 160),
                               std::vector<uint64_t>(rows.begin() + 160, rows.begin() + 256)}));
  run_and_check(env);
  expect_both_ports(env);
  uint64_t low[2];
  uint64_t high[2];
  for (int port = 0; port < 2; port++) bounds(traffic.cycles(port), &low[port], &high[port]);
  const uint64_t stalls = env.read_counter(reg::kCountStalls);
  printf("two ports: COUNT_STALLS %llu, port bounds %llu to %llu and %llu to %llu\n", (unsigned long long)stalls,
         (unsigned long long)low[0], (unsigned long long)high[0], (unsigned long long)low[1],
         (unsigned long long)high[1]);
  if (stalls < low[0] + low[1] || stalls > high[0] + high[1])
    fail(format("COUNT_STALLS %llu outside %llu to %llu for two ports", (unsigned long long)stalls,
                (unsigned long long)(low[0] + low[1]), (unsigned long long)(high[0] + high[1])));
  if (std::min(low[0], low[1]) < 1000) fail("a port hardly waited, so the case does not test the per-port count");
  env.check_count_bytes("long rows");
}

void test_counter_clear_qchannel(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "lat264")));
  start(env, true);
  const Table small = env.create_table(143, 64, 16, mk::kFp32, 0, Values::kSmall, true);
  const Table wide = env.create_table(144, 32, 1024, mk::kFp32, 4096, Values::kSmall, false, 0, 4096);
  env.clear_counters();

  // a row twice in a row coalesces, a row read after its fill hits, and long rows wait for beat space
  submit(env, spec_for(small, {{5, 5}}));
  run_and_check(env);
  env.h.run(100);
  submit(env, spec_for(small, {{5}}));
  submit(env, spec_for(wide, {permutation(env, 0, 20)}));
  run_and_check(env);
  env.check_count_bytes("counter traffic");
  const Counts counts = read_counts(env);
  printf("counters: %s\n", counts.text().c_str());
  if (!counts.bytes || !counts.hits || !counts.coalesced || !counts.stalls)
    fail("a counter is zero after traffic that must count in it: " + counts.text());

  // stop and wake, with a counter read waiting while stopped
  env.auto_consume = false;
  env.h.apb_wait_idle();
  if (!env.h.request_quiescence()) fail("quiescence denied with the block idle");
  env.h.run(100);
  env.h.apb_start(false, reg::kCountHits, 0);
  env.h.run(30);
  if (!env.h.apb_busy()) fail("counter read completed while stopped");
  env.h.release_quiescence();
  env.h.apb_wait_idle();
  env.auto_consume = true;
  if (env.h.apb_last().data != static_cast<uint32_t>(counts.hits))
    fail(format("COUNT_HITS_LO read 0x%08x after waking", env.h.apb_last().data));
  const Counts after = read_counts(env);
  if (!(after == counts)) fail("counters changed across a Q-Channel stop: " + after.text());

  env.write(reg::kCountClear, 1);
  const Counts cleared = read_counts(env);
  if (!(cleared == Counts())) fail("COUNT_CLEAR left " + cleared.text());

  // counting goes on after the clear
  env.h.row[0].clear_statistics();
  env.h.row[1].clear_statistics();
  submit(env, spec_for(small, {{40, 41, 42}}));
  run_and_check(env);
  env.check_count_bytes("after COUNT_CLEAR");
}

void expect_counts(Env& env, const RowTraffic& traffic, uint64_t hits, uint64_t coalesced, size_t bursts,
                   const char* what) {
  const Counts counts = read_counts(env);
  if (counts.hits != hits || counts.coalesced != coalesced || traffic.bursts() != bursts)
    fail(format("%s: %s and %zu row bursts, expected %llu hits, %llu coalesced and %zu bursts", what,
                counts.text().c_str(), traffic.bursts(), (unsigned long long)hits, (unsigned long long)coalesced,
                bursts));
  env.check_count_bytes(what);
}

void test_counter_hits(Env& env) {
  // only rows looked up with every beat hitting count as hits
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  const Table lines = env.create_table(146, 64, 16, mk::kFp32, 64, Values::kSmall, true);
  const Table split = env.create_table(147, 64, 16, mk::kFp32, 64, Values::kSmall, true, 32);
  const Table plain = env.create_table(148, 64, 16, mk::kFp32, 64, Values::kSmall, false);

  // one line a row in lines, and rows 4k of split fill lines 4k and 4k + 1
  submit(env, spec_for(lines, split_bags(permutation(env, 0, 32), 4)));
  submit(env, spec_for(split, {{0, 4, 8, 12}, {16, 20, 24, 28}}));
  run_and_check(env);
  env.h.run(200);

  // zeroed rows and empty bags are not looked up
  env.clear_counters();
  {
    RowTraffic traffic(env);
    Bags bags = split_bags(permutation(env, 0, 32), 8);
    bags[0].insert(bags[0].begin() + 3, 64);
    bags[2].push_back(1000);
    bags.insert(bags.begin() + 1, std::vector<uint64_t>());
    bags.push_back({});
    bags.push_back({65});
    submit(env, spec_for(lines, bags, mk::kMean));
    run_and_check(env);
    expect_status(env, 2, mk::kStatusOkFlagged);
    expect_counts(env, traffic, 32, 0, 0, "valid rows with zeroed rows and empty bags");
  }

  // a follower counts as coalesced and not as a hit
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(lines, {{0, 0, 0}, {5, 6, 5, 6}, {7}, {9, 9}}, mk::kWeightedSum));
    run_and_check(env);
    const Counts counts = read_counts(env);
    if (counts.hits + counts.coalesced != 10 || traffic.bursts() || counts.bytes)
      fail(format("repeated valid rows: %s and %zu row bursts, expected hits and coalesced rows to add up to 10 "
                  "with no read", counts.text().c_str(), traffic.bursts()));
    if (!counts.hits) fail("repeated valid rows: no hit");
  }

  // rows with one line valid and one missing are read in part and are not hits
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(split, {{1, 0, 3}, {4, 5, 7, 8}, {9, 12, 11}}));
    run_and_check(env);
    expect_counts(env, traffic, 4, 0, traffic.bursts(), "rows with one line missing");
    for (uint64_t row : {1, 5, 9})
      if (!traffic.reads_of(row_lines(split, row).second))
        fail(format("row %llu: its missing second line was not read", (unsigned long long)row));
    for (uint64_t row : {3, 7, 11})
      if (!traffic.reads_of(row_lines(split, row).first))
        fail(format("row %llu: its missing first line was not read", (unsigned long long)row));
  }

  // a table that is not cacheable never hits
  for (int round = 0; round < 2; round++) {
    env.h.run(200);
    env.clear_counters();
    RowTraffic traffic(env);
    submit(env, spec_for(plain, split_bags(permutation(env, 0, 32), 4)));
    run_and_check(env);
    expect_counts(env, traffic, 0, 0, 32, "rows of a table that is not cacheable");
  }

  // nothing hits with CACHE_ENABLE clear
  write_cache_enable(env, false);
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(lines, split_bags(permutation(env, 0, 32), 4)));
    run_and_check(env);
    expect_counts(env, traffic, 0, 0, 32, "valid rows with CACHE_ENABLE clear");
  }
  write_cache_enable(env, true);
}

void test_cache_way_enable(Env& env) {
  // lines placed in way 0 alone, then ways turned on and off around it
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  const Table table = env.create_table(149, 128, 16, mk::kFp32, 64, Values::kSmall, true);
  set_ways(env, 0x01);
  set_ways(env, 0x01);
  submit(env, spec_for(table, split_bags(permutation(env, 0, 128), 8)));
  run_and_check(env);
  env.h.run(200);

  // turning a way on keeps the lines of the ways that stay on
  set_ways(env, 0x03);
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(table, split_bags(permutation(env, 0, 128), 8), mk::kMax));
    run_and_check(env);
    expect_all_hits(env, traffic, 128, "way 0 after way 1 was turned on");
  }

  // way 0 off and on again with no lookup in between comes back invalid
  set_ways(env, 0x02);
  set_ways(env, 0x03);
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(table, split_bags(permutation(env, 0, 128), 8)));
    run_and_check(env);
    expect_counts(env, traffic, 0, 0, traffic.bursts(), "way 0 turned off and on again");
    for (uint64_t row = 0; row < 128; row++)
      if (!traffic.row_read(table, row)) fail(format("row %llu hit after its way was turned off and on", (unsigned long long)row));
  }
  env.h.run(200);
  env.clear_counters();
  {
    RowTraffic traffic(env);
    submit(env, spec_for(table, split_bags(permutation(env, 0, 128), 8), mk::kWeightedSum));
    run_and_check(env);
    expect_all_hits(env, traffic, 128, "rows read again in ways 0 and 1");
  }

  // the same mask with CACHE_ENABLE toggled starts no way change
  set_ways(env, 0x03, false);
  set_ways(env, 0x03, true);

  // ways turned off and on with the cache disabled come back invalid too
  set_ways(env, 0x00, false);
  set_ways(env, 0xFF, false);
  write_cache_enable(env, true);
  env.clear_counters();
  RowTraffic traffic(env);
  submit(env, spec_for(table, split_bags(permutation(env, 0, 128), 8)));
  run_and_check(env);
  expect_counts(env, traffic, 0, 0, traffic.bursts(), "ways turned off and on with the cache disabled");
  for (uint64_t row = 0; row < 128; row++)
    if (!traffic.row_read(table, row)) fail(format("row %llu not read after every way was turned off and on", (unsigned long long)row));
}

// reset and power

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
  // +cache=1 makes every table cacheable, +hot=1 keeps tables small so rows repeat, +churn=1 changes the cache under traffic
  const bool forced = env.h.options.has("cache");
  const bool cache = forced ? env.h.options.number("cache", 0) != 0 : env.h.options.seed % 3 == 0;
  const bool hot = env.h.options.has("hot");
  const bool churn = env.h.options.has("churn");
  start(env, cache, static_cast<uint32_t>(env.h.rng.range(2, 6)), static_cast<uint32_t>(env.h.rng.range(1, 6)));
  if (forced) env.clear_counters();
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 6; t++) {
    const uint32_t format = static_cast<uint32_t>(env.h.rng.range(0, 4));
    uint32_t dim = static_cast<uint32_t>(env.h.rng.chance(70) ? env.h.rng.range(8, 160) : env.h.rng.range(8, 1024));
    const uint32_t size = mk::row_bytes(format, dim);
    const uint32_t pitch = ((size + 3) / 4) * 4 + 4 * static_cast<uint32_t>(env.h.rng.chance(50) ? 0 : env.h.rng.range(0, 40));
    const Values values = env.h.rng.chance(25) ? Values::kSpecials : Values::kSmall;
    uint64_t rows = env.h.rng.range(1, 400);
    if (hot) rows = 1 + rows % 48;
    const bool cacheable = env.h.rng.chance(60) || (forced && cache);
    tables.push_back(env.create_table(200 + 17 * t, rows, dim, format, pitch, values, cacheable,
                                      4 * static_cast<uint32_t>(env.h.rng.range(0, 15))));
  }

  // +row_errors=1 answers a byte in one or two rows of some tables with SLVERR or DECERR
  if (env.h.options.has("row_errors"))
    for (const Table& table : tables) {
      if (env.h.rng.chance(40)) continue;
      const uint32_t size = mk::row_bytes(table.format(), table.dim());
      for (uint64_t k = env.h.rng.range(1, 2); k > 0; k--) {
        mk::ErrorRange range;
        range.base = row_address(table, env.h.rng.range(0, table.rows() - 1)) + env.h.rng.range(0, size - 1);
        range.size = 1;
        range.response = env.h.rng.chance(50) ? 2 : 3;
        env.h.errors.push_back(range);
        env.model.add_error(range);
      }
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
    if (churn) {
      env.ring();
      env.h.run(env.h.rng.range(0, 200));
      if (env.h.rng.chance(50)) {
        env.write(reg::kCacheInvalidate, 1);
      } else {
        wait_way_change(env);
        const uint32_t mask = env.h.rng.chance(20) ? 0u : static_cast<uint32_t>(env.h.rng.range(0, 255));
        env.write(reg::kCacheControl, (mask << 8) | 1u);
      }
    }
  }
  env.ring();
  run_and_check(env);
  env.check_count_bytes("random traffic");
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
                uint32_t pooling, const char* name, double target, bool cache = false) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  target = env.h.options.has("target") ? env.h.options.number("target", 0) / 100.0 : target;
  start(env, cache);
  const Table table = env.create_table(300, 1u << 20, dim, row_format, 0, Values::kHashed, cache);
  env.write(reg::kCountClear, 1);
  env.h.row[0].clear_statistics();
  env.h.row[1].clear_statistics();
  JobSpec spec = spec_for(table, env.random_bags(static_cast<uint32_t>(env.h.options.number("bags", bags)),
                                                 pooling_factor, pooling_factor, table.rows()),
                          pooling, mk::kOutFp32);
  spec.index64 = index64;
  submit(env, spec);
  env.h.run_until([&] { return env.h.row[0].beats_returned > 2000; }, 100000, "steady traffic");
  const uint64_t window_cycles = env.h.options.number("trace_cycles", 2000);
  const uint64_t window_start[2] = {env.h.row[0].data_cycles, env.h.row[1].data_cycles};
  env.h.trace_start();
  env.h.run(window_cycles);
  env.h.trace_stop();
  const uint64_t window_beats[2] = {env.h.row[0].data_cycles - window_start[0],
                                    env.h.row[1].data_cycles - window_start[1]};
  run_and_check(env);
  const double port0 = data_fraction(env.h.row[0]);
  const double port1 = data_fraction(env.h.row[1]);
  printf("%s: data cycles port 0 %.1f%% port 1 %.1f%% (%llu and %llu beats, %llu cycles)\n", name, 100 * port0,
         100 * port1, (unsigned long long)env.h.row[0].data_cycles, (unsigned long long)env.h.row[1].data_cycles,
         (unsigned long long)(env.h.row[0].last_data_cycle - env.h.row[0].first_request_cycle + 1));
  // the steady window leaves out the first latency and the drain at the end
  printf("%s: steady window of %llu cycles, port 0 %.1f%% port 1 %.1f%%\n", name, (unsigned long long)window_cycles,
         100.0 * double(window_beats[0]) / double(window_cycles), 100.0 * double(window_beats[1]) / double(window_cycles));
  printf("%s: stall cycles %llu, most reads in flight %zu and %zu, R held %llu and %llu cycles, longest %llu and %llu\n",
         name, (unsigned long long)env.read_counter(reg::kCountStalls), env.h.row[0].max_outstanding,
         env.h.row[1].max_outstanding, (unsigned long long)env.h.row[0].held_cycles,
         (unsigned long long)env.h.row[1].held_cycles, (unsigned long long)env.h.row[0].longest_hold,
         (unsigned long long)env.h.row[1].longest_hold);
  env.check_count_bytes(name);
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

void test_dr8_miss_bandwidth(Env& env) {
  // two missing lookups a cycle, one from each port, must not cost row bandwidth
  throughput(env, mk::kFp16, 128, 100, 40, false, mk::kSum, "dr8_miss_bandwidth", 0.85, true);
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

std::map<std::string, TestFunction>& test_registry() {
  static std::map<std::string, TestFunction> tests = {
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
      {"abort_small_bags", test_abort_small_bags},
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
      {"cache_pending_repeat", test_cache_pending_repeat},
      {"cache_two_port_way", test_cache_two_port_way},
      {"cache_miss_error", test_cache_miss_error},
      {"abort_leader_followers", test_abort_leader_followers},
      {"cache_way_change", test_cache_way_change},
      {"cache_invalidate_traffic", test_cache_invalidate_traffic},
      {"m1_fill_cancel", test_m1_fill_cancel},
      {"m3_same_set_misses", test_m3_same_set_misses},
      {"m4_way_off_hit", test_m4_way_off_hit},
      {"dr2_window_recheck", test_dr2_window_recheck},
      {"dr3_tails", test_dr3_tails},
      {"dr8_miss_bandwidth", test_dr8_miss_bandwidth},
      {"counter_stalls", test_counter_stalls},
      {"counter_clear_qchannel", test_counter_clear_qchannel},
      {"counter_hits", test_counter_hits},
      {"cache_way_enable", test_cache_way_enable},
  };
  return tests;
}

}  // namespace tb
