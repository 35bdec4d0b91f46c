#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <string>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

void write_row_words(Env& env, const Table& table, uint64_t row, const std::vector<uint32_t>& words) {
  for (size_t i = 0; i < words.size(); i++) env.h.memory.write32(row_address(table, row) + 4 * i, words[i]);
}

void write_row_halves(Env& env, const Table& table, uint64_t row, const std::vector<uint16_t>& halves) {
  for (size_t i = 0; i < halves.size(); i++) {
    const uint8_t bytes[2] = {static_cast<uint8_t>(halves[i]), static_cast<uint8_t>(halves[i] >> 8)};
    env.h.memory.write(row_address(table, row) + 2 * i, bytes, 2);
  }
}

// posts a job whose weights are taken in turn from the list, position by position
uint32_t post_weighted(Env& env, const JobSpec& spec, const std::vector<uint32_t>& weights) {
  mk::JobDescriptor d = env.build_job(spec);
  uint64_t position = spec.first_position;
  for (const auto& bag : spec.bags)
    for (size_t i = 0; i < bag.size(); i++, position++)
      env.h.memory.write32(d.weight_base + 4 * position, weights[position % weights.size()]);
  return env.post(d);
}

void expect_outputs(Env& env, uint32_t seq) {
  for (const mk::BagOutput& out : env.prediction(seq).outputs) {
    std::vector<uint8_t> seen(out.bytes.size());
    env.h.memory.read(out.address, seen.data(), seen.size());
    if (seen != out.bytes)
      fail(format("job %u: output at 0x%llx differs from the model", seq, (unsigned long long)out.address));
  }
}

// same row again while its fill is pending

void test_repeat_pending_fill(Env& env) {
  // 70 other rows between the repeats push the row out of the window, so each repeat looks up its pending line
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  const Table table = env.create_table(150, 400, 32, mk::kFp32, 128, Values::kSmall, true);
  const uint64_t row = 7;
  delay_rows(env, table, row, 1, 3000);
  env.clear_counters();
  RowTraffic traffic(env);

  std::vector<uint64_t> bag = {row};
  for (uint64_t other = 100; other < 170; other++) bag.push_back(other);
  bag.push_back(row);
  for (uint64_t other = 200; other < 270; other++) bag.push_back(other);
  bag.push_back(row);
  submit(env, spec_for(table, {bag}, mk::kWeightedSum));
  submit(env, spec_for(table, {{row, 300, row}, {301, row}}, mk::kMax));
  run_and_check(env);
  env.check_count_bytes("repeats of a row with a pending fill");
  const uint32_t reads = traffic.reads_of(row_lines(table, row).first);
  printf("row %llu read %u times, %s\n", (unsigned long long)row, reads, read_counts(env).text().c_str());
  if (reads < 2) fail("every repeat of the row was served without a read (scenario not reached)");
  clear_delays(env);

  // the first read filled the line, and the repeats left nothing pending
  env.h.run(200);
  env.clear_counters();
  RowTraffic again(env);
  std::vector<uint64_t> rows = {row};
  for (uint64_t other = 100; other < 170; other += 3) rows.push_back(other);
  submit(env, spec_for(table, split_bags(rows, 6)));
  run_and_check(env);
  expect_all_hits(env, again, rows.size(), "rows read again after the repeats");
}

// abort with every reorder-buffer entry of a port waiting at the pins

void test_abort_256_inflight(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "lat264")));
  start(env);
  const Table table = env.create_table(151, 4096, 16, mk::kFp32, 64, Values::kHashed);
  const Table other = env.create_table(152, 64, 16, mk::kFp32);
  delay_rows(env, table, 0, table.rows(), 6000);
  const uint32_t victim = submit(env, spec_for(table, split_bags(permutation(env, 0, 1600), 40)));

  auto most = [&] { return std::max(env.h.row[0].outstanding(), env.h.row[1].outstanding()); };
  const uint64_t begin = env.h.cycle;
  env.h.run_until([&] { return most() >= 256 || env.h.cycle - begin > 4000; }, 10000, "row reads in flight");
  env.h.run(20);
  env.h.apb_wait_idle();
  const size_t at_write[2] = {env.h.row[0].outstanding(), env.h.row[1].outstanding()};
  const uint64_t beats_before = env.row_beats_returned();
  printf("abort written with %zu and %zu row reads in flight\n", at_write[0], at_write[1]);
  if (std::max(at_write[0], at_write[1]) != 256)
    fail(format("no port reached 256 row reads in flight (%zu and %zu)", at_write[0], at_write[1]));

  bool abort_written = false;
  uint64_t taken = 0;
  uint64_t late_reads[2] = {0, 0};
  for (int port = 0; port < 2; port++)
    env.h.row[port].on_request = [&, port](const ReadBurst& burst, uint64_t cycle) {
      if (abort_written && cycle > taken + 2 && burst.address >= table.base() &&
          burst.address < table.base() + table.region_bytes) {
        if (!late_reads[0] && !late_reads[1])
          printf("first late read: row %llu on port %d in cycle %llu, %llu cycles after the abort was taken\n",
                 (unsigned long long)((burst.address - table.base()) / table.pitch()), port,
                 (unsigned long long)cycle, (unsigned long long)(cycle - taken));
        late_reads[port]++;
      }
    };
  const AbortResult result = env.abort_job(victim);
  taken = result.cycle;
  abort_written = true;
  if (result.outcome != reg::kAbortTaken) fail(format("abort with 256 reads in flight: outcome %u", result.outcome));
  if (env.row_beats_returned() != beats_before) fail("a row read returned while the abort was written");
  for (int port = 0; port < 2; port++)
    if (at_write[port] == 256 && env.h.row[port].outstanding() != 256)
      fail(format("port %d: reads in flight went from 256 to %zu across the abort write", port,
                  env.h.row[port].outstanding()));

  const uint32_t after = submit(env, spec_for(other, env.random_bags(10, 1, 6, other.rows())));
  env.h.run_until([&] { return env.record_count() > victim; }, 200000, "the aborted job's record");
  const size_t left = outstanding_rows(env, table, 0, table.rows());
  if (left) fail(format("aborted job completed with %zu of its row reads outstanding", left));
  run_and_check(env);
  for (auto& port : env.h.row) port.on_request = nullptr;
  clear_delays(env);
  if (late_reads[0] || late_reads[1])
    fail(format("row reads of the aborted job issued after the abort was taken: %llu on port 0, %llu on port 1",
                (unsigned long long)late_reads[0], (unsigned long long)late_reads[1]));
  expect_status(env, victim, mk::kStatusAborted);
  expect_status(env, after, mk::kStatusOk);
}

