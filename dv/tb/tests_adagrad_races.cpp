#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "adagrad.h"
#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kBeat = 64;
constexpr uint64_t kPage = 4096;
constexpr uint32_t kF32SignallingNan = 0x7F800001u;
constexpr uint32_t kF32NegativeSignallingNan = 0xFF800042u;
constexpr uint16_t kBf16SignallingNan = 0x7F81u;
// a held write response, long against a run's own latency and well inside the watchdog
constexpr int64_t kHeld = 3000;

std::vector<uint64_t> port_rows(uint32_t port, size_t count, uint64_t first = 0) {
  std::vector<uint64_t> rows;
  for (uint64_t row = first; rows.size() < count; row++)
    if (mk::row_port(row) == port) rows.push_back(row);
  return rows;
}

Table adagrad_table(Env& env, Adagrad& adagrad, uint32_t index, uint64_t rows, uint32_t dim, uint32_t format,
                    uint32_t pitch = 0) {
  Table table = env.create_table(index, rows, dim, format, pitch);
  adagrad.add_momentum(table);
  return table;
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
  if (predicted != runs) fail(format("%s: the model forms %zu runs in job %u, expected %zu", name, predicted, seq, runs));
}

void expect_flagged(Env& env, uint32_t seq, uint32_t flagged, const char* name) {
  if (env.record(seq).flagged_rows != flagged)
    fail(format("%s: job %u FLAGGED_ROWS %u, expected %u", name, seq, env.record(seq).flagged_rows, flagged));
}

// a job that ends before the stimulus is reached shows why in its record check
void wait_for(Env& env, Adagrad& adagrad, uint32_t seq, const std::function<bool()>& reached, const char* what,
              const char* name) {
  env.h.run_until([&] { return reached() || env.record_count() > seq; }, 400000, what);
  if (reached()) return;
  finish(env, adagrad, name);
  fail(format("%s: job %u completed before %s", name, seq, what));
}

// first line of each part of a row, split at 4 KB as its bursts are
std::vector<uint64_t> part_lines(uint64_t address, uint64_t bytes) {
  std::vector<uint64_t> lines = {address & ~(kBeat - 1)};
  const uint64_t page_end = (address / kPage + 1) * kPage;
  if (address + bytes > page_end) lines.push_back(page_end);
  return lines;
}

std::vector<uint8_t> read_bytes(Env& env, uint64_t address, uint64_t bytes) {
  std::vector<uint8_t> data(bytes);
  env.h.memory.read(address, data.data(), data.size());
  return data;
}

// Hooks on both row managers, called after those already in place, which are put back on exit. Taps
// nest, so they must end in the reverse order of their start, as locals of one scope do.
class Taps {
 public:
  explicit Taps(Env& env) : h_(env.h) {
    for (int port = 0; port < 2; port++) {
      RowWriteSubordinate& write = h_.row_write[port];
      saved_read_[port] = h_.row[port].on_accept;
      saved_address_[port] = write.on_address;
      saved_data_[port] = write.on_data;
      saved_response_[port] = write.on_response;
      auto read_before = saved_read_[port];
      auto address_before = saved_address_[port];
      auto data_before = saved_data_[port];
      auto response_before = saved_response_[port];
      h_.row[port].on_accept = [this, port, read_before](const ReadBurst& burst, uint64_t cycle) {
        if (read_before) read_before(burst, cycle);
        if (read) read(port, burst, cycle);
      };
      write.on_address = [this, port, address_before](RowWriteBurst& burst, uint64_t cycle) {
        if (address_before) address_before(burst, cycle);
        if (address) address(port, burst, cycle);
      };
      write.on_data = [this, port, data_before](RowWriteBurst& burst) {
        if (data_before) data_before(burst);
        if (data) data(port, burst);
      };
      write.on_response = [this, port, response_before](const RowWriteBurst& burst, uint64_t cycle) {
        if (response_before) response_before(burst, cycle);
        if (response) response(port, burst, cycle);
      };
    }
  }

  ~Taps() {
    for (int port = 0; port < 2; port++) {
      RowWriteSubordinate& write = h_.row_write[port];
      h_.row[port].on_accept = saved_read_[port];
      write.on_address = saved_address_[port];
      write.on_data = saved_data_[port];
      write.on_response = saved_response_[port];
    }
  }

  Taps(const Taps&) = delete;
  Taps& operator=(const Taps&) = delete;

  std::function<void(int, const ReadBurst&, uint64_t)> read;
  std::function<void(int, const RowWriteBurst&, uint64_t)> address;
  std::function<void(int, const RowWriteBurst&)> data;
  std::function<void(int, const RowWriteBurst&, uint64_t)> response;

 private:
  Harness& h_;
  std::function<void(const ReadBurst&, uint64_t)> saved_read_[2];
  std::function<void(RowWriteBurst&, uint64_t)> saved_address_[2];
  std::function<void(RowWriteBurst&)> saved_data_[2];
  std::function<void(const RowWriteBurst&, uint64_t)> saved_response_[2];
};

// The write response latency of each row manager burst, chosen once its data is in. The subordinate
// draws the latency from its knobs right after its data hooks, so the knobs are set per burst there.
// A negative choice keeps the knobs' own range.
class ResponseLatency {
 public:
  using Choice = std::function<int64_t(int port, const RowWriteBurst& burst)>;

  ResponseLatency(Env& env, Choice choice) : h_(env.h), taps_(env) {
    for (int port = 0; port < 2; port++) base_[port] = h_.row_write[port].knobs;
    taps_.data = [this, choice](int port, const RowWriteBurst& burst) {
      Knobs& knobs = h_.row_write[port].knobs;
      const int64_t cycles = choice(port, burst);
      knobs.latency_min = cycles < 0 ? base_[port].latency_min : static_cast<uint32_t>(cycles);
      knobs.latency_max = cycles < 0 ? base_[port].latency_max : static_cast<uint32_t>(cycles);
    };
  }

