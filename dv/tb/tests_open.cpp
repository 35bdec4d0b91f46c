#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kLateCycles = 3000;

JobSpec scatter_job(const Table& table, const Bags& bags, uint32_t pooling = mk::kSum,
                    uint32_t gradient_format = mk::kOutFp32) {
  JobSpec spec = spec_for(table, bags, pooling, gradient_format);
  spec.scatter = true;
  return spec;
}

std::vector<uint64_t> rows_of_port(uint32_t port, size_t count, uint64_t first = 0) {
  std::vector<uint64_t> rows;
  for (uint64_t row = first; rows.size() < count; row++)
    if (mk::row_port(row) == port) rows.push_back(row);
  return rows;
}

void delay_bytes(Env& env, uint64_t base, uint64_t size, uint32_t cycles) {
  DelayRange range;
  range.base = base;
  range.size = size;
  range.cycles = cycles;
  for (auto& port : env.h.row) port.delays.push_back(range);
}

size_t log_count(const Env& env, uint32_t code, uint32_t seq, uint64_t detail) {
  size_t count = 0;
  for (const mk::LogEntry& entry : env.last_log.entries)
    count += entry.code == code && entry.seq == seq && entry.detail == detail;
  return count;
}

size_t log_count(const Env& env, uint32_t code, uint32_t seq) {
  size_t count = 0;
  for (const mk::LogEntry& entry : env.last_log.entries) count += entry.code == code && entry.seq == seq;
  return count;
}

// The cycle in which the reads of a range on one row manager were first seen outstanding, and the
// cycle in which none was left, that is when the last beat was answered.
class ReadWatch {
 public:
  struct Range {
    int port = 0;
    uint64_t base = 0;
    uint64_t size = 0;
    uint64_t issued = UINT64_MAX;
    uint64_t answered = UINT64_MAX;
  };

  explicit ReadWatch(Env& env) : env_(env) {
    env_.h.cycle_hooks.push_back([this] {
      for (Range& range : ranges_) {
        const size_t outstanding = env_.h.row[range.port].outstanding_in(range.base, range.size);
        if (outstanding && range.issued == UINT64_MAX) range.issued = env_.h.cycle;
        if (!outstanding && range.issued != UINT64_MAX && range.answered == UINT64_MAX)
          range.answered = env_.h.cycle;
      }
    });
    hook_ = env_.h.cycle_hooks.size();
  }
  ~ReadWatch() {
    if (env_.h.cycle_hooks.size() == hook_) env_.h.cycle_hooks.pop_back();
  }

  size_t add(int port, uint64_t base, uint64_t size) {
    ranges_.push_back({port, base, size});
    return ranges_.size() - 1;
  }
  const Range& operator[](size_t k) const { return ranges_.at(k); }

 private:
  Env& env_;
  std::vector<Range> ranges_;
  size_t hook_ = 0;
};

// COUNT_STALLS of one scatter-add job, with the cycles from its doorbell to its last check
uint64_t job_stalls(Env& env, const mk::JobDescriptor& descriptor, const char* name, uint64_t* cycles) {
  env.clear_counters();
  const uint64_t doorbell = env.h.cycle;
  const uint32_t seq = env.submit(descriptor);
  check_finished(env, name);
  expect_status(env, seq, mk::kStatusOk);
  *cycles = env.h.cycle - doorbell;
  return env.read_counter(reg::kCountStalls);
}

void expect_entries(Env& env, uint32_t seq, uint64_t port0, uint64_t port1, const char* name) {
  const mk::ScatterPrediction& s = env.prediction(seq).scatter;
  if (s.entries[0] != port0 || s.entries[1] != port1)
    fail(format("%s: the model predicts %llu and %llu reorder-buffer entries, the case needs %llu and %llu", name,
                (unsigned long long)s.entries[0], (unsigned long long)s.entries[1], (unsigned long long)port0,
                (unsigned long long)port1));
}

