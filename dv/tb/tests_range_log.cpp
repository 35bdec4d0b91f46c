#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

// where the job stops, as the model sees it
enum class Stop { kOffsetDecrease, kOffsetOversize, kOffsetRead, kIndexRead, kWeightRead };

const char* stop_name(Stop stop) {
  switch (stop) {
    case Stop::kOffsetDecrease: return "decreasing offset";
    case Stop::kOffsetOversize: return "oversized bag";
    case Stop::kOffsetRead: return "offset read error";
    case Stop::kIndexRead: return "index read error";
    case Stop::kWeightRead: return "weight read error";
  }
  return "";
}

// Indices out of range before the stop and after it carry values from two ranges, so that a logged
// index tells on which side of the stop it was read.
uint64_t late_base(bool index64) { return index64 ? 1ull << 40 : 0x80000000ull; }

uint64_t early_index(const Table& table, bool index64, uint64_t position) {
  return (index64 ? 1ull << 33 : 0) + table.rows() + position;
}

uint64_t read_offset(Env& env, const mk::JobDescriptor& d, uint64_t bag) {
  const uint64_t address = d.offset_base + bag * d.index_bytes();
  return d.index64() ? env.h.memory.read64(address) : env.h.memory.read32(address);
}

void write_offset(Env& env, const mk::JobDescriptor& d, uint64_t bag, uint64_t value) {
  const uint64_t address = d.offset_base + bag * d.index_bytes();
  if (d.index64()) env.h.memory.write64(address, value);
  else env.h.memory.write32(address, static_cast<uint32_t>(value));
}

void write_index(Env& env, const mk::JobDescriptor& d, uint64_t position, uint64_t value) {
  const uint64_t address = d.index_base + position * d.index_bytes();
  if (d.index64()) env.h.memory.write64(address, value);
  else env.h.memory.write32(address, static_cast<uint32_t>(value));
}

// the first element at or after the start of the 32-byte beat that holds the given element
uint64_t beat_start(uint64_t base, uint64_t element, uint32_t bytes) {
  const uint64_t beat = (base + element * bytes) & ~31ull;
  return beat <= base ? 0 : (beat - base + bytes - 1) / bytes;
}

mk::ErrorRange read_error_at(uint64_t address, uint8_t response) {
  mk::ErrorRange range;
  range.base = address;
  range.size = 1;
  range.response = response;
  return range;
}

// The index streamer logs its own out-of-range indices in index order, and none read past the stop.
// Entries of other codes and sources may sit anywhere between them.
size_t check_range_entries(Env& env, uint32_t seq, bool index64, const char* what) {
  const mk::JobPrediction& p = env.prediction(seq);
  std::vector<uint64_t> expected;
  for (const mk::LogEntry& entry : p.log_possible)
    if (entry.code == mk::kLogIndexRange) expected.push_back(entry.detail);

  size_t logged = 0;
  size_t next = 0;
  for (const mk::LogEntry& entry : env.last_log.entries) {
    if (entry.seq != seq || entry.code != mk::kLogIndexRange) continue;
    logged++;
    if (entry.detail >= late_base(index64))
      fail(format("%s: job %u logged index 0x%llx, read past the position where the job stops", what, seq,
                  (unsigned long long)entry.detail));
    const size_t from = next;
    while (next < expected.size() && expected[next] != entry.detail) next++;
    if (next == expected.size()) {
      const auto passed = expected.begin() + from;
      const bool earlier = std::find(expected.begin(), passed, entry.detail) != passed;
      fail(format("%s: job %u logged index 0x%llx %s", what, seq, (unsigned long long)entry.detail,
                  earlier ? "out of index order or twice" : "that the model does not predict"));
    }
    next++;
  }
  return logged;
}

// a job built to stop at a given point, with what the case needs to know of it
struct StopJob {
  mk::JobDescriptor descriptor;
  uint64_t stop_position = 0;
  uint64_t total = 0;
  bool read_error = false;
  mk::ErrorRange error;
  // the array whose reads the error or the offset error arrives on
  uint64_t stream_base = 0;
  uint64_t stream_bytes = 0;
};