  ~ResponseLatency() {
    for (int port = 0; port < 2; port++) {
      h_.row_write[port].knobs.latency_min = base_[port].latency_min;
      h_.row_write[port].knobs.latency_max = base_[port].latency_max;
    }
  }

 private:
  Harness& h_;
  Taps taps_;
  Knobs base_[2];
};

// Reads and writes of chosen rows of one Adagrad job at their own row manager. Every run reads its
// momentum and then its row, and only once both writes of each earlier run of the row that writes
// have their responses, with no write of the row outstanding.
class RunOrder {
 public:
  struct Row {
    uint64_t index = 0;
    int port = 0;
    uint64_t momentum_line = 0;
    std::vector<uint64_t> lines;
    uint64_t first_line = 0;
    uint64_t last_line = 0;
    std::vector<bool> writes;

    std::vector<uint64_t> momentum_reads;
    std::vector<uint64_t> row_reads;
    std::vector<uint64_t> row_addresses;
    std::vector<uint64_t> momentum_addresses;
    std::vector<uint64_t> row_responses;
    std::vector<uint64_t> momentum_responses;
    uint32_t outstanding = 0;
    size_t parts_answered = 0;

    bool is_momentum(int at, uint64_t address, uint32_t beats) const {
      return at == port && address == momentum_line && beats == 1;
    }
    bool is_row(int at, uint64_t address) const {
      return at == port && std::find(lines.begin(), lines.end(), address) != lines.end();
    }
    size_t writing_runs() const { return static_cast<size_t>(std::count(writes.begin(), writes.end(), true)); }
  };

  RunOrder(Env& env, uint32_t seq, const std::vector<uint64_t>& indices, const char* name)
      : name_(name), taps_(env) {
    const mk::AdagradPrediction& a = env.prediction(seq).adagrad;
    for (uint64_t index : indices) {
      const mk::AdagradRow* predicted = a.row_of_index(index);
      if (!predicted) fail(format("%s: row %llu is not in job %u", name, (unsigned long long)index, seq));
      Row row;
      row.index = index;
      row.port = static_cast<int>(predicted->port);
      row.momentum_line = predicted->momentum_address & ~(kBeat - 1);
      row.lines = part_lines(predicted->address, a.row_bytes);
      row.first_line = predicted->address / kBeat;
      row.last_line = (predicted->address + a.row_bytes - 1) / kBeat;
      for (size_t run : predicted->runs) row.writes.push_back(a.runs[run].writes);
      rows_.push_back(row);
    }

    // another row of the same port in a watched row's beats would be counted as that row
    for (const Row& row : rows_)
      for (const mk::AdagradRow& other : a.rows) {
        if (other.index == row.index || other.port != static_cast<uint32_t>(row.port)) continue;
        const uint64_t first = other.address / kBeat;
        const uint64_t last = (other.address + a.row_bytes - 1) / kBeat;
        if ((other.momentum_address & ~(kBeat - 1)) == row.momentum_line || (first <= row.last_line && row.first_line <= last))
          fail(format("%s: rows %llu and %llu of port %d share a beat, so their reads cannot be told apart", name,
                      (unsigned long long)row.index, (unsigned long long)other.index, row.port));
      }

    taps_.read = [this](int port, const ReadBurst& burst, uint64_t cycle) { on_read(port, burst, cycle); };
    taps_.address = [this](int port, const RowWriteBurst& burst, uint64_t cycle) { on_address(port, burst, cycle); };
    taps_.response = [this](int port, const RowWriteBurst& burst, uint64_t cycle) { on_response(port, burst, cycle); };
  }

  const Row& row(uint64_t index) const {
    for (const Row& row : rows_)
      if (row.index == index) return row;
    fail(format("%s: row %llu is not watched", name_, (unsigned long long)index));
  }

  // every run read once, every writing run written once and answered
  void check() const {
    for (const Row& row : rows_) {
      const size_t runs = row.writes.size();
      const size_t writing = row.writing_runs();
      if (row.momentum_reads.size() != runs || row.row_reads.size() != runs || row.row_addresses.size() != writing ||
          row.momentum_addresses.size() != writing || row.row_responses.size() != writing ||
          row.momentum_responses.size() != writing)
        fail(format("%s: row %llu of %zu runs, %zu of them writing: %zu momentum and %zu row reads, %zu row and %zu "
                    "momentum writes, %zu and %zu answered", name_, (unsigned long long)row.index, runs, writing,
                    row.momentum_reads.size(), row.row_reads.size(), row.row_addresses.size(),
                    row.momentum_addresses.size(), row.row_responses.size(), row.momentum_responses.size()));
    }
  }

  void report() const {
    auto list = [](const std::vector<uint64_t>& cycles) {
      std::string text;
      for (uint64_t cycle : cycles) text += format(" %llu", (unsigned long long)cycle);
      return text.empty() ? std::string(" none") : text;
    };
    for (const Row& row : rows_)
      printf("%s: row %llu port %d: momentum reads%s, row reads%s, row writes%s answered%s, momentum writes%s "
             "answered%s\n", name_, (unsigned long long)row.index, row.port, list(row.momentum_reads).c_str(),
             list(row.row_reads).c_str(), list(row.row_addresses).c_str(), list(row.row_responses).c_str(),
             list(row.momentum_addresses).c_str(), list(row.momentum_responses).c_str());
  }

