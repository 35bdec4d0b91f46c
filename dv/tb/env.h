#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "harness.h"
#include "model.h"

namespace tb {

namespace reg {
constexpr uint32_t kId = 0x0000;
constexpr uint32_t kControl = 0x0004;
constexpr uint32_t kStatus = 0x0008;
constexpr uint32_t kSqBaseLo = 0x0010;
constexpr uint32_t kSqBaseHi = 0x0014;
constexpr uint32_t kSqSize = 0x0018;
constexpr uint32_t kSqTail = 0x001C;
constexpr uint32_t kSqHead = 0x0020;
constexpr uint32_t kCqBaseLo = 0x0030;
constexpr uint32_t kCqBaseHi = 0x0034;
constexpr uint32_t kCqSize = 0x0038;
constexpr uint32_t kCqHead = 0x003C;
constexpr uint32_t kCqTail = 0x0040;
constexpr uint32_t kAbortJob = 0x0050;
constexpr uint32_t kAbortQueue = 0x0054;
constexpr uint32_t kAbortStatus = 0x0058;
constexpr uint32_t kIrqStatus = 0x0060;
constexpr uint32_t kIrqEnable = 0x0064;
constexpr uint32_t kLogStatus = 0x0070;
constexpr uint32_t kLogEntry0 = 0x0074;
constexpr uint32_t kLogEntry1 = 0x0078;
constexpr uint32_t kLogEntry2 = 0x007C;
constexpr uint32_t kLogEntry3 = 0x0080;
constexpr uint32_t kLogPop = 0x0084;
constexpr uint32_t kCountBytes = 0x0090;
constexpr uint32_t kCountHits = 0x0098;
constexpr uint32_t kCountCoalesced = 0x00A0;
constexpr uint32_t kCountStalls = 0x00A8;
constexpr uint32_t kCountClear = 0x00B0;
constexpr uint32_t kCountRowsWritten = 0x00B8;
constexpr uint32_t kCacheControl = 0x00C0;
constexpr uint32_t kCacheStatus = 0x00C4;
constexpr uint32_t kCacheInvalidate = 0x00C8;
constexpr uint32_t kPowerControl = 0x00D0;
constexpr uint32_t kPowerStatus = 0x00D4;
constexpr uint32_t kTable = 0x8000;

constexpr uint32_t kIdValue = 0x4D4B0101;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusHalted = 1u << 1;
constexpr uint32_t kStatusStopped = 1u << 2;
constexpr uint32_t kStatusHeldFull = 1u << 3;
constexpr uint32_t kStatusWayChangeBusy = 1u << 4;

constexpr uint32_t kIrqCompletion = 1u << 0;
constexpr uint32_t kIrqJobError = 1u << 1;
constexpr uint32_t kIrqQueueHalt = 1u << 2;
constexpr uint32_t kIrqLog = 1u << 3;
constexpr uint32_t kIrqAbortIgnored = 1u << 4;
constexpr uint32_t kIrqWayChange = 1u << 5;
constexpr uint32_t kIrqAll = 0x3F;

constexpr uint32_t kAbortTaken = 0;
constexpr uint32_t kAbortHeld = 1;
constexpr uint32_t kAbortIgnored = 2;
constexpr uint32_t kAbortRejected = 3;
}  // namespace reg

// how element values are drawn
enum class Values { kSmall, kSpecials, kHashed };

struct Table {
  uint32_t index = 0;
  mk::TableDescriptor descriptor;
  uint64_t region_bytes = 0;

