#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kWriteBeatBytes = 32;
constexpr uint32_t kUnitEnables = 0x3Fu << 8;
constexpr uint64_t kGatingHold = 16;

// the unit that did the last work may still take a few cycles to finish its bookkeeping after the
// last transfer seen at the pins, so the hold is counted from that transfer plus this margin
constexpr uint64_t kGatingMargin = 8;

// completion write responses and output write beats on the control manager, chained in front of
// the environment's own hooks
class ControlWrites {
 public:
  explicit ControlWrites(Env& env) : env_(env) {
    previous_data_ = env_.h.control_write.on_data;
    previous_response_ = env_.h.control_write.on_response;
    env_.h.control_write.on_data = [this](WriteBurst& burst) {
      if (burst.id == 1) output_beats += burst.beats;
      if (previous_data_) previous_data_(burst);
    };
    env_.h.control_write.on_response = [this](const WriteBurst& burst, uint64_t cycle) {
      if (burst.id == 0 && burst.response == 0) record_acks.push_back(cycle);
      if (previous_response_) previous_response_(burst, cycle);
    };
  }
  ~ControlWrites() {
    env_.h.control_write.on_data = previous_data_;
    env_.h.control_write.on_response = previous_response_;
  }

  std::vector<uint64_t> record_acks;
  uint64_t output_beats = 0;

 private:
  Env& env_;
  std::function<void(WriteBurst&)> previous_data_;
  std::function<void(const WriteBurst&, uint64_t)> previous_response_;
};

// row bursts with their lengths, per port
struct RowBurst {
  uint64_t cycle = 0;
  uint64_t address = 0;
  uint32_t beats = 0;
};

class RowBursts {
 public:
  explicit RowBursts(Env& env) : env_(env) {
    for (int port = 0; port < 2; port++)
      env_.h.row[port].on_request = [this, port](const ReadBurst& burst, uint64_t cycle) {
        bursts[port].push_back({cycle, burst.address, burst.beats});
      };
  }
  ~RowBursts() {
    for (auto& port : env_.h.row) port.on_request = nullptr;
  }

  std::vector<RowBurst> bursts[2];

 private:
  Env& env_;
};

// 32-byte write beats of a job written bag by bag, each vector taking the beats that its bytes touch
uint64_t output_beats_needed(const mk::JobDescriptor& descriptor, uint32_t dim) {
  const uint64_t bytes = uint64_t(dim) * mk::output_element_bytes(descriptor.output_format());
  uint64_t beats = 0;
  for (uint32_t bag = 0; bag < descriptor.bags; bag++) {
    const uint64_t first = descriptor.output_base + uint64_t(bag) * descriptor.output_stride;
    beats += (first + bytes - 1) / kWriteBeatBytes - first / kWriteBeatBytes + 1;
  }
  return beats;
}

uint64_t row_beats(const Table& table, const Bags& bags) {
  uint64_t beats = 0;
  for (const auto& bag : bags)
    for (uint64_t row : bag) {
      const auto lines = row_lines(table, row);
      beats += lines.second - lines.first + 1;
    }
  return beats;
}

// empty bags

