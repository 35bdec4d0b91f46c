#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace mk {

enum Status : uint32_t {
  kStatusOk = 0,
  kStatusOkFlagged = 1,
  kStatusAborted = 2,
  kStatusIndexError = 3,
  kStatusReadError = 4,
  kStatusOffsetError = 5,
  kStatusArrayError = 6,
  kStatusInvalid = 7,
  kStatusWriteError = 8,
};

enum LogCode : uint32_t {
  kLogIndexRange = 1,
  kLogRowRead = 2,
  kLogOffset = 3,
  kLogArrayRead = 4,
  kLogInvalid = 5,
  kLogOutputWrite = 6,
  kLogJobAborted = 7,
  kLogQueueHalted = 8,
  kLogBagRange = 9,
};

enum LogSource : uint32_t {
  kSourceJobEngine = 0,
  kSourceStreamer = 1,
  kSourcePort0 = 2,
  kSourcePort1 = 3,
  kSourceWriter = 4,
  // the port whose row manager read the row, which for a gather bag depends on timing
  kSourceReadingPort = 0x10,
};

enum RowFormat : uint32_t { kFp32 = 0, kFp16 = 1, kBf16 = 2, kInt8 = 3, kInt4 = 4 };
enum Pooling : uint32_t { kSum = 0, kWeightedSum = 1, kMean = 2, kMax = 3 };
enum OutputFormat : uint32_t { kOutFp32 = 0, kOutFp16 = 1, kOutBf16 = 2 };

// invalid descriptor cause bits
enum Cause : uint32_t {
  kCauseTable = 1u << 0,
  kCauseDim = 1u << 1,
  kCauseFormat = 1u << 2,
  kCauseAlign = 1u << 3,
  kCauseAddress = 1u << 4,
  kCauseMode = 1u << 5,
};

const char* status_name(uint32_t status);

class MemoryView {
 public:
  virtual ~MemoryView() = default;
  virtual void read(uint64_t address, uint8_t* data, size_t size) const = 0;

  uint32_t read32(uint64_t address) const;
  uint64_t read64(uint64_t address) const;
};

// an address range that answers with an error response
struct ErrorRange {
  uint64_t base = 0;
  uint64_t size = 0;
  uint8_t response = 2;
  bool on_read = true;
  bool on_write = false;

  bool overlaps(uint64_t address, uint64_t length) const {
    return address < base + size && base < address + length;
  }
};

struct TableDescriptor {
  std::array<uint32_t, 8> word{};

  uint64_t base() const { return word[0] | (static_cast<uint64_t>(word[1] & 0xFFFF) << 32); }
  uint64_t rows() const { return word[2] | (static_cast<uint64_t>(word[3] & 0xFFFF) << 32); }
  uint32_t pitch() const { return word[4] & 0xFFFF; }
  uint32_t dim() const { return (word[4] >> 16) & 0x7FF; }
  uint32_t format() const { return word[5] & 0x7; }
  bool cacheable() const { return (word[5] >> 8) & 1; }
  uint64_t momentum_base() const { return word[6] | (static_cast<uint64_t>(word[7] & 0xFFFF) << 32); }
  void set_momentum_base(uint64_t base) {
    word[6] = static_cast<uint32_t>(base);
    word[7] = static_cast<uint32_t>(base >> 32) & 0xFFFF;
  }

  static TableDescriptor make(uint64_t base, uint64_t rows, uint32_t pitch, uint32_t dim, uint32_t format,
                              bool cacheable);
};

uint32_t row_bytes(uint32_t format, uint32_t dim);
uint32_t output_element_bytes(uint32_t output_format);

constexpr uint32_t kOperationShift = 23;
constexpr uint32_t kControlOperation = 3u << kOperationShift;
constexpr uint32_t kControlScatter = 1u << kOperationShift;
constexpr uint32_t kControlAdagrad = 2u << kOperationShift;
enum Operation : uint32_t { kGather = 0, kScatterAdd = 1, kAdagrad = 2, kOperationInvalid = 3 };

