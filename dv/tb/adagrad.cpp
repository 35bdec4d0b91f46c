#include "adagrad.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace tb {

namespace {

constexpr uint64_t kPage = 4096;
constexpr uint64_t kBeat = 64;

// a row or vector splits into at most two parts at a 4 KB boundary
struct Part {
  uint64_t start = 0;
  uint64_t end = 0;

  uint64_t first_line() const { return start & ~(kBeat - 1); }
  uint64_t line_end() const { return (end + kBeat - 1) & ~(kBeat - 1); }
};

std::vector<Part> parts_of(uint64_t address, uint64_t bytes) {
  const uint64_t page_end = (address / kPage + 1) * kPage;
  if (address + bytes <= page_end) return {{address, address + bytes}};
  return {{address, page_end}, {page_end, address + bytes}};
}

uint64_t align_up(uint64_t value, uint64_t align) { return (value + align - 1) / align * align; }

// the bytes of [start, end) that fall in one line, as a strobe mask
uint64_t line_mask(uint64_t line, uint64_t start, uint64_t end) {
  const uint64_t first = std::max(start, line * kBeat);
  const uint64_t last = std::min(end, (line + 1) * kBeat);
  if (first >= last) return 0;
  const uint64_t width = last - first;
  const uint64_t bits = width >= 64 ? ~0ull : ((1ull << width) - 1);
  return bits << (first - line * kBeat);
}

const uint32_t kMomentumSpecials[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0x7FC00000u, 0x7F800001u,
                                      0x00000001u, 0x007FFFFFu, 0xBF800000u, 0x7F7FFFFFu};

}  // namespace

Adagrad::Adagrad(Env& env) : env_(env), h_(env.h) {
  for (int port = 0; port < 2; port++) {
    read_hooks_[port] = h_.row[port].on_accept;
    h_.row[port].on_accept = [this, port](const ReadBurst& burst, uint64_t cycle) {
      if (read_hooks_[port]) read_hooks_[port](burst, cycle);
      on_read(port, burst);
    };

    // a write burst belongs to the Adagrad job running at its address handshake, or else to the environment
    RowWriteSubordinate& write = h_.row_write[port];
    address_hooks_[port] = write.on_address;
    beat_hooks_[port] = write.on_beat;
    data_hooks_[port] = write.on_data;
    response_hooks_[port] = write.on_response;
    write.on_address = [this, port](RowWriteBurst& burst, uint64_t cycle) {
      Job* job = active();
      if (!job) {
        if (address_hooks_[port]) address_hooks_[port](burst, cycle);
        return;
      }
      traffic[port].write_bursts++;
      Burst mine;
      mine.seq = job->seq;
      bursts_[{port, burst.id, burst.address, burst.accept_cycle}] = mine;
    };
    write.on_beat = [this, port](RowWriteBurst& burst, uint32_t beat) {
      if (!owns_write(port, burst) && beat_hooks_[port]) beat_hooks_[port](burst, beat);
    };
    write.on_data = [this, port](RowWriteBurst& burst) {
      if (owns_write(port, burst))
        on_data(port, burst);
      else if (data_hooks_[port])
        data_hooks_[port](burst);
    };
    write.on_response = [this, port](const RowWriteBurst& burst, uint64_t cycle) {
      if (owns_write(port, burst))
        on_response(port, burst);
      else if (response_hooks_[port])
        response_hooks_[port](burst, cycle);
    };
  }
  array_hook_ = h_.control_read.on_request;
  h_.control_read.on_request = [this](const ReadBurst& burst, uint64_t cycle) {
    if (array_hook_) array_hook_(burst, cycle);
    if (burst.id != 0) on_array_read(burst);
  };
  completion_hook_ = h_.control_write.on_address;
  h_.control_write.on_address = [this](const AddressChannel& aw, uint64_t cycle) {
    if (completion_hook_) completion_hook_(aw, cycle);
    if (aw.id == 0) on_completion_address();
  };
}

Adagrad::~Adagrad() {
  for (int port = 0; port < 2; port++) {
    h_.row[port].on_accept = read_hooks_[port];
    RowWriteSubordinate& write = h_.row_write[port];
    write.on_address = address_hooks_[port];
    write.on_beat = beat_hooks_[port];
    write.on_data = data_hooks_[port];
    write.on_response = response_hooks_[port];
  }
  h_.control_read.on_request = array_hook_;
  h_.control_write.on_address = completion_hook_;
}

