#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

// the first row from the given one on whose quantized tail a 64-byte boundary falls
uint64_t split_tail_row(const Table& table, uint64_t from) {
  const uint32_t tail = table.format() == mk::kInt8 ? table.dim() : (table.dim() + 1) / 2;
  const uint32_t tail_bytes = table.format() == mk::kInt8 ? 8 : 4;
  for (uint64_t row = from; row < table.rows(); row++) {
    const uint64_t start = row_address(table, row) + tail;
    if (start / 64 != (start + tail_bytes - 1) / 64) return row;
  }
  fail(format("table %u has no row with its tail across two beats", table.index));
  return 0;
}

uint64_t tail_address(const Table& table, uint64_t row) {
  const uint32_t tail = table.format() == mk::kInt8 ? table.dim() : (table.dim() + 1) / 2;
  return row_address(table, row) + tail;
}

void report_counts(Env& env, const char* name) {
  const Counts counts = read_counts(env);
  printf("%s: %s, error beats %llu, R beats %llu and %llu, rready held %llu and %llu cycles\n", name,
         counts.text().c_str(), (unsigned long long)env.row_error_beats(),
         (unsigned long long)env.h.row[0].beats_returned, (unsigned long long)env.h.row[1].beats_returned,
         (unsigned long long)env.h.row[0].held_cycles, (unsigned long long)env.h.row[1].held_cycles);
}

// SLVERR or DECERR on one beat of a row, the other beats good: the first, a middle and the last beat
// of FP32 dimension 1,024 rows, a middle beat of BF16 rows, and either beat of a quantized tail that
// spans two beats. Each failing row sits between good rows and comes again right after itself, under
// both rules, with a job of good rows beside it. The cache is off, so that a row is one burst, and then
// on, so that its missed beats come in bursts of at most 16.
void test_burst_error_middle(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env);
  const Table long_rows = env.create_table(480, 40, 1024, mk::kFp32, 0, Values::kSmall, true, 4);
  const Table wide = env.create_table(481, 200, 200, mk::kBf16, 0, Values::kSmall, true);
  const Table int8 = env.create_table(482, 200, 60, mk::kInt8, 68, Values::kSmall, true, 8);
  const Table int4 = env.create_table(483, 200, 117, mk::kInt4, 64, Values::kSmall, true, 4);

  add_read_error(env, row_address(long_rows, 5) + 64 * 31 + 8, 2);
  add_read_error(env, row_address(long_rows, 11) + 4095, 3);
  add_read_error(env, row_address(long_rows, 17) + 16, 2);
  add_read_error(env, row_address(wide, 50) + 64 * 3 + 20, 3);
  const uint64_t int8_late = split_tail_row(int8, 20);
  const uint64_t int8_early = split_tail_row(int8, int8_late + 4);
  add_read_error(env, tail_address(int8, int8_late) + 7, 2);
  add_read_error(env, tail_address(int8, int8_early), 3);
  const uint64_t int4_late = split_tail_row(int4, 20);
  add_read_error(env, tail_address(int4, int4_late) + 3, 2);

  struct Case {
    const Table* table;
    std::vector<uint64_t> failing;
  };
  const Case cases[] = {{&long_rows, {5, 11, 17}},
                        {&wide, {50}},
                        {&int8, {int8_late, int8_early}},
                        {&int4, {int4_late}}};
  for (bool cache : {false, true}) {
    write_cache_enable(env, cache);
    env.write(reg::kCacheInvalidate, 1);
    for (const Case& c : cases) {
      const uint64_t rows = c.table->rows();
      for (bool abort_rule : {false, true}) {
        Bags bags;
        for (uint64_t row : c.failing) {
          const uint64_t before = (row + rows - 1) % rows;
          const uint64_t after = (row + 1) % rows;
          bags.push_back({before, row, after});
          bags.push_back({row, row, before});
        }
        bags.push_back({c.failing.front() + 2, c.failing.front() + 3});
        JobSpec spec = spec_for(*c.table, bags, abort_rule ? mk::kSum : mk::kWeightedSum);
        spec.abort_rule = abort_rule;
        const uint32_t seq = submit(env, spec);
        submit(env, spec_for(*c.table, {{c.failing.front() + 2, c.failing.front() + 3, c.failing.front() + 2}}));
        run_and_check(env);
        expect_status(env, seq, abort_rule ? mk::kStatusReadError : mk::kStatusOkFlagged);
      }
    }
  }
  if (!env.row_error_beats()) fail("no error beat was returned");
  report_counts(env, "burst_error_middle");
}