// Entries of a scatter-add job that the reorder buffer does not take are counted, waits in front of it
// are not. Port 0 has every row, so port 1 never has an entry to allocate.
void test_open_scatter_stalls(Env& env) {
  const char* name = "open_scatter_stalls";
  env.h.set_knobs(knobs_for("fast"));
  start(env);
  const uint32_t late = 4000;
  uint64_t cycles = 0;

  // 300 occurrences of one row whose read answers late: the gradient load, the open and 299 joins
  // need 301 entries, so the joins behind the first 256 wait for the open's release
  const Table joins = env.create_table(600, 64, 16, mk::kFp32);
  const uint64_t row = rows_of_port(0, 1)[0];
  delay_rows(env, joins, row, 1, late);
  mk::JobDescriptor d = env.build_job(scatter_job(joins, {std::vector<uint64_t>(300, row)}));
  uint64_t stalls = job_stalls(env, d, name, &cycles);
  expect_entries(env, env.posted() - 1, 301, 0, name);
  printf("%s: 300 joins of a row answered %u cycles late: %llu stall cycles in %llu cycles\n", name, late,
         (unsigned long long)stalls, (unsigned long long)cycles);
  if (stalls < late / 2 || stalls > cycles)
    fail(format("%s: COUNT_STALLS %llu with joins waiting for entries, expected %u to %llu", name,
                (unsigned long long)stalls, late / 2, (unsigned long long)cycles));
  clear_delays(env);

  // 80 rows answered late in one bag: the 65th waits for room for a row, with 65 entries in use
  const Table rows = env.create_table(601, 256, 16, mk::kFp32);
  const std::vector<uint64_t> distinct = rows_of_port(0, 80);
  delay_rows(env, rows, 0, rows.rows(), late);
  d = env.build_job(scatter_job(rows, {distinct}));
  {
    RowTraffic traffic(env);
    stalls = job_stalls(env, d, name, &cycles);
    expect_entries(env, env.posted() - 1, 81, 0, name);
    const std::vector<uint64_t>& requests = traffic.cycles(0);
    printf("%s: 80 rows answered %u cycles late: %zu reads, %llu stall cycles\n", name, late, requests.size(),
           (unsigned long long)stalls);
    if (requests.size() != 81 || requests[65] - requests[0] < late / 2)
      fail(format("%s: the 65th row did not wait for room (%zu reads)", name, requests.size()));
    if (stalls != 0)
      fail(format("%s: COUNT_STALLS %llu while a row waited for room, expected 0", name, (unsigned long long)stalls));
  }
  clear_delays(env);

  // one FP32 row of dimension 1,024 in twelve bags with FP16 gradients, the first answered late:
  // four vectors fill the gradient buffer and the fifth bag waits for room
  const Table wide = env.create_table(602, 8, 1024, mk::kFp32, 4096, Values::kSmall, false, 0, 4096);
  JobSpec spec = scatter_job(wide, Bags(12, std::vector<uint64_t>{row}), mk::kSum, mk::kOutFp16);
  spec.stride_extra = 64;
  d = env.build_job(spec);
  const uint32_t vector_bytes = wide.dim() * 2;
  delay_bytes(env, d.gradient_address(0), vector_bytes, late);
  {
    ReadWatch watch(env);
    std::vector<size_t> vectors;
    for (uint32_t b = 0; b < 12; b++) vectors.push_back(watch.add(0, d.gradient_address(b), vector_bytes));
    stalls = job_stalls(env, d, name, &cycles);
    expect_entries(env, env.posted() - 1, 24, 0, name);
    printf("%s: twelve bags of one wide row, first gradient answered %u cycles late: fifth gradient read %llu "
           "cycles after the first, %llu stall cycles\n", name, late,
           (unsigned long long)(watch[vectors[4]].issued - watch[vectors[0]].issued), (unsigned long long)stalls);
    if (watch[vectors[4]].issued - watch[vectors[0]].issued < late / 2)
      fail(format("%s: the fifth bag's gradient did not wait for room", name));
    if (stalls != 0)
      fail(format("%s: COUNT_STALLS %llu while a gradient waited for room, expected 0", name,
                  (unsigned long long)stalls));
  }
  clear_delays(env);

  // a row closed for the 65th and named again waits for its write-back, held at AW for 2,000 cycles
  const Table back = env.create_table(603, 256, 16, mk::kFp32);
  std::vector<uint64_t> bag = rows_of_port(0, 65);
  bag.push_back(bag.front());
  d = env.build_job(scatter_job(back, {bag}));
  {
    RowTraffic traffic(env);
    RowWriteSubordinate& write = env.h.row_write[0];
    write.hold_address = true;
    env.clear_counters();
    const uint64_t doorbell = env.h.cycle;
    const uint32_t seq = env.submit(d);
    env.h.run_until([&] { return write.address_waiting(); }, 20000, "the first row write");
    env.h.run(2000);
    const uint64_t released = env.h.cycle;
    write.hold_address = false;
    check_finished(env, name);
    expect_status(env, seq, mk::kStatusOk);
    expect_entries(env, seq, 67, 0, name);
    cycles = env.h.cycle - doorbell;
    stalls = env.read_counter(reg::kCountStalls);
    const uint64_t line = row_lines(back, bag.front()).first;
    const std::vector<uint64_t>& requests = traffic.cycles(0);
    printf("%s: a row named again while its write was held: read %u times, last read %llu cycles after the "
           "release, %llu stall cycles\n", name, traffic.reads_of(line),
           (unsigned long long)(requests.back() - released), (unsigned long long)stalls);
    if (traffic.reads_of(line) != 2 || requests.back() < released)
      fail(format("%s: the row named again was not read again after its write-back", name));
    if (stalls != 0)
      fail(format("%s: COUNT_STALLS %llu while a row waited for its write-back, expected 0", name,
                  (unsigned long long)stalls));
  }
}