uint32_t Adagrad::momentum_bits(Values values) {
  if (values == Values::kSpecials && h_.rng.chance(15))
    return kMomentumSpecials[h_.rng.range(0, sizeof kMomentumSpecials / sizeof kMomentumSpecials[0] - 1)];
  return static_cast<uint32_t>((h_.rng.range(112, 132) << 23) | h_.rng.range(0, 0x7FFFFF));
}

void Adagrad::set_momentum(const Table& table, uint64_t row, uint32_t bits) {
  h_.memory.write32(table.descriptor.momentum_base() + 4 * row, bits);
}

void Adagrad::add_momentum(Table& table, Values values, uint64_t base_offset) {
  const uint64_t base = env_.allocate(4 * table.rows() + 64 + base_offset, 64) + base_offset;
  table.descriptor.set_momentum_base(base);
  if (values != Values::kHashed)
    for (uint64_t row = 0; row < table.rows(); row++) set_momentum(table, row, momentum_bits(values));
  env_.write_table(table.index, table.descriptor);
}

AdagradSpec Adagrad::spec_for(const Table& table, const std::vector<uint64_t>& indices, uint32_t bags) {
  AdagradSpec spec;
  spec.table = &table;
  spec.indices = indices;
  spec.bags = bags ? bags : static_cast<uint32_t>(std::max<size_t>(1, indices.size()));
  for (size_t p = 0; p < indices.size(); p++) spec.bag_numbers.push_back(p % spec.bags);
  return spec;
}

mk::JobDescriptor Adagrad::build(const AdagradSpec& spec) {
  const Table& table = *spec.table;
  const uint32_t index_bytes = spec.index64 ? 8 : 4;
  const uint64_t positions = spec.indices.size();
  Rng& rng = h_.rng;

  mk::JobDescriptor d;
  d.control = mk::JobDescriptor::make_control(table.index, spec.pooling, spec.gradient_format, spec.index64,
                                              spec.abort_rule, spec.irq) |
              mk::kControlAdagrad | spec.control_extra;
  d.bags = spec.bags;
  d.positions = static_cast<uint32_t>(positions);
  d.lr = spec.lr;
  d.eps = spec.eps;
  d.tag = spec.tag ? spec.tag : static_cast<uint32_t>(rng.next() | 1);

  // indices, bag numbers and weights
  d.index_base = env_.allocate(positions * index_bytes + 64, 64) + index_bytes * rng.range(0, 3);
  d.offset_base = env_.allocate(positions * index_bytes + 64, 64) + index_bytes * rng.range(0, 3);
  const bool weighted = spec.pooling == mk::kWeightedSum;
  d.weight_base = weighted ? env_.allocate(positions * 4 + 64, 64) + 4 * rng.range(0, 3) : env_.allocate(64, 64);
  for (uint64_t p = 0; p < positions; p++) {
    const uint64_t bag = p < spec.bag_numbers.size() ? spec.bag_numbers[p] : 0;
    if (spec.index64) {
      h_.memory.write64(d.index_base + 8 * p, spec.indices[p]);
      h_.memory.write64(d.offset_base + 8 * p, bag);
    } else {
      h_.memory.write32(d.index_base + 4 * p, static_cast<uint32_t>(spec.indices[p]));
      h_.memory.write32(d.offset_base + 4 * p, static_cast<uint32_t>(bag));
    }
    if (weighted)
      h_.memory.write32(d.weight_base + 4 * p,
                        p < spec.weights.size() ? spec.weights[p] : env_.weight_bits(spec.weight_values));
  }

  // gradient vectors
  const uint32_t element_bytes = mk::output_element_bytes(spec.gradient_format);
  const uint32_t vector_bytes = table.dim() * element_bytes;
  d.output_stride = static_cast<uint32_t>(align_up(vector_bytes, 4)) + spec.stride_extra;
  d.output_base = env_.allocate(uint64_t(spec.bags) * d.output_stride + 64, 64) + 4 * rng.range(0, 7);
  for (uint32_t b = 0; b < spec.bags; b++)
    for (uint32_t e = 0; e < table.dim(); e++) {
      const uint64_t address = d.gradient_address(b) + uint64_t(e) * element_bytes;
      const uint32_t bits = env_.value_bits(spec.gradient_format, spec.gradient_values);
      if (spec.gradient_format == mk::kOutFp32) {
        h_.memory.write32(address, bits);
      } else {
        const uint8_t half[2] = {static_cast<uint8_t>(bits), static_cast<uint8_t>(bits >> 8)};
        h_.memory.write(address, half, 2);
      }
    }
  return d;
}