// NaN, infinities and subnormals placed in every operand

const uint32_t kF32Set[] = {0x7FC00000, 0x7F800001, 0xFFC12345, 0x7F800000, 0xFF800000, 0x00000001,
                            0x80000003, 0x007FFFFF, 0x00400000, 0x80000000, 0x00000000, 0x3F800000,
                            0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000};
const uint16_t kF16Set[] = {0x7E00, 0x7C01, 0xFE00, 0x7C00, 0xFC00, 0x0001, 0x8001, 0x03FF,
                            0x8000, 0x0000, 0x3C00, 0xBC00, 0x7BFF, 0xFBFF, 0x0400, 0x0200};
const uint16_t kBf16Set[] = {0x7FC0, 0x7F81, 0xFFC0, 0x7F80, 0xFF80, 0x0001, 0x8001, 0x007F,
                             0x8000, 0x0000, 0x3F80, 0xBF80, 0x7F7F, 0xFF7F, 0x0080, 0x0040};
const std::vector<uint32_t> kWeightSet = {0x7FC00000, 0xFF800001, 0x7F800000, 0xFF800000, 0x00000001, 0x80000001,
                                          0x80000000, 0x00000000, 0x7F7FFFFF, 0x3F800000, 0x00800000, 0x4B800000};

// rows 0 and 1 hold the special set in two orders, rows 2 to 11 are uniform rows of one kind each
void fill_float_specials(Env& env, const Table& table) {
  const uint32_t dim = table.dim();
  if (table.format() == mk::kFp32) {
    const std::vector<uint32_t> uniform = {0x7F800000, 0xFF800000, 0x80000000, 0x00000000, 0x7F7FFFFF,
                                           0x7FC00000, 0x477FF000, 0x35000000, 0x00000005, 0x80000001};
    for (uint64_t row = 0; row < 2; row++) {
      std::vector<uint32_t> words(dim);
      for (uint32_t e = 0; e < dim; e++) words[e] = kF32Set[(e + 5 * row) % 16];
      write_row_words(env, table, row, words);
    }
    for (size_t k = 0; k < uniform.size(); k++) {
      std::vector<uint32_t> words(dim);
      for (uint32_t e = 0; e < dim; e++) words[e] = uniform[k] + (k >= 6 && k != 7 ? e : 0);
      write_row_words(env, table, 2 + k, words);
    }
    return;
  }
  const uint16_t* set = table.format() == mk::kFp16 ? kF16Set : kBf16Set;
  const bool half = table.format() == mk::kFp16;
  const std::vector<uint16_t> uniform = {set[3], set[4], 0x8000, 0x0000, set[12], set[0],
                                         static_cast<uint16_t>(half ? 0x7BF0 : 0x7F70), 0x0001, 0x0003, 0x8001};
  for (uint64_t row = 0; row < 2; row++) {
    std::vector<uint16_t> halves(dim);
    for (uint32_t e = 0; e < dim; e++) halves[e] = set[(e + 5 * row) % 16];
    write_row_halves(env, table, row, halves);
  }
  for (size_t k = 0; k < uniform.size(); k++) {
    std::vector<uint16_t> halves(dim);
    for (uint32_t e = 0; e < dim; e++) halves[e] = static_cast<uint16_t>(uniform[k] + (k >= 6 ? e : 0));
    write_row_halves(env, table, 2 + k, halves);
  }
}

// each row of a quantized table gets one scale and bias pair, codes 0 to 15 in every row
void fill_quantized_specials(Env& env, const Table& table) {
  const uint32_t dim = table.dim();
  const bool int8 = table.format() == mk::kInt8;
  const std::vector<std::pair<uint32_t, uint32_t>> int8_pairs = {
      {0x7FC00000, 0x3F800000}, {0x7F800000, 0x00000000}, {0xFF800000, 0x00000000}, {0x7F800000, 0xFF800000},
      {0x00000001, 0x00000000}, {0x00000001, 0x80000003}, {0x3F800000, 0x7FC00000}, {0x3F800000, 0x7F800000},
      {0x3F800000, 0xFF800000}, {0x3F000000, 0x007FFFFF}, {0x80000000, 0x80000000}, {0x7F7FFFFF, 0x7F7FFFFF},
      {0x0DA24260, 0x00000000}, {0x00800000, 0x80800000}};
  const std::vector<std::pair<uint32_t, uint32_t>> int4_pairs = {
      {0x7E00, 0x3C00}, {0x7C00, 0x0000}, {0xFC00, 0x0000}, {0x7C00, 0xFC00}, {0x0001, 0x0000},
      {0x0001, 0x8001}, {0x3C00, 0x7E00}, {0x3C00, 0x7C00}, {0x3C00, 0xFC00}, {0x3800, 0x03FF},
      {0x8000, 0x8000}, {0x7BFF, 0x7BFF}, {0x0200, 0x0000}, {0x0400, 0x8400}};
  const auto& pairs = int8 ? int8_pairs : int4_pairs;
  for (size_t k = 0; k < pairs.size(); k++) {
    const uint64_t address = row_address(table, k);
    if (int8) {
      for (uint32_t e = 0; e < dim; e++) {
        const uint8_t code = static_cast<uint8_t>(e % 16 == 15 ? 255 : e % 16);
        env.h.memory.write(address + e, &code, 1);
      }
      env.h.memory.write32(address + dim, pairs[k].first);
      env.h.memory.write32(address + dim + 4, pairs[k].second);
    } else {
      for (uint32_t byte = 0; byte < (dim + 1) / 2; byte++) {
        const uint8_t codes = static_cast<uint8_t>((2 * byte) % 16 | (((2 * byte + 1) % 16) << 4));
        env.h.memory.write(address + byte, &codes, 1);
      }
      const uint32_t tail = (dim + 1) / 2;
      const uint8_t words[4] = {static_cast<uint8_t>(pairs[k].first), static_cast<uint8_t>(pairs[k].first >> 8),
                                static_cast<uint8_t>(pairs[k].second), static_cast<uint8_t>(pairs[k].second >> 8)};
      env.h.memory.write(address + tail, words, 4);
    }
  }
}