// Jobs of cold rows are aborted while their beats stream in, each time deeper, with a job of
// cached rows, repeats and rows sharing beats right behind, so that the freed beat slots are taken
// again at once by hit data and new reads.
void test_abort_beat_reuse(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "fast")));
  start(env, true);
  const Table table = env.create_table(484, 512, 512, mk::kFp16, 0, Values::kSmall, true);
  const Table dense = env.create_table(485, 256, 8, mk::kInt8, 16, Values::kSmall, true);
  std::vector<uint64_t> hot;
  for (uint64_t row = 0; row < 24; row++) hot.push_back(row);
  submit(env, spec_for(table, split_bags(hot, 6)));
  submit(env, spec_for(dense, {{0, 1, 2, 3, 4, 5, 6, 7}}));
  run_and_check(env);
  env.clear_counters();

  const uint64_t rounds = env.h.options.number("rounds", 10);
  uint32_t taken = 0;
  for (uint64_t round = 0; round < rounds; round++) {
    Bags cold = env.random_bags(60, 4, 8, table.rows() - 64);
    for (auto& bag : cold)
      for (auto& row : bag) row += 64;
    const uint32_t victim = submit(env, spec_for(table, cold, mk::kSum, mk::kOutFp16));

    Bags warm;
    for (int b = 0; b < 12; b++) {
      std::vector<uint64_t> bag;
      for (int i = 0; i < 5; i++) {
        const uint64_t row = hot[env.h.rng.range(0, hot.size() - 1)];
        bag.push_back(row);
        if (env.h.rng.chance(30)) bag.push_back(row);
      }
      warm.push_back(bag);
    }
    const uint32_t behind = submit(env, spec_for(table, warm, mk::kWeightedSum));
    const uint32_t tails = submit(env, spec_for(dense, {{0, 1, 0, 1}, {2, 3, 8, 9}, {4, 4, 5, 6, 7}}, mk::kMax));

    const size_t depth = 2 + 6 * round;
    const uint64_t begin = env.h.cycle;
    env.h.run_until([&] { return rows_in_flight(env) >= depth || env.h.cycle - begin > 1500; }, 20000,
                    "row reads of the job to abort");
    env.h.run(env.h.rng.range(0, 6));
    const AbortResult result = env.abort_job(victim);
    taken += result.outcome == reg::kAbortTaken;
    run_and_check(env);
    expect_status(env, behind, mk::kStatusOk);
    expect_status(env, tails, mk::kStatusOk);
  }
  report_counts(env, "abort_beat_reuse");
  printf("abort_beat_reuse: %u of %llu aborts taken\n", taken, (unsigned long long)rounds);
  if (taken == 0) fail("no abort was taken while the job's rows were in flight");
  env.check_count_bytes("abort_beat_reuse");
}

// rows of a stress table: some cached, some repeated, some failing
struct StressTable {
  Table table;
  std::vector<uint64_t> hot;
  std::vector<uint64_t> failing;
};

uint64_t stress_row(Env& env, const StressTable& s) {
  const uint32_t draw = static_cast<uint32_t>(env.h.rng.range(0, 99));
  if (draw < 45 && !s.hot.empty()) return s.hot[env.h.rng.range(0, s.hot.size() - 1)];
  if (draw < 46 && !s.failing.empty()) return s.failing[env.h.rng.range(0, s.failing.size() - 1)];
  return env.h.rng.range(0, s.table.rows() - 1);
}