// the job's time runs from the cycle before the doorbell's APB write starts to the cycle in which
// the completion record's write response is accepted. The limit is 1.25 times the larger of the
// output write beats and the row beats per port (half of the job's row beats), plus 600 cycles.
// Output beats are counted bag by bag, so a 32-byte beat shared by two vectors counts twice.
void empty_bag_job(Env& env, const char* name, const Table& table, const Bags& bags, uint32_t output_format,
                   bool aligned_outputs) {
  ControlWrites writes(env);
  mk::JobDescriptor descriptor = env.build_job(spec_for(table, bags, mk::kSum, output_format));
  if (aligned_outputs) descriptor.output_base &= ~uint64_t(kWriteBeatBytes - 1);
  env.post(descriptor);
  const uint64_t doorbell = env.h.cycle;
  env.ring();
  run_and_check(env);
  expect_status(env, 0, mk::kStatusOk);
  if (writes.record_acks.empty()) fail(format("%s: no completion write response seen", name));

  const uint64_t cycles = writes.record_acks.front() - doorbell;
  const uint64_t output_beats = output_beats_needed(descriptor, table.dim());
  const uint64_t port_beats = (row_beats(table, bags) + 1) / 2;
  const uint64_t limit = (std::max(output_beats, port_beats) * 5 + 3) / 4 + 600;
  size_t empty = 0;
  for (const auto& bag : bags) empty += bag.empty();
  printf("%s: %zu bags (%zu empty), %llu cycles from doorbell to completion response, limit %llu\n", name,
         bags.size(), empty, (unsigned long long)cycles, (unsigned long long)limit);
  printf("%s: output beats %llu needed and %llu written, row beats per port %llu needed, %llu and %llu read\n",
         name, (unsigned long long)output_beats, (unsigned long long)writes.output_beats,
         (unsigned long long)port_beats, (unsigned long long)env.h.row[0].beats_returned,
         (unsigned long long)env.h.row[1].beats_returned);
  if (cycles > limit)
    fail(format("%s: %llu cycles, above the limit of %llu", name, (unsigned long long)cycles,
                (unsigned long long)limit));
}

void test_perf_empty_bags(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  start(env);
  const Table table = env.create_table(310, 1024, 64, mk::kFp16, 0, Values::kHashed);
  // vectors on 32-byte boundaries, four beats each
  empty_bag_job(env, "perf_empty_bags", table, Bags(env.h.options.number("bags", 4000)), mk::kOutFp16, true);
}

void test_perf_empty_bags_mixed(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  start(env);
  const Table table = env.create_table(311, 1u << 20, 128, mk::kFp16, 0, Values::kHashed);

  // bags of 1 to 7 random rows up to the row total, with the empty bags shuffled in among them
  const uint64_t row_total = env.h.options.number("rows", 2900);
  Bags bags(env.h.options.number("empty", 1500));
  for (uint64_t rows = 0; rows < row_total;) {
    const uint64_t size = std::min<uint64_t>(env.h.rng.range(1, 7), row_total - rows);
    std::vector<uint64_t> bag(size);
    for (auto& row : bag) row = env.h.rng.range(0, table.rows() - 1);
    bags.push_back(bag);
    rows += size;
  }
  for (size_t i = bags.size() - 1; i > 0; i--) std::swap(bags[i], bags[env.h.rng.range(0, i)]);

  empty_bag_job(env, "perf_empty_bags_mixed", table, bags, mk::kOutFp16, false);
}

// single-beat output vectors

// output write addresses on the control manager, chained in front of the environment's own hook
class OutputAddresses {
 public:
  explicit OutputAddresses(Env& env) : env_(env) {
    previous_ = env_.h.control_write.on_address;
    env_.h.control_write.on_address = [this](const AddressChannel& aw, uint64_t cycle) {
      if (aw.id == 1) {
        if (!count) first = cycle;
        last = cycle;
        count++;
      }
      if (previous_) previous_(aw, cycle);
    };
  }
  ~OutputAddresses() { env_.h.control_write.on_address = previous_; }

  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t count = 0;

 private:
  Env& env_;
  std::function<void(const AddressChannel&, uint64_t)> previous_;
};

