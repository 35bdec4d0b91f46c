#pragma once

#include <map>
#include <string>
#include <utility>
#include <vector>

#include "env.h"

namespace tb {

using Bags = std::vector<std::vector<uint64_t>>;

inline void start(Env& env, bool cache = false, uint32_t sq_log = 8, uint32_t cq_log = 8) {
  env.boot();
  env.configure(sq_log, cq_log, cache);
}

inline JobSpec spec_for(const Table& table, const Bags& bags, uint32_t pooling = mk::kSum,
                 uint32_t output_format = mk::kOutFp32) {
  JobSpec spec;
  spec.table = &table;
  spec.bags = bags;
  spec.pooling = pooling;
  spec.output_format = output_format;
  return spec;
}

inline JobSpec scatter_spec(const Table& table, const Bags& bags, uint32_t pooling = mk::kSum,
                            uint32_t gradient_format = mk::kOutFp32) {
  JobSpec spec = spec_for(table, bags, pooling, gradient_format);
  spec.scatter = true;
  return spec;
}

inline uint32_t submit(Env& env, const JobSpec& spec) { return env.submit(env.build_job(spec)); }

inline void run_and_check(Env& env) {
  env.wait_all();
  env.check_all();
}

// every job checked, then the rows written and the byte counters of the run
inline void check_finished(Env& env, const char* name) {
  run_and_check(env);
  env.check_rows_written(name);
  env.check_count_bytes(name);
}

inline void expect_status(Env& env, uint32_t seq, uint32_t status) {
  const mk::CompletionRecord& record = env.record(seq);
  if (record.code() != status)
    fail(format("job %u completed with %s, expected %s", seq, mk::status_name(record.code()),
                mk::status_name(status)));
}

inline void expect_both_ports(Env& env) {
  if (env.h.row[0].bursts_accepted == 0 || env.h.row[1].bursts_accepted == 0)
    fail(format("rows read on one port only (%llu and %llu bursts)",
                (unsigned long long)env.h.row[0].bursts_accepted, (unsigned long long)env.h.row[1].bursts_accepted));
}

inline uint64_t rows_in_flight(Env& env) { return env.h.row[0].outstanding() + env.h.row[1].outstanding(); }


inline uint64_t row_address(const Table& table, uint64_t row) { return table.base() + row * table.pitch(); }

// an error response on every read or every write of the given bytes
inline mk::ErrorRange error_at(uint64_t address, uint8_t response, bool write, uint64_t size = 1) {
  mk::ErrorRange range;
  range.base = address;
  range.size = size;
  range.response = response;
  range.on_read = !write;
  range.on_write = write;
  return range;
}

inline void add_error(Env& env, const mk::ErrorRange& range) {
  env.h.errors.push_back(range);
  env.model.add_error(range);
}

inline void add_read_error(Env& env, uint64_t address, uint8_t response, uint64_t size = 1) {
  add_error(env, error_at(address, response, false, size));
}

inline void clear_errors(Env& env) {
  env.h.errors.clear();
  env.model.clear_errors();
}

// first and last 64-byte line of a row
inline std::pair<uint64_t, uint64_t> row_lines(const Table& table, uint64_t row) {
  const uint64_t address = row_address(table, row);
  return {address / 64, (address + mk::row_bytes(table.format(), table.dim()) - 1) / 64};
}

inline std::vector<uint64_t> permutation(Env& env, uint64_t first, uint64_t count) {
  std::vector<uint64_t> rows(count);
  for (uint64_t i = 0; i < count; i++) rows[i] = first + i;
  for (uint64_t i = count - 1; i > 0; i--) std::swap(rows[i], rows[env.h.rng.range(0, i)]);
  return rows;
}

inline Bags split_bags(const std::vector<uint64_t>& rows, size_t per_bag) {
  Bags bags;
  for (size_t i = 0; i < rows.size(); i += per_bag)
    bags.emplace_back(rows.begin() + i, rows.begin() + std::min(rows.size(), i + per_bag));
  return bags;
}

// row bursts seen on both row managers
class RowTraffic {
 public:
  explicit RowTraffic(Env& env) : env_(env) {
    for (int port = 0; port < 2; port++)
      env_.h.row[port].on_request = [this, port](const ReadBurst& burst, uint64_t cycle) {
        cycles_[port].push_back(cycle);
        for (uint32_t beat = 0; beat < burst.beats; beat++) lines_[(burst.address / 64) + beat]++;
      };
  }
  ~RowTraffic() {
    for (auto& port : env_.h.row) port.on_request = nullptr;
  }

  uint32_t reads_of(uint64_t line) const {
    auto it = lines_.find(line);
    return it == lines_.end() ? 0 : it->second;
  }
  bool row_read(const Table& table, uint64_t row) const {
    const auto lines = row_lines(table, row);
    for (uint64_t line = lines.first; line <= lines.second; line++)
      if (reads_of(line)) return true;
    return false;
  }
  size_t bursts(int port) const { return cycles_[port].size(); }
  size_t bursts() const { return bursts(0) + bursts(1); }
  const std::vector<uint64_t>& cycles(int port) const { return cycles_[port]; }