 private:
  void on_read(int port, const ReadBurst& burst, uint64_t cycle) {
    for (Row& row : rows_) {
      const bool momentum = row.is_momentum(port, burst.address, burst.beats);
      if (!momentum && !(port == row.port && burst.address == row.lines.front())) continue;
      const char* what = momentum ? "momentum" : "row";
      const size_t run = momentum ? row.momentum_reads.size() : row.row_reads.size();
      if (row.outstanding)
        fail(format("%s: %s read of run %zu of row %llu in cycle %llu with %u of the row's writes outstanding", name_,
                    what, run, (unsigned long long)row.index, (unsigned long long)cycle, row.outstanding));
      size_t needed = 0;
      for (size_t k = 0; k < run && k < row.writes.size(); k++) needed += row.writes[k];
      const size_t answered = std::min(row.row_responses.size(), row.momentum_responses.size());
      if (answered < needed)
        fail(format("%s: %s read of run %zu of row %llu in cycle %llu, when %zu of its %zu earlier runs that write "
                    "had both write responses", name_, what, run, (unsigned long long)row.index,
                    (unsigned long long)cycle, answered, needed));
      if (!momentum && row.momentum_reads.size() <= run)
        fail(format("%s: row read of run %zu of row %llu in cycle %llu ahead of the run's momentum read", name_, run,
                    (unsigned long long)row.index, (unsigned long long)cycle));
      (momentum ? row.momentum_reads : row.row_reads).push_back(cycle);
    }
  }

  void on_address(int port, const RowWriteBurst& burst, uint64_t cycle) {
    for (Row& row : rows_) {
      if (row.is_momentum(port, burst.address, burst.beats)) {
        row.momentum_addresses.push_back(cycle);
        row.outstanding++;
      } else if (row.is_row(port, burst.address)) {
        if (burst.address == row.lines.front()) row.row_addresses.push_back(cycle);
        row.outstanding++;
      }
    }
  }

  void on_response(int port, const RowWriteBurst& burst, uint64_t cycle) {
    for (Row& row : rows_) {
      if (row.is_momentum(port, burst.address, burst.beats)) {
        row.outstanding--;
        row.momentum_responses.push_back(cycle);
      } else if (row.is_row(port, burst.address)) {
        row.outstanding--;
        if (++row.parts_answered == row.lines.size()) {
          row.parts_answered = 0;
          row.row_responses.push_back(cycle);
        }
      }
    }
  }

  const char* name_;
  Taps taps_;
  std::vector<Row> rows_;
};

// a row or momentum write of the first run of a watched row, counted at its address handshake
bool first_run_write(const RunOrder::Row& row, int port, const RowWriteBurst& burst) {
  if (row.is_momentum(port, burst.address, burst.beats)) return row.momentum_addresses.size() == 1;
  return row.is_row(port, burst.address) && row.row_addresses.size() == 1;
}

const Table& shaped_table(const std::vector<Table>& tables, int round) { return tables[round % tables.size()]; }

// FP32 rows of four beats, FP16 rows of two, BF16 rows of 16 bytes sharing beats
std::vector<Table> shapes(Env& env, Adagrad& adagrad, uint32_t first_index) {
  return {adagrad_table(env, adagrad, first_index, 64, 64, mk::kFp32),
          adagrad_table(env, adagrad, first_index + 1, 64, 64, mk::kFp16),
          adagrad_table(env, adagrad, first_index + 2, 64, 8, mk::kBf16)};
}

// R1

// The first run's row write is answered at once and its momentum write late, so only the momentum
// response can end the second run's wait. In the second half the momentum write's address is held
// instead, so that the momentum is not even issued when the row is answered.
void test_r1_momentum_response(Env& env) {
  const char* name = "adagrad_r1_momentum_response";
  start(env);
  Adagrad adagrad(env);
  const std::vector<Table> tables = shapes(env, adagrad, 600);
  for (int round = 0; round < 12; round++) {
    const bool address_held = round >= 6;
    const uint32_t port = round & 1;
    const Table& table = shaped_table(tables, round / 2);
    const uint64_t r = port_rows(port, 12, 16)[round];
    const uint64_t s = port_rows(1 - port, 12, 16)[round];
    AdagradSpec spec = Adagrad::spec_for(table, {r, r, r, s, r}, 5);
    spec.pooling = round % 3 == 1 ? mk::kWeightedSum : mk::kSum;
    const uint32_t seq = adagrad.post(adagrad.build(spec));
    expect_runs(adagrad, seq, 3, name);
    RunOrder order(env, seq, {r, s}, name);
    const RunOrder::Row& watched = order.row(r);
    RowWriteSubordinate& write = env.h.row_write[port];
    Taps taps(env);
    taps.address = [&](int at, const RowWriteBurst& burst, uint64_t) {
      if (address_held && first_run_write(watched, at, burst) && burst.address == watched.lines.back())
        write.hold_address = true;
    };
    ResponseLatency latency(env, [&](int at, const RowWriteBurst& burst) -> int64_t {
      if (!first_run_write(watched, at, burst)) return -1;
      if (!watched.is_momentum(at, burst.address, burst.beats)) return 0;
      return address_held ? -1 : kHeld;
    });
    env.ring();
    if (address_held) {
      wait_for(env, adagrad, seq, [&] { return !watched.row_responses.empty(); }, "the first row write's response",
               name);
      env.h.run(kHeld);
      write.hold_address = false;
    }
    finish(env, adagrad, name);
    order.report();
    order.check();
    expect_status(env, seq, mk::kStatusOk);
    const uint64_t momentum_done = watched.momentum_responses.front();
    const uint64_t row_done = watched.row_responses.front();
    if (row_done >= momentum_done || (address_held && watched.momentum_addresses.front() <= row_done))
      fail(format("%s: row %llu's first row write was answered in cycle %llu, not ahead of its momentum write's "
                  "address in cycle %llu and response in cycle %llu", name, (unsigned long long)r,
                  (unsigned long long)row_done, (unsigned long long)watched.momentum_addresses.front(),
                  (unsigned long long)momentum_done));
  }
}

// R2

