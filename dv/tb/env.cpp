#include "env.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "fp.h"

namespace tb {

namespace {

constexpr uint64_t kAddressSpace = 1ull << 48;

const uint32_t kF32Specials[] = {0x7FC00000, 0x7F800001, 0xFFC12345, 0x7F800000, 0xFF800000,
                                 0x00000001, 0x80000003, 0x007FFFFF, 0x00400000, 0x80000000,
                                 0x00000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80812345};
const uint16_t kF16Specials[] = {0x7E00, 0x7C01, 0xFE00, 0x7C00, 0xFC00, 0x0001, 0x8001,
                                 0x03FF, 0x8000, 0x0000, 0x7BFF, 0xFBFF, 0x0400, 0x0200};
const uint16_t kBf16Specials[] = {0x7FC0, 0x7F81, 0xFFC0, 0x7F80, 0xFF80, 0x0001, 0x8001,
                                  0x007F, 0x8000, 0x0000, 0x7F7F, 0xFF7F, 0x0080, 0x0040};

template <typename T, size_t N>
T pick(Rng& rng, const T (&values)[N]) {
  return values[rng.range(0, N - 1)];
}

uint64_t round_up(uint64_t value, uint64_t align) { return (value + align - 1) / align * align; }

// the unit each log code comes from
bool source_allowed(uint32_t code, uint32_t source) {
  switch (code) {
    case mk::kLogIndexRange:
    case mk::kLogOffset:
    case mk::kLogArrayRead:
    case mk::kLogBagRange:
      return source == mk::kSourceStreamer;
    case mk::kLogRowRead:
      return source == mk::kSourcePort0 || source == mk::kSourcePort1;
    case mk::kLogOutputWrite:
      return source == mk::kSourceWriter || source == mk::kSourcePort0 || source == mk::kSourcePort1;
    default:
      return source == mk::kSourceJobEngine;
  }
}

}  // namespace

Env::Env(Harness& harness) : h(harness), model(harness.memory) {
  h.control_write.on_data = [this](WriteBurst& burst) { on_write_data(burst); };
  h.control_write.on_response = [this](const WriteBurst& burst, uint64_t cycle) { on_write_response(burst, cycle); };
  h.control_read.on_request = [this](const ReadBurst& burst, uint64_t) { on_control_read(burst); };
  h.cycle_hooks.push_back([this] { consume_hook(); });
  h.cycle_hooks.push_back([this] { watch_hook(); });
  h.cycle_hooks.push_back([this] { read_hook(); });
  h.control_write.on_address = [this](const AddressChannel& aw, uint64_t cycle) {
    if (aw.id != 0) return;
    const uint32_t seq = static_cast<uint32_t>(completion_addresses_++);
    record_address_cycle_[seq] = cycle;
    auto scatter = scatter_jobs_.find(seq);
    if (scatter != scatter_jobs_.end()) scatter->second.end_cycle = cycle;
    if (current_scatter_ == static_cast<int64_t>(seq)) current_scatter_ = -1;
    if (!is_scatter(seq) || !alternatives_.at(seq).front().scatter.active) return;
    // the job behind may already read its rows, since it starts when this record is queued
    const size_t writes = h.row_write[0].outstanding() + h.row_write[1].outstanding();
    size_t reads = 0;
    for (const auto& port : tracked_reads_)
      for (const auto& queue : port)
        for (const TrackedRead& tracked : queue) reads += tracked.seq == static_cast<int64_t>(seq);
    if (writes || reads || !split_rows_[0].empty() || !split_rows_[1].empty())
      fail(format("completion of scatter-add job %u issued with %zu row writes and %zu row reads outstanding and %zu "
                  "rows half written", seq, writes, reads, split_rows_[0].size() + split_rows_[1].size()));
  };
  for (int port = 0; port < 2; port++) {
    h.row[port].on_accept = [this, port](const ReadBurst& burst, uint64_t) { on_row_read(port, burst); };
    RowWriteSubordinate& write = h.row_write[port];
    write.on_address = [this, port](RowWriteBurst& burst, uint64_t) { on_row_address(port, burst); };
    write.on_beat = [this, port](RowWriteBurst& burst, uint32_t beat) { on_row_beat(port, burst, beat); };
    write.on_data = [this, port](RowWriteBurst& burst) { on_row_data(port, burst); };
    write.on_response = [this, port](const RowWriteBurst& burst, uint64_t cycle) {
      on_row_response(port, burst, cycle);
    };
  }
  h.work_pending = [this] {
    if (halted || h.in_reset()) return false;
    if (records_.size() >= static_cast<size_t>(cq_head_) + cq_size()) return false;
    return records_.size() < rung_;
  };
}

uint64_t Env::allocate(uint64_t bytes, uint64_t align) {
  next_address_ = round_up(next_address_, align);
  const uint64_t address = next_address_;
  next_address_ += bytes + 256;
  return address;
}

uint32_t Env::read(uint32_t address) {
  const ApbResult result = h.apb_read(address);
  if (result.error) fail(format("APB read of 0x%04x completed with pslverr", address));
  return result.data;
}

void Env::write(uint32_t address, uint32_t value, bool expect_error) {
  const ApbResult result = h.apb_write(address, value);
  if (result.error != expect_error)
    fail(format("APB write of 0x%08x to 0x%04x: pslverr %d, expected %d", value, address, result.error,
                expect_error));
  if (address == reg::kCountClear && (value & 1) && !result.error) restart_stall_count(result.end_cycle);
}

uint64_t Env::read_counter(uint32_t address) {
  const uint32_t low = read(address);
  const uint32_t high = read(address + 4);
  return low | (static_cast<uint64_t>(high) << 32);
}

void Env::boot(uint32_t reset_cycles) {
  h.reset(reset_cycles);
  h.start_running(3);
  const uint32_t id = read(reg::kId);
  if (id != reg::kIdValue) fail(format("ID reads 0x%08x, expected 0x%08x", id, reg::kIdValue));
}

void Env::configure(uint32_t sq_log, uint32_t cq_log, bool cache) {
  sq_log_ = sq_log;
  cq_log_ = cq_log;
  sq_base_ = allocate(64ull << sq_log, 64);
  cq_base_ = allocate(32ull << cq_log, 32);
  write(reg::kSqBaseLo, static_cast<uint32_t>(sq_base_));
  write(reg::kSqBaseHi, static_cast<uint32_t>(sq_base_ >> 32));
  write(reg::kSqSize, sq_log);
  write(reg::kCqBaseLo, static_cast<uint32_t>(cq_base_));
  write(reg::kCqBaseHi, static_cast<uint32_t>(cq_base_ >> 32));
  write(reg::kCqSize, cq_log);
  write(reg::kCacheControl, cache ? 0xFF01u : 0xFF00u);
  irq_enable_ = reg::kIrqAll;
  write(reg::kIrqEnable, irq_enable_);
  enable_ring();
}

void Env::reset_bookkeeping() {
  // jobs left unchecked are never counted in the stall bound
  if (checked_records_ != records_.size() || rung_ != records_.size()) stall_base_known_ = false;
  epoch_++;
  posted_ = 0;
  rung_ = 0;
  sq_head_seen_ = 0;
  cq_head_ = 0;
  consume_in_flight_ = false;
  checked_records_ = 0;
  halted = false;
  failed_record_writes = 0;
  records_.clear();
  record_ack_cycles_.clear();
  record_write_failed_ = false;
  alternatives_.clear();
  chosen_.clear();
  outputs_.clear();
  overlay_.clear();
  burst_jobs_.clear();
  writes_pending_.clear();
  writes_seen_.clear();
  abort_cycle_.clear();
  job_arrays_.clear();
  forbidden_reads_.clear();
  abort_ignored_.clear();
  scatter_jobs_.clear();
  completion_addresses_ = 0;
  for (int port = 0; port < 2; port++) {
    rows_writing_[port].clear();
    split_rows_[port].clear();
    beats_writing_[port].clear();
  }
  watch_in_flight_ = false;
  draining_log_ = false;
  watched_entries_.clear();
  error_abort_cycle_.clear();
  error_abort_code_.clear();
  error_abort_entry_cycle_.clear();
  split_write_errors_[0].clear();
  split_write_errors_[1].clear();
  unstarted_scatter_.clear();
  record_address_cycle_.clear();
  current_scatter_ = -1;
  model.clear_overlay();
}

void Env::enable_ring() {
  write(reg::kControl, 1);
  reset_bookkeeping();
}

void Env::disable_ring() { write(reg::kControl, 0); }

void Env::write_table(uint32_t index, const mk::TableDescriptor& descriptor) {
  for (uint32_t word = 0; word < 8; word++) write(reg::kTable + 32 * index + 4 * word, descriptor.word[word]);
  model.set_table(index, descriptor);
}

uint32_t Env::value_bits(uint32_t format, Values values) {
  const bool special = values == Values::kSpecials && h.rng.chance(15);
  const uint32_t sign = static_cast<uint32_t>(h.rng.range(0, 1));
  switch (format) {
    case mk::kFp16:
      if (special) return h.rng.chance(30) ? (sign << 15) | h.rng.range(1, 0x3FF) : pick(h.rng, kF16Specials);
      return (sign << 15) | (h.rng.range(10, 18) << 10) | h.rng.range(0, 0x3FF);
    case mk::kBf16:
      if (special) return h.rng.chance(30) ? (sign << 15) | h.rng.range(1, 0x7F) : pick(h.rng, kBf16Specials);
      return (sign << 15) | (h.rng.range(118, 130) << 7) | h.rng.range(0, 0x7F);
    default:
      if (special) return h.rng.chance(30) ? (sign << 31) | h.rng.range(1, 0x7FFFFF) : pick(h.rng, kF32Specials);
      return (sign << 31) | (h.rng.range(118, 129) << 23) | h.rng.range(0, 0x7FFFFF);
  }
}

uint32_t Env::weight_bits(Values values) { return value_bits(mk::kFp32, values); }

void Env::fill_row(const Table& table, uint64_t row, Values values) {
  const uint32_t dim = table.dim();
  const uint32_t size = mk::row_bytes(table.format(), dim);
  std::vector<uint8_t> bytes(size);
  auto put16 = [&](uint32_t at, uint32_t value) {
    bytes[at] = static_cast<uint8_t>(value);
    bytes[at + 1] = static_cast<uint8_t>(value >> 8);
  };
  auto put32 = [&](uint32_t at, uint32_t value) {
    for (int i = 0; i < 4; i++) bytes[at + i] = static_cast<uint8_t>(value >> (8 * i));
  };
  switch (table.format()) {
    case mk::kFp32:
      for (uint32_t e = 0; e < dim; e++) put32(4 * e, value_bits(mk::kFp32, values));
      break;
    case mk::kFp16:
    case mk::kBf16:
      for (uint32_t e = 0; e < dim; e++) put16(2 * e, value_bits(table.format(), values));
      break;
    case mk::kInt8: {
      for (uint32_t e = 0; e < dim; e++) bytes[e] = static_cast<uint8_t>(h.rng.next());
      const bool special = values == Values::kSpecials && h.rng.chance(25);
      const uint32_t scale = special ? value_bits(mk::kFp32, values)
                                     : (static_cast<uint32_t>(h.rng.range(0, 1)) << 31) |
                                           (h.rng.range(115, 124) << 23) | h.rng.range(0, 0x7FFFFF);
      const uint32_t bias = special ? value_bits(mk::kFp32, values) : value_bits(mk::kFp32, Values::kSmall);
      put32(dim, scale);
      put32(dim + 4, bias);
      break;
    }
    case mk::kInt4: {
      const uint32_t tail = (dim + 1) / 2;
      for (uint32_t k = 0; k < tail; k++) bytes[k] = static_cast<uint8_t>(h.rng.next());
      const bool special = values == Values::kSpecials && h.rng.chance(25);
      const uint32_t scale = special ? value_bits(mk::kFp16, values)
                                     : (static_cast<uint32_t>(h.rng.range(0, 1)) << 15) |
                                           (h.rng.range(8, 14) << 10) | h.rng.range(0, 0x3FF);
      const uint32_t bias = special ? value_bits(mk::kFp16, values) : value_bits(mk::kFp16, Values::kSmall);
      put16(tail, scale);
      put16(tail + 2, bias);
      break;
    }
    default:
      break;
  }
  h.memory.write(table.base() + row * table.pitch(), bytes.data(), bytes.size());
}

Table Env::create_table(uint32_t index, uint64_t rows, uint32_t dim, uint32_t format, uint32_t pitch,
                        Values values, bool cacheable, uint32_t base_offset, uint64_t align) {
  if (pitch == 0) pitch = static_cast<uint32_t>(round_up(mk::row_bytes(format, dim), 4));
  Table table;
  table.index = index;
  table.region_bytes = rows * pitch + 128;
  const uint64_t base = allocate(table.region_bytes + base_offset, align) + base_offset;
  table.descriptor = mk::TableDescriptor::make(base, rows, pitch, dim, format, cacheable);
  if (values != Values::kHashed)
    for (uint64_t row = 0; row < rows; row++) fill_row(table, row, values);
  write_table(index, table.descriptor);
  return table;
}

std::vector<std::vector<uint64_t>> Env::random_bags(uint32_t count, uint32_t min_size, uint32_t max_size,
                                                    uint64_t rows, uint32_t out_of_range_percent) {
  std::vector<std::vector<uint64_t>> bags(count);
  for (auto& bag : bags) {
    bag.resize(h.rng.range(min_size, max_size));
    for (auto& index : bag) {
      if (h.rng.chance(out_of_range_percent) && out_of_range_percent > 0)
        index = h.rng.chance(50) ? rows + h.rng.range(0, 3) : rows + h.rng.range(0, 0xFFFFFFF);
      else
        index = rows ? h.rng.range(0, rows - 1) : 0;
    }
  }
  return bags;
}

mk::JobDescriptor Env::build_job(const JobSpec& spec) {
  const Table& table = *spec.table;
  const uint32_t index_bytes = spec.index64 ? 8 : 4;
  const uint32_t bags = static_cast<uint32_t>(spec.bags.size());
  uint64_t total = spec.first_position;
  for (const auto& bag : spec.bags) total += bag.size();

  mk::JobDescriptor d;
  d.control = mk::JobDescriptor::make_control(table.index, spec.pooling, spec.output_format, spec.index64,
                                              spec.abort_rule, spec.irq, spec.scatter);
  d.bags = bags;
  d.tag = spec.tag ? spec.tag : static_cast<uint32_t>(h.rng.next() | 1);

  // offsets
  d.offset_base = allocate((bags + 1ull) * index_bytes + 64, 64) + index_bytes * h.rng.range(0, 3);
  uint64_t position = spec.first_position;
  for (uint32_t b = 0; b <= bags; b++) {
    const uint64_t address = d.offset_base + uint64_t(b) * index_bytes;
    if (spec.index64) h.memory.write64(address, position);
    else h.memory.write32(address, static_cast<uint32_t>(position));
    if (b < bags) position += spec.bags[b].size();
  }

  // indices and weights
  d.index_base = allocate(total * index_bytes + 64, 64) + index_bytes * h.rng.range(0, 3);
  if (spec.pooling == mk::kWeightedSum) d.weight_base = allocate(total * 4 + 64, 64) + 4 * h.rng.range(0, 3);
  else d.weight_base = allocate(64, 64);
  position = 0;
  for (uint64_t p = 0; p < spec.first_position; p++, position++) {
    const uint64_t address = d.index_base + p * index_bytes;
    if (spec.index64) h.memory.write64(address, ~0ull - p);
    else h.memory.write32(address, 0xFFFFFFF0u - static_cast<uint32_t>(p));
  }
  for (const auto& bag : spec.bags)
    for (uint64_t index : bag) {
      const uint64_t address = d.index_base + position * index_bytes;
      if (spec.index64) h.memory.write64(address, index);
      else h.memory.write32(address, static_cast<uint32_t>(index));
      if (spec.pooling == mk::kWeightedSum) h.memory.write32(d.weight_base + position * 4, weight_bits(spec.weights));
      position++;
    }

  if (h.options.has("show_bags"))
    for (uint32_t b = 0; b < bags; b++) {
      printf("bag %u:", b);
      for (uint64_t index : spec.bags[b]) printf(index >= table.rows() ? " [%llu]" : " %llu", (unsigned long long)index);
      printf("\n");
    }

  // outputs
  const uint32_t vector_bytes = table.dim() * mk::output_element_bytes(spec.output_format);
  d.output_stride = static_cast<uint32_t>(round_up(vector_bytes, 4)) + spec.stride_extra;
  d.output_base = allocate(uint64_t(bags) * d.output_stride + 64, 64) + 4 * h.rng.range(0, 7);

  // gradient vectors
  if (spec.scatter)
    for (uint32_t b = 0; b < bags; b++)
      for (uint32_t e = 0; e < table.dim(); e++) {
        const uint64_t address = d.gradient_address(b) + uint64_t(e) * mk::output_element_bytes(spec.output_format);
        const uint32_t bits = value_bits(spec.output_format, spec.gradients);
        if (spec.output_format == mk::kOutFp32) {
          h.memory.write32(address, bits);
        } else {
          const uint8_t half[2] = {static_cast<uint8_t>(bits), static_cast<uint8_t>(bits >> 8)};
          h.memory.write(address, half, 2);
        }
      }
  return d;
}

void Env::register_outputs(uint32_t seq, const mk::JobDescriptor& d) {
  const mk::TableDescriptor& table = model.table(d.table());
  if (table.dim() < 8 || table.dim() > 1024 || d.output_format() > mk::kOutBf16) return;
  const uint64_t bytes = uint64_t(table.dim()) * mk::output_element_bytes(d.output_format());
  if (d.output_stride < bytes || d.bags > (1u << 20)) return;
  for (uint32_t b = 0; b < d.bags; b++) {
    OutputRegion region;
    region.end = d.output_base + uint64_t(b) * d.output_stride + bytes;
    region.seq = seq;
    region.bag = b;
    region.writes.assign(bytes, 0);
    (overlapping_outputs ? overlay_ : outputs_)[d.output_base + uint64_t(b) * d.output_stride] = std::move(region);
  }
}

uint32_t Env::post(const mk::JobDescriptor& descriptor) {
  const uint64_t start = h.cycle;
  while (posted_ - sq_head_seen_ >= sq_size()) {
    if (rung_ != posted_) ring();
    h.run(40);
    sq_head_seen_ = read(reg::kSqHead);
    if (h.cycle - start > 2000000) fail("the submission ring stays full");
  }
  const uint32_t seq = posted_;
  const auto bytes = descriptor.encode();
  h.memory.write(sq_base_ + 64ull * (seq % sq_size()), bytes.data(), bytes.size());
  alternatives_[seq] = {model.predict(seq, descriptor)};
  if (descriptor.scatter()) {
    model.apply(alternatives_[seq].front());
    register_scatter(seq, alternatives_[seq].front());
  } else {
    register_outputs(seq, descriptor);
  }
  // the positions named by the first and last offsets bound the index and weight arrays
  const uint32_t index_bytes = descriptor.index_bytes();
  const mk::JobPrediction& p = alternatives_[seq].front();
  job_arrays_[seq] = {{descriptor.offset_base, (descriptor.bags + 1ull) * index_bytes}};

  // an Adagrad job reads its index, bag-number and weight arrays by position
  if (descriptor.adagrad()) {
    const uint64_t positions = descriptor.positions;
    job_arrays_[seq] = {{descriptor.offset_base, positions * index_bytes},
                        {descriptor.index_base, positions * index_bytes}};
    if (descriptor.pooling() == mk::kWeightedSum) job_arrays_[seq].push_back({descriptor.weight_base, positions * 4});
  } else if (descriptor.bags > 0 && descriptor.bags < (1u << 20)) {
    auto offset = [&](uint64_t b) {
      const uint64_t address = descriptor.offset_base + b * index_bytes;
      return index_bytes == 8 ? h.memory.read64(address) : h.memory.read32(address);
    };
    const uint64_t first = offset(0);
    const uint64_t last = std::max<uint64_t>(first, std::min<uint64_t>(offset(descriptor.bags), first + (1ull << 24)));
    job_arrays_[seq].push_back({descriptor.index_base + first * index_bytes, (last - first) * index_bytes});
    if (descriptor.pooling() == mk::kWeightedSum)
      job_arrays_[seq].push_back({descriptor.weight_base + first * 4, (last - first) * 4});
  }
  if (descriptor.scatter() && p.scatter.active) unstarted_scatter_.insert(seq);
  if (h.verbose) {
    std::string statuses;
    for (uint32_t status : p.statuses) statuses += std::string(statuses.empty() ? "" : "|") + mk::status_name(status);
    printf("[%llu] post %s job %u: table %u format %u dim %u rows %llu pitch %u, %u bags, %llu indices, pooling %u "
           "output %u, %s indices, %s rule, expect %s\n",
           (unsigned long long)h.cycle, descriptor.scatter() ? "scatter-add" : "gather", seq, descriptor.table(),
           p.table.format(), p.table.dim(),
           (unsigned long long)p.table.rows(), p.table.pitch(), descriptor.bags, (unsigned long long)p.rows,
           descriptor.pooling(), descriptor.output_format(), descriptor.index64() ? "64-bit" : "32-bit",
           descriptor.abort_rule() ? "abort" : "zero", statuses.c_str());
  }
  posted_++;
  return seq;
}

void Env::ring() {
  write(reg::kSqTail, posted_);
  rung_ = posted_;
}

void Env::ring_start() {
  h.apb_wait_idle();
  const uint32_t value = posted_;
  h.apb_start(true, reg::kSqTail, value, 0xF, [this, value](const ApbResult& result) {
    if (result.error) fail("doorbell write completed with pslverr");
    rung_ = value;
  });
}

uint32_t Env::submit(const mk::JobDescriptor& descriptor) {
  const uint32_t seq = post(descriptor);
  ring();
  return seq;
}

void Env::set_cq_head(uint32_t value) {
  write(reg::kCqHead, value);
  cq_head_ = value;
}

void Env::consume_hook() {
  if (!auto_consume || consume_in_flight_ || h.apb_busy() || h.in_reset()) return;
  if (h.cycle % 8 != 0) return;

  // only records acknowledged a few cycles ago are surely counted in CQ_TAIL
  size_t acknowledged = 0;
  while (acknowledged < record_ack_cycles_.size() && record_ack_cycles_[acknowledged] + 4 <= h.cycle) acknowledged++;
  acknowledged = std::min(acknowledged, records_.size());
  if (acknowledged <= cq_head_) return;
  const uint32_t value = static_cast<uint32_t>(acknowledged);
  consume_in_flight_ = true;
  h.apb_start(true, reg::kCqHead, value, 0xF, [this, value](const ApbResult& result) {
    consume_in_flight_ = false;
    if (result.error) fail(format("CQ_HEAD write of %u completed with pslverr", value));
    cq_head_ = value;
  });
}

void Env::wait_records(size_t count, uint64_t limit) {
  h.run_until([this, count] { return records_.size() >= count && record_ack_cycles_.size() >= count; }, limit,
              "completion records");
}

void Env::wait_all(uint64_t limit) {
  // a doorbell still on the bus sets rung_ when it completes
  h.apb_wait_idle();
  wait_records(rung_, limit);
  h.run(20);
}

Env::OutputRegion* Env::region_at(uint64_t address, uint64_t* region_base) {
  return region_in(outputs_, address, region_base);
}

// Output addresses are taken modulo 2^48, so a vector that runs past the top continues at 0. Its
// region keeps the address before the wrap.
Env::OutputRegion* Env::region_in(std::map<uint64_t, OutputRegion>& regions, uint64_t address,
                                  uint64_t* region_base) {
  for (uint64_t key : {address, address + kAddressSpace}) {
    auto it = regions.upper_bound(key);
    if (it == regions.begin()) continue;
    --it;
    if (key >= it->second.end) continue;
    if (region_base) *region_base = it->first - (key - address);
    return &it->second;
  }
  return nullptr;
}

std::vector<uint8_t> Env::read_output(uint64_t address, size_t size) {
  std::vector<uint8_t> bytes(size);
  for (size_t i = 0; i < size; i++) h.memory.read((address + i) % kAddressSpace, &bytes[i], 1);
  return bytes;
}

const uint8_t* Env::expected_byte(const OutputRegion& region, uint64_t offset) const {
  auto it = alternatives_.find(region.seq);
  if (it == alternatives_.end() || it->second.empty()) return nullptr;
  const auto& outputs = it->second.front().outputs;
  if (region.bag >= outputs.size() || offset >= outputs[region.bag].bytes.size()) return nullptr;
  return &outputs[region.bag].bytes[offset];
}

// a byte shared by two vectors belongs to the one whose data it carries
Env::OutputRegion* Env::region_for_write(uint64_t address, uint8_t data, uint64_t* region_base) {
  uint64_t base = 0;
  uint64_t overlay_base = 0;
  OutputRegion* region = region_in(outputs_, address, &base);
  OutputRegion* overlay = region_in(overlay_, address, &overlay_base);
  if (!overlay || !region) {
    *region_base = overlay ? overlay_base : base;
    return overlay ? overlay : region;
  }
  const uint8_t* expected = expected_byte(*region, address - base);
  const uint8_t* overlay_expected = expected_byte(*overlay, address - overlay_base);
  const bool first = expected && *expected == data;
  const bool second = overlay_expected && *overlay_expected == data;
  if (!first && !second)
    fail(format("output byte 0x%llx, shared by job %u bag %u and job %u bag %u, written with 0x%02x, the byte of "
                "neither", (unsigned long long)address, region->seq, region->bag, overlay->seq, overlay->bag, data));
  const bool take_overlay = !first || (second && region->writes[address - base] != 0);
  *region_base = take_overlay ? overlay_base : base;
  return take_overlay ? overlay : region;
}

// The job whose arrays hold the beats of a control read. The jobs ahead of the running scatter-add
// job, or of the oldest record not yet addressed, have read all their arrays.
int64_t Env::array_owner(uint64_t address, uint64_t end) const {
  const uint64_t first = current_scatter_ >= 0 ? static_cast<uint64_t>(current_scatter_) : completion_addresses_;
  for (uint64_t seq = first; seq < rung_; seq++) {
    auto arrays = job_arrays_.find(static_cast<uint32_t>(seq));
    if (arrays == job_arrays_.end()) continue;
    for (const auto& [base, size] : arrays->second) {
      if (!size) continue;
      const uint64_t low = base & ~31ull;
      const uint64_t high = (base + size + 31) & ~31ull;
      for (uint64_t shift : {uint64_t(0), kAddressSpace})
        if (address + shift < high && low < end + shift) return static_cast<int64_t>(seq);
    }
  }
  return -1;
}

void Env::on_control_read(const ReadBurst& burst) {
  const uint64_t end = burst.address + 32ull * burst.beats;

  // array reads tell which job runs, and a scatter-add job starts with its first one
  if (burst.id != 0) {
    const int64_t owner = array_owner(burst.address, end);
    if (owner >= 0 && owner != current_scatter_) {
      const uint32_t seq = static_cast<uint32_t>(owner);
      current_scatter_ = is_scatter(seq) && alternatives_.at(seq).front().scatter.active ? owner : -1;
      if (unstarted_scatter_.erase(seq)) scatter_jobs_.at(seq).start_cycle = h.cycle;
    }
  }
  for (const auto& range : forbidden_reads_)
    if (burst.address < range.first + range.second && range.first < end)
      fail(format("read of 0x%llx belongs to a job aborted before its fetch", (unsigned long long)burst.address));
  if (burst.id > 3) fail(format("control read on ID %u", burst.id));
  if (burst.id == 0 && (burst.address < sq_base_ || end > sq_base_ + 64ull * sq_size()))
    fail(format("descriptor read at 0x%llx outside the submission ring", (unsigned long long)burst.address));
}

void Env::on_write_data(WriteBurst& burst) {
  if (burst.id == 0) {
    const size_t k = records_.size() + failed_record_writes;
    const uint64_t slot = cq_base_ + 32ull * (k % cq_size());
    if (burst.beats != 1 || burst.address != slot || burst.strobes[0] != 0xFFFFFFFFu)
      fail(format("completion write at 0x%llx len %u strobe 0x%08x, expected one full beat at 0x%llx",
                  (unsigned long long)burst.address, burst.beats - 1, burst.strobes[0],
                  (unsigned long long)slot));
    if (k >= static_cast<size_t>(cq_head_) + cq_size())
      fail(format("completion record %zu written over an unconsumed record (CQ_HEAD %u)", k, cq_head_));
    const mk::CompletionRecord record = mk::CompletionRecord::decode(burst.data.data());
    if (writes_pending_[record.seq] != 0)
      fail(format("completion of job %u written before its output writes were acknowledged", record.seq));
    if (is_scatter(record.seq)) {
      if (burst.valid_cycle <= last_row_response_cycle_)
        fail(format("completion of scatter-add job %u issued in cycle %llu, not after the last row write response "
                    "in cycle %llu", record.seq, (unsigned long long)burst.valid_cycle,
                    (unsigned long long)last_row_response_cycle_));
    }
    if (h.verbose) printf("[%llu] completion %s\n", (unsigned long long)h.cycle, record.text().c_str());
    if (burst.response != 0) {
      failed_record_writes++;
      return;
    }
    records_.push_back(record);
    return;
  }

  std::set<uint32_t> jobs;
  for (uint32_t beat = 0; beat < burst.beats; beat++) {
    const uint64_t lane_base = burst.beat_address(beat) & ~31ull;
    for (uint32_t lane = 0; lane < 32; lane++) {
      if (!(burst.strobes[beat] >> lane & 1)) continue;
      const uint64_t address = lane_base + lane;
      uint64_t base = 0;
      OutputRegion* region = region_for_write(address, burst.data[32 * beat + lane], &base);
      if (!region) fail(format("output write to 0x%llx outside every output vector", (unsigned long long)address));
      if (++region->writes[address - base] > 1)
        fail(format("output byte 0x%llx of job %u bag %u written twice", (unsigned long long)address, region->seq,
                    region->bag));
      jobs.insert(region->seq);
    }
  }
  burst_jobs_[burst.accept_cycle] = jobs;
  for (uint32_t seq : jobs) {
    writes_pending_[seq]++;
    writes_seen_[seq]++;
    auto abort = abort_cycle_.find(seq);
    if (abort != abort_cycle_.end() && burst.valid_cycle > abort->second)
      fail(format("output write of job %u issued in cycle %llu after its abort in cycle %llu", seq,
                  (unsigned long long)burst.valid_cycle, (unsigned long long)abort->second));
  }
}

void Env::on_write_response(const WriteBurst& burst, uint64_t cycle) {
  // CQ_TAIL counts no record behind one whose write failed
  if (burst.id == 0) {
    if (burst.response != 0) record_write_failed_ = true;
    if (burst.response == 0 && !record_write_failed_) record_ack_cycles_.push_back(cycle);
    return;
  }
  // the jobs a burst was counted against when its data came
  auto owners = burst_jobs_.find(burst.accept_cycle);
  if (owners == burst_jobs_.end()) return;
  for (uint32_t seq : owners->second) writes_pending_[seq]--;
  burst_jobs_.erase(owners);
}

AbortResult Env::abort_job(uint32_t seq) {
  AbortResult result;
  const ApbResult write_result = h.apb_write(reg::kAbortJob, seq);
  result.error = write_result.error;
  result.cycle = write_result.end_cycle;
  const size_t records_at_abort = records_.size();
  const uint32_t status = read(reg::kAbortStatus);
  result.outcome = status & 3;
  result.held = (status >> 4) & 7;
  if (result.error != (result.outcome == reg::kAbortRejected))
    fail(format("ABORT_JOB %u: pslverr %d but ABORT_STATUS outcome %u", seq, result.error, result.outcome));

  auto it = alternatives_.find(seq);
  switch (result.outcome) {
    case reg::kAbortTaken:
      if (it == alternatives_.end() || seq >= rung_) fail(format("abort of job %u taken but it was never posted", seq));
      if (records_at_abort > seq) fail(format("abort of job %u taken after its record was written", seq));
      for (auto& alternative : it->second) alternative = alternative.or_aborted();
      abort_cycle_[seq] = result.cycle;
      note_abort(seq);
      break;
    case reg::kAbortHeld:
      if (it == alternatives_.end() || seq >= rung_) fail(format("abort of job %u held but it was never posted", seq));
      it->second = {mk::JobPrediction::aborted_unread(seq)};
      abort_cycle_[seq] = result.cycle;
      for (const auto& range : job_arrays_[seq]) forbid_reads(range.first, range.second);
      break;
    case reg::kAbortIgnored:
      abort_ignored_.insert(seq);
      break;
    default:
      break;
  }
  if (h.verbose)
    printf("[%llu] abort job %u taken in cycle %llu: outcome %u held %u, row reads in flight %zu, output bursts "
           "%d with %d unacknowledged\n",
           (unsigned long long)h.cycle, seq, (unsigned long long)result.cycle, result.outcome, result.held,
           h.row[0].outstanding() + h.row[1].outstanding(), writes_seen_[seq], writes_pending_[seq]);
  return result;
}

AbortResult Env::abort_queue() {
  AbortResult result;
  const uint32_t tail = rung_;
  const ApbResult write_result = h.apb_write(reg::kAbortQueue, 1);
  result.error = write_result.error;
  result.cycle = write_result.end_cycle;
  if (result.error) fail("ABORT_QUEUE completed with pslverr");
  const uint32_t status = read(reg::kAbortStatus);
  if ((status & 3) != reg::kAbortTaken) fail(format("ABORT_STATUS 0x%08x after a queue abort, expected taken", status));
  for (uint32_t seq = static_cast<uint32_t>(records_.size()); seq < tail; seq++) {
    auto& alternatives = alternatives_[seq];
    const mk::JobPrediction normal = alternatives.front();
    alternatives = {normal, normal.or_aborted(), mk::JobPrediction::aborted_unread(seq)};
    abort_cycle_[seq] = result.cycle;
    note_abort(seq);
  }
  return result;
}

const mk::JobPrediction* Env::matching(uint32_t seq, const mk::CompletionRecord& record, std::string* why) const {
  auto it = alternatives_.find(seq);
  if (it == alternatives_.end()) {
    *why = "no job was posted with this sequence number";
    return nullptr;
  }
  for (const mk::JobPrediction& alternative : it->second) {
    const std::string problem = alternative.check_record(record);
    if (problem.empty()) return &alternative;
    if (why->empty()) *why = problem;
  }
  return nullptr;
}

bool Env::outputs_match(const mk::JobPrediction& p) {
  for (const mk::BagOutput& out : p.outputs) {
    if (out.write_error) continue;
    if (read_output(out.address, out.bytes.size()) != out.bytes) return false;
  }
  return true;
}

void Env::check_outputs(const mk::JobPrediction& p) {
  const uint32_t element_bytes = mk::output_element_bytes(p.descriptor.output_format());
  for (size_t b = 0; b < p.outputs.size(); b++) {
    const mk::BagOutput& out = p.outputs[b];
    if (out.write_error) continue;
    std::vector<uint8_t> seen = read_output(out.address, out.bytes.size());
    uint64_t base = 0;
    OutputRegion* region = region_at(out.address, &base);
    std::map<uint64_t, OutputRegion>* others = &overlay_;
    if (!region || base != out.address || region->seq != p.seq) {
      region = region_in(overlay_, out.address, &base);
      others = &outputs_;
    }
    if (region)
      for (size_t i = 0; i < region->writes.size(); i++)
        if (region->writes[i] != 1)
          fail(format("job %u bag %zu: output byte %zu written %u times", p.seq, b, i, region->writes[i]));

    // a byte shared with a vector of another job may hold that job's byte, since the order is free
    for (size_t i = 0; i < seen.size(); i++) {
      if (seen[i] == out.bytes[i]) continue;
      uint64_t other_base = 0;
      const OutputRegion* other = region_in(*others, out.address + i, &other_base);
      const uint8_t* other_byte = other ? expected_byte(*other, out.address + i - other_base) : nullptr;
      if (other && other->seq != p.seq && other_byte && *other_byte == seen[i]) seen[i] = out.bytes[i];
    }
    if (seen == out.bytes) continue;
    std::string detail;
    int shown = 0;
    for (size_t e = 0; e < out.bytes.size() / element_bytes && shown < 4; e++) {
      uint32_t expected = 0;
      uint32_t actual = 0;
      for (uint32_t i = 0; i < element_bytes; i++) {
        expected |= uint32_t(out.bytes[e * element_bytes + i]) << (8 * i);
        actual |= uint32_t(seen[e * element_bytes + i]) << (8 * i);
      }
      if (expected == actual) continue;
      detail += format(" element %zu expected 0x%0*x seen 0x%0*x;", e, 2 * element_bytes, expected,
                       2 * element_bytes, actual);
      shown++;
    }
    fail(format("job %u (table %u format %u dim %u pooling %u output %u) bag %zu at 0x%llx mismatch:%s", p.seq,
                p.descriptor.table(), p.table.format(), p.table.dim(), p.descriptor.pooling(),
                p.descriptor.output_format(), b, (unsigned long long)out.address, detail.c_str()));
  }
}

LogContents Env::drain_log() {
  LogContents log;
  h.apb_wait_idle();
  log.entries = std::move(watched_entries_);
  log.watched = log.entries.size();
  watched_entries_.clear();
  draining_log_ = true;
  const uint32_t status = read(reg::kLogStatus);
  const uint32_t count = status & 0x3F;
  log.overflow = (status >> 8) & 1;
  log.dropped = status >> 16;
  if (count > 32) fail(format("LOG_STATUS reports %u entries, above 32", count));
  for (uint32_t i = 0; i < count; i++) {
    mk::LogEntry entry;
    const uint32_t word0 = read(reg::kLogEntry0);
    entry.code = word0 & 0xF;
    entry.source = (word0 >> 4) & 0xF;
    entry.seq = read(reg::kLogEntry1);
    entry.detail = read(reg::kLogEntry2) | (uint64_t(read(reg::kLogEntry3)) << 32);
    if (word0 & 0xFFFFFF00u) fail(format("LOG_ENTRY0 reserved bits set: 0x%08x", word0));
    log.entries.push_back(entry);
    write(reg::kLogPop, 1);
  }
  const uint32_t after = read(reg::kLogStatus);
  if ((after & 0x3F) != 0) fail(format("error log not empty after %u pops: LOG_STATUS 0x%08x", count, after));
  for (uint32_t address = reg::kLogEntry0; address <= reg::kLogEntry3; address += 4)
    if (read(address) != 0) fail(format("LOG_ENTRY word 0x%04x not zero with the log empty", address));
  if (log.overflow) write(reg::kLogStatus, 1u << 8);
  if (h.verbose)
    for (const auto& entry : log.entries) printf("log: %s\n", entry.text().c_str());
  draining_log_ = false;
  return log;
}

void Env::check_log(const LogContents& log) {
  // once entries were dropped, the kept ones are the oldest in an order that depends on timing
  const bool overflowed = log.overflow || log.dropped;
  std::vector<mk::LogEntry> required;
  std::map<uint32_t, uint32_t> cause_code;
  std::map<std::pair<uint32_t, uint32_t>, uint32_t> seen;
  std::map<std::pair<uint32_t, size_t>, uint32_t> bounded;
  std::map<std::tuple<uint32_t, uint32_t, uint64_t>, uint32_t> scatter_read_errors;
  for (size_t k = checked_records_; k < records_.size(); k++) {
    const mk::CompletionRecord& record = records_[k];
    const mk::JobPrediction* p = chosen_.at(record.seq);
    const uint32_t status = record.code();
    if (mk::JobPrediction::is_abort_status(status))
      required.push_back({mk::kLogJobAborted, mk::kSourceJobEngine, record.seq, status});
    else
      required.insert(required.end(), p->log_required.begin(), p->log_required.end());

    // the event that ended or marked the job must be logged at least once
    if (status == mk::kStatusIndexError) cause_code[record.seq] = mk::kLogIndexRange;
    if (status == mk::kStatusReadError) cause_code[record.seq] = mk::kLogRowRead;
    if (status == mk::kStatusOffsetError) cause_code[record.seq] = mk::kLogOffset;
    if (status == mk::kStatusArrayError) cause_code[record.seq] = mk::kLogArrayRead;
    if (status == mk::kStatusWriteError) cause_code[record.seq] = mk::kLogOutputWrite;
  }
  for (const mk::LogEntry& entry : log.entries) {
    if (!source_allowed(entry.code, entry.source)) fail("log entry from an unexpected source: " + entry.text());
    if (entry.code == mk::kLogRowRead) check_row_error_source(entry);
    if (entry.code == mk::kLogRowRead && is_scatter(entry.seq))
      scatter_read_errors[{entry.seq, entry.source, entry.detail}]++;
    auto same_event = [&](const mk::LogEntry& r) {
      return r.code == entry.code && r.seq == entry.seq && r.detail == entry.detail;
    };
    auto match = std::find_if(required.begin(), required.end(), [&](const mk::LogEntry& r) {
      return same_event(r) && (r.source == mk::kSourceReadingPort || r.source == entry.source);
    });
    if (match != required.end()) {
      required.erase(match);
      seen[{entry.seq, entry.code}]++;
      continue;
    }
    auto elsewhere = std::find_if(required.begin(), required.end(), same_event);
    if (elsewhere != required.end())
      fail(format("log entry from source %u, the model expects source %u: %s", entry.source, elsewhere->source,
                  entry.text().c_str()));
    auto chosen = chosen_.find(entry.seq);
    if (chosen != chosen_.end()) {
      const auto& bounds = chosen->second->log_bounded;
      auto bound = std::find_if(bounds.begin(), bounds.end(), [&](const mk::LogBound& b) {
        return b.entry.code == entry.code && b.entry.detail == entry.detail && b.entry.source == entry.source;
      });
      if (bound != bounds.end()) {
        bounded[{entry.seq, bound - bounds.begin()}]++;
        seen[{entry.seq, entry.code}]++;
        continue;
      }
    }
    if (chosen != chosen_.end() && chosen->second->log_optional_codes.count(entry.code)) {
      if (entry.code == mk::kLogOutputWrite) {
        bool inside = false;
        for (const auto& range : chosen->second->write_error_ranges)
          inside |= entry.detail + 32 > range.first && entry.detail < range.first + range.second;
        if (!inside) fail("output write error logged at an address outside the failing vectors: " + entry.text());
      }
      if (entry.code == mk::kLogArrayRead) {
        bool inside = false;
        for (const auto& range : job_arrays_[entry.seq])
          inside |= entry.detail >= (range.first & ~31ull) && entry.detail < range.first + range.second;
        if (entry.detail % 32 || !inside) fail("array read error logged with a wrong address: " + entry.text());
        if (seen[{entry.seq, entry.code}]) fail("array read error logged twice for one job: " + entry.text());
      }
      seen[{entry.seq, entry.code}]++;
      continue;
    }
    fail("unexpected error log entry: " + entry.text());
  }
  check_late_read_errors(scatter_read_errors);
  if (overflowed) {
    // pops by the abort watch make room, so the log need not be full at the end
    if (log.watched == 0 && log.entries.size() != 32)
      fail(format("error log overflowed with %zu entries kept", log.entries.size()));
    if (required.size() > log.dropped)
      fail(format("%zu expected log entries missing with only %u dropped", required.size(), log.dropped));
    return;
  }
  if (!required.empty()) fail("missing error log entry: " + required.front().text());
  for (size_t k = checked_records_; k < records_.size(); k++) {
    const mk::JobPrediction* p = chosen_.at(records_[k].seq);
    for (size_t i = 0; i < p->log_bounded.size(); i++) {
      const mk::LogBound& bound = p->log_bounded[i];
      const uint32_t count = bounded[{records_[k].seq, i}];
      if (bound.entry.code == mk::kLogOutputWrite && p->scatter.active) {
        const uint32_t writes = failed_row_writes(records_[k].seq, bound.entry.detail);
        if (count != writes)
          fail(format("%u log entries like %s, expected one for each of the %u writes of the row with an error "
                      "response", count, bound.entry.text().c_str(), writes));
      }
      if (count < bound.min || count > bound.max)
        fail(format("%u log entries like %s, expected %u to %u", count, bound.entry.text().c_str(), bound.min,
                    bound.max));
    }
  }
  // an Adagrad job also ends with INDEX_ERROR for a bag number past BAGS
  for (const auto& [seq, code] : cause_code)
    if (!seen[{seq, code}] && !(code == mk::kLogIndexRange && seen[{seq, mk::kLogBagRange}]))
      fail(format("job %u: no error log entry with code %u for its status", seq, code));
}

// a row read error comes from a port whose row manager answered a beat of the row or gradient with an error
void Env::check_row_error_source(const mk::LogEntry& entry) const {
  auto chosen = chosen_.find(entry.seq);
  if (chosen == chosen_.end()) return;
  const mk::JobPrediction& p = *chosen->second;
  uint64_t bytes = mk::row_bytes(p.table.format(), p.table.dim());
  for (const mk::ScatterGradient& g : p.scatter.gradients)
    if (g.address == entry.detail) bytes = g.bytes;
  for (const mk::AdagradGradient& g : p.adagrad.gradients)
    if (g.address == entry.detail) bytes = g.bytes;
  const uint32_t port = entry.source - mk::kSourcePort0;
  const std::set<uint64_t>& failed = h.row[port].error_beat_numbers;
  for (uint64_t beat = entry.detail / 64; beat <= (entry.detail + bytes - 1) / 64; beat++)
    if (failed.count(beat)) return;
  fail(format("row read error logged by port %u for the %llu bytes at 0x%llx, but row manager %u answered none of "
              "their beats with an error: %s", port, (unsigned long long)bytes, (unsigned long long)entry.detail, port,
              entry.text().c_str()));
}

void Env::check_irq_and_clear(bool check_log_bit) {
  bool completion_irq = false;
  bool job_error = false;
  for (size_t k = checked_records_; k < records_.size(); k++) {
    const mk::JobPrediction* p = chosen_.at(records_[k].seq);
    if (p->descriptor_read && p->irq_on_completion) completion_irq = true;
    const uint32_t code = records_[k].code();
    if (code != mk::kStatusOk && code != mk::kStatusOkFlagged) job_error = true;
  }
  const uint32_t status = read(reg::kIrqStatus);
  const bool pin = h.irq();
  auto expect = [&](uint32_t bit, bool expected, const char* name) {
    if (((status & bit) != 0) != expected)
      fail(format("IRQ_STATUS 0x%02x: %s is %d, expected %d", status, name, (status & bit) != 0, expected));
  };
  expect(reg::kIrqCompletion, completion_irq, "COMPLETION");
  expect(reg::kIrqJobError, job_error, "JOB_ERROR");
  expect(reg::kIrqQueueHalt, halted, "QUEUE_HALT");
  expect(reg::kIrqAbortIgnored, !abort_ignored_.empty(), "ABORT_IGNORED");
  if (check_log_bit) expect(reg::kIrqLog, log_entries_seen_ != 0, "LOG");
  if (pin != ((status & irq_enable_) != 0))
    fail(format("irq pin %d with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x", pin, status, irq_enable_));
  write(reg::kIrqStatus, status);
  h.run(4);
  const uint32_t after = read(reg::kIrqStatus);
  if (after & status & ~reg::kIrqWayChange) fail(format("IRQ_STATUS 0x%02x not cleared by writing 1s", after));
  h.run(2);
  if (h.irq() != ((after & irq_enable_) != 0)) fail("irq pin does not follow IRQ_STATUS after clearing");
  abort_ignored_.clear();
}

void Env::check_idle_registers() {
  const uint32_t status = read(reg::kStatus);
  if (status & reg::kStatusBusy) fail(format("STATUS 0x%08x: BUSY with every job complete", status));
  if (((status & reg::kStatusHalted) != 0) != halted) fail(format("STATUS 0x%08x: HALTED is wrong", status));
  const uint32_t cq_tail = read(reg::kCqTail);
  if (cq_tail != records_.size() + failed_record_writes && !halted)
    fail(format("CQ_TAIL %u, expected %zu", cq_tail, records_.size()));
  if (!halted) {
    const uint32_t sq_head = read(reg::kSqHead);
    if (sq_head != rung_) fail(format("SQ_HEAD %u, expected %u", sq_head, rung_));
  }
}

void Env::release_outputs(uint32_t seq) {
  for (auto& alternative : alternatives_.at(seq)) alternative.outputs.clear();
}

void Env::set_alternatives(uint32_t seq, std::vector<mk::JobPrediction> alternatives) {
  if (alternatives.empty()) fail(format("job %u given no allowed outcome", seq));
  alternatives_.at(seq) = std::move(alternatives);
}

void Env::clear_counters() {
  if (h.row[0].outstanding() || h.row[1].outstanding()) fail("counters cleared with row reads outstanding");
  write(reg::kCountClear, 1);
  h.row[0].clear_statistics();
  h.row[1].clear_statistics();
  h.row_write[0].clear_statistics();
  h.row_write[1].clear_statistics();
  h.clear_activity();
  scatter_traffic[0] = scatter_traffic[1] = ScatterTraffic();
}

void Env::check_count_bytes(const char* when) {
  const uint64_t bytes = read_counter(reg::kCountBytes);
  const uint64_t expected = 64 * row_beats_returned();
  if (bytes != expected)
    fail(format("%s: COUNT_BYTES %llu, expected %llu (64 bytes for each of %llu R beats, %llu of them errors)", when,
                (unsigned long long)bytes, (unsigned long long)expected, (unsigned long long)row_beats_returned(),
                (unsigned long long)row_error_beats()));
}

void Env::check_all(bool check_log_contents) {
  for (size_t k = checked_records_; k < records_.size(); k++) {
    const mk::CompletionRecord& record = records_[k];
    if (record.seq != k) fail(format("record %zu carries seq %u: records must come in sequence order", k, record.seq));
    std::string why;
    const mk::JobPrediction* p = matching(record.seq, record, &why);
    if (!p) fail(format("completion record %s: %s", record.text().c_str(), why.c_str()));
    const uint32_t code = record.code();

    // of several outcomes with the same record, the one whose outputs memory holds
    const bool written = code == mk::kStatusOk || code == mk::kStatusOkFlagged || code == mk::kStatusWriteError;
    if (written && !outputs_match(*p))
      for (const mk::JobPrediction& alternative : alternatives_.at(record.seq))
        if (alternative.check_record(record).empty() && outputs_match(alternative)) {
          p = &alternative;
          break;
        }
    chosen_[record.seq] = p;
    if (written) check_outputs(*p);
    if (is_scatter(record.seq)) check_scatter_job(*p, code);
    if (code == mk::kStatusInvalid)
      for (const auto* regions : {&outputs_, &overlay_})
        for (const auto& [base, region] : *regions)
          if (region.seq == record.seq)
            for (uint8_t count : region.writes)
              if (count) fail(format("invalid job %u wrote output bytes", record.seq));
  }
  check_count_stalls();
  for (const auto& [seq, pending] : writes_pending_)
    if (pending != 0) fail(format("job %u has %d output writes without a response", seq, pending));
  if (check_log_contents) {
    const LogContents log = drain_log();
    log_entries_seen_ = log.entries.size();
    check_log(log);
    last_log = log;
  }
  check_irq_and_clear(check_log_contents);
  check_idle_registers();
  checked_records_ = records_.size();

  // memory holds the rows the overlay predicted once no scatter-add job is left unchecked
  bool pending_scatter = false;
  for (const auto& [seq, job] : scatter_jobs_) pending_scatter |= seq >= checked_records_;
  if (!pending_scatter) model.clear_overlay();
}

namespace {

constexpr uint64_t kPage = 4096;

// a row or vector splits into at most two parts at a 4 KB boundary
struct Part {
  uint64_t start = 0;
  uint64_t end = 0;
  bool second = false;