 private:
  Env& env_;
  std::map<uint64_t, uint32_t> lines_;
  std::vector<uint64_t> cycles_[2];
};

struct Counts {
  uint64_t bytes = 0;
  uint64_t hits = 0;
  uint64_t coalesced = 0;
  uint64_t stalls = 0;

  bool operator==(const Counts& other) const {
    return bytes == other.bytes && hits == other.hits && coalesced == other.coalesced && stalls == other.stalls;
  }
  std::string text() const {
    return format("bytes %llu hits %llu coalesced %llu stalls %llu", (unsigned long long)bytes,
                  (unsigned long long)hits, (unsigned long long)coalesced, (unsigned long long)stalls);
  }
};

inline Counts read_counts(Env& env) {
  Counts counts;
  counts.bytes = env.read_counter(reg::kCountBytes);
  counts.hits = env.read_counter(reg::kCountHits);
  counts.coalesced = env.read_counter(reg::kCountCoalesced);
  counts.stalls = env.read_counter(reg::kCountStalls);
  return counts;
}

// rows read once each after their lines were filled, with no eviction possible, all hit
inline void expect_all_hits(Env& env, const RowTraffic& traffic, uint64_t rows, const char* what) {
  const Counts counts = read_counts(env);
  if (traffic.bursts() || counts.bytes || counts.hits != rows || counts.coalesced)
    fail(format("%s: %zu row bursts and %s, expected every one of %llu rows to hit", what, traffic.bursts(),
                counts.text().c_str(), (unsigned long long)rows));
}

inline void wait_way_change(Env& env) {
  env.h.run_until([&] { return (env.read(reg::kCacheStatus) & 1) == 0; }, 200000, "WAY_CHANGE_BUSY to fall");
}

// a write that changes the mask must end with WAY_CHANGE set, and a write of the mask in force sets nothing
inline void set_ways(Env& env, uint32_t mask, bool enable = true) {
  wait_way_change(env);
  const uint32_t before = (env.read(reg::kCacheControl) >> 8) & 0xFF;
  env.write(reg::kIrqStatus, reg::kIrqWayChange);
  env.write(reg::kCacheControl, (mask << 8) | (enable ? 1u : 0u));

  // busy lasts at least one cycle, so a read that finds it low must find the change ended
  const bool busy = env.read(reg::kCacheStatus) & 1;
  const bool ended = env.read(reg::kIrqStatus) & reg::kIrqWayChange;
  if (mask != before && !busy && !ended)
    fail(format("WAY_ENABLE 0x%02x -> 0x%02x: neither WAY_CHANGE_BUSY nor WAY_CHANGE after the write", before, mask));
  if (mask == before && busy) fail(format("WAY_CHANGE_BUSY after a write of the mask in force (0x%02x)", mask));

  wait_way_change(env);
  if (env.read(reg::kStatus) & reg::kStatusWayChangeBusy)
    fail("STATUS shows WAY_CHANGE_BUSY after CACHE_STATUS cleared it");
  if (mask == before) env.h.run(50);
  const uint32_t irq = env.read(reg::kIrqStatus);
  const bool changed = irq & reg::kIrqWayChange;
  if (mask != before && !changed)
    fail(format("WAY_CHANGE not set after WAY_ENABLE 0x%02x -> 0x%02x", before, mask));
  if (mask == before && changed) fail(format("WAY_CHANGE set by a write of the mask in force (0x%02x)", mask));
  if (((env.read(reg::kCacheControl) >> 8) & 0xFF) != mask) fail(format("WAY_ENABLE does not read 0x%02x", mask));
  if (env.h.verbose)
    printf("[%llu] WAY_ENABLE 0x%02x -> 0x%02x, busy seen %d\n", (unsigned long long)env.h.cycle, before, mask, busy);
  env.write(reg::kIrqStatus, reg::kIrqWayChange);
}

inline void delay_rows(Env& env, const Table& table, uint64_t first, uint64_t count, uint32_t cycles) {
  DelayRange range;
  range.base = row_address(table, first);
  range.size = count * table.pitch();
  range.cycles = cycles;
  for (auto& port : env.h.row) port.delays.push_back(range);
}

inline void clear_delays(Env& env) {
  for (auto& port : env.h.row) port.delays.clear();
}

inline size_t outstanding_rows(Env& env, const Table& table, uint64_t first, uint64_t count) {
  return env.h.row[0].outstanding_in(row_address(table, first), count * table.pitch()) +
         env.h.row[1].outstanding_in(row_address(table, first), count * table.pitch());
}

inline void write_cache_enable(Env& env, bool enable) {
  const uint32_t control = env.read(reg::kCacheControl);
  env.write(reg::kCacheControl, (control & ~1u) | (enable ? 1u : 0u));
}

inline void check_reset_values(Env& env) {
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

inline void first_access_after_reset(Env& env) {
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

}  // namespace tb