enum class AbortPoint {
  kRowIssued,      // the row's AW accepted, its W, its response and the momentum's AW held
  kRowAnswered,    // the row answered, the momentum's AW held
  kRowResponding,  // the momentum's AW held and the row's response held past the abort
};

// One run of r is aborted by software between its row write and its momentum write. The momentum
// write must still be issued, so that the pair holds the step.
void test_r2_abort_between_writes(Env& env) {
  const char* name = "adagrad_r2_abort_between_writes";
  start(env);
  Adagrad adagrad(env);
  const std::vector<Table> tables = shapes(env, adagrad, 610);
  const AbortPoint points[] = {AbortPoint::kRowIssued, AbortPoint::kRowAnswered, AbortPoint::kRowResponding};
  int round = 0;
  for (AbortPoint point : points)
    for (uint32_t port = 0; port < 2; port++, round++) {
      const Table& table = shaped_table(tables, round);
      const uint64_t r = port_rows(port, 8, 8)[round];
      AdagradSpec spec = Adagrad::spec_for(table, {r, r, r}, 3);
      spec.pooling = port ? mk::kWeightedSum : mk::kSum;
      const uint32_t seq = adagrad.post(adagrad.build(spec));
      RunOrder order(env, seq, {r}, name);
      const RunOrder::Row& watched = order.row(r);
      RowWriteSubordinate& write = env.h.row_write[port];
      bool held = false;
      Taps taps(env);
      taps.address = [&](int at, const RowWriteBurst& burst, uint64_t) {
        if (held || at != static_cast<int>(port) || burst.address != watched.lines.back()) return;
        held = true;
        write.hold_address = true;
        write.hold_data = point == AbortPoint::kRowIssued;
      };
      ResponseLatency latency(env, [&](int at, const RowWriteBurst& burst) -> int64_t {
        if (!watched.is_row(at, burst.address)) return -1;
        return point == AbortPoint::kRowAnswered ? 0 : kHeld;
      });
      env.ring();

      if (point == AbortPoint::kRowAnswered)
        wait_for(env, adagrad, seq, [&] { return !watched.row_responses.empty(); }, "the row write's response", name);
      else
        wait_for(env, adagrad, seq, [&] { return held; }, "the row write's address", name);
      env.h.run(10);
      const AbortResult result = abort_adagrad(env, adagrad, seq);
      write.hold_address = false;
      write.hold_data = false;
      if (result.outcome != reg::kAbortTaken)
        fail(format("%s: abort of job %u has outcome %u, expected taken", name, seq, result.outcome));
      if (point != AbortPoint::kRowAnswered && !watched.row_responses.empty())
        fail(format("%s: row %llu's write was answered before the abort", name, (unsigned long long)r));
      finish(env, adagrad, name);
      order.report();
      expect_status(env, seq, mk::kStatusAborted);

      if (watched.momentum_addresses.size() != 1 || watched.momentum_addresses.front() <= result.cycle)
        fail(format("%s: row %llu has %zu momentum writes, expected one issued after the abort in cycle %llu", name,
                    (unsigned long long)r, watched.momentum_addresses.size(), (unsigned long long)result.cycle));
      const mk::AdagradPrediction& a = adagrad.prediction(seq).adagrad;
      const mk::AdagradRow& row = *a.row_of_index(r);
      const std::vector<uint8_t> bytes = read_bytes(env, row.address, a.row_bytes);
      const uint32_t momentum = env.h.memory.read32(row.momentum_address);
      if (!row.holds(bytes.data(), momentum, 1))
        fail(format("%s: row %llu holds prefix %d of its one run after the abort (-1 is none), momentum 0x%08x, "
                    "expected 0x%08x", name, (unsigned long long)r, row.prefix_of(bytes.data(), momentum), momentum,
                    row.momenta[1]));
    }
}

// R3

// rows of each port whose momenta share the beat that starts at row first
std::vector<uint64_t> beat_rows(uint32_t port, uint64_t first, size_t count) {
  std::vector<uint64_t> rows;
  for (uint64_t row = first; row < first + 16 && rows.size() < count; row++)
    if (mk::row_port(row) == port) rows.push_back(row);
  return rows;
}