// Read errors answered after a scatter-add job's abort are not logged, by software abort and by the
// abort rule
void test_open_scatter_abort_read_log(Env& env) {
  const char* name = "open_scatter_abort_read_log";
  env.h.set_knobs(knobs_for("fast"));
  start(env);
  const std::vector<uint64_t> even = rows_of_port(0, 8);
  const std::vector<uint64_t> odd = rows_of_port(1, 8);

  ReadWatch watch(env);

  // ABORT_JOB, then ABORT_QUEUE, once a failing row read on port 0 and a failing gradient read on
  // port 1 are issued
  for (int round = 0; round < 2; round++) {
    const bool queue = round == 1;
    const Table table = env.create_table(610 + round, 64, 16, mk::kFp32);
    const uint64_t failing = even[0];
    JobSpec spec =
        scatter_job(table, {{failing, even[1], odd[0], even[2]}, {odd[1], odd[2], odd[3]}, {even[3], odd[4]}},
                    mk::kWeightedSum);
    spec.stride_extra = 128;
    const mk::JobDescriptor d = env.build_job(spec);
    const uint64_t gradient = d.gradient_address(1);
    add_error(env, error_at(row_address(table, failing) + 4, kRespSlverr, false));
    add_error(env, error_at(gradient + 8, kRespDecerr, false));
    delay_rows(env, table, failing, 1, kLateCycles);
    delay_bytes(env, gradient, 64, kLateCycles);

    const size_t row_read = watch.add(0, row_address(table, failing), table.pitch());
    const size_t gradient_read = watch.add(1, gradient, 64);
    const uint32_t seq = env.submit(d);
    const mk::JobPrediction& p = env.prediction(seq);
    bool row_fails = false;
    for (const mk::ScatterRow& row : p.scatter.rows) row_fails |= row.index == failing && row.read_error;
    if (!row_fails || p.scatter.gradients.size() != 3 || !p.scatter.gradients[1].read_error ||
        p.scatter.gradients[1].ports != 2u)
      fail(format("%s: the model does not predict the failing row read on port 0 and gradient read on port 1",
                  name));
    env.h.run_until([&] { return watch[row_read].issued != UINT64_MAX && watch[gradient_read].issued != UINT64_MAX; },
                    20000, "the failing reads");
    const AbortResult result = queue ? env.abort_queue() : env.abort_job(seq);
    if (result.outcome != reg::kAbortTaken) fail(format("%s: abort outcome %u", name, result.outcome));
    check_finished(env, name);
    expect_status(env, seq, mk::kStatusAborted);
    printf("%s: %s in cycle %llu, failing row answered in %llu, failing gradient in %llu\n", name,
           queue ? "ABORT_QUEUE" : "ABORT_JOB", (unsigned long long)result.cycle,
           (unsigned long long)watch[row_read].answered, (unsigned long long)watch[gradient_read].answered);
    if (watch[row_read].answered <= result.cycle || watch[gradient_read].answered <= result.cycle)
      fail(format("%s: a failing read was answered before the abort", name));
    if (log_count(env, mk::kLogRowRead, seq))
      fail(format("%s: %zu row read errors logged, whose responses all came after the software abort", name,
                  log_count(env, mk::kLogRowRead, seq)));
    clear_delays(env);
    clear_errors(env);
  }

  // abort rule: a failing read on port 0 aborts the job while a failing read on port 1, issued first,
  // is answered late
  const Table other = env.create_table(612, 64, 16, mk::kFp32);
  const uint64_t aborting = even[1];
  const uint64_t late = odd[0];
  add_error(env, error_at(row_address(other, aborting) + 20, kRespSlverr, false));
  add_error(env, error_at(row_address(other, late) + 36, kRespDecerr, false));
  delay_rows(env, other, late, 1, kLateCycles);
  JobSpec rule = scatter_job(other, {{late, aborting, even[2]}, {even[3], odd[2]}}, mk::kMean);
  rule.abort_rule = true;
  const size_t aborting_read = watch.add(0, row_address(other, aborting), other.pitch());
  const size_t late_read = watch.add(1, row_address(other, late), other.pitch());
  const uint32_t rule_seq = submit(env, rule);
  check_finished(env, name);
  expect_status(env, rule_seq, mk::kStatusReadError);
  const uint64_t aborting_answer = watch[aborting_read].answered;
  const uint64_t late_answer = watch[late_read].answered;
  printf("%s: abort rule, aborting row answered in cycle %llu, late row in %llu\n", name,
         (unsigned long long)aborting_answer, (unsigned long long)late_answer);

  // the abort watch reads the log within a few hundred cycles of the aborting entry
  if (aborting_answer == UINT64_MAX || late_answer == UINT64_MAX || late_answer < aborting_answer + 1000)
    fail(format("%s: the late failing read was not answered well after the aborting one", name));
  if (!log_count(env, mk::kLogRowRead, rule_seq, row_address(other, aborting)))
    fail(format("%s: the aborting row read error was not logged", name));
  if (log_count(env, mk::kLogRowRead, rule_seq, row_address(other, late)))
    fail(format("%s: the row read error answered after the aborting entry was read was logged", name));
  clear_delays(env);
  clear_errors(env);
}