// Bags of one FP32 row of dimension 8, whose 32-byte vectors are each written as one beat on a
// 32-byte boundary, or with +split as two single-beat bursts on either side of a 4 KB boundary. The
// index streamer forms a bag every two cycles, so only split vectors can offer the control manager
// an output address in every cycle.
void test_perf_single_beat_outputs(Env& env) {
  const char* name = "perf_single_beat_outputs";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "fast")));
  const bool split = env.h.options.has("split");
  const double target = env.h.options.number("target", split ? 90 : 45) / 100.0;
  start(env);
  const Table table = env.create_table(314, 1u << 16, 8, mk::kFp32, 0, Values::kHashed);
  Bags bags(env.h.options.number("bags", 3000));
  for (auto& bag : bags) bag.push_back(env.h.rng.range(0, table.rows() - 1));

  OutputAddresses addresses(env);
  JobSpec spec = spec_for(table, bags);
  if (split) spec.stride_extra = 4096 - 32;
  mk::JobDescriptor descriptor = env.build_job(spec);
  descriptor.output_base &= ~uint64_t(kWriteBeatBytes - 1);
  if (split) descriptor.output_base = env.allocate(uint64_t(bags.size() + 2) * 4096, 4096) + 4096 - 16;
  env.post(descriptor);
  env.ring();
  run_and_check(env);
  expect_status(env, 0, mk::kStatusOk);
  expect_both_ports(env);

  const uint64_t bursts = bags.size() * (split ? 2 : 1);
  if (addresses.count != bursts)
    fail(format("%s: %llu output addresses for %zu bags, expected %llu", name, (unsigned long long)addresses.count,
                bags.size(), (unsigned long long)bursts));
  const uint64_t span = addresses.last - addresses.first + 1;
  const double rate = double(addresses.count) / double(span);
  printf("%s: %zu bags, %llu output addresses in %llu cycles, %.3f a cycle\n", name, bags.size(),
         (unsigned long long)addresses.count, (unsigned long long)span, rate);
  if (rate < target) fail(format("%s: %.3f output addresses a cycle, below %.2f", name, rate, target));
}

// long rows that miss

constexpr uint32_t kMissBurstBeats = 16;
constexpr uint64_t kMissBurstGap = 24;

// fp32 rows of dimension 1,024 at a pitch of 4,160 bytes from a base 32 bytes into a line, so that
// every row spans 65 beats and most rows cross a 4 KB boundary. The rows are distinct and the cache
// starts empty, so every lookup misses and every beat of every row is read exactly once.
void test_long_miss_rows(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  start(env, true);
  const Table table = env.create_table(312, 8192, 1024, mk::kFp32, 4160, Values::kHashed, true, 32, 4096);
  const std::vector<uint64_t> order = permutation(env, 0, table.rows());
  const std::vector<uint64_t> rows(order.begin(), order.begin() + env.h.options.number("rows", 384));
  Bags bags;
  for (size_t i = 0; i < rows.size();) {
    const size_t size = std::min<size_t>(env.h.rng.range(1, 6), rows.size() - i);
    bags.emplace_back(rows.begin() + i, rows.begin() + i + size);
    i += size;
  }

  env.clear_counters();
  RowBursts traffic(env);
  submit(env, spec_for(table, bags));
  run_and_check(env);
  expect_both_ports(env);
  const Counts counts = read_counts(env);
  if (counts.hits || counts.coalesced) fail(format("long_miss_rows: distinct rows on a fresh cache gave %s",
                                                   counts.text().c_str()));

  // the row of each line, every line expected once
  std::map<uint64_t, uint64_t> first_lines;
  std::map<uint64_t, uint32_t> line_reads;
  for (uint64_t row : rows) first_lines[row_lines(table, row).first] = row;

  const double fraction[2] = {double(env.h.row[0].data_cycles) /
                                  double(env.h.row[0].last_data_cycle - env.h.row[0].first_request_cycle + 1),
                              double(env.h.row[1].data_cycles) /
                                  double(env.h.row[1].last_data_cycle - env.h.row[1].first_request_cycle + 1)};
  std::string problems;
  for (int port = 0; port < 2; port++) {
    std::map<uint64_t, std::vector<const RowBurst*>> by_row;
    uint32_t longest = 0;
    for (const RowBurst& burst : traffic.bursts[port]) {
      const uint64_t first = burst.address / 64;
      auto it = first_lines.upper_bound(first);
      if (it == first_lines.begin()) fail(format("row burst at 0x%llx outside the job's rows",
                                                 (unsigned long long)burst.address));
      --it;
      const uint64_t row = it->second;
      const auto lines = row_lines(table, row);
      if (first + burst.beats - 1 > lines.second)
        fail(format("port %d: burst at 0x%llx of %u beats runs past row %llu", port,
                    (unsigned long long)burst.address, burst.beats, (unsigned long long)row));
      for (uint64_t line = first; line < first + burst.beats; line++) line_reads[line]++;
      by_row[row].push_back(&burst);
      longest = std::max(longest, burst.beats);
      if (burst.beats > kMissBurstBeats && problems.size() < 400)
        problems += format(" port %d row %llu burst of %u beats in cycle %llu;", port, (unsigned long long)row,
                           burst.beats, (unsigned long long)burst.cycle);
    }

    uint64_t widest = 0;
    for (const auto& [row, bursts] : by_row)
      for (size_t k = 1; k < bursts.size(); k++) {
        const uint64_t gap = bursts[k]->cycle - bursts[k - 1]->cycle;
        widest = std::max(widest, gap);
        if (gap > kMissBurstGap && problems.size() < 400)
          problems += format(" port %d row %llu bursts %zu cycles apart in cycle %llu;", port, (unsigned long long)row,
                             size_t(gap), (unsigned long long)bursts[k]->cycle);
      }
    printf("long_miss_rows: port %d %zu rows in %zu bursts, longest %u beats, widest gap within a row %llu cycles, "
           "data cycles %.1f%%\n",
           port, by_row.size(), traffic.bursts[port].size(), longest, (unsigned long long)widest,
           100 * fraction[port]);
  }

  for (uint64_t row : rows) {
    const auto lines = row_lines(table, row);
    for (uint64_t line = lines.first; line <= lines.second; line++)
      if (line_reads[line] != 1)
        fail(format("row %llu line 0x%llx read %u times, expected once", (unsigned long long)row,
                    (unsigned long long)line, line_reads[line]));
  }
  if (!problems.empty()) fail("long_miss_rows:" + problems);
}