// Row r's momentum write is held on one port while two rows of the other port, whose momenta share its
// beat, read and write that beat run after run. The other port's reads wait until r's momentum write
// is in, so that all of its traffic falls inside the hold.
void test_r3_shared_momentum_beat(Env& env) {
  const char* name = "adagrad_r3_shared_momentum_beat";
  start(env);
  Adagrad adagrad(env);
  const Table table = adagrad_table(env, adagrad, 620, 96, 32, mk::kFp32);
  for (uint32_t port = 0; port < 2; port++) {
    const uint32_t other = 1 - port;
    const uint64_t first = 32 + 16 * port;
    const std::vector<uint64_t> mine = beat_rows(port, first, 2);
    const std::vector<uint64_t> theirs = beat_rows(other, first, 2);
    const uint64_t r = mine[0];
    const uint64_t u = mine[1];
    std::vector<uint64_t> indices = {r, r};
    for (int k = 0; k < 5; k++) indices.insert(indices.end(), {theirs[0], theirs[1]});
    indices.insert(indices.end(), {u, u});
    AdagradSpec spec = Adagrad::spec_for(table, indices, 7);
    spec.pooling = mk::kWeightedSum;
    const uint32_t seq = adagrad.post(adagrad.build(spec));
    const mk::AdagradPrediction& a = adagrad.prediction(seq).adagrad;
    const uint64_t momentum_address = a.row_of_index(r)->momentum_address;
    const uint64_t line = momentum_address & ~(kBeat - 1);
    const uint64_t strobe = 0xFull << (momentum_address & (kBeat - 1));

    const uint32_t ready = env.h.row[other].knobs.ready_percent;
    env.h.row[other].knobs.ready_percent = 0;
    bool released = false;
    bool outstanding = false;
    uint64_t reads_inside = 0;
    uint64_t writes_inside = 0;
    Taps taps(env);
    taps.read = [&](int at, const ReadBurst& burst, uint64_t) {
      if (at == static_cast<int>(other) && burst.address == line && burst.beats == 1 && outstanding) reads_inside++;
    };
    taps.data = [&](int at, const RowWriteBurst& burst) {
      if (at == static_cast<int>(other) && burst.address == line && burst.beats == 1 && outstanding) writes_inside++;
    };
    taps.response = [&](int at, const RowWriteBurst& burst, uint64_t) {
      if (at == static_cast<int>(port) && burst.address == line && burst.strobes[0] == strobe) outstanding = false;
    };
    ResponseLatency latency(env, [&](int at, const RowWriteBurst& burst) -> int64_t {
      if (released || at != static_cast<int>(port) || burst.address != line || burst.strobes[0] != strobe) return -1;
      released = true;
      outstanding = true;
      env.h.row[other].knobs.ready_percent = ready;
      return 2 * kHeld;
    });
    env.ring();
    wait_for(env, adagrad, seq, [&] { return released; }, "row r's momentum write", name);
    finish(env, adagrad, name);
    printf("%s: rows %llu and %llu on port %u, %llu and %llu on port %u; %llu momentum reads and %llu momentum "
           "writes of port %u inside the hold\n", name, (unsigned long long)r, (unsigned long long)u, port,
           (unsigned long long)theirs[0], (unsigned long long)theirs[1], other, (unsigned long long)reads_inside,
           (unsigned long long)writes_inside, other);
    expect_status(env, seq, mk::kStatusOk);
    if (reads_inside == 0 || writes_inside == 0)
      fail(format("%s: port %u read the shared beat %llu times and wrote it %llu times while row %llu's momentum "
                  "write was outstanding, expected both", name, other, (unsigned long long)reads_inside,
                  (unsigned long long)writes_inside, (unsigned long long)r));
  }
}

// Unsorted positions over rows whose momenta fill three beats, with momentum write responses of random
// length, so that reads and writes of shared beats meet on both ports and in one port.
void test_r3_shared_beat_random(Env& env) {
  const char* name = "adagrad_r3_shared_beat_random";
  start(env);
  Adagrad adagrad(env);
  Rng& rng = env.h.rng;
  const Table table = adagrad_table(env, adagrad, 621, 64, 24, mk::kFp16);
  for (int round = 0; round < 3; round++) {
    AdagradSpec spec;
    spec.table = &table;
    spec.bags = 10;
    spec.pooling = round == 1 ? mk::kSum : mk::kWeightedSum;
    spec.gradient_format = round == 2 ? mk::kOutBf16 : mk::kOutFp32;
    for (int p = 0; p < 160; p++) {
      spec.indices.push_back(16 + rng.range(0, 47));
      spec.bag_numbers.push_back(rng.range(0, 9));
    }
    const uint32_t seq = adagrad.post(adagrad.build(spec));
    const uint64_t momenta = table.descriptor.momentum_base();
    ResponseLatency latency(env, [&](int, const RowWriteBurst& burst) -> int64_t {
      const bool momentum = burst.beats == 1 && burst.address >= momenta && burst.address < momenta + 4 * table.rows();
      if (!momentum || !rng.chance(30)) return -1;
      return static_cast<int64_t>(rng.range(200, 1500));
    });
    env.ring();
    finish(env, adagrad, name);
    printf("%s: job %u forms %zu runs\n", name, seq, adagrad.prediction(seq).adagrad.runs.size());
    expect_status(env, seq, mk::kStatusOk);
  }
  expect_both_ports(env);
}

// R4

void poison_row(Env& env, const Table& table, uint64_t row) {
  const uint64_t address = row_address(table, row);
  for (uint32_t e = 0; e < table.dim(); e += 2) {
    if (table.format() == mk::kFp32) {
      env.h.memory.write32(address + 4 * e, kF32SignallingNan | e);
    } else {
      const uint8_t bytes[2] = {static_cast<uint8_t>(kBf16SignallingNan), static_cast<uint8_t>(kBf16SignallingNan >> 8)};
      env.h.memory.write(address + 2 * e, bytes, 2);
    }
  }
}