void test_specials_directed(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  std::vector<Table> floats;
  uint32_t index = 160;
  for (uint32_t format : {mk::kFp32, mk::kFp16, mk::kBf16}) {
    floats.push_back(env.create_table(index++, 16, 16, format));
    fill_float_specials(env, floats.back());
  }
  std::vector<Table> quantized;
  for (uint32_t format : {mk::kInt8, mk::kInt4}) {
    quantized.push_back(env.create_table(index++, 16, 16, format));
    fill_quantized_specials(env, quantized.back());
  }

  // pairs that meet the specials: opposite infinities, zeros of both signs, NaN against infinities, subnormal sums
  const Bags float_bags = {{0},    {1},    {2},    {3},       {4},    {5},    {6},    {7},     {8},
                           {9},    {10},   {11},   {4, 5},    {5, 4}, {2, 3}, {3, 2}, {3, 4},  {4, 3},
                           {7, 0}, {0, 7}, {2, 7}, {6, 6},    {8, 8}, {9, 9}, {10, 11}, {11, 10}, {0, 1},
                           {1, 9}, {3, 3, 4}, {5, 11, 4}, {12}, {}};
  Bags quantized_bags;
  for (uint64_t row = 0; row < 14; row++) quantized_bags.push_back({row});
  const Bags pairs = {{0, 1}, {1, 2}, {2, 1}, {4, 5}, {5, 4}, {10, 4}, {11, 11}, {12, 12}, {13, 10}, {3, 6}};
  quantized_bags.insert(quantized_bags.end(), pairs.begin(), pairs.end());

  auto run_table = [&](const Table& table, const Bags& bags) {
    for (uint32_t pooling = 0; pooling < 4; pooling++)
      for (uint32_t output_format = 0; output_format < 3; output_format++) {
        const JobSpec spec = spec_for(table, bags, pooling, output_format);
        if (pooling == mk::kWeightedSum) post_weighted(env, spec, {0x3F800000, 0xC0000000});
        else env.post(env.build_job(spec));
      }
    env.ring();
  };
  for (const Table& table : floats) run_table(table, float_bags);
  for (const Table& table : quantized) run_table(table, quantized_bags);
  run_and_check(env);

  // every special weight against a normal row, a zero row, a subnormal row, an infinite row and a NaN row
  for (const Table& table : floats) {
    for (uint64_t row : {0ull, 5ull, 9ull, 10ull, 2ull, 7ull}) {
      const Bags singles(kWeightSet.size(), std::vector<uint64_t>{row});
      for (uint32_t output_format = 0; output_format < 3; output_format++)
        post_weighted(env, spec_for(table, singles, mk::kWeightedSum, output_format), kWeightSet);
    }
    post_weighted(env, spec_for(table, {{0, 1, 0, 1}, {9, 9, 9}, {5, 4, 5}}, mk::kWeightedSum), kWeightSet);
  }
  for (const Table& table : quantized) {
    const Bags singles = {{13}, {13}, {13}, {13}, {13}, {13}, {13}, {13}, {13}, {13}, {13}, {13}};
    post_weighted(env, spec_for(table, singles, mk::kWeightedSum), kWeightSet);
    post_weighted(env, spec_for(table, {{4, 5, 9}, {10, 12}, {13, 13, 13}}, mk::kWeightedSum, mk::kOutBf16),
                  kWeightSet);
  }
  env.ring();
  run_and_check(env);
}

// followers of a leader whose read fails

void followers_of_failed_leader(Env& env, uint32_t index, bool cacheable) {
  const Table table = env.create_table(index, 300, 64, mk::kFp16, 0, Values::kSmall, cacheable);
  add_read_error(env, row_address(table, 10) + 8, 2, 4);
  add_read_error(env, row_address(table, 20) + 64 + 8, 3, 4);
  delay_rows(env, table, 10, 1, 2000);
  delay_rows(env, table, 20, 1, 2000);
  env.clear_counters();
  RowTraffic traffic(env);

  JobSpec zero = spec_for(table, {{10, 1, 10, 2, 10}, {20, 3, 20}, {4, 10, 20}}, mk::kMean);
  JobSpec abort = spec_for(table, {{5, 10, 10}, {6}});
  abort.abort_rule = true;
  JobSpec other = spec_for(table, {{20, 10, 7}, {8}}, mk::kWeightedSum, mk::kOutBf16);
  const uint32_t first = env.post(env.build_job(zero));
  env.post(env.build_job(abort));
  env.post(env.build_job(other));
  env.ring();
  run_and_check(env);
  expect_status(env, first, mk::kStatusOkFlagged);
  expect_status(env, first + 1, mk::kStatusReadError);
  expect_status(env, first + 2, mk::kStatusOkFlagged);
  env.check_count_bytes("followers of failed leaders");

  const uint32_t reads = traffic.reads_of(row_lines(table, 10).first);
  const uint64_t coalesced = env.read_counter(reg::kCountCoalesced);
  printf("failed leaders: row 10 read %u times for 7 uses, %llu rows coalesced\n", reads,
         (unsigned long long)coalesced);
  if (reads >= 7 || coalesced == 0) fail("no row followed a failing leader (scenario not reached)");
  clear_delays(env);
  env.h.errors.clear();
  env.model.clear_errors();
}

void test_follower_failed_leader(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  followers_of_failed_leader(env, 153, false);
  followers_of_failed_leader(env, 154, true);
}

// hits and fills meeting on one way and bank