// port of a row in a scatter-add job
uint32_t row_port(uint64_t index);

uint32_t scatter_coefficient(uint32_t pooling, uint32_t weight, uint32_t count);
// narrow(fma(c, g, x)) in the table's own encoding, with g and x widened to fp32
uint32_t scatter_update(uint32_t table_format, uint32_t coefficient, uint32_t gradient, uint32_t value);
// the same from a gradient and a row element in their own encodings
uint32_t scatter_element(uint32_t table_format, uint32_t gradient_format, uint32_t coefficient, uint32_t gradient,
                         uint32_t value);

// the steps of the Adagrad arithmetic on fp32 bits: s from the gradient sum G of dim elements, m' from m and s,
// k from m', and a row element, in the table's own encoding, from k, its element of G and its old value
uint32_t adagrad_sum_of_squares(const uint32_t* g, uint32_t dim);
uint32_t adagrad_momentum(uint32_t momentum, uint32_t sum_of_squares, uint32_t dim);
uint32_t adagrad_step(uint32_t momentum, uint32_t lr, uint32_t eps);
uint32_t adagrad_element(uint32_t table_format, uint32_t step, uint32_t g, uint32_t value);

struct JobDescriptor {
  uint32_t control = 0;
  uint32_t bags = 0;
  uint64_t index_base = 0;
  uint64_t offset_base = 0;
  uint64_t weight_base = 0;
  uint64_t output_base = 0;
  uint32_t output_stride = 0;
  uint32_t tag = 0;
  // Adagrad: positions, learning rate and eps (fp32 bits)
  uint32_t positions = 0;
  uint32_t lr = 0;
  uint32_t eps = 0;

  uint32_t table() const { return control & 0x3FF; }
  uint32_t pooling() const { return (control >> 16) & 3; }
  uint32_t output_format() const { return (control >> 18) & 3; }
  bool index64() const { return (control >> 20) & 1; }
  bool abort_rule() const { return (control >> 21) & 1; }
  bool irq() const { return (control >> 22) & 1; }
  uint32_t operation() const { return (control & kControlOperation) >> kOperationShift; }
  bool scatter() const { return operation() == kScatterAdd; }
  bool adagrad() const { return operation() == kAdagrad; }
  uint32_t index_bytes() const { return index64() ? 8 : 4; }
  uint32_t gradient_format() const { return output_format(); }
  uint64_t gradient_address(uint32_t bag) const { return output_base + static_cast<uint64_t>(bag) * output_stride; }

  static uint32_t make_control(uint32_t table, uint32_t pooling, uint32_t output_format, bool index64,
                               bool abort_rule, bool irq, bool scatter = false);
  std::array<uint8_t, 64> encode() const;
};

struct LogEntry {
  uint32_t code = 0;
  uint32_t source = 0;
  uint32_t seq = 0;
  uint64_t detail = 0;

  std::string text() const;
};

// an entry that may appear between min and max times
struct LogBound {
  LogEntry entry;
  uint32_t min = 0;
  uint32_t max = 0;
};

struct RowUpdate {
  uint64_t position = 0;
  uint32_t bag = 0;
  uint32_t coefficient = 0;
};

struct ScatterRow {
  uint64_t index = 0;
  uint64_t address = 0;
  uint32_t port = 0;
  uint32_t occurrences = 0;
  uint32_t dropped = 0;
  bool read_error = false;
  bool write_error = false;
  std::vector<RowUpdate> updates;
  // values[k] holds the row after its first k updates
  std::vector<std::vector<uint8_t>> values;

  // only a holding of the row in which one of its indices updated it is written back
  bool may_write() const { return !updates.empty(); }
  bool holds(const uint8_t* bytes, size_t k) const;
  // the smallest k whose value the bytes hold, or -1
  int prefix_of(const uint8_t* bytes) const;
};