StopJob build_stop_job(Env& env, const Table& table, Stop stop, bool abort_rule, bool scatter, uint32_t bad_bag,
                       uint32_t bag_count) {
  const bool index64 = env.h.rng.chance(40);
  const uint32_t index_bytes = index64 ? 8 : 4;
  Bags bags = env.random_bags(bag_count, 1, 6, table.rows());

  uint32_t pooling = mk::kWeightedSum;
  if (stop != Stop::kWeightRead) {
    static const uint32_t gather_modes[] = {mk::kSum, mk::kWeightedSum, mk::kMean, mk::kMax};
    static const uint32_t scatter_modes[] = {mk::kSum, mk::kWeightedSum, mk::kMean};
    pooling = scatter ? scatter_modes[env.h.rng.range(0, 2)] : gather_modes[env.h.rng.range(0, 3)];
  }
  JobSpec spec = spec_for(table, bags, pooling, static_cast<uint32_t>(env.h.rng.range(0, 2)));
  spec.index64 = index64;
  spec.abort_rule = abort_rule;
  spec.scatter = scatter;

  StopJob job;
  job.descriptor = env.build_job(spec);
  const mk::JobDescriptor& d = job.descriptor;
  std::vector<uint64_t> offsets(bag_count + 1);
  for (uint32_t b = 0; b <= bag_count; b++) offsets[b] = read_offset(env, d, b);
  job.total = offsets[bag_count];
  job.stop_position = offsets[bad_bag];
  job.stream_base = d.offset_base;
  job.stream_bytes = (bag_count + 1ull) * index_bytes;

  const uint8_t response = env.h.rng.chance(50) ? 2 : 3;
  switch (stop) {
    case Stop::kOffsetDecrease:
      write_offset(env, d, bad_bag + 1, offsets[bad_bag] - 1);
      break;
    case Stop::kOffsetOversize:
      for (uint32_t b = bad_bag + 1; b <= bag_count; b++) write_offset(env, d, b, offsets[bad_bag] + (1ull << 24) + 1);
      break;
    case Stop::kOffsetRead: {
      job.error = read_error_at(d.offset_base + (bad_bag + 1ull) * index_bytes, response);
      job.read_error = true;
      // the first bag whose two offsets touch the failing beat
      for (uint32_t b = 0; b < bag_count; b++) {
        const uint64_t last_beat = (d.offset_base + (b + 2ull) * index_bytes - 1) & ~31ull;
        if (last_beat >= (job.error.base & ~31ull)) {
          job.stop_position = offsets[b];
          break;
        }
      }
      break;
    }
    case Stop::kIndexRead: {
      const uint64_t element = offsets[bad_bag];
      job.error = read_error_at(d.index_base + element * index_bytes, response);
      job.read_error = true;
      job.stop_position = beat_start(d.index_base, element, index_bytes);
      job.stream_base = d.index_base;
      job.stream_bytes = job.total * index_bytes;
      break;
    }
    case Stop::kWeightRead: {
      const uint64_t element = offsets[bad_bag];
      job.error = read_error_at(d.weight_base + element * 4, response);
      job.read_error = true;
      job.stop_position = beat_start(d.weight_base, element, 4);
      job.stream_base = d.weight_base;
      job.stream_bytes = job.total * 4;
      break;
    }
  }
  for (uint64_t position = job.stop_position; position < job.total; position++)
    if (env.h.rng.chance(40)) write_index(env, d, position, late_base(index64) + position);
  if (job.read_error) {
    env.h.errors.push_back(job.error);
    env.model.add_error(job.error);
  }
  return job;
}

// the model must end the job by its stop and list the indices the case placed before it
size_t check_stop_prediction(Env& env, uint32_t seq, Stop stop, uint64_t placed, const char* name) {
  const mk::JobPrediction& p = env.prediction(seq);
  size_t predicted = 0;
  for (const mk::LogEntry& entry : p.log_possible) predicted += entry.code == mk::kLogIndexRange;
  if (predicted != placed)
    fail(format("%s: the model predicts %zu indices out of range before job %u stops, the case placed %llu", name,
                predicted, seq, (unsigned long long)placed));
  const uint32_t cause = stop == Stop::kOffsetDecrease || stop == Stop::kOffsetOversize ? mk::kStatusOffsetError
                                                                                       : mk::kStatusArrayError;
  if (!p.statuses.count(cause)) fail(format("%s: the model does not end job %u by a %s", name, seq, stop_name(stop)));
  return predicted;
}

void clear_stop(Env& env) {
  env.h.errors.clear();
  env.model.clear_errors();
  env.h.control_read.delays.clear();
}

// One job with a run of out-of-range indices that ends where the job stops, more out-of-range
// indices past that point, and the stop itself: an offset error or an error response on an array.
void range_behind_stop(Env& env, const Table& table, Stop stop, bool abort_rule, bool scatter, const char* name) {
  const uint32_t bag_count = static_cast<uint32_t>(env.h.rng.range(10, 16));
  const uint32_t bad_bag = static_cast<uint32_t>(env.h.rng.range(4, bag_count - 3));
  StopJob job = build_stop_job(env, table, stop, abort_rule, scatter, bad_bag, bag_count);
  const mk::JobDescriptor& d = job.descriptor;

  // a long run under the zero rule keeps the streamer's log busy up to the stop; one or two under
  // the abort rule, where the first index out of range is a second cause
  const uint64_t run = abort_rule ? env.h.rng.range(1, 2) : env.h.rng.range(8, 20);
  const uint64_t first = job.stop_position > run ? job.stop_position - run : 0;
  for (uint64_t position = first; position < job.stop_position; position++)
    write_index(env, d, position, early_index(table, d.index64(), position));

  const uint32_t seq = env.submit(d);
  const size_t predicted = check_stop_prediction(env, seq, stop, job.stop_position - first, name);
  run_and_check(env);
  const size_t logged = check_range_entries(env, seq, d.index64(), name);
  printf("%s: job %u %s %s rule, %s indices, stop at position %llu of %llu, %zu of %zu indices before it logged, "
         "status %s\n",
         name, seq, stop_name(stop), abort_rule ? "abort" : "zero", d.index64() ? "64-bit" : "32-bit",
         (unsigned long long)job.stop_position, (unsigned long long)job.total, logged, predicted,
         mk::status_name(env.record(seq).code()));
  clear_stop(env);
}