// Runs with no contributing position: every gradient read fails (q), every bag number is at or past
// BAGS (t), or one of each (v). Signalling NaNs in their rows and momenta would turn quiet in any step.
void test_r4_no_contribution(Env& env) {
  const char* name = "adagrad_r4_no_contribution";
  start(env);
  Adagrad adagrad(env);
  const Table tables[] = {adagrad_table(env, adagrad, 630, 80, 40, mk::kFp32),
                          adagrad_table(env, adagrad, 631, 80, 72, mk::kBf16)};
  for (int round = 0; round < 2; round++) {
    const Table& table = tables[round];
    const uint32_t port = round & 1;
    const uint64_t q = port_rows(port, 4, 16)[0];
    const uint64_t t = port_rows(1 - port, 4, 32)[0];
    const uint64_t v = port_rows(port, 4, 48)[0];
    const uint64_t z = port_rows(1 - port, 4, 64)[0];
    const std::vector<uint64_t> dropped = {q, t, v};
    for (uint64_t row : dropped) poison_row(env, table, row);
    adagrad.set_momentum(table, q, kF32SignallingNan);
    adagrad.set_momentum(table, t, kF32NegativeSignallingNan);
    adagrad.set_momentum(table, v, kF32SignallingNan | 0x1234);

    AdagradSpec spec = Adagrad::spec_for(table, {q, q, q, t, t, v, v, z, z}, 6);
    spec.bag_numbers = {1, 2, 3, 6, 900, 4, 7, 0, 5};
    spec.pooling = round ? mk::kWeightedSum : mk::kSum;
    spec.stride_extra = 64;
    const mk::JobDescriptor descriptor = adagrad.build(spec);
    add_read_error(env, descriptor.gradient_address(1), kRespSlverr);
    add_read_error(env, descriptor.gradient_address(2) + 8, kRespDecerr);
    add_read_error(env, descriptor.gradient_address(3) + 4, kRespSlverr);
    add_read_error(env, descriptor.gradient_address(4), kRespDecerr);
    std::vector<std::vector<uint8_t>> before;
    for (uint64_t row : dropped) before.push_back(read_bytes(env, row_address(table, row), table.pitch()));
    const uint32_t seq = adagrad.post(descriptor);
    expect_runs(adagrad, seq, 4, name);
    RunOrder order(env, seq, {q, t, v, z}, name);
    env.ring();
    finish(env, adagrad, name);
    order.report();
    order.check();
    expect_status(env, seq, mk::kStatusOkFlagged);
    expect_flagged(env, seq, 7, name);

    const uint32_t momenta[] = {kF32SignallingNan, kF32NegativeSignallingNan, kF32SignallingNan | 0x1234};
    for (size_t k = 0; k < dropped.size(); k++) {
      const uint64_t row = dropped[k];
      if (read_bytes(env, row_address(table, row), table.pitch()) != before[k])
        fail(format("%s: row %llu changed, though no position of its run contributes", name, (unsigned long long)row));
      const uint32_t momentum = env.h.memory.read32(table.descriptor.momentum_base() + 4 * row);
      if (momentum != momenta[k])
        fail(format("%s: momentum of row %llu is 0x%08x, expected 0x%08x unchanged", name, (unsigned long long)row,
                    momentum, momenta[k]));
      if (!order.row(row).row_addresses.empty() || !order.row(row).momentum_addresses.empty())
        fail(format("%s: row %llu was written", name, (unsigned long long)row));
    }
    clear_errors(env);
  }
}

// R5

void test_r5_held_responses(Env& env) {
  const char* name = "adagrad_r5_held_responses";
  start(env);
  Adagrad adagrad(env);
  const std::vector<Table> tables = shapes(env, adagrad, 640);
  for (int round = 0; round < 12; round++) {
    // in the second half only the row write is late, which lets the momentum be answered first where
    // the two writes have different IDs
    const bool row_late = round >= 6;
    const uint32_t port = round & 1;
    const Table& table = shaped_table(tables, round / 2);
    const uint64_t r = port_rows(port, 12, 24)[round];
    const uint64_t s = port_rows(1 - port, 12, 24)[round];
    const std::vector<uint64_t> indices =
        round % 6 < 3 ? std::vector<uint64_t>{r, s, r} : std::vector<uint64_t>{r, r, s, r, r};
    AdagradSpec spec = Adagrad::spec_for(table, indices, static_cast<uint32_t>(indices.size()));
    spec.pooling = round % 2 ? mk::kWeightedSum : mk::kSum;
    const uint32_t seq = adagrad.post(adagrad.build(spec));
    expect_runs(adagrad, seq, 3, name);
    RunOrder order(env, seq, {r, s}, name);
    const RunOrder::Row& watched = order.row(r);
    ResponseLatency latency(env, [&](int at, const RowWriteBurst& burst) -> int64_t {
      if (!first_run_write(watched, at, burst)) return -1;
      if (!row_late) return kHeld;
      return watched.is_momentum(at, burst.address, burst.beats) ? 0 : kHeld;
    });
    env.ring();
    finish(env, adagrad, name);
    order.report();
    order.check();
    expect_status(env, seq, mk::kStatusOk);
  }
}

// R6

struct WithoutWrite {
  const char* what;
  std::vector<int> positions;  // 0 for r, 1 for s
  // the cause that leaves r's first run without a write
  enum { kGradient, kBagRange, kRowRead, kMomentumRead } cause;
  uint32_t flagged;
};

// A run of r that writes nothing ends the job, or comes before a second run of r, which must start
// from the unchanged row and momentum.
void test_r6_run_without_write(Env& env) {
  const char* name = "adagrad_r6_run_without_write";
  start(env);
  Adagrad adagrad(env);
  const WithoutWrite cases[] = {
      {"failed gradient read, end of stream", {1, 0}, WithoutWrite::kGradient, 1},
      {"failed gradient reads, then a second run", {0, 0, 1, 0}, WithoutWrite::kGradient, 2},
      {"bag numbers past BAGS, end of stream", {1, 1, 0, 0}, WithoutWrite::kBagRange, 2},
      {"a bag number past BAGS, then a second run", {0, 1, 0, 0}, WithoutWrite::kBagRange, 1},
      {"failed row read, end of stream", {1, 0, 0}, WithoutWrite::kRowRead, 2},
      {"failed momentum read in both runs", {0, 1, 0}, WithoutWrite::kMomentumRead, 2},
  };
  const Table table = adagrad_table(env, adagrad, 650, 64, 48, mk::kFp32);
  int round = 0;
  for (const WithoutWrite& c : cases) {
    const uint32_t port = round & 1;
    // s far from r, so that a failed read of r's beats fails nothing of s
    const uint64_t r = port_rows(port, 8, 8)[round];
    const uint64_t s = port_rows(1 - port, 8, 40)[round];
    round++;
    std::vector<uint64_t> indices;
    for (int k : c.positions) indices.push_back(k ? s : r);
    const uint32_t bags = static_cast<uint32_t>(indices.size());
    AdagradSpec spec = Adagrad::spec_for(table, indices, bags);
    spec.stride_extra = 64;

    // r's first run is the positions of r before the first s, or all of them
    size_t first_run_end = 0;
    while (first_run_end < indices.size() && indices[first_run_end] == r) first_run_end++;
    if (first_run_end == 0) first_run_end = indices.size();
    std::vector<uint32_t> failing;
    for (size_t p = 0; p < first_run_end; p++) {
      if (indices[p] != r) continue;
      if (c.cause == WithoutWrite::kBagRange) spec.bag_numbers[p] = bags + static_cast<uint32_t>(p);
      else failing.push_back(static_cast<uint32_t>(spec.bag_numbers[p]));
    }
    const mk::JobDescriptor descriptor = adagrad.build(spec);
    if (c.cause == WithoutWrite::kGradient)
      for (uint32_t bag : failing) add_read_error(env, descriptor.gradient_address(bag), kRespSlverr);
    if (c.cause == WithoutWrite::kRowRead) add_read_error(env, row_address(table, r) + 8, kRespSlverr);
    if (c.cause == WithoutWrite::kMomentumRead)
      add_read_error(env, table.descriptor.momentum_base() + 4 * r, kRespDecerr);
    const uint32_t seq = adagrad.post(descriptor);
    RunOrder order(env, seq, {r, s}, name);
    env.ring();
    finish(env, adagrad, name);
    printf("%s: %s\n", name, c.what);
    order.report();
    order.check();
    expect_status(env, seq, mk::kStatusOkFlagged);
    expect_flagged(env, seq, c.flagged, name);
    if (order.row(r).writes.front())
      fail(format("%s: the model writes the first run of row %llu in case '%s'", name, (unsigned long long)r, c.what));
    clear_errors(env);
  }
}