// rows of 64 bytes every 256 bytes from a 16 KB aligned base, so that each row is one line of tag and data
// bank 0. Rows 0 to 47 are hot, and the rows from row 64 on with row % 64 of 48 or more fall in the other 16
// sets of the bank.
void one_bank_traffic(Env& env, uint32_t index, uint32_t jobs, uint32_t bags, uint32_t hot_per_bag,
                      uint32_t cold_per_bag, const char* latency) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", latency)));
  start(env, true);
  set_ways(env, 0x01);
  const uint64_t rows = 64 * 64;
  const Table table = env.create_table(index, rows, 16, mk::kFp32, 256, Values::kSmall, true, 0, 16384);
  submit(env, spec_for(table, split_bags(permutation(env, 0, 48), 8)));
  run_and_check(env);
  env.h.run(200);

  std::vector<uint64_t> cold;
  for (uint64_t block = 1; block + 1 < rows / 64; block++)
    for (uint64_t row = 48; row < 64; row++) cold.push_back(64 * block + row);
  for (uint64_t i = cold.size() - 1; i > 0; i--) std::swap(cold[i], cold[env.h.rng.range(0, i)]);
  if (uint64_t(jobs) * bags * cold_per_bag > cold.size()) fail("not enough cold rows for the case");

  env.clear_counters();
  RowTraffic traffic(env);
  uint64_t hot_uses = 0;
  size_t next_cold = 0;
  for (uint32_t job = 0; job < jobs; job++) {
    Bags job_bags(bags);
    for (auto& bag : job_bags) {
      for (uint32_t i = 0; i < hot_per_bag; i++) bag.push_back(env.h.rng.range(0, 47));
      for (uint32_t i = 0; i < cold_per_bag; i++)
        bag.insert(bag.begin() + env.h.rng.range(0, bag.size()), cold[next_cold++]);
      hot_uses += hot_per_bag;
    }
    env.post(env.build_job(spec_for(table, job_bags, job % 2 ? mk::kWeightedSum : mk::kSum)));
  }
  env.ring();
  run_and_check(env);
  expect_both_ports(env);
  env.check_count_bytes("hits and fills on one bank");
  const Counts counts = read_counts(env);
  printf("one bank: %llu hot uses, %s, R held %llu and %llu cycles, longest %llu and %llu\n",
         (unsigned long long)hot_uses, counts.text().c_str(), (unsigned long long)env.h.row[0].held_cycles,
         (unsigned long long)env.h.row[1].held_cycles, (unsigned long long)env.h.row[0].longest_hold,
         (unsigned long long)env.h.row[1].longest_hold);
  if (counts.hits + counts.coalesced != hot_uses || counts.hits == 0)
    fail(format("%s, expected hits and coalesced rows to add up to the %llu uses of hot rows", counts.text().c_str(),
                (unsigned long long)hot_uses));
  for (uint64_t row = 0; row < 48; row++)
    if (traffic.row_read(table, row)) fail(format("hot row %llu read from memory", (unsigned long long)row));
  for (size_t i = 0; i < next_cold; i++)
    if (!traffic.row_read(table, cold[i])) fail(format("cold row %llu not read", (unsigned long long)cold[i]));

  // one new row in each of the 16 sets fills and then hits, so no line was left pending
  env.h.run(200);
  std::vector<uint64_t> fresh;
  for (uint64_t row = 48; row < 64; row++) fresh.push_back(rows - 64 + row);
  submit(env, spec_for(table, split_bags(fresh, 4)));
  run_and_check(env);
  env.h.run(200);
  env.clear_counters();
  RowTraffic again(env);
  submit(env, spec_for(table, split_bags(fresh, 4), mk::kMax));
  run_and_check(env);
  expect_all_hits(env, again, fresh.size(), "rows filled after the traffic on one bank");
}

void test_hit_fill_one_bank(Env& env) { one_bank_traffic(env, 155, 3, 48, 7, 1, "fast"); }

// hits on way 0 of bank 0 from both ports meet the fills of four-line rows whose first line is in that bank,
// so that a blocked fill holds the three behind it in the port's fill queue and rready drops
void test_fill_starvation(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, true);
  set_ways(env, 0x01);
  const Table hot = env.create_table(156, 48, 16, mk::kFp32, 256, Values::kSmall, true, 0, 16384);
  const Table wide = env.create_table(157, 640, 64, mk::kFp32, 16384, Values::kSmall, true, 12288, 16384);
  submit(env, spec_for(hot, split_bags(permutation(env, 0, 48), 8)));
  run_and_check(env);
  env.h.run(200);

  // every row of wide falls in sets 192 to 195, and the last row is kept for the end
  const std::vector<uint64_t> cold = permutation(env, 0, 639);
  const uint32_t pairs = static_cast<uint32_t>(env.h.options.number("jobs", 3));
  if (pairs * 96 > cold.size()) fail("not enough cold rows for the case");
  env.clear_counters();
  RowTraffic traffic(env);
  uint64_t hot_uses = 0;
  for (uint32_t pair = 0; pair < pairs; pair++) {
    Bags hot_bags(24);
    for (auto& bag : hot_bags)
      for (int i = 0; i < 24; i++) bag.push_back(env.h.rng.range(0, 47));
    hot_uses += 24 * 24;
    env.post(env.build_job(spec_for(hot, hot_bags, pair % 2 ? mk::kWeightedSum : mk::kSum)));
    const std::vector<uint64_t> rows(cold.begin() + 96 * pair, cold.begin() + 96 * (pair + 1));
    env.post(env.build_job(spec_for(wide, split_bags(rows, 4), mk::kMax)));
  }
  env.ring();
  run_and_check(env);
  expect_both_ports(env);
  env.check_count_bytes("fills behind hits on one bank");
  const Counts counts = read_counts(env);
  printf("fill starvation: %llu hot uses, %s, R held %llu and %llu cycles, longest %llu and %llu\n",
         (unsigned long long)hot_uses, counts.text().c_str(), (unsigned long long)env.h.row[0].held_cycles,
         (unsigned long long)env.h.row[1].held_cycles, (unsigned long long)env.h.row[0].longest_hold,
         (unsigned long long)env.h.row[1].longest_hold);
  if (counts.hits + counts.coalesced != hot_uses || counts.hits == 0)
    fail(format("%s, expected hits and coalesced rows to add up to the %llu uses of hot rows", counts.text().c_str(),
                (unsigned long long)hot_uses));
  for (uint64_t row = 0; row < 48; row++)
    if (traffic.row_read(hot, row)) fail(format("hot row %llu read from memory", (unsigned long long)row));

  // a new row fills the four sets and then hits, so no line was left pending
  env.h.run(200);
  submit(env, spec_for(wide, {{639}}));
  run_and_check(env);
  env.h.run(200);
  env.clear_counters();
  RowTraffic again(env);
  submit(env, spec_for(wide, {{639}}, mk::kWeightedSum));
  run_and_check(env);
  expect_all_hits(env, again, 1, "a row filled after the fills that waited behind hits");
}

// a way turned off while a fill into it is pending

