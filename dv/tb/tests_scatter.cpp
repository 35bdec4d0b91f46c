#include <unistd.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

// port clock events reported by the port clock probe of each port (+port_clock_probe)
namespace {

constexpr int kProbePorts = 2;

enum PortClockEvent { kPortEdge, kPortGradientEnable, kPortWriterBusy, kPortClockEvents };

uint64_t port_clock_events[kProbePorts][kPortClockEvents];

}  // namespace

extern "C" void mk_probe_port_clock(int port, int port_event) {
  if (port >= 0 && port < kProbePorts && port_event >= 0 && port_event < kPortClockEvents)
    port_clock_events[port][port_event]++;
}

namespace tb {

namespace {

const uint32_t kTableFormats[] = {mk::kFp32, mk::kFp16, mk::kBf16};
const uint32_t kGradientFormats[] = {mk::kOutFp32, mk::kOutFp16, mk::kOutBf16};
const uint32_t kScatterPoolings[] = {mk::kSum, mk::kWeightedSum, mk::kMean};

uint32_t submit_scatter(Env& env, const Table& table, const Bags& bags, uint32_t pooling = mk::kSum,
                        uint32_t gradient_format = mk::kOutFp32) {
  return submit(env, scatter_spec(table, bags, pooling, gradient_format));
}

// rows whose index parity sends them to one port
std::vector<uint64_t> port_rows(uint32_t port, size_t count, uint64_t first = 0) {
  std::vector<uint64_t> rows;
  for (uint64_t row = first; rows.size() < count; row++)
    if (mk::row_port(row) == port) rows.push_back(row);
  return rows;
}

void report_traffic(Env& env, const char* name) {
  for (int port = 0; port < 2; port++) {
    const ScatterTraffic& t = env.scatter_traffic[port];
    printf("%s: port %d row reads %llu gradient reads %llu write bursts %llu rows written %llu, most rows writing "
           "%zu, reads of a beat shared with a row under write %llu, write beats into a beat under the other "
           "port's write %llu, first bursts accepted after the abort %llu\n",
           name, port, (unsigned long long)t.row_reads, (unsigned long long)t.gradient_reads,
           (unsigned long long)t.write_bursts, (unsigned long long)t.rows_written, t.most_rows_writing,
           (unsigned long long)t.shared_beat_reads, (unsigned long long)t.shared_beat_writes,
           (unsigned long long)t.bursts_over_abort);
  }
}

// every record, table, log and counter, once every job posted has completed
void finish(Env& env, const char* name) {
  check_finished(env, name);
  report_traffic(env, name);
}

void expect_written(Env& env, const char* name) {
  if (env.rows_written() == 0) fail(format("%s: no row was written", name));
}

// a row read fewer times than it occurs was joined at least once
void expect_joined(const RowTraffic& traffic, const Table& table, uint64_t row, uint64_t occurrences, const char* name) {
  const uint32_t reads = traffic.reads_of(row_lines(table, row).first);
  printf("%s: row %llu read %u times for %llu occurrences\n", name, (unsigned long long)row, reads,
         (unsigned long long)occurrences);
  if (reads >= occurrences)
    fail(format("%s: row %llu read %u times for %llu occurrences, so no occurrence joined it", name,
                (unsigned long long)row, reads, (unsigned long long)occurrences));
}

// formats, pooling and repeats

void test_scatter_formats(Env& env) {
  start(env);
  uint32_t index = 400;
  for (uint32_t table_format : kTableFormats)
    for (uint32_t gradient_format : kGradientFormats) {
      const uint32_t dim = static_cast<uint32_t>(env.h.rng.chance(50) ? env.h.rng.range(8, 40) : env.h.rng.range(60, 140));
      const Values values = env.h.rng.chance(30) ? Values::kSpecials : Values::kSmall;
      const Table table = env.create_table(index++, 48, dim, table_format, 0, values);
      for (uint32_t pooling : kScatterPoolings) {
        JobSpec spec = scatter_spec(table, env.random_bags(6, 0, 8, table.rows()), pooling, gradient_format);
        spec.weights = env.h.rng.chance(30) ? Values::kSpecials : Values::kSmall;
        spec.gradients = values;
        spec.index64 = env.h.rng.chance(50);
        spec.stride_extra = env.h.rng.chance(30) ? 4 * static_cast<uint32_t>(env.h.rng.range(1, 8)) : 0;
        submit(env, spec);
      }
    }
  finish(env, "scatter_formats");
  for (uint32_t seq = 0; seq < env.posted(); seq++) expect_status(env, seq, mk::kStatusOk);
  expect_both_ports(env);
  expect_written(env, "scatter_formats");
}

// The first read of row 7 answers late, so its later occurrences in the bag meet the pending open.
void test_scatter_repeat_pending(Env& env) {
  start(env);
  const Table table = env.create_table(410, 64, 64, mk::kFp32);
  delay_rows(env, table, 7, 1, 600);
  RowTraffic traffic(env);
  submit_scatter(env, table, {{7, 7, 2, 7, 9, 7, 7}}, mk::kWeightedSum);
  finish(env, "scatter_repeat_pending");
  expect_joined(traffic, table, 7, 5, "scatter_repeat_pending");
  submit_scatter(env, table, {{7, 1}, {7, 7}, {2, 7}, {7}}, mk::kMean, mk::kOutFp16);
  finish(env, "scatter_repeat_pending");
  expect_status(env, 0, mk::kStatusOk);
  expect_status(env, 1, mk::kStatusOk);
}

void test_scatter_across_bags(Env& env) {
  start(env);
  const Table table = env.create_table(411, 32, 96, mk::kBf16);
  Bags bags;
  for (int b = 0; b < 24; b++) bags.push_back({5, static_cast<uint64_t>(env.h.rng.range(0, 31)), 6});
  submit_scatter(env, table, bags, mk::kWeightedSum, mk::kOutBf16);
  submit_scatter(env, table, {{5, 6}, {5, 7}, {5, 5}, {6}, {}, {6, 5}}, mk::kMean);
  finish(env, "scatter_across_bags");
}

// rows 3 and 5 share port 0, rows 3 and 4 sit on different ports
void test_scatter_alternating(Env& env) {
  start(env);
  const Table table = env.create_table(412, 16, 64, mk::kFp16);
  std::vector<uint64_t> same_port;
  std::vector<uint64_t> both_ports;
  for (int i = 0; i < 64; i++) {
    same_port.push_back(i % 2 ? 5 : 3);
    both_ports.push_back(i % 2 ? 4 : 3);
  }
  submit_scatter(env, table, {same_port}, mk::kSum, mk::kOutFp32);
  submit_scatter(env, table, {both_ports, same_port}, mk::kWeightedSum, mk::kOutFp16);
  finish(env, "scatter_alternating");
}

void test_scatter_same_row(Env& env) {
  start(env);
  const Table table = env.create_table(413, 16, 128, mk::kFp32);
  RowTraffic traffic(env);
  submit_scatter(env, table, Bags(4, std::vector<uint64_t>(40, 9)), mk::kWeightedSum, mk::kOutBf16);
  submit_scatter(env, table, Bags(3, std::vector<uint64_t>(20, 10)), mk::kMean, mk::kOutFp32);
  finish(env, "scatter_same_row");
  if (env.scatter_traffic[0].rows_written + env.scatter_traffic[1].rows_written < 2)
    fail("scatter_same_row: fewer than one write of each row");
  expect_joined(traffic, table, 9, 160, "scatter_same_row");
  expect_joined(traffic, table, 10, 60, "scatter_same_row");
}

// Rows of dimension 1,024 take 16 accumulator words, so only 8 destinations fit in a port and
// every new row closes one. After the accumulator is full, each new row is followed by 0, 1 or 2
// of its own repeats and then by the row that the least recently joined rule closes, while the
// write channel's address is held back in long stretches, so that the recurring row finds its
// row still closing.
void test_scatter_close_recur(Env& env) {
  start(env);
  const Table table = env.create_table(414, 64, 1024, mk::kFp32, 4096, Values::kSmall, false, 0, 4096);
  const uint32_t destinations = 8;
  std::set<uint64_t> victims;
  RowTraffic traffic(env);
  for (uint32_t port = 0; port < 2; port++) {
    const std::vector<uint64_t> rows = port_rows(port, 20);
    std::vector<uint64_t> order;
    std::vector<uint64_t> recency;
    auto use = [&](uint64_t row) {
      order.push_back(row);
      recency.erase(std::remove(recency.begin(), recency.end(), row), recency.end());
      recency.push_back(row);
      if (recency.size() > destinations) recency.erase(recency.begin());
    };
    for (uint32_t i = 0; i < destinations; i++) use(rows[i]);
    size_t next = destinations;
    for (uint32_t round = 0; round < 3; round++)
      for (uint32_t distance = 1; distance <= 3; distance++) {
        const uint64_t victim = recency.front();
        const uint64_t fresh = rows[next++ % rows.size()];
        use(fresh);
        for (uint32_t k = 1; k < distance; k++) use(fresh);
        use(victim);
        victims.insert(victim);
      }
    submit_scatter(env, table, split_bags(order, 9), mk::kWeightedSum, port ? mk::kOutFp16 : mk::kOutFp32);
  }
  env.h.cycle_hooks.push_back([&env] {
    for (auto& write : env.h.row_write) write.hold_address = (env.h.cycle / 300) % 3 != 2;
  });
  finish(env, "scatter_close_recur");
  env.h.cycle_hooks.pop_back();
  for (auto& write : env.h.row_write) write.hold_address = false;
  size_t read_again = 0;
  for (uint64_t row : victims) read_again += traffic.reads_of(row_lines(table, row).first) >= 2;
  printf("scatter_close_recur: %zu of %zu recurring rows read again after their close\n", read_again, victims.size());
  if (read_again == 0) fail("scatter_close_recur: no recurring row was read again, so no row was closed on demand");
}

// Eight rows of dimension 1,024 fill the port's destinations while their opening reads wait 1,000
// cycles on top of the long profile, so the next row finds no idle row to close and must wait for a
// read to return.
void test_scatter_victim_busy(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env);
  const Table table = env.create_table(455, 64, 1024, mk::kFp32, 4096, Values::kSmall, false, 0, 4096);
  const uint32_t destinations = 8;
  std::vector<uint64_t> bag;
  std::vector<uint64_t> fresh;
  for (uint32_t port = 0; port < 2; port++) {
    const std::vector<uint64_t> rows = port_rows(port, destinations + 1);
    bag.insert(bag.end(), rows.begin(), rows.begin() + destinations);
    fresh.push_back(rows[destinations]);
    for (uint32_t i = 0; i < destinations; i++) delay_rows(env, table, rows[i], 1, 1000);
  }
  bag.insert(bag.end(), fresh.begin(), fresh.end());