  uint32_t dim() const { return descriptor.dim(); }
  uint32_t format() const { return descriptor.format(); }
  uint64_t rows() const { return descriptor.rows(); }
  uint64_t base() const { return descriptor.base(); }
  uint32_t pitch() const { return descriptor.pitch(); }
};

struct JobSpec {
  const Table* table = nullptr;
  uint32_t pooling = mk::kSum;
  uint32_t output_format = mk::kOutFp32;
  bool index64 = false;
  bool abort_rule = false;
  bool irq = false;
  std::vector<std::vector<uint64_t>> bags;
  Values weights = Values::kSmall;
  uint32_t stride_extra = 0;
  uint64_t first_position = 0;
  uint32_t tag = 0;
  // scatter-add: the output base, stride and format name the gradient array
  bool scatter = false;
  Values gradients = Values::kSmall;
};

// scatter-add traffic at one row manager
struct ScatterTraffic {
  uint64_t row_reads = 0;
  uint64_t gradient_reads = 0;
  uint64_t read_beats = 0;
  uint64_t write_bursts = 0;
  uint64_t rows_written = 0;
  size_t most_rows_writing = 0;
  // reads of beats that hold bytes of another row under an outstanding write
  uint64_t shared_beat_reads = 0;
  // write beats into a beat that holds bytes of the other port's outstanding write
  uint64_t shared_beat_writes = 0;
  // first bursts of a row accepted after their job's abort, whose awvalid was up before it
  uint64_t bursts_over_abort = 0;
};

struct AbortResult {
  bool error = false;
  uint32_t outcome = 0;
  uint32_t held = 0;
  uint64_t cycle = 0;
};

struct LogContents {
  std::vector<mk::LogEntry> entries;
  uint32_t dropped = 0;
  bool overflow = false;
  // entries popped by the abort watch while jobs ran, the first in the list
  size_t watched = 0;
};

class Env {
 public:
  explicit Env(Harness& harness);

  Harness& h;
  mk::Model model;

  // memory layout
  uint64_t allocate(uint64_t bytes, uint64_t align = 64);

  // registers
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t value, bool expect_error = false);
  uint64_t read_counter(uint32_t address);

  // bring-up
  void boot(uint32_t reset_cycles = 8);
  void configure(uint32_t sq_log = 8, uint32_t cq_log = 8, bool cache = false);
  void enable_ring();
  void disable_ring();
  void write_table(uint32_t index, const mk::TableDescriptor& descriptor);
  Table create_table(uint32_t index, uint64_t rows, uint32_t dim, uint32_t format, uint32_t pitch = 0,
                     Values values = Values::kSmall, bool cacheable = false, uint32_t base_offset = 0,
                     uint64_t align = 64);
  void fill_row(const Table& table, uint64_t row, Values values);

  // jobs
  mk::JobDescriptor build_job(const JobSpec& spec);
  uint32_t post(const mk::JobDescriptor& descriptor);
  void ring();
  // rings without waiting, for a doorbell that the block may hold
  void ring_start();
  uint32_t submit(const mk::JobDescriptor& descriptor);
  void wait_all(uint64_t limit = 2000000);
  void wait_records(size_t count, uint64_t limit = 2000000);
  size_t record_count() const { return records_.size(); }
  const mk::CompletionRecord& record(size_t k) const { return records_.at(k); }
  uint32_t posted() const { return posted_; }
  const mk::JobPrediction& prediction(uint32_t seq) const { return alternatives_.at(seq).front(); }
  // outputs of a job whose rows changed in memory under it are undefined; its record is still checked
  void release_outputs(uint32_t seq);
  // every outcome allowed for a posted job, for example each mix of old and new table words
  void set_alternatives(uint32_t seq, std::vector<mk::JobPrediction> alternatives);

  // aborts
  AbortResult abort_job(uint32_t seq);
  AbortResult abort_queue();

  // checks
  void check_all(bool check_log_contents = true);
  LogContents drain_log();
  // the log that the last check_all drained
  LogContents last_log;
  void check_log(const LogContents& log);
  void check_row_error_source(const mk::LogEntry& entry) const;
  void check_irq_and_clear(bool check_log_bit);
  void check_idle_registers();
  uint64_t row_beats_returned() const { return h.row[0].beats_returned + h.row[1].beats_returned; }

  // scatter-add
  ScatterTraffic scatter_traffic[2];
  uint64_t rows_written() const { return scatter_traffic[0].rows_written + scatter_traffic[1].rows_written; }
  void check_rows_written(const char* when);
  bool is_scatter(uint32_t seq) const { return scatter_jobs_.count(seq) != 0; }
  uint64_t row_error_beats() const { return h.row[0].error_beats + h.row[1].error_beats; }

  // counters, cleared together with the row port statistics while no row read is outstanding
  void clear_counters();
  void check_count_bytes(const char* when);

  // generators
  uint32_t value_bits(uint32_t format, Values values);
  uint32_t weight_bits(Values values);
  std::vector<std::vector<uint64_t>> random_bags(uint32_t count, uint32_t min_size, uint32_t max_size,
                                                 uint64_t rows, uint32_t out_of_range_percent = 0);