// cycle of the first error response of a row write burst at the given address
struct WriteErrorWatch {
  uint64_t address = 0;
  uint64_t cycle = UINT64_MAX;
  uint64_t first_address = UINT64_MAX;
};

void watch_row_writes(Env& env, int port, WriteErrorWatch& watch) {
  RowWriteSubordinate& write = env.h.row_write[port];
  const auto address_hook = write.on_address;
  const auto response_hook = write.on_response;
  write.on_address = [&watch, address_hook](RowWriteBurst& burst, uint64_t cycle) {
    if (address_hook) address_hook(burst, cycle);
    if (watch.first_address == UINT64_MAX) watch.first_address = burst.address;
  };
  write.on_response = [&watch, response_hook](const RowWriteBurst& burst, uint64_t cycle) {
    if (response_hook) response_hook(burst, cycle);
    if (burst.address == watch.address && burst.response && watch.cycle == UINT64_MAX) watch.cycle = cycle;
  };
}

// Row W of port 1 is written back with an error early, closed for the 65th row of the first bag,
// while the second bag's rows on port 0 answer late and keep the job running.
mk::JobDescriptor write_error_job(Env& env, const Table& table, uint64_t* written) {
  const std::vector<uint64_t> odd = rows_of_port(1, 65);
  const std::vector<uint64_t> even = rows_of_port(0, 8);
  *written = odd[0];
  add_error(env, error_at(row_address(table, odd[0]) + 8, kRespSlverr, true));
  for (uint64_t row : even) delay_rows(env, table, row, 1, kLateCycles);
  return env.build_job(scatter_job(table, {odd, even}, mk::kWeightedSum));
}