  // first request and first answer of every row's read
  std::map<uint64_t, uint64_t> requested;
  std::map<uint64_t, uint64_t> answered;
  size_t most_open[2] = {0, 0};
  for (int port = 0; port < 2; port++)
    env.h.row[port].on_request = [&](const ReadBurst& burst, uint64_t cycle) {
      const uint64_t offset = burst.address - table.base();
      if (burst.address >= table.base() && offset < table.rows() * table.pitch())
        requested.emplace(offset / table.pitch(), cycle);
    };
  env.h.cycle_hooks.push_back([&] {
    size_t open[2] = {0, 0};
    for (const auto& [row, cycle] : requested) {
      if (answered.count(row)) continue;
      const int port = mk::row_port(row);
      if (env.h.row[port].outstanding_in(row_address(table, row), table.pitch()) == 0)
        answered.emplace(row, env.h.cycle);
      else
        open[port]++;
    }
    for (int port = 0; port < 2; port++) most_open[port] = std::max(most_open[port], open[port]);
  });

  submit_scatter(env, table, {bag}, mk::kWeightedSum);
  finish(env, "scatter_victim_busy");
  env.h.cycle_hooks.pop_back();
  clear_delays(env);
  for (auto& port : env.h.row) port.on_request = nullptr;
  expect_status(env, 0, mk::kStatusOk);