  bool auto_consume = true;
  bool halted = false;
  size_t failed_record_writes = 0;
  void set_cq_head(uint32_t value);
  uint64_t sq_base() const { return sq_base_; }
  uint64_t cq_base() const { return cq_base_; }
  uint32_t sq_size() const { return 1u << sq_log_; }
  uint32_t cq_size() const { return 1u << cq_log_; }
  void reset_bookkeeping();
  // fail on any read of these ranges (arrays of a job aborted before its fetch)
  void forbid_reads(uint64_t base, uint64_t size) { forbidden_reads_.push_back({base, size}); }
  // outputs of jobs posted while this is set may overlap those of jobs posted without it, and each
  // byte they share must end as the byte of one of the two
  bool overlapping_outputs = false;

 private:
  struct OutputRegion {
    uint64_t end = 0;
    uint32_t seq = 0;
    uint32_t bag = 0;
    std::vector<uint8_t> writes;
  };

  struct FirstBurst {
    uint64_t valid_cycle = 0;
    uint64_t accept_cycle = 0;
    uint64_t row = 0;
    int port = 0;
  };

  // a row manager burst answered with an error on at least one beat
  struct FailedRead {
    uint64_t address = 0;
    uint32_t beats = 0;
    uint64_t cycle = 0;
  };

  // a row manager burst between its AR handshake and its last R beat
  struct TrackedRead {
    uint64_t address = 0;
    uint32_t beats = 0;
    uint32_t received = 0;
    uint64_t error_cycle = UINT64_MAX;
    int64_t seq = -1;
    uint64_t epoch = 0;
  };

  // row parts of a scatter-add job, keyed by the address of their first beat
  struct ScatterJob {
    std::map<uint64_t, std::vector<size_t>> row_parts;
    std::map<uint64_t, std::vector<size_t>> gradient_parts;
    std::map<std::pair<uint64_t, uint32_t>, uint32_t> gradient_reads[2];
    uint64_t read_beats = 0;
    uint64_t rows_written = 0;
    std::vector<FirstBurst> first_bursts;
    // row writes with an error response on either burst, by row index
    std::map<uint64_t, uint32_t> failed_writes;
    std::vector<FailedRead> failed_reads[2];
    // first read of its offsets and its completion address
    uint64_t start_cycle = UINT64_MAX;
    uint64_t end_cycle = UINT64_MAX;
  };

  const mk::JobPrediction* running_scatter(ScatterJob** job = nullptr);
  void register_scatter(uint32_t seq, const mk::JobPrediction& prediction);
  void on_row_read(int port, const ReadBurst& burst);
  void on_row_address(int port, RowWriteBurst& burst);
  void on_row_beat(int port, RowWriteBurst& burst, uint32_t beat);
  void on_row_data(int port, RowWriteBurst& burst);
  void on_row_response(int port, const RowWriteBurst& burst, uint64_t cycle);
  void check_scatter_job(const mk::JobPrediction& prediction, uint32_t status);
  void check_late_read_errors(const std::map<std::tuple<uint32_t, uint32_t, uint64_t>, uint32_t>& entries);
  uint32_t failed_row_writes(uint32_t seq, uint64_t address) const;
  void read_hook();
  void check_count_stalls();
  // COUNT_STALLS reads zero from this cycle on, after a reset or a COUNT_CLEAR write
  void restart_stall_count(uint64_t cycle);
  void check_first_burst(uint32_t seq, const FirstBurst& burst);
  void note_abort(uint32_t seq);
  void watch_hook();
  void watch_next(const ApbResult& result);
  void on_write_data(WriteBurst& burst);
  void on_write_response(const WriteBurst& burst, uint64_t cycle);
  void on_control_read(const ReadBurst& burst);
  void consume_hook();
  void register_outputs(uint32_t seq, const mk::JobDescriptor& descriptor);
  OutputRegion* region_at(uint64_t address, uint64_t* region_base);
  std::vector<uint8_t> read_output(uint64_t address, size_t size);
  OutputRegion* region_in(std::map<uint64_t, OutputRegion>& regions, uint64_t address, uint64_t* region_base);
  OutputRegion* region_for_write(uint64_t address, uint8_t data, uint64_t* region_base);
  const uint8_t* expected_byte(const OutputRegion& region, uint64_t offset) const;
  bool outputs_match(const mk::JobPrediction& prediction);
  const mk::JobPrediction* matching(uint32_t seq, const mk::CompletionRecord& record, std::string* why) const;
  void check_outputs(const mk::JobPrediction& prediction);