// R7 and R8

// positions (r, bag 0), (s, bag 1), (r, bag 2), with r and s on different ports
void consecutive_runs(Env& env, const char* name, const std::vector<int64_t>& first_run_latencies) {
  start(env);
  Adagrad adagrad(env);
  const std::vector<Table> tables = shapes(env, adagrad, 660);
  int round = 0;
  for (int64_t cycles : first_run_latencies)
    for (uint32_t port = 0; port < 2; port++)
      for (size_t shape = 0; shape < tables.size(); shape++, round++) {
        const Table& table = tables[shape];
        const uint64_t r = port_rows(port, 12, 4)[round % 12];
        const uint64_t s = port_rows(1 - port, 12, 4)[round % 12];
        AdagradSpec spec = Adagrad::spec_for(table, {r, s, r}, 3);
        spec.pooling = round % 2 ? mk::kWeightedSum : mk::kSum;
        spec.gradient_format = shape == 1 ? mk::kOutFp16 : mk::kOutFp32;
        const uint32_t seq = adagrad.post(adagrad.build(spec));
        expect_runs(adagrad, seq, 3, name);
        RunOrder order(env, seq, {r, s}, name);
        const RunOrder::Row& watched = order.row(r);
        ResponseLatency latency(env, [&](int at, const RowWriteBurst& burst) -> int64_t {
          return first_run_write(watched, at, burst) ? cycles : -1;
        });
        env.ring();
        finish(env, adagrad, name);
        order.report();
        order.check();
        expect_status(env, seq, mk::kStatusOk);
        if (watched.row_addresses.size() != 2)
          fail(format("%s: row %llu written %zu times, expected two steps", name, (unsigned long long)r,
                      watched.row_addresses.size()));
      }
}

void test_r7_consecutive_runs(Env& env) { consecutive_runs(env, "adagrad_r7_consecutive_runs", {-1}); }

void test_r8_first_run_latency(Env& env) { consecutive_runs(env, "adagrad_r8_first_run_latency", {kHeld, 0}); }

// runs of several positions

// (r run, s, r run) and longer alternations, with write responses of random length
void test_rsr_long_runs(Env& env) {
  const char* name = "adagrad_rsr_long_runs";
  start(env);
  Adagrad adagrad(env);
  Rng& rng = env.h.rng;
  const std::vector<Table> tables = shapes(env, adagrad, 670);
  const std::vector<std::vector<int>> patterns = {
      {0, 0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0},
      {0, 0, 0, 1, 0, 0, 1, 1, 0},
      {0, 1, 1, 1, 1, 0, 0, 0, 0, 1, 0},
  };
  int round = 0;
  for (const std::vector<int>& pattern : patterns)
    for (uint32_t port = 0; port < 2; port++, round++) {
      const Table& table = shaped_table(tables, round);
      const uint64_t r = port_rows(port, 12, 4)[round];
      const uint64_t s = port_rows(1 - port, 12, 4)[round];
      std::vector<uint64_t> indices;
      for (int k : pattern) indices.push_back(k ? s : r);
      AdagradSpec spec = Adagrad::spec_for(table, indices, 5);
      spec.pooling = round % 2 ? mk::kWeightedSum : mk::kSum;
      const uint32_t seq = adagrad.post(adagrad.build(spec));
      RunOrder order(env, seq, {r, s}, name);
      ResponseLatency latency(env, [&](int, const RowWriteBurst&) -> int64_t {
        return rng.chance(50) ? static_cast<int64_t>(rng.range(300, 1200)) : -1;
      });
      env.ring();
      finish(env, adagrad, name);
      order.report();
      order.check();
      expect_status(env, seq, mk::kStatusOk);
    }
}

// unsorted jobs

// one row per momentum beat, alternating ports
std::vector<uint64_t> spread_rows(size_t count) {
  std::vector<uint64_t> rows;
  for (uint64_t beat = 1; rows.size() < count; beat++) rows.push_back(beat_rows(beat & 1, 16 * beat, 1).front());
  return rows;
}