  // the new row of each port opens only after one of the open rows has its data
  for (uint32_t port = 0; port < 2; port++) {
    const uint64_t row = fresh[port];
    uint64_t first_answer = UINT64_MAX;
    for (const auto& [open_row, cycle] : answered)
      if (open_row != row && mk::row_port(open_row) == port) first_answer = std::min(first_answer, cycle);
    if (!requested.count(row)) fail(format("scatter_victim_busy: row %llu was never read", (unsigned long long)row));
    printf("scatter_victim_busy: port %u had %zu opening reads in flight at once, row %llu read at cycle %llu, "
           "first open row answered at cycle %llu\n",
           port, most_open[port], (unsigned long long)row, (unsigned long long)requested[row],
           (unsigned long long)first_answer);
    if (most_open[port] < destinations)
      fail(format("scatter_victim_busy: port %u never had all %u opening reads in flight", port, destinations));
    if (requested[row] <= first_answer)
      fail(format("scatter_victim_busy: row %llu was read before any open row of port %u had its data",
                  (unsigned long long)row, port));
  }
}

// layouts

// FP32 rows of 32 bytes and FP16 rows of 16 bytes, packed so that a beat holds rows of both ports.
// Each job names far more than 64 rows of a port, so rows close on demand while others are read.
void test_scatter_small_rows(Env& env) {
  start(env);
  const Table wide = env.create_table(415, 512, 8, mk::kFp32, 32);
  const Table narrow = env.create_table(416, 512, 8, mk::kFp16, 16);
  for (int i = 0; i < 3; i++) {
    submit_scatter(env, wide, env.random_bags(30, 1, 20, wide.rows()), kScatterPoolings[i], kGradientFormats[i]);
    submit_scatter(env, narrow, env.random_bags(30, 1, 20, narrow.rows()), kScatterPoolings[2 - i],
                   kGradientFormats[i]);
  }
  finish(env, "scatter_small_rows");
  expect_both_ports(env);
  if (env.scatter_traffic[0].shared_beat_reads + env.scatter_traffic[1].shared_beat_reads == 0)
    fail("scatter_small_rows: no read met a beat shared with a row under write");
}

// FP32 rows of dimension 8 at a pitch of 32 bytes from a 64-byte aligned base, so rows 2k and 2k+1
// share beat k. Their indices differ in parity, so the two rows of a beat belong to different ports.
// The indices name both rows of a beat in turn, so both ports close and write them at about the same
// time, with far more rows than a port holds.
void test_scatter_shared_beat(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  const char* name = "scatter_shared_beat";
  const Table table = env.create_table(457, 512, 8, mk::kFp32, 32);
  std::vector<uint64_t> order;
  for (uint64_t k = 0; k < 256; k++) {
    order.push_back(2 * k);
    order.push_back(2 * k + 1);
  }
  std::vector<uint64_t> pairs;
  for (int i = 0; i < 200; i++) {
    const uint64_t k = env.h.rng.range(0, 255);
    pairs.push_back(2 * k);
    pairs.push_back(2 * k + 1);
  }
  submit_scatter(env, table, split_bags(order, 16), mk::kWeightedSum);
  submit_scatter(env, table, split_bags(pairs, 10), mk::kMean, mk::kOutFp16);
  finish(env, name);
  expect_status(env, 0, mk::kStatusOk);
  expect_status(env, 1, mk::kStatusOk);
  expect_both_ports(env);
  const uint64_t shared = env.scatter_traffic[0].shared_beat_writes + env.scatter_traffic[1].shared_beat_writes;
  if (shared == 0) fail(format("%s: no write beat met a beat under the other port's outstanding write", name));
}

// FP32 rows of 4 KB at a pitch of 4,160 bytes from 32 bytes into a line, so most rows take two
// write bursts, and FP16 rows of 2 KB that cross now and then
void test_scatter_rows_4k(Env& env) {
  start(env);
  const Table large = env.create_table(417, 24, 1024, mk::kFp32, 4160, Values::kSmall, false, 32, 4096);
  const Table half = env.create_table(418, 24, 1024, mk::kFp16, 2112, Values::kSmall, false, 1024, 4096);
  submit_scatter(env, large, env.random_bags(6, 1, 5, large.rows()), mk::kWeightedSum, mk::kOutFp32);
  submit_scatter(env, half, env.random_bags(6, 1, 5, half.rows()), mk::kMean, mk::kOutBf16);
  finish(env, "scatter_rows_4k");
  expect_written(env, "scatter_rows_4k");
}

// rows of odd sizes that start anywhere in a beat and end anywhere in another
void test_scatter_odd_rows(Env& env) {
  start(env);
  const Table fp32 = env.create_table(419, 293, 23, mk::kFp32, 92);
  const Table bf16 = env.create_table(428, 210, 61, mk::kBf16, 124);
  for (int i = 0; i < 2; i++) {
    submit_scatter(env, fp32, env.random_bags(20, 1, 24, fp32.rows()), kScatterPoolings[i + 1], kGradientFormats[i]);
    submit_scatter(env, bf16, env.random_bags(20, 1, 24, bf16.rows()), kScatterPoolings[2 - i], kGradientFormats[i + 1]);
  }
  finish(env, "scatter_odd_rows");
}

// errors

void test_scatter_range(Env& env) {
  start(env);
  const Table table = env.create_table(420, 50, 64, mk::kFp16);
  Bags zero_bags = env.random_bags(8, 2, 8, table.rows());
  zero_bags[2].insert(zero_bags[2].begin() + 1, 50);
  zero_bags[5].insert(zero_bags[5].begin() + 1, 0xFFFFFFFF);
  zero_bags[6] = {77777};
  submit_scatter(env, table, zero_bags, mk::kMean);

  const Table other = env.create_table(421, 50, 32, mk::kFp32);
  JobSpec abort_spec = scatter_spec(other, env.random_bags(8, 2, 8, other.rows()), mk::kWeightedSum);
  abort_spec.bags[4].insert(abort_spec.bags[4].begin() + 1, 60);
  abort_spec.abort_rule = true;
  submit(env, abort_spec);
  finish(env, "scatter_range");
  expect_status(env, 0, mk::kStatusOkFlagged);
  expect_status(env, 1, mk::kStatusIndexError);

  // the rows an aborted job left are read from memory by the next one
  submit_scatter(env, other, env.random_bags(8, 1, 8, other.rows()), mk::kSum, mk::kOutFp16);
  finish(env, "scatter_range");
  expect_status(env, 2, mk::kStatusOk);
}

// Row 11's read answers SLVERR and row 20's write DECERR under the zero rule. Under the abort rule
// row 11's read answers DECERR and aborts the job, which normally drops row 20 before it closes, so
// the SLVERR placed on its write is not expected to be given.
void scatter_row_errors(Env& env, bool abort_rule) {
  start(env);
  const Table table = env.create_table(abort_rule ? 423 : 422, 40, 48, mk::kBf16);
  add_error(env, error_at(row_address(table, 11) + 8, abort_rule ? 3 : 2, false));
  add_error(env, error_at(row_address(table, 20) + 40, abort_rule ? 2 : 3, true));
  Bags bags = env.random_bags(10, 2, 6, table.rows());
  bags[3].insert(bags[3].begin() + 1, 11);
  bags[4].push_back(20);
  bags[7].push_back(11);
  bags[8].insert(bags[8].begin(), 20);
  JobSpec spec = scatter_spec(table, bags, mk::kWeightedSum, mk::kOutFp16);
  spec.abort_rule = abort_rule;
  submit(env, spec);
  finish(env, abort_rule ? "scatter_row_error_abort" : "scatter_row_error_zero");
  expect_status(env, 0, abort_rule ? mk::kStatusReadError : mk::kStatusWriteError);
  if (!env.row_error_beats()) fail("no error beat was returned");
  clear_errors(env);
}

void test_scatter_row_error_zero(Env& env) { scatter_row_errors(env, false); }
void test_scatter_row_error_abort(Env& env) { scatter_row_errors(env, true); }

uint64_t write_responses(Env& env, uint32_t response) {
  uint64_t count = 0;
  for (const RowWriteSubordinate& write : env.h.row_write)
    count += response == kRespSlverr ? write.slverr_responses : write.decerr_responses;
  return count;
}

// the model must see each row written and failing, logged by the row's own port, and the job ending WRITE_ERROR
void expect_predicted_write_errors(Env& env, uint32_t seq, const std::vector<uint64_t>& rows, const char* name) {
  const mk::JobPrediction& p = env.prediction(seq);
  if (p.statuses != std::set<uint32_t>{mk::kStatusWriteError})
    fail(format("%s: the model does not predict WRITE_ERROR alone for job %u", name, seq));
  for (uint64_t index : rows) {
    const mk::ScatterRow* failing = nullptr;
    for (const mk::ScatterRow& row : p.scatter.rows)
      if (row.index == index && row.write_error && row.may_write()) failing = &row;
    bool logged = false;
    for (const mk::LogBound& bound : p.log_bounded)
      logged |= failing && bound.entry.code == mk::kLogOutputWrite && bound.entry.detail == failing->address &&
                bound.entry.source == mk::kSourcePort0 + mk::row_port(index) && bound.min >= 1;
    if (!logged)
      fail(format("%s: job %u, the model predicts no failing write of row %llu from port %u", name, seq,
                  (unsigned long long)index, mk::row_port(index)));
  }
}

// Row write errors end a job with WRITE_ERROR under both rules and fail only their own rows. The
// failed rows are refilled before they are read again, because their bytes are undefined.
void test_scatter_write_slverr(Env& env) {
  const char* name = "scatter_write_slverr";
  start(env);
  const Table first = env.create_table(429, 48, 96, mk::kFp16);
  const Table second = env.create_table(445, 40, 64, mk::kFp32);
  const Table other = env.create_table(446, 32, 40, mk::kBf16);

  // zero rule, SLVERR on a row of each port
  const uint64_t row_a = port_rows(0, 3)[2];
  const uint64_t row_b = port_rows(1, 2)[1];
  add_error(env, error_at(row_address(first, row_a) + 2, kRespSlverr, true));
  add_error(env, error_at(row_address(first, row_b) + 150, kRespSlverr, true));
  Bags bags = env.random_bags(8, 1, 6, first.rows());
  bags[1].insert(bags[1].begin() + 1, row_a);
  bags[2].insert(bags[2].begin(), row_b);
  bags[5].push_back(row_a);
  bags[6].insert(bags[6].end(), {row_a, row_b, row_a});
  uint64_t slverr = write_responses(env, kRespSlverr);
  const uint32_t zero_job = submit(env, scatter_spec(first, bags, mk::kWeightedSum, mk::kOutFp16));
  expect_predicted_write_errors(env, zero_job, {row_a, row_b}, name);
  const uint32_t gather_job = submit(env, spec_for(other, env.random_bags(6, 1, 8, other.rows())));
  finish(env, name);
  expect_status(env, zero_job, mk::kStatusWriteError);
  expect_status(env, gather_job, mk::kStatusOk);
  if (env.record(zero_job).flagged_rows != 0)
    fail(format("%s: FLAGGED_ROWS %u, expected 0", name, env.record(zero_job).flagged_rows));
  if (write_responses(env, kRespSlverr) == slverr) fail(format("%s: no row write was answered with SLVERR", name));

  // abort rule, SLVERR and DECERR
  const uint64_t row_c = port_rows(1, 2)[1];
  const uint64_t row_d = port_rows(0, 1)[0];
  add_error(env, error_at(row_address(second, row_c) + 200, kRespSlverr, true));
  add_error(env, error_at(row_address(second, row_d) + 64, kRespDecerr, true));
  bags = env.random_bags(10, 2, 6, second.rows());
  bags[0].push_back(row_c);
  bags[3].insert(bags[3].begin() + 1, row_d);
  bags[7].insert(bags[7].end(), {row_d, row_c});
  JobSpec spec = scatter_spec(second, bags, mk::kMean, mk::kOutBf16);
  spec.abort_rule = true;
  slverr = write_responses(env, kRespSlverr);
  const uint64_t decerr = write_responses(env, kRespDecerr);
  const uint32_t abort_job = submit(env, spec);
  expect_predicted_write_errors(env, abort_job, {row_c, row_d}, name);
  const uint32_t scatter_job = submit_scatter(env, other, env.random_bags(6, 1, 8, other.rows()), mk::kSum);
  finish(env, name);
  expect_status(env, abort_job, mk::kStatusWriteError);
  expect_status(env, scatter_job, mk::kStatusOk);
  if (write_responses(env, kRespSlverr) == slverr) fail(format("%s: no row write was answered with SLVERR", name));
  if (write_responses(env, kRespDecerr) == decerr) fail(format("%s: no row write was answered with DECERR", name));

  // failed rows refilled and read again
  clear_errors(env);
  for (uint64_t row : {row_a, row_b}) env.fill_row(first, row, Values::kSmall);
  for (uint64_t row : {row_c, row_d}) env.fill_row(second, row, Values::kSmall);
  env.write(reg::kCacheInvalidate, 1);
  const uint32_t gather_again = submit(env, spec_for(first, {{row_a, 1, row_b}, {row_b}, {row_a, row_a}}));
  const uint32_t scatter_again = submit_scatter(env, second, {{row_c, row_d, 3}, {row_d}}, mk::kWeightedSum);
  finish(env, name);
  expect_status(env, gather_again, mk::kStatusOk);
  expect_status(env, scatter_again, mk::kStatusOk);
  printf("%s: row write responses SLVERR %llu DECERR %llu\n", name,
         (unsigned long long)write_responses(env, kRespSlverr), (unsigned long long)write_responses(env, kRespDecerr));
}

// Row A closes for row C while AW is held, and C's opening read fails in the destination that A
// left, so the error returns before A is written. A's second occurrence must start from A's write.
void scatter_reuse_read_error(Env& env, uint32_t index, bool abort_rule) {
  const char* name = "scatter_reuse_read_error";
  const Table table = env.create_table(index, 64, 1024, mk::kFp32, 4096, Values::kSmall, false, 0, 4096);
  const std::vector<uint64_t> rows = port_rows(0, 9);
  const uint64_t reused = rows[0];
  const uint64_t failing = rows[8];
  std::vector<uint64_t> bag(rows.begin(), rows.end());
  bag.push_back(reused);
  add_error(env, error_at(row_address(table, failing) + 8, 2, false));

  // cycles of the failing read's answer and of the reused row's first AW and B
  uint64_t failing_requested = UINT64_MAX;
  uint64_t failing_answered = UINT64_MAX;
  uint64_t reused_address = UINT64_MAX;
  uint64_t reused_response = UINT64_MAX;
  RowWriteSubordinate& write = env.h.row_write[0];
  const auto previous_address = write.on_address;
  const auto previous_response = write.on_response;
  env.h.row[0].on_request = [&](const ReadBurst& burst, uint64_t cycle) {
    if (burst.address == row_address(table, failing) && failing_requested == UINT64_MAX) failing_requested = cycle;
  };
  write.on_address = [&](RowWriteBurst& burst, uint64_t cycle) {
    if (previous_address) previous_address(burst, cycle);
    if (burst.address == row_address(table, reused) && reused_address == UINT64_MAX) reused_address = cycle;
  };
  write.on_response = [&](const RowWriteBurst& burst, uint64_t cycle) {
    if (previous_response) previous_response(burst, cycle);
    if (burst.address == row_address(table, reused) && reused_response == UINT64_MAX) reused_response = cycle;
  };
  env.h.cycle_hooks.push_back([&] {
    if (failing_requested != UINT64_MAX && failing_answered == UINT64_MAX &&
        env.h.row[0].outstanding_in(row_address(table, failing), table.pitch()) == 0)
      failing_answered = env.h.cycle;
  });

  // AW stays held until the failing read is answered, or for 3,000 cycles if it never comes
  write.hold_address = true;
  JobSpec spec = scatter_spec(table, {bag}, mk::kWeightedSum);
  spec.abort_rule = abort_rule;
  const uint32_t seq = submit(env, spec);
  for (uint32_t cycle = 0; cycle < 3000 && failing_answered == UINT64_MAX; cycle++) env.h.step();
  env.h.run(100);
  write.hold_address = false;

  if (abort_rule) {
    finish(env, name);
    expect_status(env, seq, mk::kStatusReadError);
  } else {
    env.wait_all();
    const LogContents log = env.drain_log();
    if (log.entries.size() != 1 || log.entries[0].code != mk::kLogRowRead || log.entries[0].seq != seq ||
        log.entries[0].detail != row_address(table, failing))
      fail(format("%s: expected one row read entry for 0x%llx, log holds %zu entries", name,
                  (unsigned long long)row_address(table, failing), log.entries.size()));
    env.check_all(false);
    env.check_rows_written(name);
    env.check_count_bytes(name);
    report_traffic(env, name);
    expect_status(env, seq, mk::kStatusOkFlagged);
    if (env.record(seq).flagged_rows != 1)
      fail(format("%s: FLAGGED_ROWS %u, expected 1", name, env.record(seq).flagged_rows));
  }

  env.h.cycle_hooks.pop_back();
  env.h.row[0].on_request = nullptr;
  write.on_address = previous_address;
  write.on_response = previous_response;
  clear_errors(env);
  printf("%s: %s rule, failing read answered at cycle %llu, reused row AW at %llu and B at %llu\n", name,
         abort_rule ? "abort" : "zero", (unsigned long long)failing_answered, (unsigned long long)reused_address,
         (unsigned long long)reused_response);
  if (failing_answered == UINT64_MAX) fail(format("%s: the failing read was never answered", name));
  if (reused_response != UINT64_MAX && failing_answered >= reused_response)
    fail(format("%s: the failing read was answered after the reused row's write had ended", name));
  if (!abort_rule && reused_address == UINT64_MAX) fail(format("%s: the reused row was never written", name));
}

void test_scatter_reuse_read_error(Env& env) {
  start(env);
  scatter_reuse_read_error(env, 453, false);
  scatter_reuse_read_error(env, 454, true);
}

// DECERR on bag 2's gradient, whose bag has indices in both ports, then SLVERR under the abort rule
void test_scatter_gradient_error(Env& env) {
  start(env);
  const Table table = env.create_table(424, 40, 64, mk::kFp32);
  for (bool abort_rule : {false, true}) {
    JobSpec spec = scatter_spec(table, env.random_bags(6, 2, 6, table.rows()), mk::kMean, mk::kOutBf16);
    spec.bags[2] = {1, 2, 3, 4, 1};
    spec.abort_rule = abort_rule;
    const mk::JobDescriptor d = env.build_job(spec);
    clear_errors(env);
    add_error(env, error_at(d.gradient_address(2) + 20, abort_rule ? 2 : 3, false));
    env.submit(d);
    run_and_check(env);
    expect_status(env, abort_rule ? 1 : 0, abort_rule ? mk::kStatusReadError : mk::kStatusOkFlagged);
  }
  clear_errors(env);
  submit_scatter(env, table, env.random_bags(6, 2, 6, table.rows()));
  finish(env, "scatter_gradient_error");
  expect_status(env, 2, mk::kStatusOk);
}

// error responses on the offset, index and weight arrays and a decreasing offset end a scatter-add
// job as they end a gather job, with every row left at a prefix of its updates
void test_scatter_array_error(Env& env) {
  start(env);
  const Table table = env.create_table(458, 60, 32, mk::kFp16);
  for (int which = 0; which < 3; which++) {
    const mk::JobDescriptor d =
        env.build_job(scatter_spec(table, env.random_bags(30, 1, 10, table.rows()), mk::kWeightedSum));
    mk::ErrorRange range;
    range.response = which == 1 ? 3 : 2;
    if (which == 0) range.base = d.offset_base + 4 * 15;
    if (which == 1) range.base = d.index_base + 4 * 60;
    if (which == 2) range.base = d.weight_base + 4 * 50;
    range.size = 4;
    add_error(env, range);
    env.submit(d);
  }
  mk::JobDescriptor decreasing = env.build_job(scatter_spec(table, env.random_bags(30, 1, 10, table.rows())));
  const uint64_t at = decreasing.offset_base + 4 * 18;
  env.h.memory.write32(at, env.h.memory.read32(at - 4) - 1);
  env.submit(decreasing);
  submit_scatter(env, table, env.random_bags(10, 1, 10, table.rows()), mk::kMean);
  finish(env, "scatter_array_error");
  for (uint32_t seq = 0; seq < 3; seq++) expect_status(env, seq, mk::kStatusArrayError);
  expect_status(env, 3, mk::kStatusOffsetError);
  expect_status(env, 4, mk::kStatusOk);
  clear_errors(env);
}

void test_scatter_invalid(Env& env) {
  start(env);
  const Table fp32 = env.create_table(425, 20, 16, mk::kFp32);
  const Table int8 = env.create_table(426, 20, 16, mk::kInt8);
  const Table int4 = env.create_table(427, 20, 16, mk::kInt4);
  const Bags bags = env.random_bags(4, 1, 4, 20);
  submit(env, scatter_spec(fp32, bags, mk::kMax));
  submit(env, scatter_spec(int8, bags));
  submit(env, scatter_spec(int4, bags, mk::kMean));
  submit(env, scatter_spec(int8, bags, mk::kMax));
  submit(env, scatter_spec(fp32, bags, mk::kWeightedSum));
  finish(env, "scatter_invalid");
  const uint32_t causes[] = {mk::kCauseMode, mk::kCauseFormat, mk::kCauseFormat, mk::kCauseFormat | mk::kCauseMode};
  for (uint32_t seq = 0; seq < 4; seq++) {
    expect_status(env, seq, mk::kStatusInvalid);
    if (env.record(seq).causes() != causes[seq])
      fail(format("job %u: causes 0x%02x, expected 0x%02x", seq, env.record(seq).causes(), causes[seq]));
  }
  expect_status(env, 4, mk::kStatusOk);
}

// aborts

// wait until the reads in flight stop growing, with row writes outstanding as well
void wait_busy(Env& env, size_t reads_wanted) {
  size_t peak = 0;
  uint64_t peak_cycle = env.h.cycle;
  env.h.run_until([&] {
    const size_t now = rows_in_flight(env);
    if (now > peak) {
      peak = now;
      peak_cycle = env.h.cycle;
    }
    const size_t writes = env.h.row_write[0].outstanding() + env.h.row_write[1].outstanding();
    return writes > 4 && (now >= reads_wanted || (peak >= 32 && env.h.cycle - peak_cycle > 1500));
  }, 60000, "row reads and writes in flight");
}

void test_scatter_abort_inflight(Env& env) {
  env.h.set_knobs(knobs_for("lat264"));
  start(env);
  const Table table = env.create_table(430, 1u << 16, 16, mk::kFp32, 0, Values::kHashed);
  const std::vector<uint64_t> rows = permutation(env, 0, 12000);
  Bags bags = split_bags(std::vector<uint64_t>(rows.begin(), rows.begin() + 6000), 40);
  for (auto& bag : bags) bag.push_back(bag.front());
  const uint32_t victim = submit_scatter(env, table, bags, mk::kWeightedSum);
  wait_busy(env, 512);
  printf("abort with %zu and %zu row reads and %zu and %zu row write bursts in flight\n", env.h.row[0].outstanding(),
         env.h.row[1].outstanding(), env.h.row_write[0].outstanding(), env.h.row_write[1].outstanding());
  const AbortResult result = env.abort_job(victim);
  if (result.outcome != reg::kAbortTaken) fail(format("abort with writes in flight: outcome %u", result.outcome));
  finish(env, "scatter_abort_inflight");
  expect_status(env, victim, mk::kStatusAborted);

  // the next job starts from the rows the aborted one left
  submit_scatter(env, table, split_bags(std::vector<uint64_t>(rows.begin(), rows.begin() + 200), 20));
  finish(env, "scatter_abort_inflight");
}

// Each port's address channel is held once the first burst of a row across 4 KB is in, and the
// job is aborted while the row's second burst waits; the row must still be written whole.
void test_scatter_abort_split(Env& env) {
  start(env);
  const Table table = env.create_table(431, 64, 1024, mk::kFp32, 4160, Values::kSmall, false, 32, 4096);
  Bags bags = env.random_bags(12, 4, 8, table.rows());
  const uint32_t victim = submit_scatter(env, table, bags, mk::kSum);
  bool held = false;
  uint64_t abort_cycle = UINT64_MAX;
  uint32_t second_after_abort = 0;
  std::function<void(RowWriteBurst&, uint64_t)> previous_hooks[2];
  for (int port = 0; port < 2; port++) {
    auto previous = previous_hooks[port] = env.h.row_write[port].on_address;
    env.h.row_write[port].on_address = [&, port, previous](RowWriteBurst& burst, uint64_t cycle) {
      if (previous) previous(burst, cycle);
      const uint64_t end = burst.address + 64ull * burst.beats;
      if (!held && end % 4096 == 0 && burst.address % 4096 != 0) {
        env.h.row_write[port].hold_address = true;
        held = true;
      }
      if (burst.address % 4096 == 0 && cycle > abort_cycle) second_after_abort++;
    };
  }
  env.h.run_until([&] { return held; }, 200000, "the first burst of a row across 4 KB");
  env.h.run(20);
  const AbortResult result = env.abort_job(victim);
  if (result.outcome != reg::kAbortTaken) fail(format("abort with a row half written: outcome %u", result.outcome));
  abort_cycle = result.cycle;
  env.h.run(100);
  for (auto& write : env.h.row_write) write.hold_address = false;
  finish(env, "scatter_abort_split");
  expect_status(env, victim, mk::kStatusAborted);
  printf("scatter_abort_split: %u second bursts issued after the abort\n", second_after_abort);
  if (second_after_abort == 0) fail("scatter_abort_split: no row was completed by its second burst after the abort");
  for (int port = 0; port < 2; port++) env.h.row_write[port].on_address = previous_hooks[port];
}

void test_scatter_abort_queue(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env);
  const Table first = env.create_table(432, 4000, 64, mk::kFp16, 0, Values::kHashed);
  const Table second = env.create_table(433, 4000, 32, mk::kFp32, 0, Values::kHashed);
  env.post(env.build_job(scatter_spec(first, env.random_bags(60, 10, 30, first.rows()), mk::kWeightedSum)));
  env.post(env.build_job(spec_for(second, env.random_bags(20, 5, 20, second.rows()))));
  env.post(env.build_job(scatter_spec(second, env.random_bags(20, 5, 20, second.rows()), mk::kMean)));
  env.ring();
  env.h.run_until([&] { return env.h.row_write[0].outstanding() + env.h.row_write[1].outstanding() > 4; }, 100000,
                  "row writes");
  env.abort_queue();
  finish(env, "scatter_abort_queue");
  if (env.record(0).code() != mk::kStatusAborted) fail("the running scatter-add job was not aborted");
  submit_scatter(env, first, env.random_bags(10, 1, 10, first.rows()));
  finish(env, "scatter_abort_queue");
  expect_status(env, 3, mk::kStatusOk);
}