// throughput with the cache on

void test_perf_fp16_d128_cache(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  const double target = env.h.options.number("target", 85) / 100.0;
  start(env, true);
  const uint64_t rows = 1u << 20;
  const Table table = env.create_table(313, rows, 128, mk::kFp16, 0, Values::kHashed, true);

  // inverse-cdf sampling of a zipf law with s = 1.05, ranks scattered over the table
  const double s = 1.05;
  std::vector<double> cdf(rows);
  double total = 0;
  for (uint64_t k = 0; k < rows; k++) {
    total += 1.0 / std::pow(double(k + 1), s);
    cdf[k] = total;
  }
  Bags bags(env.h.options.number("bags", 160));
  for (auto& bag : bags)
    for (int i = 0; i < 40; i++) {
      const double u = env.h.rng.uniform() * total;
      const uint64_t rank = std::min<uint64_t>(std::lower_bound(cdf.begin(), cdf.end(), u) - cdf.begin(), rows - 1);
      bag.push_back((rank * 0x9E3779B1ull + 12345) % rows);
    }

  env.clear_counters();
  start_rob_beats(env.h);
  submit(env, spec_for(table, bags));
  run_and_check(env);
  expect_both_ports(env);

  // beats released to unpack over the cycles from the port's first row request to its last release
  if (rob_beats.size() != 2) fail(format("%zu reorder buffers reported released beats, expected 2", rob_beats.size()));
  double fraction[2] = {};
  int port = 0;
  for (const auto& [path, beats] : rob_beats) {
    if (!beats.requested || beats.released == 0) fail(format("%s released no beat", path.c_str()));
    fraction[port] = double(beats.released) / double(beats.last_release - beats.first_request + 1);
    printf("perf_fp16_d128_cache: port %d released %llu beats in %llu cycles (%s)\n", port,
           (unsigned long long)beats.released, (unsigned long long)(beats.last_release - beats.first_request + 1),
           path.c_str());
    port++;
  }
  const Counts counts = read_counts(env);
  printf("perf_fp16_d128_cache: released beats port 0 %.1f%% port 1 %.1f%%, %s of %zu rows\n", 100 * fraction[0],
         100 * fraction[1], counts.text().c_str(), bags.size() * 40);
  printf("perf_fp16_d128_cache: R beats %llu and %llu, R held %llu and %llu cycles\n",
         (unsigned long long)env.h.row[0].data_cycles, (unsigned long long)env.h.row[1].data_cycles,
         (unsigned long long)env.h.row[0].held_cycles, (unsigned long long)env.h.row[1].held_cycles);
  env.check_count_bytes("perf_fp16_d128_cache");
  if (fraction[0] < target || fraction[1] < target)
    fail(format("perf_fp16_d128_cache: released-beat fraction below %.0f%%", 100 * target));
}