uint32_t Adagrad::post(const mk::JobDescriptor& descriptor) {
  const uint32_t seq = env_.post(descriptor);
  const mk::JobPrediction& p = env_.prediction(seq);
  env_.model.apply(p);

  Job& job = jobs_[seq];
  job.seq = seq;
  const uint64_t array_bytes = uint64_t(descriptor.positions) * descriptor.index_bytes();
  job.arrays = {{descriptor.index_base, array_bytes}, {descriptor.offset_base, array_bytes}};
  if (descriptor.pooling() == mk::kWeightedSum)
    job.arrays.push_back({descriptor.weight_base, 4ull * descriptor.positions});
  const mk::AdagradPrediction& a = p.adagrad;
  job.rows.resize(a.rows.size());
  for (size_t i = 0; i < a.rows.size(); i++) {
    for (const Part& part : parts_of(a.rows[i].address, a.row_bytes)) job.row_parts[part.first_line()].push_back(i);
    job.momentum_lines[a.rows[i].momentum_address & ~(kBeat - 1)].push_back(i);
  }
  std::set<std::pair<uint64_t, uint32_t>> vectors;
  for (size_t i = 0; i < a.gradients.size(); i++) {
    if (!vectors.insert({a.gradients[i].address, a.gradients[i].port}).second) continue;
    for (const Part& part : parts_of(a.gradients[i].address, a.gradient_bytes))
      job.gradient_parts[part.first_line()].push_back(i);
  }
  if (h_.verbose) {
    printf("[%llu] post Adagrad job %u: %u positions, %zu runs over %zu rows, %u bags, expect %s\n",
           (unsigned long long)h_.cycle, seq, descriptor.positions, a.runs.size(), a.rows.size(), descriptor.bags,
           mk::status_name(*p.statuses.begin()));
    for (const mk::AdagradRun& run : a.runs)
      printf(
          "  run of row %llu on port %u, positions %llu..%llu, %u of %u contributing, read errors %d %d, "
          "s 0x%08x m' 0x%08x k 0x%08x, write errors %d %d\n",
          (unsigned long long)run.index, run.port, (unsigned long long)run.first_position,
          (unsigned long long)run.last_position, run.contributing, run.positions, run.row_read_error,
          run.momentum_read_error, run.sum_of_squares, run.momentum, run.step, run.row_write_error,
          run.momentum_write_error);
  }
  return seq;
}

uint32_t Adagrad::submit(const AdagradSpec& spec) {
  const uint32_t seq = post(build(spec));
  env_.ring();
  return seq;
}

// An Adagrad job runs alone, so the row traffic from its first array read to the next job's first
// array read or its own completion address is its own.
Adagrad::Job* Adagrad::active() {
  if (current_ < 0) return nullptr;
  auto it = jobs_.find(static_cast<uint32_t>(current_));
  if (it == jobs_.end() || it->second.checked || !env_.prediction(it->first).adagrad.active) return nullptr;
  return &it->second;
}

void Adagrad::on_array_read(const ReadBurst& burst) {
  const uint64_t end = burst.address + 32ull * burst.beats;
  current_ = -1;
  for (const auto& [seq, job] : jobs_)
    for (const auto& [base, size] : job.arrays)
      if (size && burst.address < ((base + size + 31) & ~31ull) && (base & ~31ull) < end) current_ = seq;
}

bool Adagrad::owns_write(int port, const RowWriteBurst& burst) {
  return bursts_.count({port, burst.id, burst.address, burst.accept_cycle}) != 0;
}