void way_off_with_pending_fills(Env& env, uint32_t index, uint32_t off_mask) {
  set_ways(env, 0x01);
  const Table table = env.create_table(index, 256, 16, mk::kFp32, 64, Values::kSmall, true);
  delay_rows(env, table, 0, 8, 3000);
  RowTraffic traffic(env);
  submit(env, spec_for(table, {{0, 20, 1, 21}, {2, 3, 22}, {4, 5, 6, 7, 23}}, mk::kMean));
  env.h.run_until([&] {
    for (uint64_t row = 0; row < 8; row++)
      if (!traffic.row_read(table, row)) return false;
    return true;
  }, 20000, "the late rows to be requested");
  env.h.run(50);

  // the late rows reserved way 0, so the change waits for their fills
  env.write(reg::kIrqStatus, reg::kIrqWayChange);
  env.write(reg::kCacheControl, (off_mask << 8) | 1u);
  uint32_t busy_reads = 0;
  while (outstanding_rows(env, table, 0, 8) > 0) {
    if (!(env.read(reg::kCacheStatus) & 1))
      fail(format("WAY_CHANGE_BUSY low with %zu reads of lines reserved in way 0 outstanding",
                  outstanding_rows(env, table, 0, 8)));
    busy_reads++;
    env.h.run(100);
  }
  wait_way_change(env);
  if (!(env.read(reg::kIrqStatus) & reg::kIrqWayChange)) fail("WAY_CHANGE not set after the way change");
  env.write(reg::kIrqStatus, reg::kIrqWayChange);
  printf("way 0 off with fills pending: busy in %u reads\n", busy_reads);
  run_and_check(env);
  clear_delays(env);

  // the lines of the way turned off are gone, and the rows fill again where ways are on
  env.h.run(200);
  env.clear_counters();
  const Bags bags = {{0, 1, 2, 3}, {4, 5, 6, 7}, {20, 21, 22, 23}};
  {
    RowTraffic again(env);
    submit(env, spec_for(table, bags));
    run_and_check(env);
    if (read_counts(env).hits) fail("hit on a line of a way turned off while its fill was pending");
    for (const auto& bag : bags)
      for (uint64_t row : bag)
        if (!again.row_read(table, row)) fail(format("row %llu not read again", (unsigned long long)row));
  }
  if (off_mask) {
    env.h.run(200);
    env.clear_counters();
    RowTraffic again(env);
    submit(env, spec_for(table, bags, mk::kMax));
    run_and_check(env);
    expect_all_hits(env, again, 12, "rows read again in the ways left on");
  }
}

void test_way_off_fill_pending(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  way_off_with_pending_fills(env, 157, 0x02);
  way_off_with_pending_fills(env, 158, 0x00);
  set_ways(env, 0xFF);
}

// a quiescence request meeting an apb access

void test_qchannel_apb_meet(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "fast")));
  start(env);
  const Table table = env.create_table(159, 100, 16, mk::kFp32);
  env.auto_consume = false;
  uint32_t accepted = 0;
  uint32_t denied = 0;
  for (int offset = -4; offset <= 8; offset++)
    for (int doorbell = 0; doorbell < 2; doorbell++) {
      env.wait_all();
      env.h.run(30);
      if (!env.h.qacceptn() || env.h.qdeny()) fail("the q-channel is not running before the request");
      if (doorbell) env.post(env.build_job(spec_for(table, {{1, 2}, {3}})));
      ApbResult result;
      bool done = false;
      auto access = [&] {
        if (doorbell) {
          env.ring_start();
        } else {
          env.h.apb_start(false, reg::kId, 0, 0xF, [&](const ApbResult& ended) {
            result = ended;
            done = true;
          });
        }
      };
      if (offset < 0) {
        access();
        env.h.run(-offset);
        env.h.set_qreqn(false);
      } else {
        env.h.set_qreqn(false);
        env.h.run(offset);
        access();
      }

      // no access completes while stopped, and one waiting keeps qactive high
      bool stopped_seen = false;
      const uint64_t begin = env.h.cycle;
      while (env.h.qacceptn() && !env.h.qdeny()) {
        const bool busy = env.h.apb_busy();
        env.h.step();
        if (busy && !env.h.apb_busy() && !env.h.qacceptn()) fail("APB access completed while stopped");
        if (env.h.cycle - begin > 2000) fail("quiescence request neither accepted nor denied");
      }
      if (!env.h.qacceptn()) {
        stopped_seen = true;
        accepted++;
        for (int i = 0; i < 20; i++) {
          const bool busy = env.h.apb_busy();
          env.h.step();
          if (busy && !env.h.apb_busy()) fail("APB access completed while stopped");
          if (busy && !env.h.qactive()) fail("qactive low with an APB access waiting while stopped");
        }
      } else {
        denied++;
      }
      env.h.release_quiescence();
      env.h.apb_wait_idle();
      if (!doorbell && (!done || result.error || result.data != reg::kIdValue))
        fail(format("ID read meeting the request returned 0x%08x pslverr %d", result.data, result.error));
      if (env.h.verbose)
        printf("offset %d %s: %s\n", offset, doorbell ? "doorbell" : "read", stopped_seen ? "accepted" : "denied");
    }
  printf("request meeting an access: %u accepted, %u denied\n", accepted, denied);

  // back-to-back reads keep psel high through the whole request
  int remaining = 60;
  std::function<void(const ApbResult&)> next = [&](const ApbResult& ended) {
    if (ended.error || ended.data != reg::kIdValue) fail(format("streamed ID read returned 0x%08x", ended.data));
    if (--remaining > 0) env.h.apb_start(false, reg::kId, 0, 0xF, next);
  };
  env.h.apb_wait_idle();
  env.h.run(30);
  env.h.apb_start(false, reg::kId, 0, 0xF, next);
  env.h.run(6);
  env.h.set_qreqn(false);
  const uint64_t begin = env.h.cycle;
  bool denied_in_stream = false;
  while (remaining > 0) {
    env.h.step();
    if (!env.h.qacceptn() && remaining > 0)
      fail(format("quiescence accepted %llu cycles into a stream of APB reads",
                  (unsigned long long)(env.h.cycle - begin)));
    denied_in_stream |= env.h.qdeny();
    if (env.h.cycle - begin > 5000) fail("streamed APB reads did not finish");
  }
  env.h.run_until([&] { return !env.h.qacceptn() || env.h.qdeny(); }, 2000, "a q-channel answer after the stream");
  printf("request during streamed reads: %s\n", denied_in_stream ? "denied during the stream" : "answered after it");
  env.h.release_quiescence();
  env.auto_consume = true;
  run_and_check(env);
}

// a table descriptor rewritten while a job names it