// clock gating

uint32_t unit_enables(Env& env, uint64_t* start_cycle = nullptr) {
  const ApbResult result = env.h.apb_read(reg::kPowerStatus);
  if (result.error) fail("APB read of POWER_STATUS completed with pslverr");
  if (start_cycle) *start_cycle = result.start_cycle;
  return result.data & kUnitEnables;
}

// tables of every format, cacheable and small enough that rows repeat
std::vector<Table> mixed_tables(Env& env) {
  std::vector<Table> tables;
  tables.push_back(env.create_table(320, 300, 64, mk::kFp32, 0, Values::kSmall, true));
  tables.push_back(env.create_table(321, 300, 128, mk::kFp16, 0, Values::kSmall, true));
  tables.push_back(env.create_table(322, 200, 200, mk::kBf16, 0, Values::kSmall, true));
  tables.push_back(env.create_table(323, 400, 96, mk::kInt8, 0, Values::kSmall, true));
  tables.push_back(env.create_table(324, 400, 40, mk::kInt4, 0, Values::kSmall, true));
  return tables;
}

void post_mixed_jobs(Env& env, const std::vector<Table>& tables, uint32_t count) {
  for (uint32_t job = 0; job < count; job++) {
    const Table& table = tables[env.h.rng.range(0, tables.size() - 1)];
    JobSpec spec = spec_for(table, env.random_bags(static_cast<uint32_t>(env.h.rng.range(20, 40)), 0, 20, table.rows()),
                            job % 4, static_cast<uint32_t>(env.h.rng.range(0, 2)));
    spec.index64 = env.h.rng.chance(30);
    env.post(env.build_job(spec));
  }
  env.ring();
}

// samples POWER_STATUS by back-to-back APB reads until the posted jobs have their completion
// responses, returning the union of the unit enables seen
uint32_t sample_until_done(Env& env, const ControlWrites& writes, uint32_t jobs, uint32_t required, const char* what) {
  uint32_t seen = 0;
  const uint64_t begin = env.h.cycle;
  while (writes.record_acks.size() < jobs) {
    const uint32_t enables = unit_enables(env);
    seen |= enables;
    if ((enables & required) != required)
      fail(format("%s: POWER_STATUS unit enables 0x%02x in cycle %llu, expected 0x%02x set", what, enables >> 8,
                  (unsigned long long)env.h.cycle, required >> 8));
    if (env.h.cycle - begin > 2000000) fail(format("%s: jobs not complete", what));
  }
  return seen;
}

// every unit enable must read 0 in a read that starts once the hold has passed since the last work
void expect_units_stop(Env& env, uint64_t last_work, const char* what) {
  const uint64_t deadline = last_work + kGatingHold + kGatingMargin;
  uint64_t fell = UINT64_MAX;
  uint32_t last = 0;
  for (int reads = 0; env.h.cycle < deadline + 100 || reads < 8; reads++) {
    uint64_t start_cycle = 0;
    last = unit_enables(env, &start_cycle);
    if (last == 0 && fell == UINT64_MAX) fell = start_cycle;
    if (last != 0) fell = UINT64_MAX;
    if (last != 0 && start_cycle >= deadline)
      fail(format("%s: POWER_STATUS unit enables 0x%02x in a read starting %llu cycles after the last work, "
                  "expected 0 from %llu cycles", what, last >> 8, (unsigned long long)(start_cycle - last_work),
                  (unsigned long long)(kGatingHold + kGatingMargin)));
  }
  printf("clock gating: %s, every unit enable read 0 from %llu cycles after the last work\n", what,
         (unsigned long long)(fell - last_work));
}