void Adagrad::on_read(int port, const ReadBurst& burst) {
  Job* job = active();
  if (!job) return;
  const mk::AdagradPrediction& a = env_.prediction(job->seq).adagrad;
  const uint64_t end = burst.address + kBeat * burst.beats;
  const std::pair<uint64_t, uint64_t> previous = previous_read_[port];
  previous_read_[port] = {burst.address, end};
  AdagradTraffic& t = traffic[port];
  t.read_beats += burst.beats;
  for (uint64_t line = burst.address / kBeat; line < end / kBeat; line++)
    if (h_.pending_writes.mask(line)) {
      t.shared_beat_reads++;
      break;
    }

  // a momentum word of a row of this port, whose own 4 bytes are under no write
  auto momenta = job->momentum_lines.find(burst.address);
  if (burst.beats == 1 && momenta != job->momentum_lines.end()) {
    bool mine = false;
    bool clean = false;
    for (size_t i : momenta->second) {
      const mk::AdagradRow& row = a.rows[i];
      if (row.port != static_cast<uint32_t>(port)) continue;
      mine = true;
      const uint64_t line = burst.address / kBeat;
      const uint64_t own = line_mask(line, row.momentum_address, row.momentum_address + 4);
      clean |= (h_.pending_writes.mask(line) & own) == 0;
    }
    if (mine) {
      if (!clean)
        fail(
            format("row manager %d read the momentum beat at 0x%llx while the momentum of each of its rows there "
                   "was under an outstanding write",
                   port, (unsigned long long)burst.address));
      t.momentum_reads++;
      job->reads[0][port]++;
      return;
    }
  }

  // a gradient vector of a position on this port
  // The second half of a vector split at 4 KB can have the shape of a read of the next vector, so
  // it is told apart by the first half, which the port issues just before it.
  auto gradients = job->gradient_parts.find(burst.address);
  if (gradients != job->gradient_parts.end()) {
    bool matched = false;
    bool first = false;
    bool second = false;
    for (size_t i : gradients->second) {
      const mk::AdagradGradient& g = a.gradients[i];
      if (g.port != static_cast<uint32_t>(port)) continue;
      const std::vector<Part> parts = parts_of(g.address, a.gradient_bytes);
      for (size_t k = 0; k < parts.size(); k++) {
        if (parts[k].first_line() != burst.address || parts[k].line_end() != end) continue;
        matched = true;
        if (k == 0) first = true;
        else if (previous == std::make_pair(parts[k - 1].first_line(), parts[k - 1].line_end())) second = true;
      }
    }
    if (first && !second) {
      t.gradient_reads++;
      job->reads[2][port]++;
    }
    if (matched) return;
  }

  // a row of this port, whose own bytes are under no write
  auto rows = job->row_parts.find(burst.address);
  if (rows != job->row_parts.end()) {
    bool mine = false;
    bool clean = false;
    bool first = false;
    for (size_t i : rows->second) {
      const mk::AdagradRow& row = a.rows[i];
      if (row.port != static_cast<uint32_t>(port)) continue;
      const std::vector<Part> parts = parts_of(row.address, a.row_bytes);
      for (size_t k = 0; k < parts.size(); k++) {
        if (parts[k].first_line() != burst.address || parts[k].line_end() != end) continue;
        mine = true;
        first |= k == 0;
        bool under_write = false;
        for (uint64_t line = burst.address / kBeat; line < end / kBeat; line++)
          under_write |= (h_.pending_writes.mask(line) & line_mask(line, parts[k].start, parts[k].end)) != 0;
        clean |= !under_write;
      }
    }
    if (mine) {
      if (!clean)
        fail(format("row manager %d read the row at 0x%llx while its own bytes were under an outstanding write", port,
                    (unsigned long long)burst.address));
      if (first) {
        t.row_reads++;
        job->reads[1][port]++;
      }
      return;
    }
  }

  // a later job may read once this one has every read it needs, or once it may be aborted
  uint64_t runs[2] = {0, 0};
  uint64_t vectors[2] = {0, 0};
  for (const mk::AdagradRun& run : a.runs) runs[run.port]++;
  for (const mk::AdagradGradient& g : a.gradients) vectors[g.port]++;
  bool complete = true;
  bool started = false;
  for (int p = 0; p < 2; p++) {
    complete &= job->reads[0][p] >= runs[p] && job->reads[1][p] >= runs[p] && job->reads[2][p] >= vectors[p];
    started |= job->reads[0][p] || job->reads[1][p] || job->reads[2][p];
  }

  // a job that never started, as the block sees it, leaves the record check to report it
  if (!started) return;
  bool may_abort = job->abort_cycle != UINT64_MAX;
  for (uint32_t status : env_.prediction(job->seq).statuses) may_abort |= mk::JobPrediction::is_abort_status(status);
  if (!complete && !may_abort)
    fail(
        format("row manager %d read %u beats at 0x%llx, neither a momentum, a row nor a gradient vector of Adagrad "
               "job %u on this port",
               port, burst.beats, (unsigned long long)burst.address, job->seq));
}

