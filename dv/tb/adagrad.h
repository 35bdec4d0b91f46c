#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "env.h"

namespace tb {

constexpr uint32_t kLearningRate = 0x3C23D70Au;  // 0.01
constexpr uint32_t kEpsilon = 0x322BCC77u;       // 1e-8

struct AdagradSpec {
  const Table* table = nullptr;
  uint32_t pooling = mk::kSum;
  uint32_t gradient_format = mk::kOutFp32;
  bool index64 = false;
  bool abort_rule = false;
  bool irq = false;
  uint32_t bags = 0;
  std::vector<uint64_t> indices;
  std::vector<uint64_t> bag_numbers;
  // weights as given, else drawn
  std::vector<uint32_t> weights;
  Values weight_values = Values::kSmall;
  Values gradient_values = Values::kSmall;
  uint32_t lr = kLearningRate;
  uint32_t eps = kEpsilon;
  uint32_t stride_extra = 0;
  uint32_t tag = 0;
  uint32_t control_extra = 0;
};

// Adagrad traffic at one row manager
struct AdagradTraffic {
  uint64_t momentum_reads = 0;
  uint64_t row_reads = 0;
  uint64_t gradient_reads = 0;
  uint64_t read_beats = 0;
  uint64_t row_writes = 0;
  uint64_t momentum_writes = 0;
  uint64_t runs_written = 0;
  uint64_t write_bursts = 0;
  // reads of a beat that holds bytes of another row or momentum under an outstanding write
  uint64_t shared_beat_reads = 0;
  size_t most_runs_writing = 0;
  // first row bursts accepted after the abort, whose awvalid was up before it
  uint64_t bursts_over_abort = 0;
};

// Watches the row managers while an Adagrad job runs, in place of the environment's scatter-add checks,
// which keep every other job.
class Adagrad {
 public:
  explicit Adagrad(Env& env);
  ~Adagrad();

  // a momentum array of one FP32 per row, written into the table's descriptor
  void add_momentum(Table& table, Values values = Values::kSmall, uint64_t base_offset = 0);
  void set_momentum(const Table& table, uint64_t row, uint32_t bits);
  uint32_t momentum_bits(Values values);

  mk::JobDescriptor build(const AdagradSpec& spec);
  uint32_t post(const mk::JobDescriptor& descriptor);
  uint32_t submit(const AdagradSpec& spec);
  // the positions of bags of one index each, with the bag number of each
  static AdagradSpec spec_for(const Table& table, const std::vector<uint64_t>& indices, uint32_t bags = 0);

  // every Adagrad job whose record has arrived since the last call: rows and momenta, traffic and writes
  void check(const char* name);
  // the rows, momenta and traffic of one job as if its record had the given status
  void check_job(uint32_t seq, uint32_t status, const char* name);
  // a software abort taken in this cycle
  void note_abort(uint32_t seq, uint64_t cycle);
  void reset();
  void report(const char* name) const;

  AdagradTraffic traffic[2];
  uint64_t runs_written() const { return traffic[0].runs_written + traffic[1].runs_written; }
  const mk::JobPrediction& prediction(uint32_t seq) const { return env_.prediction(seq); }

 private:
  enum class WriteKind { kRowFirst, kRowSecond, kMomentum };

  struct RowState {
    // writes of whole runs seen, both halves of the pair
    uint32_t runs_started = 0;
    uint32_t runs_done = 0;
    // part of the current run's writes seen: 0 none, 1 the row's first part, 2 the whole row
    int written = 0;
    size_t parts = 1;
    uint32_t outstanding = 0;
    bool momentum_issued = false;
    bool failed_write = false;
    uint64_t first_valid_cycle = 0;
  };

  struct Job {
    uint32_t seq = 0;
    std::vector<std::pair<uint64_t, uint64_t>> arrays;
    std::map<uint64_t, std::vector<size_t>> row_parts;
    std::map<uint64_t, std::vector<size_t>> momentum_lines;
    std::map<uint64_t, std::vector<size_t>> gradient_parts;
    std::vector<RowState> rows;
    uint64_t reads[3][2] = {};
    uint64_t abort_cycle = UINT64_MAX;
    std::vector<std::pair<size_t, uint64_t>> first_bursts;
    bool checked = false;
  };

  struct Burst {
    uint32_t seq = 0;
    size_t row = 0;
    WriteKind kind = WriteKind::kRowFirst;
  };

  Job* active();
  void on_array_read(const ReadBurst& burst);
  void on_read(int port, const ReadBurst& burst);
  void on_data(int port, RowWriteBurst& burst);
  void on_response(int port, const RowWriteBurst& burst);
  void on_completion_address();
  void check_first_burst(const Job& job, size_t row, uint64_t valid_cycle);
  void check_job(Job& job, uint32_t status, const std::set<uint64_t>& skip, const char* name);
  bool owns_write(int port, const RowWriteBurst& burst);

  Env& env_;
  Harness& h_;
  std::map<uint32_t, Job> jobs_;
  size_t completions_ = 0;
  int64_t current_ = -1;
  std::pair<uint64_t, uint64_t> previous_read_[2];
  std::map<std::tuple<int, uint32_t, uint64_t, uint64_t>, Burst> bursts_;
  std::function<void(const ReadBurst&, uint64_t)> read_hooks_[2];
  std::function<void(RowWriteBurst&, uint64_t)> address_hooks_[2];
  std::function<void(RowWriteBurst&, uint32_t)> beat_hooks_[2];
  std::function<void(RowWriteBurst&)> data_hooks_[2];
  std::function<void(const RowWriteBurst&, uint64_t)> response_hooks_[2];
  std::function<void(const ReadBurst&, uint64_t)> array_hook_;
  std::function<void(const AddressChannel&, uint64_t)> completion_hook_;
};

}  // namespace tb