  uint64_t first_line() const { return start & ~63ull; }
  uint64_t line_end() const { return (end + 63) & ~63ull; }
};

std::vector<Part> parts_of(uint64_t address, uint64_t bytes) {
  const uint64_t page_end = (address / kPage + 1) * kPage;
  if (address + bytes <= page_end) return {{address, address + bytes, false}};
  return {{address, page_end, false}, {page_end, address + bytes, true}};
}

}  // namespace

void Env::register_scatter(uint32_t seq, const mk::JobPrediction& prediction) {
  ScatterJob& job = scatter_jobs_[seq];
  const mk::ScatterPrediction& s = prediction.scatter;
  if (!s.active) return;
  for (size_t i = 0; i < s.rows.size(); i++)
    for (const Part& part : parts_of(s.rows[i].address, s.row_bytes)) job.row_parts[part.first_line()].push_back(i);
  for (size_t i = 0; i < s.gradients.size(); i++)
    for (const Part& part : parts_of(s.gradients[i].address, s.gradients[i].bytes))
      job.gradient_parts[part.first_line()].push_back(i);
}

// row reads and writes belong to the running scatter-add job, if there is one
const mk::JobPrediction* Env::running_scatter(ScatterJob** job) {
  if (current_scatter_ < 0) return nullptr;
  const uint32_t seq = static_cast<uint32_t>(current_scatter_);
  const mk::JobPrediction& p = alternatives_.at(seq).front();
  if (!p.scatter.active) return nullptr;
  if (job) *job = &scatter_jobs_.at(seq);
  return &p;
}

void Env::on_row_read(int port, const ReadBurst& burst) {
  TrackedRead tracked;
  tracked.address = burst.address;
  tracked.beats = burst.beats;
  tracked.epoch = epoch_;
  tracked.seq = current_scatter_;
  tracked_reads_[port][burst.id].push_back(tracked);

  ScatterJob* job = nullptr;
  const mk::JobPrediction* p = running_scatter(&job);
  if (!p) return;
  const mk::ScatterPrediction& s = p->scatter;
  const uint64_t end = burst.address + 64ull * burst.beats;
  job->read_beats += burst.beats;
  scatter_traffic[port].read_beats += burst.beats;
  for (uint64_t line = burst.address / 64; line < end / 64; line++)
    if (h.pending_writes.mask(line)) {
      scatter_traffic[port].shared_beat_reads++;
      break;
    }

  // gradient vectors of bags with an index in this port, each read once
  auto gradients = job->gradient_parts.find(burst.address);
  if (gradients != job->gradient_parts.end()) {
    uint32_t allowed = 0;
    bool first_part = false;
    for (size_t i : gradients->second) {
      const mk::ScatterGradient& g = s.gradients[i];
      for (const Part& part : parts_of(g.address, g.bytes))
        if (part.first_line() == burst.address && part.line_end() == end && (g.ports >> port & 1)) {
          allowed++;
          first_part |= !part.second;
        }
    }
    if (allowed) {
      if (++job->gradient_reads[port][{burst.address, burst.beats}] > allowed)
        fail(format("row manager %d read the gradient beats at 0x%llx more than once a bag", port,
                    (unsigned long long)burst.address));
      if (first_part) scatter_traffic[port].gradient_reads++;
      return;
    }
  }

  // rows of this port whose beats the burst reads exactly
  auto rows = job->row_parts.find(burst.address);
  std::vector<const mk::ScatterRow*> candidates;
  bool first_part = false;
  if (rows != job->row_parts.end())
    for (size_t i : rows->second) {
      const mk::ScatterRow& row = s.rows[i];
      if (row.port != static_cast<uint32_t>(port)) continue;
      for (const Part& part : parts_of(row.address, s.row_bytes))
        if (part.first_line() == burst.address && part.line_end() == end) {
          candidates.push_back(&row);
          first_part |= !part.second;
        }
    }
  if (candidates.empty())
    fail(format("row manager %d read %u beats at 0x%llx, neither a row of this port nor a gradient vector of "
                "scatter-add job %u", port, burst.beats, (unsigned long long)burst.address, p->seq));
  if (first_part) scatter_traffic[port].row_reads++;

  // rows sharing the beats may be under a write, the read's own row may not
  for (const mk::ScatterRow* row : candidates)
    if (!rows_writing_[port].count(row->index)) return;
  fail(format("row manager %d read row %llu at 0x%llx while its write is outstanding", port,
              (unsigned long long)candidates.front()->index, (unsigned long long)candidates.front()->address));
}

void Env::on_row_address(int port, RowWriteBurst& burst) {
  ScatterJob* job = nullptr;
  const mk::JobPrediction* p = running_scatter(&job);
  if (!p)
    fail(format("row manager %d write at 0x%llx with no scatter-add job running", port,
                (unsigned long long)burst.address));
  scatter_traffic[port].write_bursts++;
  const uint64_t end = burst.address + 64ull * burst.beats;
  auto rows = job->row_parts.find(burst.address);
  if (rows == job->row_parts.end()) return;
  const mk::ScatterRow* only = nullptr;
  int count = 0;
  for (size_t i : rows->second) {
    const mk::ScatterRow& row = p->scatter.rows[i];
    if (row.port != static_cast<uint32_t>(port)) continue;
    for (const Part& part : parts_of(row.address, p->scatter.row_bytes))
      if (part.first_line() == burst.address && part.line_end() == end) {
        only = &row;
        count++;
      }
  }
  if (count == 1) {
    burst.row = static_cast<int64_t>(only->index);
    rows_writing_[port][only->index]++;
  }
}

void Env::on_row_beat(int port, RowWriteBurst& burst, uint32_t beat) {
  const uint64_t number = burst.address / 64 + beat;
  if (beats_writing_[1 - port].count(number)) scatter_traffic[port].shared_beat_writes++;
  beats_writing_[port][number]++;
  if (beat != 0 || burst.row >= 0) return;
  const mk::JobPrediction* p = running_scatter();
  if (!p) fail(format("row manager %d write beat with no scatter-add job running", port));
  if (!burst.strobes[0])
    fail(format("row manager %d: first write beat at 0x%llx has no strobe", port, (unsigned long long)burst.address));
  const uint64_t first = burst.address + __builtin_ctzll(burst.strobes[0]);
  const mk::ScatterRow* row = p->scatter.row_containing(first);
  if (!row)
    fail(format("row manager %d wrote byte 0x%llx, outside every row of scatter-add job %u", port,
                (unsigned long long)first, p->seq));
  burst.row = static_cast<int64_t>(row->index);
  rows_writing_[port][row->index]++;
}

void Env::on_row_data(int port, RowWriteBurst& burst) {
  const mk::JobPrediction* running = running_scatter();
  if (!running) fail(format("row manager %d write outside a scatter-add job", port));
  const mk::JobPrediction& p = *running;
  const uint32_t seq = p.seq;
  const mk::ScatterPrediction& s = p.scatter;

  // strobes cover one contiguous run of bytes
  uint64_t first = UINT64_MAX;
  uint64_t last = 0;
  uint64_t strobed = 0;
  for (uint32_t beat = 0; beat < burst.beats; beat++)
    for (uint32_t lane = 0; lane < 64; lane++)
      if (burst.strobes[beat] >> lane & 1) {
        const uint64_t address = burst.address + 64ull * beat + lane;
        first = std::min(first, address);
        last = std::max(last, address);
        strobed++;
      }
  if (!strobed || last - first + 1 != strobed)
    fail(format("row manager %d: burst at 0x%llx of %u beats strobes %llu bytes that are not one run", port,
                (unsigned long long)burst.address, burst.beats, (unsigned long long)strobed));

  // the run is one part of one row of this port, in exactly the beats that hold it
  const mk::ScatterRow* row = s.row_containing(first);
  if (!row) fail(format("row manager %d wrote byte 0x%llx, outside every row of job %u", port, (unsigned long long)first,
                        seq));
  const std::vector<Part> parts = parts_of(row->address, s.row_bytes);
  const Part* part = nullptr;
  for (const Part& candidate : parts)
    if (candidate.start == first) part = &candidate;
  if (!part || part->end != last + 1 || part->first_line() != burst.address ||
      part->line_end() != burst.address + 64ull * burst.beats)
    fail(format("row manager %d: burst at 0x%llx len %u strobes 0x%llx..0x%llx, not a whole part of row %llu at "
                "0x%llx (%u bytes)", port, (unsigned long long)burst.address, burst.beats - 1,
                (unsigned long long)first, (unsigned long long)last, (unsigned long long)row->index,
                (unsigned long long)row->address, s.row_bytes));
  if (row->port != static_cast<uint32_t>(port))
    fail(format("row %llu written on row manager %d, its port is %u", (unsigned long long)row->index, port, row->port));
  if (!row->may_write())
    fail(format("row %llu written although none of its occurrences updates it", (unsigned long long)row->index));
  if (burst.row != static_cast<int64_t>(row->index))
    fail(format("row manager %d: burst at 0x%llx taken for row %lld but strobes row %llu", port,
                (unsigned long long)burst.address, (long long)burst.row, (unsigned long long)row->index));

  // both bursts of a row on one ID, and no new row after an abort
  if (!part->second) {
    if (split_rows_[port].count(row->index))
      fail(format("row %llu: a new write started before the second burst of the last one", (unsigned long long)row->index));
    if (parts.size() == 2) split_rows_[port][row->index] = burst.id;
    FirstBurst first;
    first.valid_cycle = burst.valid_cycle;
    first.accept_cycle = burst.accept_cycle;
    first.row = row->index;
    first.port = port;
    scatter_jobs_.at(seq).first_bursts.push_back(first);
    check_first_burst(seq, first);
  } else {
    auto split = split_rows_[port].find(row->index);
    if (split == split_rows_[port].end())
      fail(format("row %llu: second burst with no first burst before it", (unsigned long long)row->index));
    if (split->second != burst.id)
      fail(format("row %llu: bursts on IDs %u and %u", (unsigned long long)row->index, split->second, burst.id));
    split_rows_[port].erase(split);
  }
  burst.row_end = part->end == row->address + s.row_bytes;

  size_t writing = rows_writing_[port].size();
  if (writing > 64) fail(format("row manager %d has %zu rows with writes outstanding", port, writing));
  scatter_traffic[port].most_rows_writing = std::max(scatter_traffic[port].most_rows_writing, writing);
}

void Env::on_row_response(int port, const RowWriteBurst& burst, uint64_t cycle) {
  last_row_response_cycle_ = cycle;
  for (uint64_t number = burst.address / 64; number < burst.address / 64 + burst.received; number++) {
    auto beat = beats_writing_[port].find(number);
    if (beat != beats_writing_[port].end() && --beat->second == 0) beats_writing_[port].erase(beat);
  }
  if (burst.row < 0) return;
  const uint64_t index = static_cast<uint64_t>(burst.row);
  auto it = rows_writing_[port].find(index);
  if (it != rows_writing_[port].end() && --it->second == 0) rows_writing_[port].erase(it);

  // both bursts of a split row share an ID, so their responses come in order
  if (!burst.row_end) {
    if (burst.response) split_write_errors_[port].insert(index);
    return;
  }
  const bool failed = split_write_errors_[port].erase(index) || burst.response;
  scatter_traffic[port].rows_written++;
  ScatterJob* job = nullptr;
  if (running_scatter(&job)) {
    job->rows_written++;
    if (failed) job->failed_writes[index]++;
  }
}

// No first burst of a row is presented after its job's abort. One presented before it may be
// accepted later, because AXI does not let awvalid fall.
void Env::check_first_burst(uint32_t seq, const FirstBurst& burst) {
  uint64_t abort = UINT64_MAX;
  std::string cause;
  auto software = abort_cycle_.find(seq);
  if (software != abort_cycle_.end()) {
    abort = software->second;
    cause = "software abort taken";
  }
  auto error = error_abort_cycle_.find(seq);
  if (error != error_abort_cycle_.end() && error->second < abort) {
    abort = error->second;
    cause = format("abort by the error rule, whose log entry (code %u) a read showed", error_abort_code_[seq]);
  }
  if (abort == UINT64_MAX) return;
  if (burst.valid_cycle > abort)
    fail(format("row %llu of job %u: first write burst presented on row manager %d in cycle %llu, after the %s in "
                "cycle %llu", (unsigned long long)burst.row, seq, burst.port, (unsigned long long)burst.valid_cycle,
                cause.c_str(), (unsigned long long)abort));
  if (burst.accept_cycle > abort) scatter_traffic[burst.port].bursts_over_abort++;
}

// first bursts seen before the abort was known are checked once it is
void Env::note_abort(uint32_t seq) {
  auto job = scatter_jobs_.find(seq);
  if (job == scatter_jobs_.end()) return;
  for (const FirstBurst& burst : job->second.first_bursts) check_first_burst(seq, burst);
}

// While a scatter-add job that may end by its error rule runs, the oldest log entry is read and
// popped, and kept for the next drain. An entry that aborts the job marks the cycle of the read
// that first showed it as the latest cycle at which the abort can have been taken.
void Env::watch_hook() {
  if (watch_in_flight_ || draining_log_ || h.apb_busy() || h.in_reset() || h.cycle % 8 != 4) return;
  const mk::JobPrediction* p = running_scatter();
  if (!p || error_abort_cycle_.count(p->seq)) return;
  bool aborting = false;
  for (uint32_t status : p->statuses)
    aborting |= status >= mk::kStatusIndexError && status <= mk::kStatusArrayError;
  if (!aborting) return;
  watch_in_flight_ = true;
  watch_step_ = 0;
  h.apb_start(false, reg::kLogStatus, 0, 0xF, [this](const ApbResult& result) { watch_next(result); });
}

void Env::watch_next(const ApbResult& result) {
  if (result.error) fail(format("error log read by the abort watch completed with pslverr (step %d)", watch_step_));
  switch (watch_step_++) {
    case 0:
      if ((result.data & 0x3F) == 0) {
        watch_in_flight_ = false;
        return;
      }
      watch_cycle_ = result.end_cycle;
      break;
    case 1:
      if (result.data & 0xFFFFFF00u) fail(format("LOG_ENTRY0 reserved bits set: 0x%08x", result.data));
      watch_entry_cycle_ = result.end_cycle;
      watch_entry_.code = result.data & 0xF;
      watch_entry_.source = (result.data >> 4) & 0xF;
      break;
    case 2:
      watch_entry_.seq = result.data;
      break;
    case 3:
      watch_entry_.detail = result.data;
      break;
    case 4:
      watch_entry_.detail |= static_cast<uint64_t>(result.data) << 32;
      break;
    default: {
      watch_in_flight_ = false;
      watched_entries_.push_back(watch_entry_);
      const uint32_t seq = watch_entry_.seq;
      const uint32_t code = watch_entry_.code;
      if (!is_scatter(seq) || error_abort_cycle_.count(seq)) return;
      const bool rule = alternatives_.at(seq).front().descriptor.abort_rule();
      const bool aborts = code == mk::kLogOffset || code == mk::kLogArrayRead ||
                          (rule && (code == mk::kLogIndexRange || code == mk::kLogRowRead));
      if (!aborts) return;
      error_abort_cycle_[seq] = watch_cycle_;
      error_abort_code_[seq] = code;
      error_abort_entry_cycle_[seq] = watch_entry_cycle_;
      if (h.verbose)
        printf("[%llu] job %u aborted by its error rule no later than cycle %llu: %s\n", (unsigned long long)h.cycle,
               seq, (unsigned long long)watch_cycle_, watch_entry_.text().c_str());
      note_abort(seq);
      return;
    }
  }
  static const uint32_t kNext[] = {reg::kLogEntry0, reg::kLogEntry1, reg::kLogEntry2, reg::kLogEntry3, reg::kLogPop};
  const uint32_t address = kNext[watch_step_ - 1];
  h.apb_start(address == reg::kLogPop, address, 1, 0xF, [this](const ApbResult& next) { watch_next(next); });
}

void Env::check_scatter_job(const mk::JobPrediction& p, uint32_t status) {
  // a row that a later scatter-add job of this phase updated again is checked through that job
  std::set<uint64_t> updated_later;
  for (size_t k = p.seq + 1; k < records_.size(); k++)
    if (is_scatter(static_cast<uint32_t>(k)))
      for (const mk::ScatterRow& row : alternatives_.at(static_cast<uint32_t>(k)).front().scatter.rows)
        if (!row.updates.empty() || row.write_error) updated_later.insert(row.address);

  const bool final = !p.scatter.any_prefix && (status == mk::kStatusOk || status == mk::kStatusOkFlagged ||
                                               status == mk::kStatusWriteError);
  std::string rows;
  int wrong = 0;
  std::vector<uint8_t> bytes(p.scatter.row_bytes);
  for (const mk::ScatterRow& row : p.scatter.rows) {
    if (row.write_error || updated_later.count(row.address)) continue;
    h.memory.read(row.address, bytes.data(), bytes.size());
    const size_t n = row.updates.size();
    if (final ? row.holds(bytes.data(), n) : row.prefix_of(bytes.data()) >= 0)
      continue;
    if (wrong++ >= 6) continue;
    rows += format(" %llu at 0x%llx holds prefix %d of %zu;", (unsigned long long)row.index,
                   (unsigned long long)row.address, row.prefix_of(bytes.data()), n);
    if (h.verbose)
      for (uint32_t i = 0; i < std::min<uint32_t>(16, p.scatter.row_bytes); i += 4) {
        auto word = [](const uint8_t* b) { return b[0] | b[1] << 8 | b[2] << 16 | uint32_t(b[3]) << 24; };
        printf("row %llu bytes %u..%u: prefixes", (unsigned long long)row.index, i, i + 3);
        for (const auto& value : row.values) printf(" %08x", word(&value[i]));
        printf(", seen %08x\n", word(&bytes[i]));
      }
  }
  if (wrong)
    fail(format("scatter-add job %u (%s): %d rows hold %s (-1 is none):%s", p.seq, mk::status_name(status), wrong,
                final ? "a value other than their final one" : "no prefix of their updates", rows.c_str()));
  const ScatterJob& job = scatter_jobs_.at(p.seq);
  if (!p.scatter.active || mk::JobPrediction::is_abort_status(status) || p.scatter.any_prefix) return;
  if (job.rows_written < p.scatter.rows_written_min || job.rows_written > p.scatter.rows_written_max)
    fail(format("scatter-add job %u wrote %llu rows, expected %llu to %llu", p.seq,
                (unsigned long long)job.rows_written, (unsigned long long)p.scatter.rows_written_min,
                (unsigned long long)p.scatter.rows_written_max));
  if (job.read_beats < p.scatter.read_beats_min || job.read_beats > p.scatter.read_beats_max)
    fail(format("scatter-add job %u read %llu beats, expected %llu to %llu", p.seq, (unsigned long long)job.read_beats,
                (unsigned long long)p.scatter.read_beats_min, (unsigned long long)p.scatter.read_beats_max));
}

// A write of a row split at 4 KB is one row write, logged once whichever of its bursts failed.
uint32_t Env::failed_row_writes(uint32_t seq, uint64_t address) const {
  auto job = scatter_jobs_.find(seq);
  if (job == scatter_jobs_.end()) return 0;
  for (const mk::ScatterRow& row : alternatives_.at(seq).front().scatter.rows)
    if (row.address == address) {
      auto count = job->second.failed_writes.find(row.index);
      return count == job->second.failed_writes.end() ? 0 : count->second;
    }
  return 0;
}

// An R beat presented at one hook is taken at the next edge if the manager's rready was high, which
// the beat count of the row manager shows.
void Env::read_hook() {
  // a reset clears the counters
  if (h.in_reset()) restart_stall_count(h.cycle);
  for (int port = 0; port < 2; port++) {
    ReadSubordinate& read = h.row[port];
    if (h.in_reset()) {
      for (auto& queue : tracked_reads_[port]) queue.clear();
      presented_[port] = false;
      continue;
    }
    if (presented_[port] && read.last_data_cycle + 1 == h.cycle && read.beats_returned) {
      auto& queue = tracked_reads_[port][presented_id_[port]];
      if (queue.empty()) fail(format("row manager %d returned a beat on ID %u with no burst tracked", port,
                                     presented_id_[port]));
      TrackedRead& tracked = queue.front();
      if (presented_response_[port] && tracked.error_cycle == UINT64_MAX) tracked.error_cycle = h.cycle - 1;
      if (++tracked.received == tracked.beats) {
        if (tracked.error_cycle != UINT64_MAX && tracked.seq >= 0 && tracked.epoch == epoch_) {
          auto job = scatter_jobs_.find(static_cast<uint32_t>(tracked.seq));
          if (job != scatter_jobs_.end())
            job->second.failed_reads[port].push_back({tracked.address, tracked.beats, tracked.error_cycle});
        }
        queue.pop_front();
      }
    }
    presented_[port] = read.rvalid;
    presented_id_[port] = read.rid;
    presented_response_[port] = read.rresp;
  }
}

// A read error response of an aborted scatter-add job that arrives after the abort has taken effect
// is never logged. A software abort takes effect by the end of its APB write, and one by the error
// rule by the end of the APB read that returns the first word of its log entry.
void Env::check_late_read_errors(const std::map<std::tuple<uint32_t, uint32_t, uint64_t>, uint32_t>& entries) {
  for (const auto& [key, count] : entries) {
    const auto& [seq, source, detail] = key;
    if (seq >= records_.size() || !mk::JobPrediction::is_abort_status(records_[seq].code())) continue;
    uint64_t abort = UINT64_MAX;
    const char* cause = "";
    auto software = abort_cycle_.find(seq);
    if (software != abort_cycle_.end()) {
      abort = software->second;
      cause = "the APB write of the software abort";
    }
    auto error = error_abort_entry_cycle_.find(seq);
    if (error != error_abort_entry_cycle_.end() && error->second < abort) {
      abort = error->second;
      cause = "the APB read of the aborting log entry";
    }
    if (abort == UINT64_MAX) continue;
    auto chosen = chosen_.find(seq);
    auto job = scatter_jobs_.find(seq);
    if (chosen == chosen_.end() || job == scatter_jobs_.end()) continue;
    const mk::ScatterPrediction& s = chosen->second->scatter;
    uint64_t bytes = 0;
    for (const mk::ScatterGradient& g : s.gradients)
      if (g.address == detail) bytes = g.bytes;
    const mk::ScatterRow* row = s.row_containing(detail);
    if (!bytes && row && row->address == detail) bytes = s.row_bytes;
    if (!bytes) continue;

    // each burst of the row or vector that failed in time may stand for one entry
    const uint32_t port = source - mk::kSourcePort0;
    uint32_t in_time = 0;
    uint32_t late = 0;
    for (const FailedRead& read : job->second.failed_reads[port])
      for (const Part& part : parts_of(detail, bytes))
        if (part.first_line() == read.address && part.line_end() == read.address + 64ull * read.beats)
          (read.cycle <= abort ? in_time : late)++;
    if (count > in_time)
      fail(format("scatter-add job %u (%s): %u row read error entries for 0x%llx from port %u, but only %u of its "
                  "reads were answered with an error by cycle %llu, the end of %s (%u more were after it)",
                  seq, mk::status_name(records_[seq].code()), count, (unsigned long long)detail, port, in_time,
                  (unsigned long long)abort, cause, late));
  }
}

void Env::restart_stall_count(uint64_t cycle) {
  stall_base_known_ = true;
  stall_base_ = 0;
  stall_base_cycle_ = cycle;
  stall_bound_ = 0;
}

// A scatter-add job's ports wait only between the first read of its offsets and its completion
// address, and while it runs no other job does. A port that none of its indices reach never waits.
// A gather job in the window leaves the count unchecked until the counter is read again.
void Env::check_count_stalls() {
  bool scatter_phase = false;
  std::vector<std::pair<uint64_t, uint64_t>> spans[2];
  for (size_t k = checked_records_; k < records_.size(); k++) {
    const uint32_t seq = records_[k].seq;
    const uint32_t code = records_[k].code();
    const mk::JobPrediction& p = *chosen_.at(seq);
    if (!p.descriptor_read || code == mk::kStatusInvalid || p.descriptor.bags == 0) continue;
    if (!is_scatter(seq) || !p.scatter.active) {
      auto address = record_address_cycle_.find(seq);
      if (address == record_address_cycle_.end() || address->second >= stall_base_cycle_) stall_base_known_ = false;
      continue;
    }
    scatter_phase = true;
    const ScatterJob& job = scatter_jobs_.at(seq);
    uint32_t ports = 0;
    uint64_t applied = 0;
    for (const mk::ScatterRow& row : p.scatter.rows) {
      ports |= 1u << row.port;
      applied += row.occurrences;
    }
    // an out-of-range index, or an index read past an abort, may reach either port
    if (p.rows > applied || mk::JobPrediction::is_abort_status(code)) ports = 3;
    const uint64_t start = std::max(job.start_cycle == UINT64_MAX ? 0 : job.start_cycle, stall_base_cycle_);
    const uint64_t end = job.end_cycle == UINT64_MAX ? h.cycle : job.end_cycle;
    if (end < start) continue;
    for (uint32_t port = 0; port < 2; port++)
      if (ports >> port & 1) spans[port].push_back({start, end});
  }
  for (auto& list : spans) {
    std::sort(list.begin(), list.end());
    uint64_t covered = 0;
    for (size_t i = 0; i < list.size(); i++) {
      const uint64_t start = std::max(list[i].first, i ? list[i - 1].second + 1 : 0);
      if (list[i].second >= start) covered += list[i].second - start + 1;
      if (i && list[i].second < list[i - 1].second) list[i].second = list[i - 1].second;
    }
    stall_bound_ += covered;
  }
  if (!scatter_phase) return;

  const bool idle = records_.size() == rung_ && !halted;
  const uint64_t stalls = read_counter(reg::kCountStalls);
  if (stall_base_known_ && idle && (stalls < stall_base_ || stalls - stall_base_ > stall_bound_))
    fail(format("COUNT_STALLS went from %llu to %llu, more than the %llu port cycles in which a scatter-add job had "
                "an index or gradient read for the port", (unsigned long long)stall_base_, (unsigned long long)stalls,
                (unsigned long long)stall_bound_));
  stall_base_known_ = idle;
  stall_base_ = stalls;
  stall_base_cycle_ = h.cycle;
  stall_bound_ = 0;
}

void Env::check_rows_written(const char* when) {
  const uint64_t counted = read_counter(reg::kCountRowsWritten);
  if (counted != rows_written())
    fail(format("%s: COUNT_ROWS_WRITTEN %llu, expected %llu rows whose last write response arrived", when,
                (unsigned long long)counted, (unsigned long long)rows_written()));
}

}  // namespace tb