struct TablePair {
  Table current;
  mk::TableDescriptor old_words;
  mk::TableDescriptor new_words;
};

// the new descriptor differs in word 0 (base) and word 5 (format)
TablePair table_pair(Env& env, uint32_t index, uint32_t spare) {
  TablePair pair;
  pair.current = env.create_table(index, 64, 16, mk::kFp32, 64);
  const Table other = env.create_table(spare, 64, 16, mk::kFp16, 64);
  pair.old_words = pair.current.descriptor;
  pair.new_words = pair.old_words;
  pair.new_words.word[0] = other.descriptor.word[0];
  pair.new_words.word[5] = other.descriptor.word[5];
  if (other.descriptor.word[1] != pair.old_words.word[1]) fail("table regions differ in base bits [47:32]");
  return pair;
}

void rewrite_table(Env& env, const TablePair& pair) {
  env.write(reg::kTable + 32 * pair.current.index, pair.new_words.word[0]);
  env.write(reg::kTable + 32 * pair.current.index + 20, pair.new_words.word[5]);
  env.model.set_table(pair.current.index, pair.new_words);
}

void restore_table(Env& env, const TablePair& pair) { env.write_table(pair.current.index, pair.old_words); }

// every mix of old and new words, or the old words only
void allow_words(Env& env, uint32_t seq, const mk::JobDescriptor& d, const TablePair& pair, bool old_only) {
  std::vector<mk::JobPrediction> alternatives;
  for (uint32_t mix = 0; mix < (old_only ? 1u : 4u); mix++) {
    mk::TableDescriptor words = pair.old_words;
    if (mix & 1) words.word[0] = pair.new_words.word[0];
    if (mix & 2) words.word[5] = pair.new_words.word[5];
    env.model.set_table(pair.current.index, words);
    alternatives.push_back(env.model.predict(seq, d));
  }
  env.model.set_table(pair.current.index, pair.new_words);
  env.set_alternatives(seq, alternatives);
}

const char* words_used(Env& env, uint32_t seq, const mk::JobDescriptor& d, const TablePair& pair) {
  static const char* const names[] = {"old words", "new base", "new format", "new words"};
  for (uint32_t mix = 0; mix < 4; mix++) {
    mk::TableDescriptor words = pair.old_words;
    if (mix & 1) words.word[0] = pair.new_words.word[0];
    if (mix & 2) words.word[5] = pair.new_words.word[5];
    env.model.set_table(pair.current.index, words);
    const mk::JobPrediction p = env.model.predict(seq, d);
    bool same = true;
    for (const mk::BagOutput& out : p.outputs) {
      std::vector<uint8_t> seen(out.bytes.size());
      env.h.memory.read(out.address, seen.data(), seen.size());
      same &= seen == out.bytes;
    }
    if (same) return names[mix];
  }
  return "no mix";
}

void test_table_rewrite(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  const Table slow = env.create_table(170, 4096, 64, mk::kFp32);
  delay_rows(env, slow, 0, slow.rows(), 4000);

  // six slow jobs take the four slots and the two fetches beyond them, so the next job is posted and not fetched
  TablePair pair = table_pair(env, 171, 172);
  for (int i = 0; i < 6; i++) env.post(env.build_job(spec_for(slow, env.random_bags(4, 2, 4, slow.rows()))));
  const mk::JobDescriptor waiting = env.build_job(spec_for(pair.current, {{1, 2, 3}, {4}, {5, 6}}, mk::kSum));
  const uint32_t waiting_seq = env.post(waiting);
  env.ring();
  env.h.run_until([&] { return env.read(reg::kSqHead) >= 4; }, 50000, "descriptor fetches");
  env.h.run(300);
  const uint32_t head = env.read(reg::kSqHead);
  if (head > waiting_seq) fail(format("SQ_HEAD %u: the job behind four slow jobs was fetched", head));
  rewrite_table(env, pair);
  allow_words(env, waiting_seq, waiting, pair, false);
  run_and_check(env);
  printf("job posted and not fetched: %s\n", words_used(env, waiting_seq, waiting, pair));
  restore_table(env, pair);

  // a running job keeps the table it copied at its fetch
  RowTraffic traffic(env);
  delay_rows(env, pair.current, 0, 64, 3000);
  const mk::JobDescriptor running = env.build_job(spec_for(pair.current, {{1, 2}, {3, 4, 5}, {6}}, mk::kMax));
  const uint32_t running_seq = env.submit(running);
  env.h.run_until([&] { return traffic.row_read(pair.current, 1) || traffic.row_read(pair.current, 3); }, 20000,
                  "the running job's rows");
  env.h.run(50);
  rewrite_table(env, pair);
  allow_words(env, running_seq, running, pair, true);
  run_and_check(env);
  clear_delays(env);
  restore_table(env, pair);

  // rewrites swept across the fetch
  for (uint64_t delay = 0; delay < 40; delay += 3) {
    const mk::JobDescriptor d = env.build_job(spec_for(pair.current, {{7, 8}, {9}}, mk::kWeightedSum));
    const uint32_t seq = env.post(d);
    env.ring_start();
    env.h.run(delay);
    rewrite_table(env, pair);
    allow_words(env, seq, d, pair, false);
    run_and_check(env);
    if (env.h.verbose)
      printf("rewrite %llu cycles after the doorbell: %s\n", (unsigned long long)delay,
             words_used(env, seq, d, pair));
    restore_table(env, pair);
  }
}

// an error response on a completion record write