// The first bag names 20 rows of dimension 1,024 on port 0 whose reads wait 2,000 cycles, so the
// bag cannot finish on the port, and the job is aborted once the bag's gradient is being read. Four
// such jobs would leave all 64 gradient words claimed if an aborted bag kept its 16, so the job after
// them would never start a bag.
void test_scatter_abort_then_scatter(Env& env) {
  start(env);
  const char* name = "scatter_abort_then_scatter";
  const Table table = env.create_table(456, 64, 1024, mk::kFp32, 4096, Values::kSmall, false, 0, 4096);
  const std::vector<uint64_t> rows = port_rows(0, 20);
  delay_rows(env, table, 0, table.rows(), 2000);

  for (uint32_t round = 0; round < 4; round++) {
    std::vector<uint64_t> first(rows.begin() + round, rows.end());
    first.insert(first.end(), rows.begin(), rows.begin() + round);
    const Bags bags = {first, std::vector<uint64_t>(first.begin(), first.begin() + 4)};
    const mk::JobDescriptor descriptor = env.build_job(scatter_spec(table, bags, mk::kWeightedSum));
    const uint64_t gradient = descriptor.gradient_address(0);
    uint64_t gradient_requested = UINT64_MAX;
    RowTraffic traffic(env);
    const auto row_hook = env.h.row[0].on_request;
    env.h.row[0].on_request = [&](const ReadBurst& burst, uint64_t cycle) {
      row_hook(burst, cycle);
      if (burst.address <= gradient && gradient < burst.address + 64ull * burst.beats &&
          gradient_requested == UINT64_MAX)
        gradient_requested = cycle;
    };
    const uint32_t seq = env.submit(descriptor);
    env.h.run_until([&] { return gradient_requested != UINT64_MAX; }, 20000, "the first bag's gradient read");
    env.h.run(100);

    if (traffic.row_read(table, first.back()))
      fail(format("%s: the first bag reached its last row before the abort", name));
    const AbortResult result = env.abort_job(seq);
    if (result.outcome != reg::kAbortTaken) fail(format("%s: abort outcome %u", name, result.outcome));
    finish(env, name);
    expect_status(env, seq, mk::kStatusAborted);
  }
  clear_delays(env);

  Bags next;
  for (uint32_t b = 0; b < 24; b++) next.push_back({rows[b % rows.size()], rows[(b * 7 + 3) % rows.size()]});
  const uint32_t after = submit_scatter(env, table, next, mk::kMean, mk::kOutFp16);
  finish(env, name);
  expect_status(env, after, mk::kStatusOk);
}