// A row in many runs of an unsorted job, under the zero rule with indices past the rows, bag numbers
// past BAGS and a failed gradient vector, then under the abort rule with one late cause of each kind.
void test_unsorted_rules(Env& env) {
  const char* name = "adagrad_unsorted_rules";
  start(env);
  Adagrad adagrad(env);
  Rng& rng = env.h.rng;
  const Table table = adagrad_table(env, adagrad, 680, 128, 32, mk::kFp16);
  const std::vector<uint64_t> rows = spread_rows(6);
  const uint32_t bags = 12;

  // bag bags - 1 is used only where a test puts it
  auto generate = [&](uint32_t positions, uint32_t out_of_range_percent, uint32_t bag_range_percent) {
    AdagradSpec spec;
    spec.table = &table;
    spec.bags = bags;
    spec.stride_extra = 64;
    spec.pooling = rng.chance(50) ? mk::kWeightedSum : mk::kSum;
    for (uint32_t p = 0; p < positions; p++) {
      if (rng.chance(out_of_range_percent)) {
        spec.indices.push_back(table.rows() + rng.range(0, 1000));
        spec.bag_numbers.push_back(0);
      }
      spec.indices.push_back(rows[rng.range(0, rows.size() - 1)]);
      spec.bag_numbers.push_back(rng.chance(bag_range_percent) ? bags + rng.range(0, 3) : rng.range(0, bags - 2));
    }
    return spec;
  };

  // zero rule
  {
    AdagradSpec spec = generate(240, 4, 4);
    for (int k = 0; k < 3; k++) spec.bag_numbers[rng.range(0, spec.bag_numbers.size() - 1)] = bags - 1;
    const mk::JobDescriptor descriptor = adagrad.build(spec);
    add_read_error(env, descriptor.gradient_address(bags - 1) + 2, kRespSlverr);
    const uint32_t seq = adagrad.post(descriptor);
    const size_t runs = adagrad.prediction(seq).adagrad.runs.size();
    if (runs < 120) fail(format("%s: 240 positions on 6 rows form only %zu runs", name, runs));
    RunOrder order(env, seq, rows, name);
    env.ring();
    finish(env, adagrad, name);
    order.check();
    printf("%s: zero rule, %zu runs\n", name, runs);
    expect_status(env, seq, mk::kStatusOkFlagged);
    clear_errors(env);
  }

  // abort rule, an index past the rows and then a failed gradient read, each late in the job
  for (int cause = 0; cause < 2; cause++) {
    AdagradSpec spec = generate(240, 0, 0);
    spec.abort_rule = true;
    const size_t late = 180 + rng.range(0, 40);
    if (cause == 0) {
      spec.indices.insert(spec.indices.begin() + late, table.rows() + 7);
      spec.bag_numbers.insert(spec.bag_numbers.begin() + late, 0);
    } else {
      spec.bag_numbers[late] = bags - 1;
    }
    const mk::JobDescriptor descriptor = adagrad.build(spec);
    if (cause == 1) add_read_error(env, descriptor.gradient_address(bags - 1) + 40, kRespDecerr);
    const uint32_t seq = adagrad.post(descriptor);
    RunOrder order(env, seq, rows, name);
    env.ring();
    finish(env, adagrad, name);
    expect_status(env, seq, cause == 0 ? mk::kStatusIndexError : mk::kStatusReadError);
    clear_errors(env);
  }
  expect_both_ports(env);
}

// every position the same row

// Every in-range position names one row, with indices past the rows between them (which split no run),
// bag numbers past BAGS and a failed gradient vector, so the job is one run. The abort rule variant
// ends at an index past the rows in the middle of that run.
void test_same_row_only(Env& env) {
  const char* name = "adagrad_same_row_only";
  start(env);
  Adagrad adagrad(env);
  Rng& rng = env.h.rng;
  const Table table = adagrad_table(env, adagrad, 690, 40, 200, mk::kFp32);
  for (int round = 0; round < 3; round++) {
    const uint64_t r = port_rows(round & 1, 4, 10)[round];
    const bool abort_rule = round == 2;
    AdagradSpec spec;
    spec.table = &table;
    spec.bags = 8;
    spec.stride_extra = 64;
    spec.abort_rule = abort_rule;
    spec.pooling = round == 1 ? mk::kWeightedSum : mk::kSum;
    for (int p = 0; p < 150; p++) {
      const bool outside = abort_rule ? p == 100 : rng.chance(8);
      spec.indices.push_back(outside ? table.rows() + rng.range(0, 50) : r);
      spec.bag_numbers.push_back(!abort_rule && rng.chance(5) ? 8 + rng.range(0, 5) : rng.range(0, 7));
    }
    const mk::JobDescriptor descriptor = adagrad.build(spec);
    if (!abort_rule) add_read_error(env, descriptor.gradient_address(3) + 12, kRespSlverr);
    const uint32_t seq = adagrad.post(descriptor);
    expect_runs(adagrad, seq, 1, name);
    RunOrder order(env, seq, {r}, name);
    env.ring();
    finish(env, adagrad, name);
    order.report();
    if (!abort_rule) order.check();
    expect_status(env, seq, abort_rule ? mk::kStatusIndexError : mk::kStatusOkFlagged);
    clear_errors(env);
  }
}

const TestRegistration registrations[] = {
    {"adagrad_r1_momentum_response", test_r1_momentum_response},
    {"adagrad_r2_abort_between_writes", test_r2_abort_between_writes},
    {"adagrad_r3_shared_momentum_beat", test_r3_shared_momentum_beat},
    {"adagrad_r3_shared_beat_random", test_r3_shared_beat_random},
    {"adagrad_r4_no_contribution", test_r4_no_contribution},
    {"adagrad_r5_held_responses", test_r5_held_responses},
    {"adagrad_r6_run_without_write", test_r6_run_without_write},
    {"adagrad_r7_consecutive_runs", test_r7_consecutive_runs},
    {"adagrad_r8_first_run_latency", test_r8_first_run_latency},
    {"adagrad_rsr_long_runs", test_rsr_long_runs},
    {"adagrad_unsorted_rules", test_unsorted_rules},
    {"adagrad_same_row_only", test_same_row_only},
};

}  // namespace

}  // namespace tb