// Seeded random traffic aimed at the beat buffer's write port: R beats back to back on both ports
// with hits between them, repeats that follow a leader, quantized tails across two beats, error
// responses on single beats inside bursts, and software aborts while beats are in flight. The
// memory's latency, valid and ready rates and interleaving are drawn from the seed.
void test_beat_stress(Env& env) {
  Knobs knobs;
  static const uint32_t latency_max[] = {0, 2, 6, 24};
  static const uint32_t valid_percent[] = {100, 100, 90, 70};
  knobs.latency_min = 0;
  knobs.latency_max = latency_max[env.h.rng.range(0, 3)];
  knobs.valid_percent = valid_percent[env.h.rng.range(0, 3)];
  knobs.ready_percent = env.h.rng.chance(50) ? 100 : 85;
  knobs.interleave_percent = env.h.rng.chance(50) ? 50 : 90;
  env.h.set_knobs(knobs);
  printf("beat_stress: latency 0 to %u, valid %u%%, arready %u%%, interleave %u%%\n", knobs.latency_max,
         knobs.valid_percent, knobs.ready_percent, knobs.interleave_percent);
  start(env, true);

  std::vector<StressTable> tables;
  tables.push_back({env.create_table(490, 2048, 32, mk::kFp16, 0, Values::kSmall, true), {}, {}});
  tables.push_back({env.create_table(491, 512, 60, mk::kInt8, 68, Values::kSmall, true, 8), {}, {}});
  tables.push_back({env.create_table(492, 512, 117, mk::kInt4, 64, Values::kSpecials, true, 4), {}, {}});
  tables.push_back({env.create_table(493, 256, 8, mk::kInt8, 16, Values::kSmall, true), {}, {}});
  tables.push_back({env.create_table(494, 48, 1024, mk::kFp32, 0, Values::kSmall, true, 4), {}, {}});
  tables.push_back({env.create_table(495, 512, 200, mk::kBf16, 400, Values::kSmall, false), {}, {}});

  // one beat inside a burst fails in some rows, the tail beat in quantized ones
  const bool errors = !env.h.options.has("no_errors");
  if (errors) {
    for (StressTable* s : {&tables[1], &tables[2]}) {
      const uint64_t row = split_tail_row(s->table, env.h.rng.range(0, 200));
      add_read_error(env, tail_address(s->table, row) + (env.h.rng.chance(50) ? 0 : 3), env.h.rng.chance(50) ? 2 : 3);
      s->failing.push_back(row);
    }
    const uint64_t long_row = env.h.rng.range(0, 47);
    add_read_error(env, row_address(tables[4].table, long_row) + 64 * env.h.rng.range(1, 63), 2);
    tables[4].failing.push_back(long_row);
    const uint64_t wide_row = env.h.rng.range(0, 511);
    add_read_error(env, row_address(tables[5].table, wide_row) + 64 * env.h.rng.range(1, 5), 3);
    tables[5].failing.push_back(wide_row);
  }

  // hot rows filled once so that later jobs hit them
  for (StressTable& s : tables) {
    if (!s.table.descriptor.cacheable()) continue;
    const size_t count = s.table.rows() < 64 ? 8 : 24;
    for (size_t k = 0; k < count; k++) {
      const uint64_t row = env.h.rng.range(0, s.table.rows() - 1);
      if (std::find(s.failing.begin(), s.failing.end(), row) == s.failing.end()) s.hot.push_back(row);
    }
    submit(env, spec_for(s.table, split_bags(s.hot, 8)));
  }
  run_and_check(env);
  env.clear_counters();

  const uint64_t batches = env.h.options.number("batches", 12);
  uint32_t taken = 0;
  for (uint64_t batch = 0; batch < batches; batch++) {
    std::vector<uint32_t> posted;
    const uint32_t jobs = static_cast<uint32_t>(env.h.rng.range(2, 4));
    for (uint32_t j = 0; j < jobs; j++) {
      const StressTable& s = tables[env.h.rng.range(0, tables.size() - 1)];
      const bool long_rows = s.table.dim() >= 512;
      Bags bags(env.h.rng.range(long_rows ? 3 : 10, long_rows ? 8 : 24));
      for (auto& bag : bags) {
        const uint64_t size = env.h.rng.range(0, long_rows ? 4 : 10);
        while (bag.size() < size) {
          const uint64_t row = stress_row(env, s);
          bag.push_back(row);
          if (env.h.rng.chance(20)) bag.push_back(row);
          if (env.h.rng.chance(1)) bag.push_back(s.table.rows() + env.h.rng.range(0, 1000));
        }
      }
      JobSpec spec = spec_for(s.table, bags, static_cast<uint32_t>(env.h.rng.range(0, 3)),
                              static_cast<uint32_t>(env.h.rng.range(0, 2)));
      spec.index64 = env.h.rng.chance(30);
      spec.abort_rule = env.h.rng.chance(25);
      posted.push_back(env.post(env.build_job(spec)));
    }
    env.ring();

    // abort one job of some batches once its rows are at the pins
    if (env.h.rng.chance(50)) {
      const uint32_t victim = posted[env.h.rng.range(0, posted.size() - 1)];
      const size_t depth = env.h.rng.range(1, 40);
      const uint64_t begin = env.h.cycle;
      env.h.run_until([&] { return rows_in_flight(env) >= depth || env.h.cycle - begin > 2000; }, 20000,
                      "row reads before the abort");
      env.h.run(env.h.rng.range(0, 200));
      taken += env.abort_job(victim).outcome == reg::kAbortTaken;
    }
    run_and_check(env);
  }
  env.check_count_bytes("beat_stress");
  expect_both_ports(env);
  report_counts(env, "beat_stress");
  printf("beat_stress: %u aborts taken\n", taken);
  const Counts counts = read_counts(env);
  if (counts.hits == 0 || counts.coalesced == 0)
    fail(format("beat_stress: the traffic needs hits and coalesced rows, %s", counts.text().c_str()));
}

const TestRegistration registrations[] = {
    {"burst_error_middle", test_burst_error_middle},
    {"abort_beat_reuse", test_abort_beat_reuse},
    {"beat_stress", test_beat_stress},
};

}  // namespace

}  // namespace tb