// jobs meeting on one table

void test_scatter_gather_order(Env& env) {
  start(env);
  const Table table = env.create_table(434, 80, 48, mk::kFp16);
  const Bags bags = env.random_bags(10, 1, 10, table.rows());
  env.post(env.build_job(spec_for(table, bags)));
  env.post(env.build_job(scatter_spec(table, env.random_bags(10, 1, 10, table.rows()), mk::kWeightedSum)));
  env.post(env.build_job(spec_for(table, bags, mk::kMean)));
  env.post(env.build_job(scatter_spec(table, env.random_bags(10, 1, 10, table.rows()), mk::kMean, mk::kOutBf16)));
  env.post(env.build_job(scatter_spec(table, env.random_bags(10, 1, 10, table.rows()), mk::kSum, mk::kOutFp16)));
  env.post(env.build_job(spec_for(table, bags, mk::kWeightedSum)));
  env.ring();
  finish(env, "scatter_gather_order");
  for (uint32_t seq = 0; seq < env.posted(); seq++) expect_status(env, seq, mk::kStatusOk);
}

// a gather fills the cache, a scatter-add with the cache off updates the same rows, and a gather
// with the cache on again must read the updated rows
void test_scatter_cache_stale(Env& env) {
  start(env, true);
  const Table table = env.create_table(435, 64, 64, mk::kFp32, 0, Values::kSmall, true);
  std::vector<uint64_t> all(64);
  for (uint64_t row = 0; row < 64; row++) all[row] = row;
  const Bags bags = split_bags(all, 8);
  submit(env, spec_for(table, bags));
  finish(env, "scatter_cache_stale");
  submit(env, spec_for(table, bags));
  finish(env, "scatter_cache_stale");
  if (read_counts(env).hits == 0) fail("scatter_cache_stale: the first gather left no line in the cache");

  write_cache_enable(env, false);
  submit_scatter(env, table, bags, mk::kWeightedSum);
  finish(env, "scatter_cache_stale");
  write_cache_enable(env, true);
  submit(env, spec_for(table, bags));
  finish(env, "scatter_cache_stale");
}