void test_completion_write_error(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  const Table table = env.create_table(173, 100, 32, mk::kFp32);
  for (int i = 0; i < 6; i++) env.post(env.build_job(spec_for(table, env.random_bags(6, 1, 6, table.rows()))));
  const uint64_t failing = env.cq_base() + 32 * 2;
  mk::ErrorRange range;
  range.base = failing;
  range.size = 32;
  range.on_read = false;
  range.on_write = true;
  env.h.errors.push_back(range);

  // no record write may start once the error response has come back
  uint64_t error_cycle = UINT64_MAX;
  uint32_t late_records = 0;
  auto forward_data = env.h.control_write.on_data;
  auto forward_response = env.h.control_write.on_response;
  env.h.control_write.on_data = [&](WriteBurst& burst) {
    if (burst.id == 0 && burst.valid_cycle > error_cycle) late_records++;
    forward_data(burst);
  };
  env.h.control_write.on_response = [&](const WriteBurst& burst, uint64_t cycle) {
    if (burst.id == 0 && burst.response != 0 && error_cycle == UINT64_MAX) error_cycle = cycle;
    forward_response(burst, cycle);
  };
  env.halted = true;
  env.auto_consume = false;
  env.ring();

  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 200000, "BUSY to fall");
  const uint32_t head = env.read(reg::kSqHead);
  env.h.run(2000);
  env.h.control_write.on_data = forward_data;
  env.h.control_write.on_response = forward_response;
  if (env.read(reg::kSqHead) != head) fail("descriptors fetched after the queue halted");
  if (late_records) fail(format("%u completion records written after the error response", late_records));
  if (env.failed_record_writes != 1 || env.record_count() < 2)
    fail(format("%zu records written and %zu failed, expected records 0 and 1 and the failing one",
                env.record_count(), env.failed_record_writes));

  // records issued before the error response came back may follow the failed one
  for (size_t k = 0; k < env.record_count(); k++) {
    const mk::CompletionRecord& record = env.record(k);
    const uint32_t expected_seq = k < 2 ? static_cast<uint32_t>(k) : static_cast<uint32_t>(k + 1);
    if (record.seq != expected_seq) fail(format("record %zu carries seq %u, expected %u", k, record.seq, expected_seq));
    const std::string problem = env.prediction(record.seq).check_record(record);
    if (!problem.empty()) fail(format("record of job %u: %s", record.seq, problem.c_str()));
    expect_outputs(env, record.seq);
  }
  const uint32_t cq_tail = env.read(reg::kCqTail);
  printf("CQ_TAIL %u after the failed write of record 2, %zu records written after it\n", cq_tail,
         env.record_count() - 2);
  if (cq_tail < 2 || cq_tail > env.record_count() + 1)
    fail(format("CQ_TAIL %u with %zu records written and one failed", cq_tail, env.record_count()));

  const uint32_t irq = env.read(reg::kIrqStatus);
  if (!(irq & reg::kIrqQueueHalt)) fail("QUEUE_HALT not set after a completion write error");
  if (irq & reg::kIrqJobError) fail("JOB_ERROR set with no error record written");
  if (!env.h.irq()) fail("irq low with QUEUE_HALT set and enabled");
  const LogContents log = env.drain_log();
  if (log.entries.size() != 1 || log.entries[0].code != mk::kLogQueueHalted ||
      log.entries[0].source != mk::kSourceJobEngine || log.entries[0].detail != failing)
    fail(format("error log after a completion write error: %zu entries, first %s, expected queue halted at 0x%llx",
                log.entries.size(), log.entries.empty() ? "none" : log.entries[0].text().c_str(),
                (unsigned long long)failing));

  env.h.errors.clear();
  env.disable_ring();
  env.write(reg::kIrqStatus, reg::kIrqAll);
  env.enable_ring();
  env.auto_consume = true;
  submit(env, spec_for(table, env.random_bags(6, 1, 6, table.rows())));
  run_and_check(env);
}

// a reset while a completion record is being written

void test_reset_completion_write(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  const Table table = env.create_table(174, 200, 64, mk::kFp32);
  bool record_data = false;
  auto forward = env.h.control_write.on_data;
  env.h.control_write.on_data = [&](WriteBurst& burst) {
    if (burst.id == 0) record_data = true;
    forward(burst);
  };

  uint32_t in_flight = 0;
  for (uint32_t round = 0; round < 8; round++) {
    for (int i = 0; i < 3; i++) env.post(env.build_job(spec_for(table, env.random_bags(8, 1, 8, table.rows()))));
    env.ring();

    // rounds alternate between the record's address and its data having gone out, then wait a few cycles
    record_data = false;
    if (round % 2 == 0)
      env.h.run_until([&] { return env.h.write_address().valid && env.h.write_address().id == 0; }, 100000,
                      "a completion write address");
    else
      env.h.run_until([&] { return record_data; }, 100000, "completion write data");
    env.h.run(round / 2);
    in_flight += (env.h.write_address().valid && env.h.write_address().id == 0) || env.h.control_write.outstanding();
    env.h.assert_reset();
    env.h.run(4);
    env.reset_bookkeeping();
    env.h.release_reset();
    env.h.start_running(3);

    // nothing from before the reset may come out
    const uint64_t reads[3] = {env.h.row[0].bursts_accepted, env.h.row[1].bursts_accepted,
                               env.h.control_read.bursts_accepted};
    for (int i = 0; i < 300; i++) {
      env.h.step();
      if (env.h.write_address().valid) fail("write address issued after a reset with no job posted");
    }
    if (env.h.row[0].bursts_accepted != reads[0] || env.h.row[1].bursts_accepted != reads[1] ||
        env.h.control_read.bursts_accepted != reads[2])
      fail("read issued after a reset with no job posted");
    const uint32_t status = env.read(reg::kStatus);
    if (status & (reg::kStatusBusy | reg::kStatusHalted)) fail(format("STATUS 0x%08x after a reset", status));

    env.configure();
    env.write_table(table.index, table.descriptor);
    submit(env, spec_for(table, env.random_bags(8, 1, 8, table.rows()), mk::kMean));
    run_and_check(env);
  }
  env.h.control_write.on_data = forward;
  printf("resets with a completion write in flight: %u of 8\n", in_flight);
  if (in_flight == 0) fail("no reset met a completion write in flight (scenario not reached)");
}

// output vectors of two jobs that overlap