// A gather job whose run of out-of-range indices is being logged while the next job, posted with
// it, stops early. The stopping stream of the second job is held back by a drawn number of cycles,
// so that over the cases its log entry falls at every point of the first job's run.
void range_ahead_of_stop(Env& env, const Table& table, Stop stop, bool abort_rule, const char* name) {
  const uint32_t bag_count = static_cast<uint32_t>(env.h.rng.range(12, 20));
  JobSpec spec = spec_for(table, env.random_bags(bag_count, 1, 6, table.rows()),
                          static_cast<uint32_t>(env.h.rng.range(0, 3)));
  spec.index64 = env.h.rng.chance(40);
  spec.abort_rule = abort_rule;
  const mk::JobDescriptor first_job = env.build_job(spec);
  uint64_t total = 0;
  for (const auto& bag : spec.bags) total += bag.size();
  // the run is dense, or every other index, so that an index in range can lead a flagged one
  const uint64_t step = abort_rule || env.h.rng.chance(50) ? 1 : 2;
  const uint64_t run = abort_rule ? 1 : std::min<uint64_t>(env.h.rng.range(16, 28), total / step);
  const uint64_t start = env.h.rng.range(step - 1, total - run * step);
  for (uint64_t k = 0; k < run; k++)
    write_index(env, first_job, start + k * step, early_index(table, spec.index64, start + k * step));

  const uint32_t second_bags = static_cast<uint32_t>(env.h.rng.range(6, 10));
  const uint32_t second_bad_bag = static_cast<uint32_t>(env.h.rng.range(1, 2));
  StopJob second = build_stop_job(env, table, stop, env.h.rng.chance(50), false, second_bad_bag, second_bags);
  DelayRange delay;
  delay.base = second.stream_base;
  delay.size = second.stream_bytes;
  delay.cycles = static_cast<uint32_t>(env.h.rng.range(0, 120));
  env.h.control_read.delays.push_back(delay);

  const uint32_t seq = env.post(first_job);
  const uint32_t stopped = env.post(second.descriptor);
  check_stop_prediction(env, stopped, stop, 0, name);
  env.ring();
  run_and_check(env);
  expect_status(env, seq, abort_rule ? mk::kStatusIndexError : mk::kStatusOkFlagged);
  const size_t logged = check_range_entries(env, seq, spec.index64, name);
  check_range_entries(env, stopped, second.descriptor.index64(), name);
  printf("%s: job %u %s rule, %llu indices out of range from position %llu %s, %zu logged, job %u %s held %u "
         "cycles, status %s\n",
         name, seq, abort_rule ? "abort" : "zero", (unsigned long long)run, (unsigned long long)start,
         step == 1 ? "in a row" : "every other one", logged, stopped, stop_name(stop), delay.cycles,
         mk::status_name(env.record(stopped).code()));
  clear_stop(env);
}

// +scatter runs the cases as scatter-add jobs, which start only when no other job holds a slot, so
// they have no case with a second job. +cases=same or +cases=next runs one kind of case alone, and
// +rounds=N repeats the cases.
void test_range_behind_error(Env& env) {
  const bool scatter = env.h.options.has("scatter");
  const std::string cases = env.h.options.get("cases", "both");
  const bool same = cases != "next";
  const bool next = cases != "same" && !scatter;
  const char* name = scatter ? "scatter_range_behind_error" : "range_behind_error";
  start(env);
  const Table table = scatter ? env.create_table(470, 40, 16, mk::kFp32) : env.create_table(471, 40, 32, mk::kFp16);
  const Stop stops[] = {Stop::kOffsetDecrease, Stop::kOffsetOversize, Stop::kOffsetRead, Stop::kIndexRead,
                        Stop::kWeightRead};
  const uint64_t rounds = env.h.options.number("rounds", 4);
  for (uint64_t round = 0; round < rounds; round++)
    for (Stop stop : stops)
      for (bool abort_rule : {false, true}) {
        if (same) range_behind_stop(env, table, stop, abort_rule, scatter, name);
        if (next) range_ahead_of_stop(env, table, stop, abort_rule, name);
      }
  if (next) expect_both_ports(env);
}

const TestRegistration registrations[] = {
    {"range_behind_error", test_range_behind_error},
};

}  // namespace

}  // namespace tb