// CACHE_ENABLE and the way mask change while a scatter-add job runs; its reads are never looked up
void test_scatter_cache_toggle(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env, true);
  const Table table = env.create_table(436, 300, 64, mk::kFp16, 0, Values::kSmall, true);
  submit(env, spec_for(table, env.random_bags(20, 5, 20, table.rows())));
  finish(env, "scatter_cache_toggle");
  env.clear_counters();
  submit_scatter(env, table, env.random_bags(40, 5, 20, table.rows()), mk::kWeightedSum);
  for (int i = 0; i < 12 && env.record_count() < env.posted(); i++) {
    env.h.run(env.h.rng.range(50, 400));
    if (i % 3 == 2) {
      wait_way_change(env);
      env.write(reg::kCacheControl, (static_cast<uint32_t>(env.h.rng.range(0, 255)) << 8) | (i & 1));
    } else {
      write_cache_enable(env, i & 1);
    }
  }
  wait_way_change(env);
  env.write(reg::kCacheControl, 0xFF01);
  run_and_check(env);
  if (read_counts(env).hits) fail("a scatter-add read was served by the cache");
  submit(env, spec_for(table, env.random_bags(20, 5, 20, table.rows())));
  finish(env, "scatter_cache_toggle");
}

// power and reset

void test_scatter_qchannel(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env);
  const Table table = env.create_table(437, 2000, 64, mk::kFp32, 0, Values::kHashed);
  submit_scatter(env, table, env.random_bags(40, 10, 30, table.rows()));
  env.h.run_until([&] { return env.h.row_write[0].outstanding() + env.h.row_write[1].outstanding() > 2; }, 100000,
                  "row writes");
  if (env.h.request_quiescence()) fail("quiescence accepted with row writes outstanding");
  env.h.release_quiescence();
  finish(env, "scatter_qchannel");
  if (!env.h.request_quiescence()) fail("quiescence denied after the scatter-add job completed");
  env.h.run(40);
  env.h.release_quiescence();
  submit_scatter(env, table, env.random_bags(4, 1, 6, table.rows()));
  finish(env, "scatter_qchannel");
}

// an address waiting for awready, a burst waiting for write data and a burst waiting for its response,
// on either row manager
bool row_writes_in_flight(Env& env) {
  bool address = false;
  bool data = false;
  bool response = false;
  for (const RowWriteSubordinate& write : env.h.row_write) {
    address |= write.address_waiting();
    data |= write.wants_data();
    response |= write.responses_pending() > 0;
  }
  return address && data && response;
}

// A doorbell in the first cycle after reset waits while the block is stopped, then completes with
// pslverr and posts nothing, because reset cleared RING_ENABLE.
void doorbell_after_reset(Env& env) {
  env.reset_bookkeeping();
  env.h.release_reset();
  const uint64_t reads = env.h.control_read.bursts_accepted;
  env.h.apb_start(true, reg::kSqTail, 1);
  for (int i = 0; i < 12; i++) {
    env.h.step();
    if (env.h.pready()) fail("pready high while the block is stopped after reset");
    if (!env.h.qactive()) fail("qactive low with a doorbell waiting");
  }
  env.h.set_qreqn(true);
  env.h.run_until([&] { return !env.h.apb_busy(); }, 2000, "the doorbell after reset");
  if (!env.h.apb_last().error) fail("doorbell with RING_ENABLE cleared by reset completed without pslverr");
  env.h.run_until([&] { return env.h.qacceptn(); }, 2000, "qacceptn after reset");
  env.h.run(100);
  if (env.h.control_read.bursts_accepted != reads) fail("descriptor read after a doorbell refused after reset");
  check_reset_values(env);
}

// Two resets with row writes in flight on every write channel, the first followed by an APB read and
// the second by a doorbell in the first cycle after it, each then a job on the table as the reset
// left it.
void test_scatter_reset(Env& env) {
  env.h.set_knobs(knobs_for("long"));
  start(env);
  const Table table = env.create_table(438, 600, 128, mk::kFp32, 576, Values::kHashed, false, 32);
  for (int round = 0; round < 2; round++) {
    submit_scatter(env, table, env.random_bags(40, 10, 30, table.rows()), mk::kWeightedSum);
    env.h.run_until([&] { return row_writes_in_flight(env); }, 200000, "row writes in flight on AW, W and B");
    printf("scatter_reset: reset %d with %zu and %zu row write bursts outstanding, %d and %d addresses waiting, "
           "%zu and %zu responses pending\n", round, env.h.row_write[0].outstanding(), env.h.row_write[1].outstanding(),
           env.h.row_write[0].address_waiting(), env.h.row_write[1].address_waiting(),
           env.h.row_write[0].responses_pending(), env.h.row_write[1].responses_pending());
    env.h.assert_reset();
    env.h.run(6);
    if (round == 0) first_access_after_reset(env);
    else doorbell_after_reset(env);
    env.configure();
    env.write_table(table.index, table.descriptor);
    env.clear_counters();
    submit_scatter(env, table, env.random_bags(20, 5, 20, table.rows()), mk::kMean, mk::kOutFp16);
    finish(env, "scatter_reset");
    expect_status(env, 0, mk::kStatusOk);
  }
}

void test_scatter_clock_gating_off(Env& env) {
  start(env);
  env.write(reg::kPowerControl, 0);
  const Table table = env.create_table(439, 200, 80, mk::kBf16);
  submit_scatter(env, table, env.random_bags(20, 1, 20, table.rows()), mk::kWeightedSum, mk::kOutFp16);
  submit(env, spec_for(table, env.random_bags(10, 1, 10, table.rows())));
  finish(env, "scatter_clock_gating_off");
  env.write(reg::kPowerControl, 1);
  submit_scatter(env, table, env.random_bags(10, 1, 10, table.rows()), mk::kMean);
  finish(env, "scatter_clock_gating_off");
}

// After a scatter-add job on both ports and the hold of the unit enables, an idle stretch must have
// no edge of either port clock, so the gradient buffer and the row writer draw no clock. A second
// job must start both clocks again.
void test_scatter_clock_gating_idle(Env& env) {
  if (!env.h.options.has("port_clock_probe")) fail("scatter_clock_gating_idle needs +port_clock_probe");
  constexpr uint64_t kHoldCycles = 16 + 8;
  constexpr uint32_t kPortEnables = 3u << 10;
  start(env);
  const Table table = env.create_table(446, 400, 128, mk::kFp16);
  const uint64_t idle_cycles = env.h.options.number("idle_cycles", 2000);

  for (int round = 0; round < 2; round++) {
    uint64_t before[kProbePorts][kPortClockEvents];
    std::copy(&port_clock_events[0][0], &port_clock_events[0][0] + kProbePorts * kPortClockEvents, &before[0][0]);
    submit_scatter(env, table, env.random_bags(20, 10, 20, table.rows()), mk::kWeightedSum);
    finish(env, "scatter_clock_gating_idle");
    for (int port = 0; port < kProbePorts; port++) {
      const uint64_t edges = port_clock_events[port][kPortEdge] - before[port][kPortEdge];
      const uint64_t gradient = port_clock_events[port][kPortGradientEnable] - before[port][kPortGradientEnable];
      const uint64_t writer = port_clock_events[port][kPortWriterBusy] - before[port][kPortWriterBusy];
      printf("scatter_clock_gating_idle: job %d port %d: %llu clock edges, %llu with a gradient buffer enable, "
             "%llu with the row writer busy\n",
             round, port, (unsigned long long)edges, (unsigned long long)gradient, (unsigned long long)writer);
      if (edges == 0 || gradient == 0 || writer == 0)
        fail(format("scatter_clock_gating_idle: job %d port %d: no clock, gradient buffer access or row write seen",
                    round, port));
    }

    env.h.run(kHoldCycles);
    std::copy(&port_clock_events[0][0], &port_clock_events[0][0] + kProbePorts * kPortClockEvents, &before[0][0]);
    env.h.run(idle_cycles);
    for (int port = 0; port < kProbePorts; port++) {
      const uint64_t edges = port_clock_events[port][kPortEdge] - before[port][kPortEdge];
      printf("scatter_clock_gating_idle: idle after job %d port %d: %llu clock edges in %llu cycles\n", round, port,
             (unsigned long long)edges, (unsigned long long)idle_cycles);
      if (edges != 0)
        fail(format("scatter_clock_gating_idle: port %d clock ran %llu edges while idle after job %d", port,
                    (unsigned long long)edges, round));
    }
    const ApbResult status = env.h.apb_read(reg::kPowerStatus);
    if (status.error || (status.data & kPortEnables) != 0)
      fail(format("scatter_clock_gating_idle: POWER_STATUS 0x%08x after the idle stretch, port enables set",
                  status.data));
  }
  expect_both_ports(env);
  expect_written(env, "scatter_clock_gating_idle");
}