// A write error answered before or after an abort never decides the job's status, and it is logged
void test_open_write_error_abort(Env& env) {
  const char* name = "open_write_error_abort";
  env.h.set_knobs(knobs_for("fast"));
  start(env);
  const auto address_hook = env.h.row_write[1].on_address;
  const auto response_hook = env.h.row_write[1].on_response;
  auto restore = [&] {
    env.h.row_write[1].on_address = address_hook;
    env.h.row_write[1].on_response = response_hook;
    clear_delays(env);
    clear_errors(env);
  };

  // scatter-add, error response before the abort
  {
    const Table table = env.create_table(620, 300, 16, mk::kFp32);
    uint64_t row = 0;
    const mk::JobDescriptor d = write_error_job(env, table, &row);
    WriteErrorWatch watch;
    watch.address = row_address(table, row);
    watch_row_writes(env, 1, watch);
    const uint32_t seq = env.submit(d);
    if (env.prediction(seq).statuses != std::set<uint32_t>{mk::kStatusWriteError})
      fail(format("%s: the model does not predict WRITE_ERROR for the job", name));
    env.h.run_until([&] { return watch.cycle != UINT64_MAX; }, 20000, "the row write error");
    if (env.record_count() > seq) fail(format("%s: the job completed before its abort", name));
    const AbortResult result = env.abort_job(seq);
    if (result.outcome != reg::kAbortTaken) fail(format("%s: abort outcome %u", name, result.outcome));
    check_finished(env, name);
    printf("%s: row write error in cycle %llu, abort in cycle %llu, status %s\n", name,
           (unsigned long long)watch.cycle, (unsigned long long)result.cycle,
           mk::status_name(env.record(seq).code()));
    expect_status(env, seq, mk::kStatusAborted);
    if (!log_count(env, mk::kLogOutputWrite, seq, watch.address))
      fail(format("%s: the row write error before the abort was not logged", name));
    restore();
  }

  // scatter-add, AW of the failing row presented before the abort and answered after it
  {
    const Table table = env.create_table(621, 300, 16, mk::kFp32);
    uint64_t row = 0;
    const mk::JobDescriptor d = write_error_job(env, table, &row);
    WriteErrorWatch watch;
    watch.address = row_address(table, row);
    watch_row_writes(env, 1, watch);
    env.h.row_write[1].hold_address = true;
    const uint32_t seq = env.submit(d);
    env.h.run_until([&] { return env.h.row_write[1].address_waiting(); }, 20000, "the first row write");
    const AbortResult result = env.abort_job(seq);
    if (result.outcome != reg::kAbortTaken) fail(format("%s: abort outcome %u", name, result.outcome));
    env.h.run(50);
    env.h.row_write[1].hold_address = false;
    check_finished(env, name);
    printf("%s: abort in cycle %llu, row write error in cycle %llu, status %s\n", name,
           (unsigned long long)result.cycle, (unsigned long long)watch.cycle,
           mk::status_name(env.record(seq).code()));
    if (watch.first_address != watch.address)
      fail(format("%s: the first row write on port 1 was at 0x%llx, not the failing row", name,
                  (unsigned long long)watch.first_address));
    if (watch.cycle == UINT64_MAX || watch.cycle <= result.cycle)
      fail(format("%s: the failing row write was not answered after the abort", name));
    expect_status(env, seq, mk::kStatusAborted);
    if (!log_count(env, mk::kLogOutputWrite, seq, watch.address))
      fail(format("%s: the row write error after the abort was not logged", name));
    restore();
  }

  // gather, output write error of the first bag answered before the abort
  {
    const Table table = env.create_table(622, 64, 16, mk::kFp32);
    delay_rows(env, table, 10, 20, kLateCycles);
    JobSpec spec = spec_for(table, {{1, 2}, {10, 11}, {12, 13, 14}, {15}, {16, 17}});
    spec.stride_extra = 64;
    const mk::JobDescriptor d = env.build_job(spec);
    add_error(env, error_at(d.output_base + 4, kRespSlverr, true));
    uint64_t error_cycle = UINT64_MAX;
    const auto output_hook = env.h.control_write.on_response;
    env.h.control_write.on_response = [&, output_hook](const WriteBurst& burst, uint64_t cycle) {
      if (output_hook) output_hook(burst, cycle);
      if (burst.id != 0 && burst.response && error_cycle == UINT64_MAX) error_cycle = cycle;
    };
    const uint32_t seq = env.submit(d);
    if (env.prediction(seq).statuses != std::set<uint32_t>{mk::kStatusWriteError})
      fail(format("%s: the model does not predict WRITE_ERROR for the gather job", name));
    env.h.run_until([&] { return error_cycle != UINT64_MAX; }, 20000, "the output write error");
    if (env.record_count() > seq) fail(format("%s: the gather job completed before its abort", name));
    const AbortResult result = env.abort_job(seq);
    if (result.outcome != reg::kAbortTaken) fail(format("%s: abort outcome %u", name, result.outcome));
    check_finished(env, name);
    env.h.control_write.on_response = output_hook;
    printf("%s: gather output write error in cycle %llu, abort in cycle %llu, status %s\n", name,
           (unsigned long long)error_cycle, (unsigned long long)result.cycle,
           mk::status_name(env.record(seq).code()));
    expect_status(env, seq, mk::kStatusAborted);
    if (!log_count(env, mk::kLogOutputWrite, seq)) fail(format("%s: the output write error was not logged", name));
    clear_delays(env);
    clear_errors(env);
  }
}