void test_clock_gating_off(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  env.boot();
  env.write(reg::kPowerControl, 0);
  if (env.read(reg::kPowerControl) != 0) fail("POWER_CONTROL does not read 0 after a write of 0");
  env.configure(8, 8, true);
  const std::vector<Table> tables = mixed_tables(env);

  // every unit enable stays set idle, through the jobs and idle again
  for (int i = 0; i < 30; i++)
    if (unit_enables(env) != kUnitEnables) fail("idle with CLOCK_GATING clear: a unit enable reads 0");
  ControlWrites writes(env);
  const uint32_t jobs = static_cast<uint32_t>(env.h.options.number("jobs", 8));
  post_mixed_jobs(env, tables, jobs);
  sample_until_done(env, writes, jobs, kUnitEnables, "jobs with CLOCK_GATING clear");
  run_and_check(env);
  expect_both_ports(env);
  const uint64_t done = env.h.cycle;
  while (env.h.cycle < done + 300)
    if (unit_enables(env) != kUnitEnables) fail("idle after jobs with CLOCK_GATING clear: a unit enable reads 0");
  const Counts counts = read_counts(env);
  if (counts.hits == 0) fail("clock_gating_off: no cache hit, so the cache was not exercised");
  printf("clock_gating_off: %u jobs, every unit enable set in every read, %s\n", jobs, counts.text().c_str());

  // gating on again
  const ApbResult write = env.h.apb_write(reg::kPowerControl, 1);
  if (write.error) fail("POWER_CONTROL write of 1 completed with pslverr");
  expect_units_stop(env, write.end_cycle, "CLOCK_GATING set again while idle");
}

void test_clock_gating_idle(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  env.boot();
  if (env.read(reg::kPowerControl) != 1) fail("POWER_CONTROL does not read its reset value 1");
  env.configure(8, 8, true);
  expect_units_stop(env, env.h.cycle, "after configuration");

  // table writes reach the register block only
  const std::vector<Table> tables = mixed_tables(env);
  for (int i = 0; i < 8; i++)
    if (const uint32_t enables = unit_enables(env))
      fail(format("unit enables 0x%02x after table descriptor writes while idle", enables >> 8));

  ControlWrites writes(env);
  const uint32_t jobs = static_cast<uint32_t>(env.h.options.number("jobs", 3));
  for (uint32_t round = 0; round < 3; round++) {
    const uint32_t done = static_cast<uint32_t>(writes.record_acks.size()) + jobs;
    post_mixed_jobs(env, tables, jobs);
    const uint32_t seen = sample_until_done(env, writes, done, 0, "jobs with CLOCK_GATING set");
    if (seen != kUnitEnables)
      fail(format("round %u: unit enables seen during the jobs 0x%02x, expected every unit (0x3f)", round,
                  seen >> 8));
    expect_units_stop(env, writes.record_acks.back(), format("after round %u", round).c_str());
  }
  run_and_check(env);
  expect_both_ports(env);
}

TestRegistration perf_empty_bags("perf_empty_bags", test_perf_empty_bags);
TestRegistration perf_empty_bags_mixed("perf_empty_bags_mixed", test_perf_empty_bags_mixed);
TestRegistration perf_single_beat_outputs("perf_single_beat_outputs", test_perf_single_beat_outputs);
TestRegistration long_miss_rows("long_miss_rows", test_long_miss_rows);
TestRegistration perf_fp16_d128_cache("perf_fp16_d128_cache", test_perf_fp16_d128_cache);
TestRegistration clock_gating_off("clock_gating_off", test_clock_gating_off);
TestRegistration clock_gating_idle("clock_gating_idle", test_clock_gating_idle);

}  // namespace

}  // namespace tb