// random jobs of both kinds on a few shared tables
void test_scatter_random(Env& env) {
  start(env, true);
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 5; t++) {
    const uint32_t format = kTableFormats[env.h.rng.range(0, 2)];
    const uint32_t dim = static_cast<uint32_t>(env.h.rng.chance(20) ? env.h.rng.range(300, 1024) : env.h.rng.range(8, 200));
    const uint32_t size = mk::row_bytes(format, dim);
    const uint32_t pitch = ((size + 3) / 4) * 4 + 4 * static_cast<uint32_t>(env.h.rng.chance(50) ? 0 : env.h.rng.range(0, 20));
    tables.push_back(env.create_table(440 + t, env.h.rng.range(8, 300), dim, format, pitch,
                                      env.h.rng.chance(25) ? Values::kSpecials : Values::kSmall, env.h.rng.chance(50),
                                      4 * static_cast<uint32_t>(env.h.rng.range(0, 15))));
  }

  // +errors=1 answers a byte of one row of each table with an error on reads and of another on
  // writes, fails some gradient vectors and draws the abort rule. A job that may end in an abort or
  // leaves a row whose write failed is checked before the next is posted, because the rows it leaves
  // are known only then, and a failed row is written again since its bytes are undefined.
  const bool errors = env.h.options.has("errors");
  if (errors)
    for (const Table& table : tables) {
      const uint32_t size = mk::row_bytes(table.format(), table.dim());
      for (bool write : {false, true}) {
        mk::ErrorRange range = error_at(row_address(table, env.h.rng.range(0, table.rows() - 1)) +
                                            env.h.rng.range(0, size - 1),
                                        env.h.rng.chance(50) ? 2 : 3, write);
        add_error(env, range);
      }
    }

  const uint32_t jobs = static_cast<uint32_t>(env.h.options.number("jobs", 14));
  for (uint32_t j = 0; j < jobs; j++) {
    const Table& table = tables[env.h.rng.range(0, tables.size() - 1)];
    const bool scatter = env.h.rng.chance(70);
    const uint32_t max_bag = table.dim() > 256 ? 6 : 24;
    JobSpec spec = spec_for(table,
                            env.random_bags(static_cast<uint32_t>(env.h.rng.range(0, 24)), 0, max_bag, table.rows(),
                                            env.h.rng.chance(20) ? 3 : 0),
                            kScatterPoolings[env.h.rng.range(0, 2)], kGradientFormats[env.h.rng.range(0, 2)]);
    spec.scatter = scatter;
    spec.index64 = env.h.rng.chance(40);
    spec.irq = env.h.rng.chance(50);
    spec.weights = env.h.rng.chance(20) ? Values::kSpecials : Values::kSmall;
    spec.gradients = env.h.rng.chance(20) ? Values::kSpecials : Values::kSmall;
    spec.stride_extra = env.h.rng.chance(30) ? 4 * static_cast<uint32_t>(env.h.rng.range(1, 20)) : 0;
    spec.first_position = env.h.rng.range(0, 5);
    if (errors) spec.abort_rule = env.h.rng.chance(30);
    const mk::JobDescriptor descriptor = env.build_job(spec);
    if (errors && scatter && descriptor.bags && env.h.rng.chance(25)) {
      const uint32_t bag = static_cast<uint32_t>(env.h.rng.range(0, descriptor.bags - 1));
      const uint32_t bytes = table.dim() * mk::output_element_bytes(spec.output_format);
      add_error(env, error_at(descriptor.gradient_address(bag) + env.h.rng.range(0, bytes - 1), 2, false));
    }
    const uint32_t seq = env.post(descriptor);
    const mk::ScatterPrediction& prediction = env.prediction(seq).scatter;
    std::vector<uint64_t> failed_rows;
    for (const mk::ScatterRow& row : prediction.rows)
      if (row.write_error && row.may_write()) failed_rows.push_back(row.index);
    if (errors && (prediction.any_prefix || !failed_rows.empty())) {
      env.ring();
      finish(env, "scatter_random");
      for (uint64_t row : failed_rows) env.fill_row(table, row, Values::kSmall);
      env.write(reg::kCacheInvalidate, 1);
      continue;
    }
    if (env.h.rng.chance(40)) {
      env.ring();
      env.h.run(env.h.rng.range(0, 400));
    }
  }
  env.ring();
  finish(env, "scatter_random");
  expect_written(env, "scatter_random");
}

// rtl rows against float64

std::string hex_bytes(const uint8_t* bytes, size_t size) {
  std::string text;
  for (size_t i = 0; i < size; i++) text += format("%02x", bytes[i]);
  return text;
}

// Nine rounds of one scatter-add job on each of nine tables (three formats, dimensions 8, 33 and
// 100), each round with its own pooling and gradient format. After each round every row of every
// table is dumped with its value before the round, the coefficient and gradient of each of its
// updates in index order and its value after the round, and check_scatter.py --rtl checks it
// against float64 with the bound of the specification.
void test_scatter_float64(Env& env) {
  start(env);
  std::vector<Table> tables;
  uint32_t index = 460;
  for (uint32_t format : kTableFormats)
    for (uint32_t dim : {8u, 33u, 100u})
      tables.push_back(env.create_table(index++, 24, dim, format, 0, dim == 33 ? Values::kSpecials : Values::kSmall));

  char path[] = "/tmp/mk_scatter_XXXXXX";
  const int handle = mkstemp(path);
  if (handle < 0) fail("cannot create the dump file");
  FILE* file = fdopen(handle, "w");
  if (!file) fail("cannot open the dump file");
  size_t lines = 0;
  size_t updates = 0;

  for (uint32_t round = 0; round < 9; round++) {
    const uint32_t pooling = kScatterPoolings[round % 3];
    const uint32_t gradient_format = kGradientFormats[round / 3];
    struct Job {
      const Table* table = nullptr;
      JobSpec spec;
      mk::JobDescriptor descriptor;
      uint32_t seq = 0;
      std::vector<std::vector<uint8_t>> before;
    };
    std::vector<Job> jobs;
    for (const Table& table : tables) {
      Job job;
      job.table = &table;
      const Values values = table.dim() == 33 ? Values::kSpecials : Values::kSmall;
      Bags bags = env.random_bags(6, 0, 16, table.rows(), 4);
      bags.push_back(std::vector<uint64_t>(20, env.h.rng.range(0, table.rows() - 1)));
      job.spec = scatter_spec(table, bags, pooling, gradient_format);
      job.spec.weights = values;
      job.spec.gradients = values;
      job.spec.index64 = env.h.rng.chance(50);
      job.descriptor = env.build_job(job.spec);
      const uint32_t size = mk::row_bytes(table.format(), table.dim());
      for (uint64_t row = 0; row < table.rows(); row++) {
        job.before.emplace_back(size);
        env.h.memory.read(row_address(table, row), job.before.back().data(), size);
      }
      job.seq = env.post(job.descriptor);
      jobs.push_back(std::move(job));
    }
    env.ring();
    run_and_check(env);

    for (const Job& job : jobs) {
      const uint32_t status = env.record(job.seq).code();
      if (status != mk::kStatusOk && status != mk::kStatusOkFlagged)
        fail(format("scatter_float64: job %u completed with %s", job.seq, mk::status_name(status)));
      const Table& table = *job.table;
      const mk::JobDescriptor& d = job.descriptor;
      const uint32_t size = mk::row_bytes(table.format(), table.dim());
      const uint32_t gradient_bytes = table.dim() * mk::output_element_bytes(gradient_format);

      // updates of each row in index order; an out-of-range index updates nothing
      std::vector<std::string> coefficients(table.rows());
      std::vector<std::string> gradients(table.rows());
      std::vector<uint32_t> counts(table.rows());
      std::vector<uint8_t> gradient(gradient_bytes);
      uint64_t position = 0;
      for (size_t b = 0; b < job.spec.bags.size(); b++) {
        const auto& bag = job.spec.bags[b];
        env.h.memory.read(d.gradient_address(static_cast<uint32_t>(b)), gradient.data(), gradient_bytes);
        for (uint64_t row : bag) {
          const uint32_t weight = pooling == mk::kWeightedSum ? env.h.memory.read32(d.weight_base + 4 * position) : 0;
          position++;
          if (row >= table.rows()) continue;
          const uint32_t coefficient = mk::scatter_coefficient(pooling, weight, static_cast<uint32_t>(bag.size()));
          const char* comma = counts[row] ? "," : "";
          coefficients[row] += format("%s%08x", comma, coefficient);
          gradients[row] += comma + hex_bytes(gradient.data(), gradient_bytes);
          counts[row]++;
          updates++;
        }
      }

      std::vector<uint8_t> after(size);
      for (uint64_t row = 0; row < table.rows(); row++) {
        env.h.memory.read(row_address(table, row), after.data(), size);
        fprintf(file, "%u %u %u %s %s %s %u %s\n", table.format(), table.dim(), counts[row],
                hex_bytes(job.before[row].data(), size).c_str(), counts[row] ? coefficients[row].c_str() : "-",
                counts[row] ? gradients[row].c_str() : "-", gradient_format, hex_bytes(after.data(), size).c_str());
        lines++;
      }
    }
  }
  fclose(file);
  printf("dumped %zu rows of the RTL with %zu updates to %s\n", lines, updates, path);
  fflush(stdout);
  const std::string command = std::string("python3 dv/check/check_scatter.py --rtl ") + path;
  const int code = std::system(command.c_str());
  if (!env.h.options.has("keep_dump")) unlink(path);
  if (code != 0) fail(format("float64 check of the RTL rows failed or could not run (status %d)", code));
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

// unique rows of a one-million-row table, drawn by a multiplicative step
std::vector<uint64_t> unique_rows(Env& env, uint64_t rows, size_t count) {
  const uint64_t offset = env.h.rng.range(0, rows - 1);
  std::vector<uint64_t> chosen(count);
  for (size_t k = 0; k < count; k++) chosen[k] = (offset + k * 0x9E3779B1ull) % rows;
  return chosen;
}

void scatter_throughput(Env& env, const char* name, bool shared, double target) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  env.h.shared_bandwidth = shared || env.h.options.has("shared");
  target = env.h.options.has("target") ? env.h.options.number("target", 0) / 100.0 : target;
  start(env);
  const Table table = env.create_table(450, 1u << 20, 128, mk::kFp16, 0, Values::kHashed);
  const uint32_t bags = static_cast<uint32_t>(env.h.options.number("bags", 100));
  env.clear_counters();
  submit_scatter(env, table, split_bags(unique_rows(env, table.rows(), bags * 40ull), 40));

  // a waveform for power takes a steady window once both ports read and write rows
  if (env.h.options.has("vcd")) {
    env.h.run_until([&] { return env.h.activity[0].write_beats > 1000 && env.h.activity[1].write_beats > 1000; },
                    100000, "steady row writes");
    const uint64_t window_cycles = env.h.options.number("trace_cycles", 2000);
    const uint64_t window_start[2] = {env.h.activity[0].data_cycles, env.h.activity[1].data_cycles};
    env.h.trace_start();
    env.h.run(window_cycles);
    env.h.trace_stop();
    printf("%s: steady window of %llu cycles, port 0 %.1f%% port 1 %.1f%%\n", name,
           (unsigned long long)window_cycles,
           100.0 * double(env.h.activity[0].data_cycles - window_start[0]) / double(window_cycles),
           100.0 * double(env.h.activity[1].data_cycles - window_start[1]) / double(window_cycles));
  }

  finish(env, name);
  report_activity(env, name);
  const double port0 = env.h.activity[0].fraction();
  const double port1 = env.h.activity[1].fraction();
  if (target > 0 && (port0 < target || port1 < target))
    fail(format("%s: data-cycle fraction %.1f%% and %.1f%%, below %.0f%%", name, 100 * port0, 100 * port1,
                100 * target));
}