void Adagrad::on_data(int port, RowWriteBurst& burst) {
  Burst& mine = bursts_.at({port, burst.id, burst.address, burst.accept_cycle});
  Job& job = jobs_.at(mine.seq);
  const mk::AdagradPrediction& a = env_.prediction(job.seq).adagrad;

  // strobes cover one contiguous run of bytes
  uint64_t first = UINT64_MAX;
  uint64_t last = 0;
  uint64_t strobed = 0;
  for (uint32_t beat = 0; beat < burst.beats; beat++)
    for (uint32_t lane = 0; lane < 64; lane++)
      if (burst.strobes[beat] >> lane & 1) {
        const uint64_t address = burst.address + kBeat * beat + lane;
        first = std::min(first, address);
        last = std::max(last, address);
        strobed++;
      }
  if (!strobed || last - first + 1 != strobed)
    fail(format("row manager %d: burst at 0x%llx of %u beats strobes %llu bytes that are not one run", port,
                (unsigned long long)burst.address, burst.beats, (unsigned long long)strobed));
  auto data_at = [&](uint64_t address) { return &burst.data[address - burst.address]; };

  // a momentum word, or one part of a row, in exactly the beats that hold it
  const mk::AdagradRow* row = a.row_of_momentum(first);
  std::vector<Part> parts;
  size_t part = 0;
  if (row && row->momentum_address == first && strobed == 4) {
    mine.kind = WriteKind::kMomentum;
    if (burst.beats != 1)
      fail(format("row manager %d: momentum of row %llu written in a burst of %u beats", port,
                  (unsigned long long)row->index, burst.beats));
  } else {
    row = a.row_at(first);
    if (!row)
      fail(format("row manager %d wrote byte 0x%llx, outside every row and momentum of Adagrad job %u", port,
                  (unsigned long long)first, job.seq));
    parts = parts_of(row->address, a.row_bytes);
    while (part < parts.size() && parts[part].start != first) part++;
    if (part == parts.size() || parts[part].end != last + 1 || parts[part].first_line() != burst.address ||
        parts[part].line_end() != burst.address + kBeat * burst.beats)
      fail(format(
          "row manager %d: burst at 0x%llx len %u strobes 0x%llx..0x%llx, not a whole part of row %llu at "
          "0x%llx (%u bytes)",
          port, (unsigned long long)burst.address, burst.beats - 1, (unsigned long long)first, (unsigned long long)last,
          (unsigned long long)row->index, (unsigned long long)row->address, a.row_bytes));
    mine.kind = part == 0 ? WriteKind::kRowFirst : WriteKind::kRowSecond;
  }
  mine.row = static_cast<size_t>(row - a.rows.data());
  if (row->port != static_cast<uint32_t>(port))
    fail(format("row %llu written on row manager %d, its port is %u", (unsigned long long)row->index, port, row->port));

  // row, second part and momentum, run after run
  RowState& state = job.rows[mine.row];
  const size_t steps = row->values.size() - 1;
  switch (mine.kind) {
    case WriteKind::kRowFirst:
      if (state.written != 0)
        fail(format("row %llu: a row write started before the momentum of the last one",
                    (unsigned long long)row->index));
      if (state.runs_started >= steps)
        fail(format("row %llu written %u times, but only %zu of its runs write", (unsigned long long)row->index,
                    state.runs_started + 1, steps));
      state.runs_started++;
      state.parts = parts.size();
      state.written = parts.size() == 1 ? 2 : 1;
      state.first_valid_cycle = burst.valid_cycle;
      job.first_bursts.push_back({mine.row, burst.valid_cycle});
      check_first_burst(job, mine.row, burst.valid_cycle);
      if (job.abort_cycle != UINT64_MAX && burst.accept_cycle > job.abort_cycle) traffic[port].bursts_over_abort++;
      traffic[port].row_writes++;
      break;
    case WriteKind::kRowSecond:
      if (state.written != 1)
        fail(format("row %llu: second burst with no first burst before it", (unsigned long long)row->index));
      state.written = 2;
      break;
    case WriteKind::kMomentum:
      if (state.written != 2) fail(format("row %llu: momentum written before its row", (unsigned long long)row->index));
      state.written = 0;
      state.momentum_issued = true;
      traffic[port].momentum_writes++;
      break;
  }

  // the data of the next prefix, unless a write of the row has failed and memory no longer holds what it read
  if (!state.failed_write) {
    const size_t k = state.runs_started;
    if (mine.kind == WriteKind::kMomentum) {
      uint32_t seen = 0;
      std::memcpy(&seen, data_at(first), 4);
      if (seen != row->momenta[k])
        fail(format("row %llu: momentum after run %zu written as 0x%08x, expected 0x%08x",
                    (unsigned long long)row->index, k, seen, row->momenta[k]));
    } else {
      const uint8_t* expected = row->values[k].data() + (first - row->address);
      if (std::memcmp(data_at(first), expected, last + 1 - first) != 0) {
        size_t at = 0;
        while (data_at(first)[at] == expected[at]) at++;
        fail(format("row %llu: row after run %zu written with byte %llu as 0x%02x, expected 0x%02x",
                    (unsigned long long)row->index, k, (unsigned long long)(first - row->address + at),
                    data_at(first)[at], expected[at]));
      }
    }
  }
  state.outstanding++;
  size_t writing = 0;
  for (size_t i = 0; i < job.rows.size(); i++)
    writing += job.rows[i].outstanding > 0 && a.rows[i].port == uint32_t(port);
  traffic[port].most_runs_writing = std::max(traffic[port].most_runs_writing, writing);
  if (writing > 64) fail(format("row manager %d has %zu rows with writes outstanding", port, writing));
}

