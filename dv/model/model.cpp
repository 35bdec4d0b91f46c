#include "model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>

#include "fp.h"

namespace mk {

namespace {

constexpr uint64_t kAddressLimit = 1ull << 48;
constexpr uint64_t kMaxBagIndices = 1ull << 24;
constexpr uint64_t kControlBeatBytes = 32;
constexpr uint64_t kRowBeatBytes = 64;
constexpr uint32_t kControlReservedMask = 0xFE00FC00u;
constexpr uint32_t kLanes = 64;
constexpr uint32_t kF32SignBit = 0x80000000u;

uint32_t load32(const uint8_t* bytes) {
  return bytes[0] | (bytes[1] << 8) | (bytes[2] << 16) | (static_cast<uint32_t>(bytes[3]) << 24);
}

uint64_t load64(const uint8_t* bytes) { return load32(bytes) | (static_cast<uint64_t>(load32(bytes + 4)) << 32); }

void store32(uint8_t* bytes, uint32_t value) {
  for (int i = 0; i < 4; i++) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

void store64(uint8_t* bytes, uint64_t value) {
  store32(bytes, static_cast<uint32_t>(value));
  store32(bytes + 4, static_cast<uint32_t>(value >> 32));
}

// elements of fp32, fp16 and bf16 rows and gradients, whose format codes agree
uint32_t element_bytes(uint32_t format) { return format == kFp32 ? 4 : 2; }

uint32_t load_element(const uint8_t* bytes, uint32_t format) {
  return format == kFp32 ? load32(bytes) : static_cast<uint32_t>(bytes[0] | (bytes[1] << 8));
}

void store_element(uint8_t* bytes, uint32_t format, uint32_t value) {
  if (format == kFp32) {
    store32(bytes, value);
    return;
  }
  bytes[0] = static_cast<uint8_t>(value);
  bytes[1] = static_cast<uint8_t>(value >> 8);
}

uint32_t widen(uint32_t value, uint32_t format) {
  if (format == kFp16) return f16_to_f32(static_cast<uint16_t>(value));
  if (format == kBf16) return bf16_to_f32(static_cast<uint16_t>(value));
  return value;
}

uint64_t row_beat_count(uint64_t address, uint64_t size) {
  return (address + size - 1) / kRowBeatBytes - address / kRowBeatBytes + 1;
}

}  // namespace

const char* status_name(uint32_t status) {
  static const char* const names[] = {"OK",           "OK_FLAGGED",  "ABORTED", "INDEX_ERROR", "READ_ERROR",
                                      "OFFSET_ERROR", "ARRAY_ERROR", "INVALID", "WRITE_ERROR"};
  return status < 9 ? names[status] : "UNKNOWN";
}

uint32_t MemoryView::read32(uint64_t address) const {
  uint8_t bytes[4];
  read(address, bytes, 4);
  return load32(bytes);
}

uint64_t MemoryView::read64(uint64_t address) const {
  uint8_t bytes[8];
  read(address, bytes, 8);
  return load64(bytes);
}

TableDescriptor TableDescriptor::make(uint64_t base, uint64_t rows, uint32_t pitch, uint32_t dim, uint32_t format,
                                      bool cacheable) {
  TableDescriptor t;
  t.word[0] = static_cast<uint32_t>(base);
  t.word[1] = static_cast<uint32_t>(base >> 32) & 0xFFFF;
  t.word[2] = static_cast<uint32_t>(rows);
  t.word[3] = static_cast<uint32_t>(rows >> 32) & 0xFFFF;
  t.word[4] = (pitch & 0xFFFF) | ((dim & 0x7FF) << 16);
  t.word[5] = (format & 7) | (cacheable ? 0x100 : 0);
  return t;
}

uint32_t row_bytes(uint32_t format, uint32_t dim) {
  switch (format) {
    case kFp32:
      return 4 * dim;
    case kFp16:
    case kBf16:
      return 2 * dim;
    case kInt8:
      return dim + 8;
    case kInt4:
      return (dim + 1) / 2 + 4;
    default:
      return 0;
  }
}

uint32_t output_element_bytes(uint32_t output_format) { return output_format == kOutFp32 ? 4 : 2; }

uint32_t JobDescriptor::make_control(uint32_t table, uint32_t pooling, uint32_t output_format, bool index64,
                                     bool abort_rule, bool irq, bool scatter) {
  return (table & 0x3FF) | ((pooling & 3) << 16) | ((output_format & 3) << 18) | (index64 ? 1u << 20 : 0) |
         (abort_rule ? 1u << 21 : 0) | (irq ? 1u << 22 : 0) | (scatter ? kControlScatter : 0);
}

std::array<uint8_t, 64> JobDescriptor::encode() const {
  std::array<uint8_t, 64> bytes{};
  store32(&bytes[0x00], control);
  store32(&bytes[0x04], bags);
  store64(&bytes[0x08], index_base);
  store64(&bytes[0x10], offset_base);
  store64(&bytes[0x18], weight_base);
  store64(&bytes[0x20], output_base);
  store32(&bytes[0x28], output_stride);
  store32(&bytes[0x2C], tag);
  store32(&bytes[0x30], positions);
  store32(&bytes[0x34], lr);
  store32(&bytes[0x38], eps);
  return bytes;
}

std::string LogEntry::text() const {
  char buffer[112];
  if (source == kSourceReadingPort)
    snprintf(buffer, sizeof buffer, "code %u source the reading port, seq %u detail 0x%llx", code, seq,
             static_cast<unsigned long long>(detail));
  else
    snprintf(buffer, sizeof buffer, "code %u source %u seq %u detail 0x%llx", code, source, seq,
             static_cast<unsigned long long>(detail));
  return buffer;
}

CompletionRecord CompletionRecord::decode(const uint8_t* bytes) {
  CompletionRecord r;
  r.seq = load32(bytes + 0x00);
  r.status = load32(bytes + 0x04);
  r.tag = load32(bytes + 0x08);
  r.flagged_rows = load32(bytes + 0x0C);
  r.bags_written = load32(bytes + 0x10);
  std::memcpy(r.raw.data(), bytes, 32);
  return r;
}

std::string CompletionRecord::text() const {
  char buffer[160];
  snprintf(buffer, sizeof buffer, "seq %u status %s causes 0x%x tag 0x%x flagged %u bags_written %u", seq,
           status_name(code()), causes(), tag, flagged_rows, bags_written);
  return buffer;
}

bool JobPrediction::is_abort_status(uint32_t status) {
  return status == kStatusAborted || status == kStatusIndexError || status == kStatusReadError ||
         status == kStatusOffsetError || status == kStatusArrayError;
}

JobPrediction JobPrediction::or_aborted() const {
  JobPrediction a = *this;
  a.statuses.clear();
  a.statuses.insert(kStatusAborted);
  // a write error response never decides the status of an aborted job
  for (uint32_t status : statuses)
    if (status != kStatusOk && status != kStatusOkFlagged && status != kStatusWriteError) a.statuses.insert(status);
  a.flagged_min = 0;
  a.bags_written_min = 0;
  a.outputs.clear();
  for (const LogEntry& entry : log_required) a.log_optional_codes.insert(entry.code);
  a.log_required.clear();
  for (LogBound& bound : a.log_bounded) bound.min = 0;
  a.scatter.any_prefix = true;
  a.adagrad.any_prefix = true;
  return a;
}

JobPrediction JobPrediction::aborted_unread(uint32_t seq) {
  JobPrediction p;
  p.seq = seq;
  p.descriptor_read = false;
  p.statuses = {kStatusAborted};
  return p;
}

JobPrediction JobPrediction::aborted_before_start() const {
  JobPrediction a = *this;
  a.statuses = {kStatusAborted};
  a.flagged_min = a.flagged_max = 0;
  a.bags_written_min = a.bags_written_max = 0;
  a.outputs.clear();
  a.log_required.clear();
  a.log_optional_codes.clear();
  a.write_error_ranges.clear();
  a.log_bounded.clear();
  a.log_possible.clear();
  a.rows = 0;
  a.row_beats = 0;

  // every row keeps its value before the job and takes no write
  ScatterPrediction& s = a.scatter;
  for (ScatterRow& row : s.rows) {
    row.updates.clear();
    row.values.resize(1);
  }
  s.gradients.clear();
  s.any_prefix = true;
  s.rows_written_min = s.rows_written_max = 0;
  s.read_beats_min = s.read_beats_max = 0;
  s.entries[0] = s.entries[1] = 0;

  // every row and momentum keeps its value before the job
  AdagradPrediction& g = a.adagrad;
  for (AdagradRow& row : g.rows) {
    row.values.resize(1);
    row.momenta.resize(1);
  }
  g.any_prefix = true;
  return a;
}

std::string JobPrediction::check_record(const CompletionRecord& record) const {
  char buffer[256];
  if (record.seq != seq) {
    snprintf(buffer, sizeof buffer, "record seq %u, expected %u", record.seq, seq);
    return buffer;
  }
  if (!statuses.count(record.code())) {
    std::string allowed;
    for (uint32_t status : statuses) allowed += std::string(allowed.empty() ? "" : "|") + status_name(status);
    return "status " + std::string(status_name(record.code())) + ", expected " + allowed;
  }
  if ((record.status & 0xFF00FFF0u) != 0) return "reserved status bits set";
  const uint32_t expected_causes = record.code() == kStatusInvalid ? causes : 0;
  if (record.causes() != expected_causes) {
    snprintf(buffer, sizeof buffer, "causes 0x%x, expected 0x%x", record.causes(), expected_causes);
    return buffer;
  }
  const uint32_t expected_tag = descriptor_read ? tag : 0;
  if (record.tag != expected_tag) {
    snprintf(buffer, sizeof buffer, "tag 0x%x, expected 0x%x", record.tag, expected_tag);
    return buffer;
  }
  if (record.flagged_rows < flagged_min || record.flagged_rows > flagged_max) {
    snprintf(buffer, sizeof buffer, "flagged rows %u, expected %u..%u", record.flagged_rows, flagged_min,
             flagged_max);
    return buffer;
  }
  uint32_t written_min = bags_written_min;
  uint32_t written_max = bags_written_max;
  if (JobPrediction::is_abort_status(record.code()) || record.code() == kStatusInvalid) written_min = 0;
  if (record.code() == kStatusInvalid) written_max = 0;

  // a scatter-add or Adagrad job reports every bag or none
  if (scatter.active || adagrad.active) {
    const uint32_t code = record.code();
    const bool finished = code == kStatusOk || code == kStatusOkFlagged || code == kStatusWriteError;
    written_min = written_max = finished ? descriptor.bags : 0;
  }
  if (record.bags_written < written_min || record.bags_written > written_max) {
    snprintf(buffer, sizeof buffer, "bags written %u, expected %u..%u", record.bags_written, written_min,
             written_max);
    return buffer;
  }
  for (int i = 0x14; i < 32; i++)
    if (record.raw[i] != 0) return "record bytes 0x14..0x1f not zero";
  return "";
}

uint32_t Model::validate(const JobDescriptor& d, const TableDescriptor& t) const {
  uint32_t causes = 0;
  const uint32_t dim = t.dim();
  const uint32_t format = t.format();
  const bool weighted = d.pooling() == kWeightedSum;

  if (d.table() >= 1024) causes |= kCauseTable;
  if (dim < 8 || dim > 1024) causes |= kCauseDim;
  if (format > kInt4) causes |= kCauseFormat;
  if ((d.scatter() || d.adagrad()) && format > kBf16) causes |= kCauseFormat;

  bool aligned = t.base() % 4 == 0 && t.pitch() % 4 == 0;
  if (format <= kInt4 && t.pitch() < row_bytes(format, dim)) aligned = false;
  if (d.index_base % d.index_bytes() != 0 || d.offset_base % d.index_bytes() != 0) aligned = false;
  if (weighted && d.weight_base % 4 != 0) aligned = false;
  if (d.output_base % 4 != 0 || d.output_stride % 4 != 0) aligned = false;
  if (d.output_format() <= kOutBf16 &&
      static_cast<uint64_t>(d.output_stride) < static_cast<uint64_t>(dim) * output_element_bytes(d.output_format()))
    aligned = false;
  if (d.adagrad() && t.momentum_base() % 4 != 0) aligned = false;
  if (!aligned) causes |= kCauseAlign;

  const uint64_t high = ~(kAddressLimit - 1);
  bool addressable = !((d.index_base | d.offset_base | d.weight_base | d.output_base) & high);
  const unsigned __int128 table_end =
      static_cast<unsigned __int128>(t.base()) + static_cast<unsigned __int128>(t.rows()) * t.pitch();
  if (table_end >= kAddressLimit) addressable = false;
  const unsigned __int128 momentum_end =
      static_cast<unsigned __int128>(t.momentum_base()) + static_cast<unsigned __int128>(t.rows()) * 4;
  if (d.adagrad() && momentum_end >= kAddressLimit) addressable = false;
  if (!addressable) causes |= kCauseAddress;

  if (d.output_format() > kOutBf16 || (d.control & kControlReservedMask) != 0) causes |= kCauseMode;
  if (d.scatter() && d.pooling() == kMax) causes |= kCauseMode;
  if (d.adagrad() && d.pooling() != kSum && d.pooling() != kWeightedSum) causes |= kCauseMode;
  if (d.operation() == kOperationInvalid) causes |= kCauseMode;
  return causes;
}

bool Model::read_fails(uint64_t address, uint64_t length, uint64_t beat_bytes) const {
  const uint64_t first = address & ~(beat_bytes - 1);
  const uint64_t last = (address + length - 1) & ~(beat_bytes - 1);
  for (const ErrorRange& range : errors_)
    if (range.on_read && range.overlaps(first, last + beat_bytes - first)) return true;
  return false;
}

bool Model::write_fails(uint64_t address, uint64_t length) const {
  for (const ErrorRange& range : errors_)
    if (range.on_write && range.overlaps(address, length)) return true;
  return false;
}

uint32_t Model::element(const TableDescriptor& table, const std::vector<uint8_t>& row, uint32_t e) const {
  const uint32_t dim = table.dim();
  switch (table.format()) {
    case kFp32:
      return load32(&row[4 * e]);
    case kFp16:
      return f16_to_f32(static_cast<uint16_t>(row[2 * e] | (row[2 * e + 1] << 8)));
    case kBf16:
      return bf16_to_f32(static_cast<uint16_t>(row[2 * e] | (row[2 * e + 1] << 8)));
    case kInt8: {
      const uint32_t scale = load32(&row[dim]);
      const uint32_t bias = load32(&row[dim + 4]);
      return f32_fma(f32_from_u32(row[e]), scale, bias);
    }
    case kInt4: {
      const uint32_t tail = (dim + 1) / 2;
      const uint32_t scale = f16_to_f32(static_cast<uint16_t>(row[tail] | (row[tail + 1] << 8)));
      const uint32_t bias = f16_to_f32(static_cast<uint16_t>(row[tail + 2] | (row[tail + 3] << 8)));
      const uint32_t code = (e & 1) ? row[e / 2] >> 4 : row[e / 2] & 0xF;
      return f32_fma(f32_from_u32(code), scale, bias);
    }
    default:
      return 0;
  }
}

JobPrediction Model::predict(uint32_t seq, const JobDescriptor& d) const {
  JobPrediction p;
  p.seq = seq;
  p.descriptor = d;
  p.tag = d.tag;
  p.irq_on_completion = d.irq();
  const TableDescriptor& t = tables_[d.table()];
  p.table = t;

  const uint32_t causes = validate(d, t);
  if (causes) {
    p.statuses = {kStatusInvalid};
    p.causes = causes;
    p.log_required.push_back({kLogInvalid, kSourceJobEngine, seq, causes});
    return p;
  }
  if (d.adagrad()) {
    predict_adagrad(p);
    return p;
  }
  if (d.bags == 0) {
    p.statuses = {kStatusOk};
    return p;
  }
  if (d.scatter()) {
    predict_scatter(p);
    return p;
  }

  const uint32_t dim = t.dim();
  const uint32_t format = t.format();
  const uint32_t size = row_bytes(format, dim);
  const uint32_t index_bytes = d.index_bytes();
  const uint32_t pooling = d.pooling();
  const uint32_t out_bytes = output_element_bytes(d.output_format());

  std::set<uint32_t> abort_causes;
  std::vector<LogEntry> logs;
  uint32_t flagged = 0;
  uint32_t bags_formed = 0;
  bool stopped = false;
  std::vector<uint8_t> row(size);
  std::vector<uint32_t> acc(dim);

  // array addresses wrap at the top of the address space
  const uint64_t address_mask = kAddressLimit - 1;
  auto offset_at = [&](uint64_t b) {
    const uint64_t address = (d.offset_base + b * index_bytes) & address_mask;
    return index_bytes == 8 ? memory_.read64(address) : memory_.read32(address);
  };

  for (uint32_t b = 0; b < d.bags && !stopped; b++) {
    const uint64_t first_address = (d.offset_base + static_cast<uint64_t>(b) * index_bytes) & address_mask;
    if (read_fails(first_address, 2 * index_bytes, kControlBeatBytes)) {
      abort_causes.insert(kStatusArrayError);
      break;
    }
    const uint64_t start = offset_at(b);
    const uint64_t end = offset_at(b + 1);
    if (end < start || end - start > kMaxBagIndices) {
      abort_causes.insert(kStatusOffsetError);
      logs.push_back({kLogOffset, kSourceStreamer, seq, b});
      break;
    }
    bags_formed = b + 1;
    const uint64_t count = end - start;

    bool first = true;
    std::fill(acc.begin(), acc.end(), 0u);
    for (uint64_t position = start; position < end; position++) {
      const uint64_t index_address = (d.index_base + position * index_bytes) & address_mask;
      if (read_fails(index_address, index_bytes, kControlBeatBytes)) {
        abort_causes.insert(kStatusArrayError);
        stopped = true;
        break;
      }
      uint32_t weight = kF32One;
      if (pooling == kWeightedSum) {
        const uint64_t weight_address = (d.weight_base + position * 4) & address_mask;
        if (read_fails(weight_address, 4, kControlBeatBytes)) {
          abort_causes.insert(kStatusArrayError);
          stopped = true;
          break;
        }
        weight = memory_.read32(weight_address);
      }
      const uint64_t index = index_bytes == 8 ? memory_.read64(index_address) : memory_.read32(index_address);

      p.rows++;
      bool zeroed = false;
      if (index >= t.rows()) {
        zeroed = true;
        if (d.abort_rule()) {
          abort_causes.insert(kStatusIndexError);
          logs.push_back({kLogIndexRange, kSourceStreamer, seq, index});
        } else {
          flagged++;
          logs.push_back({kLogIndexRange, kSourceStreamer, seq, index});
        }
      } else {
        const uint64_t address = t.base() + index * t.pitch();
        p.row_beats += ((address + size - 1) / kRowBeatBytes) - (address / kRowBeatBytes) + 1;
        if (read_fails(address, size, kRowBeatBytes)) {
          zeroed = true;
          if (d.abort_rule()) abort_causes.insert(kStatusReadError);
          else flagged++;
          logs.push_back({kLogRowRead, kSourceReadingPort, seq, address});
        } else {
          memory_.read(address, row.data(), size);
        }
      }

      // a zeroed row still meets its weight in the fma
      for (uint32_t e = 0; e < dim; e++) {
        const uint32_t v = zeroed ? 0u : element(t, row, e);
        if (pooling == kMax) {
          const uint32_t product = f32_fma(weight, v, kF32NegativeZero);
          acc[e] = first ? product : f32_maximum(acc[e], product);
        } else {
          acc[e] = f32_fma(weight, v, acc[e]);
        }
      }
      first = false;
    }
    if (stopped) break;

    if (pooling == kMean && count > 0) {
      const uint32_t n = f32_from_u32(static_cast<uint32_t>(count));
      for (uint32_t e = 0; e < dim; e++) acc[e] = f32_div(acc[e], n);
    }

    BagOutput out;
    out.address = d.output_base + static_cast<uint64_t>(b) * d.output_stride;
    out.bytes.resize(static_cast<size_t>(dim) * out_bytes);
    for (uint32_t e = 0; e < dim; e++) {
      const uint32_t value = count == 0 ? 0u : acc[e];
      if (d.output_format() == kOutFp32) {
        store32(&out.bytes[4 * e], value);
      } else {
        const uint16_t narrow = d.output_format() == kOutFp16 ? f32_to_f16(value) : f32_to_bf16(value);
        out.bytes[2 * e] = static_cast<uint8_t>(narrow);
        out.bytes[2 * e + 1] = static_cast<uint8_t>(narrow >> 8);
      }
    }
    out.write_error = write_fails(out.address, out.bytes.size());
    if (out.write_error) p.write_error_ranges.push_back({out.address, out.bytes.size()});
    p.outputs.push_back(std::move(out));
  }

  const uint32_t write_errors = static_cast<uint32_t>(p.write_error_ranges.size());
  p.log_possible = logs;
  if (!abort_causes.empty()) {
    p.statuses = abort_causes;
    p.flagged_min = 0;
    p.flagged_max = flagged;
    p.bags_written_min = 0;
    p.bags_written_max = abort_causes.count(kStatusOffsetError) && abort_causes.size() == 1 ? bags_formed : d.bags;
    p.outputs.clear();
    for (const LogEntry& entry : logs) p.log_optional_codes.insert(entry.code);
    if (abort_causes.count(kStatusArrayError)) p.log_optional_codes.insert(kLogArrayRead);
    if (write_errors) p.log_optional_codes.insert(kLogOutputWrite);
    return p;
  }

  p.flagged_min = p.flagged_max = flagged;
  p.log_required = logs;
  if (write_errors) {
    p.statuses = {kStatusWriteError};
    p.bags_written_min = d.bags - write_errors;
    p.bags_written_max = d.bags;
    p.log_optional_codes.insert(kLogOutputWrite);
  } else {
    p.statuses = {flagged ? kStatusOkFlagged : kStatusOk};
    p.bags_written_min = p.bags_written_max = d.bags;
  }
  return p;
}

uint32_t row_port(uint64_t index) { return static_cast<uint32_t>(__builtin_parityll(index)); }

uint32_t scatter_coefficient(uint32_t pooling, uint32_t weight, uint32_t count) {
  if (pooling == kWeightedSum) return weight;
  if (pooling == kMean) return f32_div(kF32One, f32_from_u32(count));
  return kF32One;
}

uint32_t scatter_update(uint32_t table_format, uint32_t coefficient, uint32_t gradient, uint32_t value) {
  const uint32_t sum = f32_fma(coefficient, gradient, value);
  if (table_format == kFp16) return f32_to_f16(sum);
  if (table_format == kBf16) return f32_to_bf16(sum);
  return sum;
}

uint32_t scatter_element(uint32_t table_format, uint32_t gradient_format, uint32_t coefficient, uint32_t gradient,
                         uint32_t value) {
  return scatter_update(table_format, coefficient, widen(gradient, gradient_format), widen(value, table_format));
}

uint32_t adagrad_sum_of_squares(const uint32_t* g, uint32_t dim) {
  std::array<uint32_t, kLanes> lane{};
  for (uint32_t e = 0; e < dim; e++) lane[e % kLanes] = f32_fma(g[e], g[e], lane[e % kLanes]);
  for (uint32_t half = kLanes / 2; half >= 1; half /= 2)
    for (uint32_t l = 0; l < half; l++) lane[l] = f32_add(lane[l], lane[l + half]);
  return lane[0];
}

uint32_t adagrad_momentum(uint32_t momentum, uint32_t sum_of_squares, uint32_t dim) {
  return f32_add(momentum, f32_div(sum_of_squares, f32_from_u32(dim)));
}

uint32_t adagrad_step(uint32_t momentum, uint32_t lr, uint32_t eps) {
  return f32_div(lr, f32_add(f32_sqrt(momentum), eps));
}

uint32_t adagrad_element(uint32_t table_format, uint32_t step, uint32_t g, uint32_t value) {
  return scatter_update(table_format, step ^ kF32SignBit, g, widen(value, table_format));
}

void OverlayMemory::read(uint64_t address, uint8_t* data, size_t size) const {
  memory_.read(address, data, size);
  if (rows_.empty() || size == 0) return;
  auto it = rows_.upper_bound(address);
  if (it != rows_.begin()) --it;
  for (; it != rows_.end() && it->first < address + size; ++it) {
    const uint64_t start = std::max(it->first, address);
    const uint64_t end = std::min<uint64_t>(it->first + it->second.size(), address + size);
    if (start < end) std::memcpy(data + (start - address), it->second.data() + (start - it->first), end - start);
  }
}

void OverlayMemory::put(uint64_t address, const std::vector<uint8_t>& bytes) { rows_[address] = bytes; }

bool ScatterRow::holds(const uint8_t* bytes, size_t k) const {
  const std::vector<uint8_t>& value = values.at(k);
  return std::memcmp(bytes, value.data(), value.size()) == 0;
}

int ScatterRow::prefix_of(const uint8_t* bytes) const {
  for (size_t k = 0; k < values.size(); k++)
    if (holds(bytes, k)) return static_cast<int>(k);
  return -1;
}

const ScatterRow* ScatterPrediction::row_containing(uint64_t address) const {
  auto it = by_address_.upper_bound(address);
  if (it == by_address_.begin()) return nullptr;
  --it;
  const ScatterRow& row = rows[it->second];
  return address < row.address + row_bytes ? &row : nullptr;
}

std::string JobPrediction::check_table(const MemoryView& memory, uint32_t status,
                                       const std::set<uint64_t>& skip) const {
  if (!scatter.active) return "";
  const bool finished =
      status == kStatusOk || status == kStatusOkFlagged || (status == kStatusWriteError && !scatter.any_prefix);
  const uint32_t format = scatter.table_format;
  const uint32_t step = element_bytes(format);
  std::vector<uint8_t> seen(scatter.row_bytes);
  char buffer[256];
  for (const ScatterRow& row : scatter.rows) {
    if ((row.write_error && row.may_write()) || skip.count(row.address)) continue;
    memory.read(row.address, seen.data(), seen.size());
    const size_t updates = row.values.size() - 1;
    if (finished ? row.holds(seen.data(), updates) : row.prefix_of(seen.data()) >= 0) continue;

    // name the first element that differs from the final row
    const std::vector<uint8_t>& expected = row.values.back();
    size_t e = 0;
    while (e + 1 < seen.size() / step && load_element(&seen[e * step], format) ==
                                             load_element(&expected[e * step], format))
      e++;
    snprintf(buffer, sizeof buffer,
             "row %llu at 0x%llx %s of its %zu updates: element %zu holds 0x%0*x, final value 0x%0*x",
             static_cast<unsigned long long>(row.index), static_cast<unsigned long long>(row.address),
             finished ? "does not hold the last" : "holds no prefix", updates, e, static_cast<int>(2 * step),
             load_element(&seen[e * step], format), static_cast<int>(2 * step),
             load_element(&expected[e * step], format));
    return buffer;
  }
  return "";
}

void Model::apply(const JobPrediction& prediction) {
  const AdagradPrediction& g = prediction.adagrad;
  if (g.active && !g.any_prefix)
    for (const AdagradRow& row : g.rows) {
      if (row.write_error) continue;
      std::vector<uint8_t> momentum(4);
      store32(momentum.data(), row.momenta.back());
      memory_.put(row.address, row.values.back());
      memory_.put(row.momentum_address, momentum);
    }
  const ScatterPrediction& s = prediction.scatter;
  if (!s.active || s.any_prefix) return;
  for (const ScatterRow& row : s.rows)
    if (row.may_write() && !row.write_error) memory_.put(row.address, row.values.back());
}

void Model::predict_scatter(JobPrediction& p) const {
  const JobDescriptor& d = p.descriptor;
  const TableDescriptor& t = p.table;
  const uint32_t seq = p.seq;
  const uint32_t dim = t.dim();
  const uint32_t format = t.format();
  const uint32_t size = row_bytes(format, dim);
  const uint32_t index_bytes = d.index_bytes();
  const uint32_t pooling = d.pooling();
  const uint32_t gradient_format = d.gradient_format();
  const uint32_t gradient_size = dim * output_element_bytes(gradient_format);
  const uint32_t row_step = element_bytes(format);
  const uint32_t gradient_step = element_bytes(gradient_format);

  ScatterPrediction& s = p.scatter;
  s.active = true;
  s.table_format = format;
  s.row_bytes = size;

  std::set<uint32_t> abort_causes;
  std::vector<LogEntry> logs;
  uint32_t flagged = 0;
  std::map<uint64_t, size_t> row_of_index;
  std::vector<uint8_t> gradient(gradient_size);
  std::vector<uint8_t> value(size);

  const uint64_t address_mask = kAddressLimit - 1;
  auto offset_at = [&](uint64_t b) {
    const uint64_t address = (d.offset_base + b * index_bytes) & address_mask;
    return index_bytes == 8 ? memory_.read64(address) : memory_.read32(address);
  };

  uint64_t next_position = 0;
  bool stopped = false;
  for (uint32_t b = 0; b < d.bags && !stopped; b++) {
    const uint64_t first_address = (d.offset_base + static_cast<uint64_t>(b) * index_bytes) & address_mask;
    if (read_fails(first_address, 2 * index_bytes, kControlBeatBytes)) {
      abort_causes.insert(kStatusArrayError);
      stopped = true;
      break;
    }
    const uint64_t start = offset_at(b);
    const uint64_t end = offset_at(b + 1);
    next_position = start;
    if (end < start || end - start > kMaxBagIndices) {
      abort_causes.insert(kStatusOffsetError);
      logs.push_back({kLogOffset, kSourceStreamer, seq, b});
      stopped = true;
      break;
    }
    const uint32_t count = static_cast<uint32_t>(end - start);
    const uint64_t gradient_address = d.gradient_address(b);
    const bool gradient_fails = read_fails(gradient_address, gradient_size, kRowBeatBytes);
    bool gradient_loaded = false;

    for (uint64_t position = start; position < end; position++) {
      next_position = position;
      const uint64_t index_address = (d.index_base + position * index_bytes) & address_mask;
      if (read_fails(index_address, index_bytes, kControlBeatBytes)) {
        abort_causes.insert(kStatusArrayError);
        stopped = true;
        break;
      }
      uint32_t weight = kF32One;
      if (pooling == kWeightedSum) {
        const uint64_t weight_address = (d.weight_base + position * 4) & address_mask;
        if (read_fails(weight_address, 4, kControlBeatBytes)) {
          abort_causes.insert(kStatusArrayError);
          stopped = true;
          break;
        }
        weight = memory_.read32(weight_address);
      }
      const uint64_t index = index_bytes == 8 ? memory_.read64(index_address) : memory_.read32(index_address);
      p.rows++;

      if (index >= t.rows()) {
        if (d.abort_rule()) abort_causes.insert(kStatusIndexError);
        else flagged++;
        logs.push_back({kLogIndexRange, kSourceStreamer, seq, index});
        continue;
      }

      // every port with an index of the bag reads its gradient once
      const uint32_t port = row_port(index);
      if (!gradient_loaded) {
        s.gradients.push_back({b, gradient_address, gradient_size, 0, gradient_fails});
        memory_.read(gradient_address, gradient.data(), gradient_size);
        gradient_loaded = true;
      }
      s.gradients.back().ports |= 1u << port;

      auto found = row_of_index.find(index);
      if (found == row_of_index.end()) {
        ScatterRow row;
        row.index = index;
        row.address = t.base() + index * t.pitch();
        row.port = port;
        row.read_error = read_fails(row.address, size, kRowBeatBytes);
        row.write_error = write_fails(row.address, size);
        row.values.emplace_back(size);
        memory_.read(row.address, row.values[0].data(), size);
        found = row_of_index.emplace(index, s.rows.size()).first;
        s.rows.push_back(std::move(row));
      }
      ScatterRow& row = s.rows[found->second];
      row.occurrences++;

      // an occurrence dropped for both reasons is flagged once
      if (row.read_error || gradient_fails) {
        row.dropped++;
        if (d.abort_rule()) abort_causes.insert(kStatusReadError);
        else flagged++;
        continue;
      }

      const uint32_t coefficient = scatter_coefficient(pooling, weight, count);
      value = row.values.back();
      for (uint32_t e = 0; e < dim; e++) {
        const uint32_t x = load_element(&value[e * row_step], format);
        const uint32_t g = load_element(&gradient[e * gradient_step], gradient_format);
        store_element(&value[e * row_step], format, scatter_element(format, gradient_format, coefficient, g, x));
      }
      row.updates.push_back({position, b, coefficient});
      row.values.push_back(value);
    }
    if (!stopped) next_position = end;
  }
  if (stopped) s.stop_position = next_position;

  // read and write errors
  bool write_error = false;
  for (const ScatterGradient& g : s.gradients) {
    const uint64_t beats = row_beat_count(g.address, g.bytes);
    for (uint32_t port = 0; port < 2; port++) {
      if (!(g.ports >> port & 1)) continue;
      s.entries[port]++;
      s.read_beats_min += beats;
      s.read_beats_max += beats;
      if (g.read_error) logs.push_back({kLogRowRead, kSourcePort0 + port, seq, g.address});
    }
  }
  for (size_t k = 0; k < s.rows.size(); k++) {
    const ScatterRow& row = s.rows[k];
    const uint32_t source = kSourcePort0 + row.port;
    const uint64_t beats = row_beat_count(row.address, size);
    s.by_address_[row.address] = k;
    s.entries[row.port] += row.occurrences;
    s.read_beats_min += beats;
    s.read_beats_max += beats * row.occurrences;
    if (row.read_error) {
      p.log_bounded.push_back({{kLogRowRead, source, seq, row.address}, 1, row.occurrences});
      continue;
    }
    // a row is written back only from a holding in which one of its indices updated it
    if (row.updates.empty()) continue;
    s.rows_written_min++;
    s.rows_written_max += row.updates.size();
    if (row.write_error) {
      // one entry per failing row write, also for a row split at 4 KB
      const uint32_t most = static_cast<uint32_t>(row.updates.size());
      p.log_bounded.push_back({{kLogOutputWrite, source, seq, row.address}, 1, most});
      p.write_error_ranges.push_back({row.address, size});
      write_error = true;
    }
  }
  for (const LogBound& bound : p.log_bounded) p.log_optional_codes.insert(bound.entry.code);
  p.log_possible = logs;

  p.bags_written_min = p.bags_written_max = d.bags;
  if (!abort_causes.empty()) {
    p.statuses = abort_causes;
    p.flagged_min = 0;
    p.flagged_max = flagged;
    for (const LogEntry& entry : logs) p.log_optional_codes.insert(entry.code);
    if (abort_causes.count(kStatusArrayError)) p.log_optional_codes.insert(kLogArrayRead);
    for (LogBound& bound : p.log_bounded) bound.min = 0;
    s.any_prefix = true;
    return;
  }

  p.flagged_min = p.flagged_max = flagged;
  p.log_required = logs;
  if (write_error) p.statuses = {kStatusWriteError};
  else p.statuses = {flagged ? kStatusOkFlagged : kStatusOk};
}

bool AdagradRow::holds(const uint8_t* bytes, uint32_t momentum, size_t k) const {
  const std::vector<uint8_t>& value = values.at(k);
  return momenta.at(k) == momentum && std::memcmp(bytes, value.data(), value.size()) == 0;
}

int AdagradRow::prefix_of(const uint8_t* bytes, uint32_t momentum) const {
  for (size_t k = 0; k < values.size(); k++)
    if (holds(bytes, momentum, k)) return static_cast<int>(k);
  return -1;
}

const AdagradRow* AdagradPrediction::row_at(uint64_t address) const {
  auto it = by_address_.upper_bound(address);
  if (it == by_address_.begin()) return nullptr;
  --it;
  const AdagradRow& row = rows[it->second];
  return address < row.address + row_bytes ? &row : nullptr;
}

const AdagradRow* AdagradPrediction::row_of_momentum(uint64_t address) const {
  auto it = by_momentum_.find(address & ~3ull);
  return it == by_momentum_.end() ? nullptr : &rows[it->second];
}

const AdagradRow* AdagradPrediction::row_of_index(uint64_t index) const {
  auto it = by_index_.find(index);
  return it == by_index_.end() ? nullptr : &rows[it->second];
}

std::string JobPrediction::check_adagrad(const MemoryView& memory, uint32_t status,
                                         const std::set<uint64_t>& skip) const {
  const AdagradPrediction& g = adagrad;
  if (!g.active) return "";
  const bool finished =
      !g.any_prefix && (status == kStatusOk || status == kStatusOkFlagged || status == kStatusWriteError);
  const uint32_t format = g.table_format;
  const uint32_t step = element_bytes(format);
  std::vector<uint8_t> seen(g.row_bytes);
  char buffer[320];
  for (const AdagradRow& row : g.rows) {
    if (row.write_error || skip.count(row.address)) continue;
    memory.read(row.address, seen.data(), seen.size());
    const uint32_t momentum = memory.read32(row.momentum_address);
    const size_t steps = row.values.size() - 1;
    if (finished ? row.holds(seen.data(), momentum, steps) : row.prefix_of(seen.data(), momentum) >= 0) continue;

    // the prefixes that the row and the momentum hold on their own, and the first element off the final row
    int row_prefix = -1;
    int momentum_prefix = -1;
    for (size_t k = 0; k <= steps; k++) {
      if (row_prefix < 0 && std::memcmp(seen.data(), row.values[k].data(), seen.size()) == 0)
        row_prefix = static_cast<int>(k);
      if (momentum_prefix < 0 && row.momenta[k] == momentum) momentum_prefix = static_cast<int>(k);
    }
    const std::vector<uint8_t>& expected = row.values.back();
    size_t e = 0;
    while (e + 1 < seen.size() / step &&
           load_element(&seen[e * step], format) == load_element(&expected[e * step], format))
      e++;
    snprintf(buffer, sizeof buffer,
             "row %llu at 0x%llx %s of its %zu steps: the row holds prefix %d and the momentum 0x%08x prefix %d "
             "(-1 is none); element %zu holds 0x%0*x, final value 0x%0*x, final momentum 0x%08x",
             static_cast<unsigned long long>(row.index), static_cast<unsigned long long>(row.address),
             finished ? "does not hold the last" : "holds no common prefix", steps, row_prefix, momentum,
             momentum_prefix, e, static_cast<int>(2 * step), load_element(&seen[e * step], format),
             static_cast<int>(2 * step), load_element(&expected[e * step], format), row.momenta.back());
    return buffer;
  }
  return "";
}

void Model::predict_adagrad(JobPrediction& p) const {
  const JobDescriptor& d = p.descriptor;
  const TableDescriptor& t = p.table;
  const uint32_t seq = p.seq;
  const uint32_t dim = t.dim();
  const uint32_t format = t.format();
  const uint32_t size = row_bytes(format, dim);
  const uint32_t index_bytes = d.index_bytes();
  const uint32_t gradient_format = d.gradient_format();
  const uint32_t gradient_size = dim * output_element_bytes(gradient_format);
  const uint32_t row_step = element_bytes(format);
  const uint32_t gradient_step = element_bytes(gradient_format);

  AdagradPrediction& a = p.adagrad;
  a.active = true;
  a.table_format = format;
  a.row_bytes = size;
  a.gradient_bytes = gradient_size;

  std::set<uint32_t> abort_causes;
  std::vector<LogEntry> logs;
  uint32_t flagged = 0;

  // positions in order, out-of-range indices removed
  struct Position {
    uint64_t position = 0;
    uint64_t index = 0;
    uint64_t bag = 0;
    uint32_t weight = kF32One;
  };
  std::vector<Position> kept;
  const uint64_t address_mask = kAddressLimit - 1;
  for (uint64_t position = 0; position < d.positions; position++) {
    const uint64_t index_address = (d.index_base + position * index_bytes) & address_mask;
    const uint64_t bag_address = (d.offset_base + position * index_bytes) & address_mask;
    const uint64_t weight_address = (d.weight_base + position * 4) & address_mask;
    if (read_fails(index_address, index_bytes, kControlBeatBytes) ||
        read_fails(bag_address, index_bytes, kControlBeatBytes) ||
        (d.pooling() == kWeightedSum && read_fails(weight_address, 4, kControlBeatBytes))) {
      abort_causes.insert(kStatusArrayError);
      break;
    }
    Position entry;
    entry.position = position;
    entry.index = index_bytes == 8 ? memory_.read64(index_address) : memory_.read32(index_address);
    entry.bag = index_bytes == 8 ? memory_.read64(bag_address) : memory_.read32(bag_address);
    if (d.pooling() == kWeightedSum) entry.weight = memory_.read32(weight_address);
    p.rows++;
    if (entry.index >= t.rows()) {
      if (d.abort_rule()) abort_causes.insert(kStatusIndexError);
      else flagged++;
      logs.push_back({kLogIndexRange, kSourceStreamer, seq, entry.index});
      continue;
    }
    kept.push_back(entry);
  }

  std::vector<uint32_t> sum(dim);
  std::vector<uint8_t> gradient(gradient_size);
  for (size_t first = 0; first < kept.size();) {
    size_t end = first + 1;
    while (end < kept.size() && kept[end].index == kept[first].index) end++;

    AdagradRun run;
    run.index = kept[first].index;
    run.port = row_port(run.index);
    run.first_position = kept[first].position;
    run.last_position = kept[end - 1].position;
    run.positions = static_cast<uint32_t>(end - first);
    const uint32_t source = kSourcePort0 + run.port;

    auto found = a.by_index_.find(run.index);
    if (found == a.by_index_.end()) {
      AdagradRow row;
      row.index = run.index;
      row.address = t.base() + run.index * t.pitch();
      row.momentum_address = t.momentum_base() + run.index * 4;
      row.port = run.port;
      row.values.emplace_back(size);
      memory_.read(row.address, row.values[0].data(), size);
      row.momenta.push_back(memory_.read32(row.momentum_address));
      found = a.by_index_.emplace(run.index, a.rows.size()).first;
      a.by_address_[row.address] = a.rows.size();
      a.by_momentum_[row.momentum_address] = a.rows.size();
      a.rows.push_back(std::move(row));
    }
    AdagradRow& row = a.rows[found->second];
    row.runs.push_back(a.runs.size());

    // a failed row or momentum read fails the run, and every position of it is flagged once
    run.row_read_error = read_fails(row.address, size, kRowBeatBytes);
    run.momentum_read_error = read_fails(row.momentum_address, 4, kRowBeatBytes);
    const bool failed = run.row_read_error || run.momentum_read_error;
    if (run.row_read_error) logs.push_back({kLogRowRead, source, seq, row.address});
    if (run.momentum_read_error) logs.push_back({kLogRowRead, source, seq, row.momentum_address});
    p.row_beats += row_beat_count(row.address, size) + 1;

    std::fill(sum.begin(), sum.end(), 0u);
    for (size_t k = first; k < end; k++) {
      const Position& position = kept[k];
      bool dropped = false;
      if (position.bag >= d.bags) {
        dropped = true;
        if (d.abort_rule()) abort_causes.insert(kStatusIndexError);
        logs.push_back({kLogBagRange, kSourceStreamer, seq, position.position});
      } else {
        AdagradGradient g;
        g.position = position.position;
        g.bag = static_cast<uint32_t>(position.bag);
        g.address = d.gradient_address(g.bag);
        g.bytes = gradient_size;
        g.port = run.port;
        g.read_error = read_fails(g.address, gradient_size, kRowBeatBytes);
        a.gradients.push_back(g);
        p.row_beats += row_beat_count(g.address, gradient_size);
        if (g.read_error) {
          dropped = true;
          logs.push_back({kLogRowRead, source, seq, g.address});
        }
      }
      // a position is flagged once, whatever the number of its causes
      if (dropped || failed) {
        if (!d.abort_rule()) flagged++;
        else if (failed || position.bag < d.bags) abort_causes.insert(kStatusReadError);
        continue;
      }
      run.contributing++;
      memory_.read(d.gradient_address(static_cast<uint32_t>(position.bag)), gradient.data(), gradient_size);
      for (uint32_t e = 0; e < dim; e++)
        sum[e] = f32_fma(position.weight, widen(load_element(&gradient[e * gradient_step], gradient_format),
                                                gradient_format),
                         sum[e]);
    }

    // a run with no contributing position runs no step and writes nothing
    if (!failed && run.contributing) {
      run.writes = true;
      const std::vector<uint8_t>& before = row.values.back();
      run.sum_of_squares = adagrad_sum_of_squares(sum.data(), dim);
      run.momentum = adagrad_momentum(row.momenta.back(), run.sum_of_squares, dim);
      run.step = adagrad_step(run.momentum, d.lr, d.eps);
      std::vector<uint8_t> after(size);
      for (uint32_t e = 0; e < dim; e++)
        store_element(&after[e * row_step], format,
                      adagrad_element(format, run.step, sum[e], load_element(&before[e * row_step], format)));
      row.values.push_back(std::move(after));
      row.momenta.push_back(run.momentum);

      run.row_write_error = write_fails(row.address, size);
      run.momentum_write_error = write_fails(row.momentum_address, 4);
      if (run.row_write_error) {
        p.log_bounded.push_back({{kLogOutputWrite, source, seq, row.address}, 1, 1});
        p.write_error_ranges.push_back({row.address, size});
      }
      if (run.momentum_write_error) {
        p.log_bounded.push_back({{kLogOutputWrite, source, seq, row.momentum_address}, 1, 1});
        p.write_error_ranges.push_back({row.momentum_address, 4});
      }
      row.write_error |= run.row_write_error || run.momentum_write_error;
    }
    a.runs.push_back(run);
    first = end;
  }

  // a row with two failed writes in one job logs the same entry twice
  std::map<std::pair<uint64_t, uint32_t>, size_t> bound_of;
  std::vector<LogBound> bounds;
  for (const LogBound& bound : p.log_bounded) {
    auto key = std::make_pair(bound.entry.detail, bound.entry.source);
    auto it = bound_of.find(key);
    if (it == bound_of.end()) {
      bound_of[key] = bounds.size();
      bounds.push_back(bound);
    } else {
      bounds[it->second].min++;
      bounds[it->second].max++;
    }
  }
  p.log_bounded = bounds;
  const bool write_error = !p.log_bounded.empty();
  for (const LogBound& bound : p.log_bounded) p.log_optional_codes.insert(bound.entry.code);
  p.log_possible = logs;

  p.bags_written_min = p.bags_written_max = d.bags;
  if (!abort_causes.empty()) {
    p.statuses = abort_causes;
    p.flagged_min = 0;
    p.flagged_max = flagged;
    for (const LogEntry& entry : logs) p.log_optional_codes.insert(entry.code);
    if (abort_causes.count(kStatusArrayError)) p.log_optional_codes.insert(kLogArrayRead);
    for (LogBound& bound : p.log_bounded) bound.min = 0;
    a.any_prefix = true;
    return;
  }
  p.flagged_min = p.flagged_max = flagged;
  p.log_required = logs;
  if (write_error) p.statuses = {kStatusWriteError};
  else p.statuses = {flagged ? kStatusOkFlagged : kStatusOk};
}

}  // namespace mk