  uint64_t next_address_ = 0x100000000ull;
  uint64_t sq_base_ = 0;
  uint64_t cq_base_ = 0;
  uint32_t sq_log_ = 8;
  uint32_t cq_log_ = 8;
  uint32_t posted_ = 0;
  uint32_t rung_ = 0;
  uint32_t sq_head_seen_ = 0;
  uint32_t cq_head_ = 0;
  bool consume_in_flight_ = false;
  uint32_t irq_enable_ = 0;
  size_t checked_records_ = 0;
  size_t log_entries_seen_ = 0;

  std::vector<mk::CompletionRecord> records_;
  std::vector<uint64_t> record_ack_cycles_;
  bool record_write_failed_ = false;
  std::map<uint32_t, std::vector<mk::JobPrediction>> alternatives_;
  std::map<uint32_t, const mk::JobPrediction*> chosen_;
  std::map<uint64_t, OutputRegion> outputs_;
  std::map<uint64_t, OutputRegion> overlay_;
  std::map<uint64_t, std::set<uint32_t>> burst_jobs_;
  std::map<uint32_t, int> writes_pending_;
  std::map<uint32_t, int> writes_seen_;
  std::map<uint32_t, uint64_t> abort_cycle_;
  std::map<uint32_t, std::vector<std::pair<uint64_t, uint64_t>>> job_arrays_;
  std::vector<std::pair<uint64_t, uint64_t>> forbidden_reads_;
  std::set<uint32_t> abort_ignored_;

  std::map<uint32_t, ScatterJob> scatter_jobs_;
  // completion addresses accepted; the job whose record address is in reads and writes no more rows
  size_t completion_addresses_ = 0;
  std::map<uint64_t, int> rows_writing_[2];
  std::map<uint64_t, uint32_t> split_rows_[2];
  uint64_t last_row_response_cycle_ = 0;
  // outstanding row write beats of each port, by beat number
  std::map<uint64_t, int> beats_writing_[2];

  // Aborts by the error rule: the watch pops the error log while a scatter-add job that may end by one
  // runs, and takes the abort as done in the cycle a read shows the job's aborting entry.
  bool watch_in_flight_ = false;
  bool draining_log_ = false;
  int watch_step_ = 0;
  uint64_t watch_cycle_ = 0;
  mk::LogEntry watch_entry_;
  std::vector<mk::LogEntry> watched_entries_;
  std::map<uint32_t, uint64_t> error_abort_cycle_;
  std::map<uint32_t, uint32_t> error_abort_code_;
  // end of the LOG_ENTRY0 read that returned the aborting entry
  uint64_t watch_entry_cycle_ = 0;
  std::map<uint32_t, uint64_t> error_abort_entry_cycle_;

  // R beats followed burst by burst, from the beat each row manager presents to the next edge
  std::array<std::deque<TrackedRead>, 16> tracked_reads_[2];
  bool presented_[2] = {};
  uint32_t presented_id_[2] = {};
  uint32_t presented_response_[2] = {};
  uint64_t epoch_ = 0;
  // rows whose first burst of a split write was answered with an error
  std::set<uint64_t> split_write_errors_[2];

  // COUNT_STALLS at its last read, while only scatter-add jobs ran since then, and the most that
  // those jobs can have added
  bool stall_base_known_ = false;
  uint64_t stall_base_ = 0;
  uint64_t stall_base_cycle_ = 0;
  uint64_t stall_bound_ = 0;
  std::set<uint32_t> unstarted_scatter_;
  std::map<uint32_t, uint64_t> record_address_cycle_;

  // The scatter-add job whose row reads and writes are now seen, or -1. A scatter-add job runs
  // alone, so it owns the row traffic from its first array read until the first array read of
  // another job or its own record address.
  int64_t current_scatter_ = -1;
  int64_t array_owner(uint64_t address, uint64_t end) const;
};

}  // namespace tb