void Adagrad::on_response(int port, const RowWriteBurst& burst) {
  auto it = bursts_.find({port, burst.id, burst.address, burst.accept_cycle});
  const Burst mine = it->second;
  bursts_.erase(it);
  Job& job = jobs_.at(mine.seq);
  RowState& state = job.rows[mine.row];
  if (burst.response) state.failed_write = true;
  if (state.outstanding == 0) fail(format("row manager %d: write response for a burst never counted", port));
  state.outstanding--;
  if (state.outstanding == 0 && state.momentum_issued) {
    state.momentum_issued = false;
    state.runs_done++;
    traffic[port].runs_written++;
    env_.scatter_traffic[port].rows_written++;
  }
}

void Adagrad::on_completion_address() {
  const uint32_t seq = static_cast<uint32_t>(completions_++);
  if (current_ == static_cast<int64_t>(seq)) current_ = -1;
  auto it = jobs_.find(seq);
  if (it == jobs_.end() || !env_.prediction(seq).adagrad.active) return;
  const size_t writes = h_.row_write[0].outstanding() + h_.row_write[1].outstanding();
  const size_t reads = h_.row[0].outstanding() + h_.row[1].outstanding();
  size_t half = 0;
  for (const RowState& state : it->second.rows) half += state.written != 0 || state.outstanding != 0;
  if (writes || reads || half)
    fail(
        format("completion of Adagrad job %u issued with %zu row writes and %zu row reads outstanding and %zu rows "
               "without their momentum write or responses",
               seq, writes, reads, half));
}

void Adagrad::check_first_burst(const Job& job, size_t row, uint64_t valid_cycle) {
  if (job.abort_cycle == UINT64_MAX || valid_cycle <= job.abort_cycle) return;
  fail(
      format("row %llu of Adagrad job %u: first write burst presented in cycle %llu, after the abort taken in cycle "
             "%llu",
             (unsigned long long)env_.prediction(job.seq).adagrad.rows[row].index, job.seq,
             (unsigned long long)valid_cycle, (unsigned long long)job.abort_cycle));
}

void Adagrad::note_abort(uint32_t seq, uint64_t cycle) {
  auto it = jobs_.find(seq);
  if (it == jobs_.end()) return;
  it->second.abort_cycle = cycle;
  for (const auto& [row, valid_cycle] : it->second.first_bursts) check_first_burst(it->second, row, valid_cycle);
}