// every row of the cache table read once, all of them hits
void expect_hits(Env& env, const Table& table, const Bags& bags, const char* what) {
  env.clear_counters();
  RowTraffic traffic(env);
  submit(env, spec_for(table, bags));
  check_finished(env, what);
  expect_all_hits(env, traffic, table.rows(), what);
}

void forbid_arrays(Env& env, const mk::JobDescriptor& d, uint64_t indices) {
  env.forbid_reads(d.offset_base, (d.bags + 1ull) * d.index_bytes());
  env.forbid_reads(d.index_base, indices * d.index_bytes());
  if (d.pooling() == mk::kWeightedSum) env.forbid_reads(d.weight_base, indices * 4);
}

// A scatter-add job aborted before it starts reads nothing, writes nothing and leaves the cache as it
// was, so a later gather of the rows it names hits on every row.
void test_open_scatter_abort_before_start(Env& env) {
  const char* name = "open_scatter_abort_before_start";
  env.h.set_knobs(knobs_for("fast"));
  start(env, true);
  const Table table = env.create_table(630, 64, 16, mk::kFp32, 0, Values::kSmall, true);
  const Table slow = env.create_table(631, 64, 16, mk::kFp32);
  std::vector<uint64_t> all(table.rows());
  for (uint64_t row = 0; row < table.rows(); row++) all[row] = row;
  const Bags bags = split_bags(all, 8);
  submit(env, spec_for(table, bags));
  check_finished(env, name);
  expect_hits(env, table, bags, "open_scatter_abort_before_start: lines filled");

  // A scatter-add job that never starts: aborted while a gather job ahead of it runs on rows answered
  // late, aborted while a finished job ahead waits in its slot for room in a completion ring of two
  // records, aborted while held behind four full slots, and an invalid job and a job of zero bags.
  enum Case { kRunningAhead, kRingFull, kHeld, kNotRun };
  for (const Case kind : {kRunningAhead, kRingFull, kHeld, kNotRun}) {
    if (kind == kRingFull) {
      env.disable_ring();
      env.configure(8, 1, true);
      env.auto_consume = false;
    }
    if (kind == kRunningAhead || kind == kHeld) delay_rows(env, slow, 0, slow.rows(), kLateCycles);
    env.clear_counters();
    // a held abort needs four jobs in the slots and two more fetched beyond them
    const uint32_t ahead = kind == kRunningAhead ? 1 : kind == kNotRun ? 0 : kind == kRingFull ? 3 : 6;
    for (uint32_t k = 0; k < ahead; k++) env.post(env.build_job(spec_for(slow, env.random_bags(8, 1, 8, slow.rows()))));
    const Bags updates = env.random_bags(10, 1, 8, table.rows());
    uint64_t indices = 0;
    for (const auto& bag : updates) indices += bag.size();
    const mk::JobDescriptor d = env.build_job(scatter_job(table, updates, mk::kWeightedSum));
    if (kind != kHeld) forbid_arrays(env, d, indices);

    // no read of the table or of the gradients, and no row write
    const uint64_t gradient_end = d.gradient_address(d.bags);
    uint64_t stray_reads = 0;
    for (auto& port : env.h.row)
      port.on_request = [&](const ReadBurst& burst, uint64_t) {
        const uint64_t end = burst.address + 64ull * burst.beats;
        const bool in_table = burst.address < table.base() + table.region_bytes && table.base() < end;
        const bool in_gradients = burst.address < gradient_end && d.output_base < end;
        stray_reads += in_table || in_gradients;
      };
    const uint64_t writes_before = env.h.row_write[0].bursts_accepted + env.h.row_write[1].bursts_accepted;

    const char* what = "";
    if (kind == kNotRun) {
      what = "an invalid job and a job of zero bags";
      JobSpec invalid = scatter_job(table, updates, mk::kMax);
      const uint32_t invalid_seq = submit(env, invalid);
      const uint32_t empty_seq = submit(env, scatter_job(table, {}));
      check_finished(env, name);
      expect_status(env, invalid_seq, mk::kStatusInvalid);
      expect_status(env, empty_seq, mk::kStatusOk);
    } else {
      const size_t records = env.record_count() + (kind == kRingFull ? 2 : 0);
      const uint32_t seq = env.post(d);
      env.ring();
      if (kind == kRingFull) env.wait_records(records);
      if (kind == kHeld) {
        what = "abort held behind four full slots";
        env.h.run_until([&] { return env.read(reg::kSqHead) >= seq; }, 20000, "the fetches of the jobs ahead");
        env.h.run(50);
        if (env.read(reg::kSqHead) != seq) fail(format("%s: %s, the scatter-add descriptor was fetched", name, what));
      } else {
        what = kind == kRingFull ? "job ahead waiting for room in the completion ring" : "gather job ahead running";
        env.h.run_until([&] { return env.read(reg::kSqHead) > seq; }, 20000, "the scatter-add descriptor fetch");
      }
      if (env.record_count() > records)
        fail(format("%s: %zu records written before the abort, so a job ahead has committed", name,
                    env.record_count()));
      const AbortResult result = env.abort_job(seq);
      const uint32_t outcome = kind == kHeld ? reg::kAbortHeld : reg::kAbortTaken;
      if (result.outcome != outcome)
        fail(format("%s: %s, abort outcome %u, expected %u", name, what, result.outcome, outcome));
      if (kind != kHeld) env.set_alternatives(seq, {env.prediction(seq).aborted_before_start()});
      if (kind == kRingFull) {
        env.h.run(500);
        env.auto_consume = true;
      }
      check_finished(env, name);
      expect_status(env, seq, mk::kStatusAborted);
    }
    for (auto& port : env.h.row) port.on_request = nullptr;
    const uint64_t writes = env.h.row_write[0].bursts_accepted + env.h.row_write[1].bursts_accepted - writes_before;
    printf("%s: %s, %llu reads of the table or the gradients and %llu row write bursts\n", name, what,
           (unsigned long long)stray_reads, (unsigned long long)writes);
    if (stray_reads || writes) fail(format("%s: %s: rows or gradients read or rows written", name, what));
    clear_delays(env);
    expect_hits(env, table, bags, "open_scatter_abort_before_start: after the job");
  }

  // a scatter-add job that starts, on another table, invalidates the lines, so the check above can fail
  const uint32_t started = submit(env, scatter_job(slow, env.random_bags(4, 1, 4, slow.rows())));
  check_finished(env, name);
  expect_status(env, started, mk::kStatusOk);
  env.clear_counters();
  submit(env, spec_for(table, bags));
  check_finished(env, name);
  const Counts counts = read_counts(env);
  printf("%s: after a scatter-add job that started, %s\n", name, counts.text().c_str());
  if (counts.hits != 0)
    fail(format("%s: %s after a scatter-add job invalidated the cache", name, counts.text().c_str()));
}

const TestRegistration registrations[] = {
    {"open_scatter_stalls", test_open_scatter_stalls},
    {"open_scatter_abort_read_log", test_open_scatter_abort_read_log},
    {"open_write_error_abort", test_open_write_error_abort},
    {"open_scatter_abort_before_start", test_open_scatter_abort_before_start},
};

}  // namespace

}  // namespace tb