void test_overlapping_outputs(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  const Table wide = env.create_table(175, 300, 40, mk::kFp32);
  const Table narrow = env.create_table(176, 300, 40, mk::kBf16);
  struct Case {
    int64_t shift;
    uint32_t stride_extra;
    bool same_shape;
  };
  const Case cases[] = {{0, 0, true}, {24, 4, false}, {-36, 20, false}, {64, 0, true}, {-4, 8, false}};
  uint64_t first_kept = 0;
  uint64_t second_kept = 0;
  for (const Case& c : cases) {
    JobSpec first = spec_for(wide, env.random_bags(30, 1, 8, wide.rows()));
    const mk::JobDescriptor d1 = env.build_job(first);
    JobSpec second = c.same_shape ? spec_for(wide, env.random_bags(30, 1, 8, wide.rows()), mk::kMean)
                                  : spec_for(narrow, env.random_bags(30, 1, 8, narrow.rows()), mk::kMax, mk::kOutFp16);
    mk::JobDescriptor d2 = env.build_job(second);
    d2.output_base = d1.output_base + c.shift;
    d2.output_stride = (c.same_shape ? d1.output_stride : 80) + c.stride_extra;
    const uint64_t second_end = d2.output_base + 29ull * d2.output_stride + (c.same_shape ? 160 : 80);
    if (second_end > d1.output_base + 30ull * d1.output_stride + 256 || c.shift < -200)
      fail("overlapping vectors run outside the space kept for them");

    const uint32_t seq = env.post(d1);
    env.overlapping_outputs = true;
    env.post(d2);
    env.overlapping_outputs = false;
    env.ring();
    run_and_check(env);
    expect_status(env, seq, mk::kStatusOk);
    expect_status(env, seq + 1, mk::kStatusOk);

    // which job's byte each shared byte kept
    std::map<uint64_t, uint8_t> first_bytes;
    for (const mk::BagOutput& out : env.prediction(seq).outputs)
      for (size_t i = 0; i < out.bytes.size(); i++) first_bytes[out.address + i] = out.bytes[i];
    for (const mk::BagOutput& out : env.prediction(seq + 1).outputs)
      for (size_t i = 0; i < out.bytes.size(); i++) {
        auto it = first_bytes.find(out.address + i);
        if (it == first_bytes.end() || it->second == out.bytes[i]) continue;
        uint8_t seen = 0;
        env.h.memory.read(out.address + i, &seen, 1);
        first_kept += seen == it->second;
        second_kept += seen == out.bytes[i];
      }
  }
  printf("shared bytes that differ: %llu hold the first job's byte, %llu the second's\n",
         (unsigned long long)first_kept, (unsigned long long)second_kept);
  if (first_kept + second_kept == 0) fail("no output byte was shared with a different value (scenario not reached)");
}

// rtl pooled results against float64

void test_pooling_float64(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  struct Job {
    uint32_t seq;
    const Table* table;
    JobSpec spec;
    mk::JobDescriptor descriptor;
  };
  std::vector<Table> tables;
  uint32_t index = 180;
  for (uint32_t format = 0; format < 5; format++)
    for (uint32_t dim : {8u, 33u, 100u}) {
      const bool specials = format <= mk::kBf16 && dim == 33;
      tables.push_back(env.create_table(index++, 40, dim, format, 0, specials ? Values::kSpecials : Values::kSmall));
    }
  std::vector<Job> jobs;
  for (const Table& table : tables)
    for (uint32_t pooling = 0; pooling < 4; pooling++)
      for (uint32_t output_format = 0; output_format < 3; output_format++) {
        Job job;
        job.table = &table;
        job.spec = spec_for(table, env.random_bags(5, 0, 24, table.rows(), 4), pooling, output_format);
        job.spec.weights = table.format() <= mk::kBf16 && env.h.rng.chance(30) ? Values::kSpecials : Values::kSmall;
        job.descriptor = env.build_job(job.spec);
        job.seq = env.post(job.descriptor);
        jobs.push_back(job);
      }
  env.ring();
  run_and_check(env);

  char path[] = "/tmp/mk_pooling_XXXXXX";
  const int handle = mkstemp(path);
  if (handle < 0) fail("cannot create the dump file");
  FILE* file = fdopen(handle, "w");
  if (!file) fail("cannot open the dump file");
  auto hex = [](const uint8_t* bytes, size_t size) {
    std::string text;
    for (size_t i = 0; i < size; i++) text += format("%02x", bytes[i]);
    return text;
  };
  size_t bags = 0;
  for (const Job& job : jobs) {
    const mk::JobPrediction& p = env.prediction(job.seq);
    const uint32_t status = env.record(job.seq).code();
    if (status != mk::kStatusOk && status != mk::kStatusOkFlagged) continue;
    const Table& table = *job.table;
    const uint32_t size = mk::row_bytes(table.format(), table.dim());
    uint64_t position = 0;
    for (size_t b = 0; b < job.spec.bags.size(); b++) {
      std::string weights;
      std::string rows;
      for (uint64_t row : job.spec.bags[b]) {
        const uint32_t weight = job.spec.pooling == mk::kWeightedSum
                                    ? env.h.memory.read32(job.descriptor.weight_base + 4 * position)
                                    : 0x3F800000u;
        position++;
        weights += format("%s%08x", weights.empty() ? "" : ",", weight);
        std::vector<uint8_t> bytes(size);
        if (row < table.rows()) env.h.memory.read(row_address(table, row), bytes.data(), size);
        rows += std::string(rows.empty() ? "" : ",") + (row < table.rows() ? hex(bytes.data(), size) : "-");
      }
      std::vector<uint8_t> out(p.outputs[b].bytes.size());
      env.h.memory.read(p.outputs[b].address, out.data(), out.size());
      fprintf(file, "%u %u %u %u %zu %s %s %s\n", table.format(), job.spec.pooling, job.spec.output_format,
              table.dim(), job.spec.bags[b].size(), weights.empty() ? "-" : weights.c_str(),
              rows.empty() ? "-" : rows.c_str(), hex(out.data(), out.size()).c_str());
      bags++;
    }
  }
  fclose(file);
  printf("dumped %zu bags of the RTL to %s\n", bags, path);
  fflush(stdout);
  const std::string command = std::string("python3 dv/check/check_pooling.py --rtl ") + path;
  const int code = std::system(command.c_str());
  if (!env.h.options.has("keep_dump")) unlink(path);
  if (code != 0) fail(format("float64 check of the RTL results failed or could not run (status %d)", code));
}

const TestRegistration registrations[] = {
    {"repeat_pending_fill", test_repeat_pending_fill},
    {"abort_256_inflight", test_abort_256_inflight},
    {"specials_directed", test_specials_directed},
    {"follower_failed_leader", test_follower_failed_leader},
    {"hit_fill_one_bank", test_hit_fill_one_bank},
    {"fill_starvation", test_fill_starvation},
    {"way_off_fill_pending", test_way_off_fill_pending},
    {"qchannel_apb_meet", test_qchannel_apb_meet},
    {"table_rewrite", test_table_rewrite},
    {"completion_write_error", test_completion_write_error},
    {"reset_completion_write", test_reset_completion_write},
    {"overlapping_outputs", test_overlapping_outputs},
    {"pooling_float64", test_pooling_float64},
};

}  // namespace

}  // namespace tb