void Adagrad::reset() {
  jobs_.clear();
  bursts_.clear();
  completions_ = 0;
  current_ = -1;
  previous_read_[0] = previous_read_[1] = {};
}

void Adagrad::check(const char* name) {
  for (auto& [seq, job] : jobs_) {
    if (job.checked || seq >= env_.record_count()) continue;

    // rows that a later job of this phase changed again are checked through that job
    std::set<uint64_t> skip;
    for (uint32_t later = seq + 1; later < env_.record_count(); later++) {
      const mk::JobPrediction& p = env_.prediction(later);
      for (const mk::AdagradRow& row : p.adagrad.rows)
        if (row.values.size() > 1) skip.insert(row.address);
      if (env_.is_scatter(later))
        for (const mk::ScatterRow& row : p.scatter.rows)
          if (!row.updates.empty() || row.write_error) skip.insert(row.address);
    }
    check_job(job, env_.record(seq).code(), skip, name);
  }
}

void Adagrad::check_job(uint32_t seq, uint32_t status, const char* name) { check_job(jobs_.at(seq), status, {}, name); }

void Adagrad::check_job(Job& job, uint32_t status, const std::set<uint64_t>& skip, const char* name) {
  job.checked = true;
  const mk::JobPrediction& p = env_.prediction(job.seq);
  const mk::AdagradPrediction& a = p.adagrad;
  if (!a.active || status == mk::kStatusInvalid) return;
  const std::string problem = p.check_adagrad(h_.memory, status, skip);
  if (!problem.empty())
    fail(format("%s: Adagrad job %u (%s): %s", name, job.seq, mk::status_name(status), problem.c_str()));
  for (size_t i = 0; i < a.rows.size(); i++)
    if (job.rows[i].runs_done != job.rows[i].runs_started)
      fail(format("%s: Adagrad job %u: row %llu has a row write without its momentum write", name, job.seq,
                  (unsigned long long)a.rows[i].index));
  if (mk::JobPrediction::is_abort_status(status) || a.any_prefix) return;

  // every run reads its momentum and row once, every contributing position its gradient, and every
  // run with a step writes both
  uint64_t runs[2] = {0, 0};
  uint64_t writing[2] = {0, 0};
  uint64_t vectors[2] = {0, 0};
  uint64_t written[2] = {0, 0};
  for (const mk::AdagradRun& run : a.runs) {
    runs[run.port]++;
    writing[run.port] += run.writes;
  }
  for (const mk::AdagradGradient& g : a.gradients) vectors[g.port]++;
  for (size_t i = 0; i < a.rows.size(); i++) written[a.rows[i].port] += job.rows[i].runs_done;
  for (int port = 0; port < 2; port++) {
    if (job.reads[0][port] != runs[port] || job.reads[1][port] != runs[port] || job.reads[2][port] != vectors[port])
      fail(
          format("%s: Adagrad job %u port %d: %llu momentum, %llu row and %llu gradient reads, expected %llu, %llu "
                 "and %llu",
                 name, job.seq, port, (unsigned long long)job.reads[0][port], (unsigned long long)job.reads[1][port],
                 (unsigned long long)job.reads[2][port], (unsigned long long)runs[port], (unsigned long long)runs[port],
                 (unsigned long long)vectors[port]));
    if (written[port] != writing[port])
      fail(format("%s: Adagrad job %u port %d: %llu runs written, expected %llu", name, job.seq, port,
                  (unsigned long long)written[port], (unsigned long long)writing[port]));
  }
}

void Adagrad::report(const char* name) const {
  for (int port = 0; port < 2; port++) {
    const AdagradTraffic& t = traffic[port];
    printf(
        "%s: port %d momentum reads %llu row reads %llu gradient reads %llu, runs written %llu (%llu row and %llu "
        "momentum writes, %llu bursts), most rows writing %zu, reads of a beat under another write %llu, first "
        "bursts accepted after the abort %llu\n",
        name, port, (unsigned long long)t.momentum_reads, (unsigned long long)t.row_reads,
        (unsigned long long)t.gradient_reads, (unsigned long long)t.runs_written, (unsigned long long)t.row_writes,
        (unsigned long long)t.momentum_writes, (unsigned long long)t.write_bursts, t.most_runs_writing,
        (unsigned long long)t.shared_beat_reads, (unsigned long long)t.bursts_over_abort);
  }
}

}  // namespace tb