struct ScatterGradient {
  uint32_t bag = 0;
  uint64_t address = 0;
  uint32_t bytes = 0;
  uint32_t ports = 0;
  bool read_error = false;
};

struct ScatterPrediction {
  bool active = false;
  bool any_prefix = false;
  uint32_t table_format = 0;
  uint32_t row_bytes = 0;
  uint64_t stop_position = UINT64_MAX;
  std::vector<ScatterRow> rows;
  std::vector<ScatterGradient> gradients;
  uint64_t rows_written_min = 0;
  uint64_t rows_written_max = 0;
  uint64_t read_beats_min = 0;
  uint64_t read_beats_max = 0;
  // reorder-buffer entries of each port: a gradient load per bag with an index on the port, and every
  // occurrence the port applies, joins included
  uint64_t entries[2] = {0, 0};

  const ScatterRow* row_containing(uint64_t address) const;

 private:
  friend class Model;
  std::map<uint64_t, size_t> by_address_;
};

// one Adagrad step of a row: a maximal group of consecutive in-range positions with the same index
struct AdagradRun {
  uint64_t index = 0;
  uint32_t port = 0;
  uint64_t first_position = 0;
  uint64_t last_position = 0;
  uint32_t positions = 0;
  uint32_t contributing = 0;
  bool row_read_error = false;
  bool momentum_read_error = false;
  // a run writes its row and momentum when it has a contributing position and both reads succeed
  bool writes = false;
  bool row_write_error = false;
  bool momentum_write_error = false;
  // the values after the step, fp32 bits of the scalars
  uint32_t sum_of_squares = 0;
  uint32_t momentum = 0;
  uint32_t step = 0;
};

struct AdagradRow {
  uint64_t index = 0;
  uint64_t address = 0;
  uint64_t momentum_address = 0;
  uint32_t port = 0;
  // runs of the row in position order, as indices into AdagradPrediction::runs
  std::vector<size_t> runs;
  // values[k] and momenta[k] hold the row and its momentum after its first k writing runs
  std::vector<std::vector<uint8_t>> values;
  std::vector<uint32_t> momenta;
  bool write_error = false;

  bool holds(const uint8_t* bytes, uint32_t momentum, size_t k) const;
  // the smallest k whose row and momentum the pair holds, or -1
  int prefix_of(const uint8_t* bytes, uint32_t momentum) const;
};

// a gradient vector read by one position
struct AdagradGradient {
  uint64_t position = 0;
  uint32_t bag = 0;
  uint64_t address = 0;
  uint32_t bytes = 0;
  uint32_t port = 0;
  bool read_error = false;
};

struct AdagradPrediction {
  bool active = false;
  bool any_prefix = false;
  uint32_t table_format = 0;
  uint32_t row_bytes = 0;
  uint32_t gradient_bytes = 0;
  std::vector<AdagradRun> runs;
  std::vector<AdagradRow> rows;
  std::vector<AdagradGradient> gradients;

  const AdagradRow* row_at(uint64_t address) const;
  const AdagradRow* row_of_momentum(uint64_t address) const;
  const AdagradRow* row_of_index(uint64_t index) const;

 private:
  friend class Model;
  std::map<uint64_t, size_t> by_address_;
  std::map<uint64_t, size_t> by_momentum_;
  std::map<uint64_t, size_t> by_index_;
};

struct BagOutput {
  uint64_t address = 0;
  std::vector<uint8_t> bytes;
  bool write_error = false;
};

struct CompletionRecord {
  uint32_t seq = 0;
  uint32_t status = 0;
  uint32_t tag = 0;
  uint32_t flagged_rows = 0;
  uint32_t bags_written = 0;
  std::array<uint8_t, 32> raw{};

  static CompletionRecord decode(const uint8_t* bytes);
  uint32_t code() const { return status & 0xF; }
  uint32_t causes() const { return (status >> 16) & 0xFF; }
  std::string text() const;
};