void test_perf_scatter_fp16_d128(Env& env) { scatter_throughput(env, "perf_scatter_fp16_d128", true, 0.80); }

void test_perf_scatter_fp16_d128_separate(Env& env) {
  scatter_throughput(env, "perf_scatter_fp16_d128_separate", false, 0);
}

void test_perf_scatter_zipf(Env& env) {
  env.h.set_knobs(knobs_for("perf"));
  env.h.shared_bandwidth = true;
  start(env);
  const uint64_t rows = 1000000;
  const Table table = env.create_table(451, rows, 64, mk::kFp32, 0, Values::kHashed);
  const double s = 1.05;
  std::vector<double> cdf(rows);
  double total = 0;
  for (uint64_t k = 0; k < rows; k++) {
    total += 1.0 / std::pow(double(k + 1), s);
    cdf[k] = total;
  }
  Bags bags(static_cast<uint32_t>(env.h.options.number("bags", 150)));
  uint64_t occurrences[2] = {0, 0};
  for (auto& bag : bags)
    for (int i = 0; i < 40; i++) {
      const double u = env.h.rng.uniform() * total;
      const uint64_t rank = std::lower_bound(cdf.begin(), cdf.end(), u) - cdf.begin();
      bag.push_back((std::min(rank, rows - 1) * 0x9E3779B1ull + 12345) % rows);
      occurrences[mk::row_port(bag.back())]++;
    }
  env.clear_counters();
  submit_scatter(env, table, bags, mk::kWeightedSum);
  finish(env, "perf_scatter_zipf");
  report_activity(env, "perf_scatter_zipf");
  for (int port = 0; port < 2; port++) {
    const ScatterTraffic& t = env.scatter_traffic[port];
    printf("perf_scatter_zipf: port %d %llu occurrences, %llu row reads (%.3f a occurrence), so %llu joins or waits\n",
           port, (unsigned long long)occurrences[port], (unsigned long long)t.row_reads,
           occurrences[port] ? double(t.row_reads) / double(occurrences[port]) : 0.0,
           (unsigned long long)(occurrences[port] - std::min(occurrences[port], t.row_reads)));
  }
}

void test_perf_scatter_one_row(Env& env) {
  env.h.set_knobs(knobs_for("perf"));
  env.h.shared_bandwidth = true;
  start(env);
  const Table table = env.create_table(452, 1u << 20, 128, mk::kFp16, 0, Values::kHashed);
  const uint32_t bags = static_cast<uint32_t>(env.h.options.number("bags", 40));
  env.clear_counters();
  const uint64_t doorbell = env.h.cycle;
  submit_scatter(env, table, Bags(bags, std::vector<uint64_t>(40, 31337)));
  finish(env, "perf_scatter_one_row");
  report_activity(env, "perf_scatter_one_row");
  printf("perf_scatter_one_row: %u occurrences of one row in %llu cycles from the doorbell, %llu row reads\n",
         bags * 40, (unsigned long long)(env.h.cycle - doorbell),
         (unsigned long long)(env.scatter_traffic[0].row_reads + env.scatter_traffic[1].row_reads));
}

const TestRegistration registrations[] = {
    {"scatter_formats", test_scatter_formats},
    {"scatter_repeat_pending", test_scatter_repeat_pending},
    {"scatter_across_bags", test_scatter_across_bags},
    {"scatter_alternating", test_scatter_alternating},
    {"scatter_same_row", test_scatter_same_row},
    {"scatter_close_recur", test_scatter_close_recur},
    {"scatter_victim_busy", test_scatter_victim_busy},
    {"scatter_small_rows", test_scatter_small_rows},
    {"scatter_shared_beat", test_scatter_shared_beat},
    {"scatter_rows_4k", test_scatter_rows_4k},
    {"scatter_odd_rows", test_scatter_odd_rows},
    {"scatter_range", test_scatter_range},
    {"scatter_row_error_zero", test_scatter_row_error_zero},
    {"scatter_row_error_abort", test_scatter_row_error_abort},
    {"scatter_write_slverr", test_scatter_write_slverr},
    {"scatter_reuse_read_error", test_scatter_reuse_read_error},
    {"scatter_gradient_error", test_scatter_gradient_error},
    {"scatter_array_error", test_scatter_array_error},
    {"scatter_invalid", test_scatter_invalid},
    {"scatter_abort_inflight", test_scatter_abort_inflight},
    {"scatter_abort_split", test_scatter_abort_split},
    {"scatter_abort_queue", test_scatter_abort_queue},
    {"scatter_abort_then_scatter", test_scatter_abort_then_scatter},
    {"scatter_gather_order", test_scatter_gather_order},
    {"scatter_cache_stale", test_scatter_cache_stale},
    {"scatter_cache_toggle", test_scatter_cache_toggle},
    {"scatter_qchannel", test_scatter_qchannel},
    {"scatter_reset", test_scatter_reset},
    {"scatter_clock_gating_off", test_scatter_clock_gating_off},
    {"scatter_clock_gating_idle", test_scatter_clock_gating_idle},
    {"scatter_random", test_scatter_random},
    {"scatter_float64", test_scatter_float64},
    {"perf_scatter_fp16_d128", test_perf_scatter_fp16_d128},
    {"perf_scatter_fp16_d128_separate", test_perf_scatter_fp16_d128_separate},
    {"perf_scatter_zipf", test_perf_scatter_zipf},
    {"perf_scatter_one_row", test_perf_scatter_one_row},
};

}  // namespace

}  // namespace tb