// every outcome the specification allows for one job
struct JobPrediction {
  uint32_t seq = 0;
  bool descriptor_read = true;
  bool irq_on_completion = false;
  JobDescriptor descriptor;
  TableDescriptor table;
  std::set<uint32_t> statuses;
  uint32_t causes = 0;
  uint32_t tag = 0;
  uint32_t flagged_min = 0;
  uint32_t flagged_max = 0;
  uint32_t bags_written_min = 0;
  uint32_t bags_written_max = 0;
  std::vector<BagOutput> outputs;

  // log entries that must appear exactly when the job is not aborted, and codes that may appear besides
  std::vector<LogEntry> log_required;
  std::set<uint32_t> log_optional_codes;
  std::vector<std::pair<uint64_t, uint64_t>> write_error_ranges;
  std::vector<LogBound> log_bounded;
  // every entry of the job's own events up to where it stops, in index order, whether or not it is aborted
  std::vector<LogEntry> log_possible;

  ScatterPrediction scatter;
  AdagradPrediction adagrad;

  // row traffic, for counter checks
  uint64_t rows = 0;
  uint64_t row_beats = 0;

  static bool is_abort_status(uint32_t status);
  // the prediction once the job may also have been aborted by software
  JobPrediction or_aborted() const;
  // a job aborted before its descriptor was read
  static JobPrediction aborted_unread(uint32_t seq);
  // a job whose abort was taken after its fetch and before it started: nothing read, written or logged
  // but its job-aborted entry
  JobPrediction aborted_before_start() const;
  // check a completion record against this prediction; returns an empty string when it fits
  std::string check_record(const CompletionRecord& record) const;
  // check the rows of a scatter-add job in memory once its record has the given status, leaving out the rows
  // at the given addresses, which a later job has changed
  std::string check_table(const MemoryView& memory, uint32_t status, const std::set<uint64_t>& skip = {}) const;
  // check the rows and momenta of an Adagrad job once its record has the given status: the final pair of
  // every row after a finished job, else for every row a row and momentum after one prefix of its runs
  std::string check_adagrad(const MemoryView& memory, uint32_t status, const std::set<uint64_t>& skip = {}) const;
};

// rows left by predicted scatter-add jobs, read in place of the memory below them
class OverlayMemory : public MemoryView {
 public:
  explicit OverlayMemory(const MemoryView& memory) : memory_(memory) {}

  void read(uint64_t address, uint8_t* data, size_t size) const override;
  void put(uint64_t address, const std::vector<uint8_t>& bytes);
  void clear() { rows_.clear(); }

 private:
  const MemoryView& memory_;
  std::map<uint64_t, std::vector<uint8_t>> rows_;
};

class Model {
 public:
  explicit Model(const MemoryView& memory) : memory_(memory) {}

  void set_table(uint32_t index, const TableDescriptor& table) { tables_.at(index) = table; }
  const TableDescriptor& table(uint32_t index) const { return tables_.at(index); }
  void add_error(const ErrorRange& range) { errors_.push_back(range); }
  void clear_errors() { errors_.clear(); }

  JobPrediction predict(uint32_t seq, const JobDescriptor& descriptor) const;

  // later predictions see the final rows of a scatter-add job until the overlay is cleared
  void apply(const JobPrediction& prediction);
  void clear_overlay() { memory_.clear(); }

  uint32_t validate(const JobDescriptor& descriptor, const TableDescriptor& table) const;
  uint32_t element(const TableDescriptor& table, const std::vector<uint8_t>& row, uint32_t e) const;
  bool read_fails(uint64_t address, uint64_t length, uint64_t beat_bytes) const;
  bool write_fails(uint64_t address, uint64_t length) const;

 private:
  void predict_scatter(JobPrediction& prediction) const;
  void predict_adagrad(JobPrediction& prediction) const;

  OverlayMemory memory_;
  std::array<TableDescriptor, 1024> tables_{};
  std::vector<ErrorRange> errors_;
};

}  // namespace mk
