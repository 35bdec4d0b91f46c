#include "axi.h"

#include <algorithm>
#include <cstdarg>
#include <cstring>

namespace tb {

namespace {

constexpr uint32_t kBurstIncr = 1;
constexpr uint32_t kCacheModifiableBufferable = 3;
constexpr uint64_t kBoundary = 4096;

uint32_t response_for(const std::vector<mk::ErrorRange>& errors, bool write, uint64_t address, uint64_t length) {
  for (const mk::ErrorRange& range : errors)
    if ((write ? range.on_write : range.on_read) && range.overlaps(address, length)) return range.response;
  return 0;
}

}  // namespace

void fail(const std::string& message) { throw TestFailure{message}; }

bool PendingWrites::add(uint64_t line, uint64_t mask) {
  uint64_t& bytes = lines_[line];
  const bool clear = (bytes & mask) == 0;
  bytes |= mask;
  return clear;
}

void PendingWrites::remove(uint64_t line, uint64_t mask) {
  auto it = lines_.find(line);
  if (it == lines_.end()) return;
  it->second &= ~mask;
  if (it->second == 0) lines_.erase(it);
}

uint64_t PendingWrites::mask(uint64_t line) const {
  auto it = lines_.find(line);
  return it == lines_.end() ? 0 : it->second;
}

void PendingWrites::poison(uint64_t address, uint8_t* data, size_t size) const {
  if (lines_.empty()) return;
  for (size_t i = 0; i < size; i++) {
    const uint64_t byte = address + i;
    if (mask(byte / 64) >> (byte % 64) & 1) data[i] = kPoison;
  }
}

std::string format(const char* pattern, ...) {
  char buffer[1024];
  va_list arguments;
  va_start(arguments, pattern);
  vsnprintf(buffer, sizeof buffer, pattern, arguments);
  va_end(arguments);
  return buffer;
}

ReadSubordinate::ReadSubordinate(std::string name, SparseMemory& memory, const std::vector<mk::ErrorRange>& errors,
                                 const ReadRules& rules, Rng& rng)
    : rdata(rules.beat_bytes), name_(std::move(name)), memory_(memory), errors_(errors), rules_(rules), rng_(rng) {}

void ReadSubordinate::reset() {
  for (auto& queue : queues_) queue.clear();
  outstanding_ = 0;
  current_id_ = -1;
  arready = false;
  rvalid = false;
  rlast = false;
  rid = 0;
  rresp = 0;
  last_ar_stalled_ = false;
  hold_run_ = 0;
  rready_holds_allowed = false;
  rvalid_new_ = false;
  error_beat_numbers.clear();
}

void ReadSubordinate::withdraw() {
  if (!rvalid_new_) return;
  rvalid = false;
  rvalid_new_ = false;
}

void ReadSubordinate::clear_statistics() {
  data_cycles = 0;
  first_request_cycle = UINT64_MAX;
  last_data_cycle = 0;
  beats_returned = 0;
  error_beats = 0;
  held_cycles = 0;
  longest_hold = 0;
  bursts_accepted = 0;
  max_outstanding = 0;
}

size_t ReadSubordinate::outstanding_in(uint64_t base, uint64_t size) const {
  size_t count = 0;
  for (const auto& queue : queues_)
    for (const ReadBurst& burst : queue)
      if (burst.address < base + size && base < burst.address + uint64_t(burst.beats) * rules_.beat_bytes) count++;
  return count;
}

void ReadSubordinate::check_request(const AddressChannel& ar) {
  const uint64_t bytes = uint64_t(ar.len + 1) * rules_.beat_bytes;
  if (ar.burst != kBurstIncr) fail(format("%s: arburst %u is not INCR", name_.c_str(), ar.burst));
  if (ar.size != rules_.required_size)
    fail(format("%s: arsize %u, expected %u", name_.c_str(), ar.size, rules_.required_size));
  if (ar.address % rules_.beat_bytes)
    fail(format("%s: araddr 0x%llx not aligned to %u bytes", name_.c_str(), (unsigned long long)ar.address,
                rules_.beat_bytes));
  if (ar.len + 1 > rules_.max_beats)
    fail(format("%s: arlen %u above %u beats", name_.c_str(), ar.len, rules_.max_beats));
  if ((ar.address % kBoundary) + bytes > kBoundary)
    fail(format("%s: burst at 0x%llx len %u crosses 4 KB", name_.c_str(), (unsigned long long)ar.address, ar.len));
  if (ar.cache != kCacheModifiableBufferable) fail(format("%s: arcache %u", name_.c_str(), ar.cache));
  if (ar.prot != 0) fail(format("%s: arprot %u", name_.c_str(), ar.prot));
  if (outstanding_ + 1 > rules_.max_outstanding) fail(format("%s: more than %u bursts outstanding", name_.c_str(),
                                                             rules_.max_outstanding));
  if (queues_[ar.id].size() + 1 > rules_.max_per_id)
    fail(format("%s: more than %u bursts outstanding on ID %u", name_.c_str(), rules_.max_per_id, ar.id));
}

void ReadSubordinate::clock(const AddressChannel& ar, bool rready, uint64_t cycle) {
  if (last_ar_stalled_ && (!ar.valid || !ar.same_payload(last_ar_)))
    fail(format("%s: arvalid dropped or payload changed before arready", name_.c_str()));

  const bool ar_fire = ar.valid && arready;
  const bool r_fire = rvalid && rready;
  last_ar_stalled_ = ar.valid && !arready;
  last_ar_ = ar;

  // only the row managers have a stated rready rule
  const bool r_held = rvalid && !rready;
  hold_run_ = r_held ? hold_run_ + 1 : 0;
  if (r_held) held_cycles++;
  longest_hold = std::max(longest_hold, hold_run_);
  if (r_held && rules_.beat_bytes == 64) {
    if (!rready_holds_allowed)
      fail(format("%s: rready low with rvalid high, with CACHE_ENABLE never set since reset", name_.c_str()));
    if (hold_run_ > hold_limit)
      fail(format("%s: rready low with rvalid high for more than %llu cycles in a row", name_.c_str(),
                  (unsigned long long)hold_limit));
  }

  if (ar_fire) {
    check_request(ar);
    ReadBurst burst;
    burst.id = ar.id;
    burst.address = ar.address;
    burst.beats = ar.len + 1;
    burst.accept_cycle = cycle;
    burst.ready_cycle = cycle + 1 + rng_.range(knobs.latency_min, knobs.latency_max);
    uint32_t delay = 0;
    for (const DelayRange& range : delays)
      if (burst.address < range.base + range.size && range.base < burst.address + uint64_t(burst.beats) * rules_.beat_bytes)
        delay = std::max(delay, range.cycles);
    burst.ready_cycle += delay;
    if (snapshot_at_request) {
      burst.data.resize(uint64_t(burst.beats) * rules_.beat_bytes);
      memory_.read(burst.address, burst.data.data(), burst.data.size());
    }
    queues_[ar.id].push_back(burst);
    outstanding_++;
    bursts_accepted++;
    if (outstanding_ > max_outstanding) max_outstanding = outstanding_;
    if (first_request_cycle == UINT64_MAX) first_request_cycle = cycle;
    if (on_accept) on_accept(burst, cycle);
    if (on_request) on_request(burst, cycle);
  }

  if (r_fire) {
    data_cycles++;
    beats_returned++;
    last_data_cycle = cycle;
    ReadBurst& burst = queues_[rid].front();
    if (rresp != 0) {
      error_beats++;
      error_beat_numbers.insert(burst.address / rules_.beat_bytes + burst.sent);
    }
    burst.sent++;
    if (burst.sent == burst.beats) {
      queues_[rid].pop_front();
      outstanding_--;
      current_id_ = -1;
    }
  }

  arready = rng_.chance(knobs.ready_percent) && !hold_address;
  rvalid_new_ = false;
  if (rvalid && !r_fire) return;
  rvalid = false;
  choose_beat(cycle + 1);
  rvalid_new_ = rvalid;
}

void ReadSubordinate::choose_beat(uint64_t cycle) {
  if (!rng_.chance(knobs.valid_percent) || hold_data) return;

  // stay on the current burst unless interleaving picks another ready one
  int id = -1;
  const bool current_ready = current_id_ >= 0 && !queues_[current_id_].empty() &&
                             queues_[current_id_].front().ready_cycle <= cycle;
  if (current_ready && !rng_.chance(knobs.interleave_percent)) {
    id = current_id_;
  } else {
    int candidates[16];
    int count = 0;
    for (int i = 0; i < 16; i++)
      if (!queues_[i].empty() && queues_[i].front().ready_cycle <= cycle) candidates[count++] = i;
    if (count == 0) return;
    id = candidates[rng_.range(0, count - 1)];
  }

  const ReadBurst& burst = queues_[id].front();
  const uint64_t address = burst.address + uint64_t(burst.sent) * rules_.beat_bytes;
  if (burst.data.empty()) memory_.read(address, rdata.data(), rules_.beat_bytes);
  else std::memcpy(rdata.data(), &burst.data[uint64_t(burst.sent) * rules_.beat_bytes], rules_.beat_bytes);
  if (pending_writes && burst.data.empty()) pending_writes->poison(address, rdata.data(), rules_.beat_bytes);
  rvalid = true;
  rid = id;
  rlast = burst.sent + 1 == burst.beats;
  rresp = response_for(errors_, false, address, rules_.beat_bytes);
  current_id_ = id;
}

WriteSubordinate::WriteSubordinate(std::string name, SparseMemory& memory, const std::vector<mk::ErrorRange>& errors,
                                   Rng& rng)
    : name_(std::move(name)), memory_(memory), errors_(errors), rng_(rng) {}

void WriteSubordinate::reset() {
  open_.clear();
  early_beats_.clear();
  for (auto& queue : responses_) queue.clear();
  responses_outstanding_ = 0;
  awready = false;
  wready = false;
  bvalid = false;
  last_aw_stalled_ = false;
  last_w_stalled_ = false;
  holding_b_ = false;
}

void WriteSubordinate::check_request(const AddressChannel& aw) {
  if (aw.burst != kBurstIncr) fail(format("%s: awburst %u is not INCR", name_.c_str(), aw.burst));
  if (aw.size != 5) fail(format("%s: awsize %u, expected 5", name_.c_str(), aw.size));
  if (aw.len + 1 > 16) fail(format("%s: awlen %u above 16 beats", name_.c_str(), aw.len));
  if (aw.address % 4) fail(format("%s: awaddr 0x%llx not 4-byte aligned", name_.c_str(),
                                  (unsigned long long)aw.address));
  const uint64_t end = (aw.address & ~31ull) + 32ull * (aw.len + 1);
  if ((aw.address / kBoundary) != ((end - 1) / kBoundary))
    fail(format("%s: burst at 0x%llx len %u crosses 4 KB", name_.c_str(), (unsigned long long)aw.address, aw.len));
  if (aw.cache != kCacheModifiableBufferable) fail(format("%s: awcache %u", name_.c_str(), aw.cache));
  if (aw.prot != 0) fail(format("%s: awprot %u", name_.c_str(), aw.prot));
  if (aw.id > 1) fail(format("%s: awid %u is neither 0 nor 1", name_.c_str(), aw.id));
}

void WriteSubordinate::attach(WriteBurst& burst, const WriteBeat& beat) {
  const uint32_t index = burst.received++;
  std::memcpy(&burst.data[32 * index], beat.data.data(), 32);
  burst.strobes[index] = beat.strobe;
  burst.last_flags[index] = beat.last;
  const bool should_be_last = burst.received == burst.beats;
  if (beat.last != should_be_last)
    fail(format("%s: wlast %d on beat %u of a %u-beat burst at 0x%llx", name_.c_str(), beat.last, index,
                burst.beats, (unsigned long long)burst.address));
  if (index == 0 && (burst.address & 31)) {
    const uint32_t below = (1u << (burst.address & 31)) - 1;
    if (beat.strobe & below)
      fail(format("%s: wstrb 0x%08x below the unaligned start 0x%llx", name_.c_str(), beat.strobe,
                  (unsigned long long)burst.address));
  }
}

void WriteSubordinate::finish(WriteBurst& burst, uint64_t cycle) {
  burst.response = 0;
  for (uint32_t beat = 0; beat < burst.beats; beat++) {
    const uint64_t lane_base = burst.beat_address(beat) & ~31ull;
    for (uint32_t lane = 0; lane < 32; lane++)
      if (burst.strobes[beat] >> lane & 1) {
        const uint32_t response = response_for(errors_, true, lane_base + lane, 1);
        if (response) burst.response = response;
      }
  }
  if (on_data) on_data(burst);
  if (burst.response == 0) {
    for (uint32_t beat = 0; beat < burst.beats; beat++) {
      const uint64_t lane_base = burst.beat_address(beat) & ~31ull;
      for (uint32_t lane = 0; lane < 32; lane++)
        if (burst.strobes[beat] >> lane & 1) memory_.write(lane_base + lane, &burst.data[32 * beat + lane], 1);
    }
  }
  burst.ready_cycle = cycle + 1 + rng_.range(knobs.latency_min, knobs.latency_max);
  responses_[burst.id].push_back(burst);
  responses_outstanding_++;
}

void WriteSubordinate::clock(const AddressChannel& aw, bool wvalid, const WriteBeat& w, bool bready,
                             uint64_t cycle) {
  if (last_aw_stalled_ && (!aw.valid || !aw.same_payload(last_aw_)))
    fail(format("%s: awvalid dropped or payload changed before awready", name_.c_str()));
  if (last_w_stalled_ && (!wvalid || w.strobe != last_w_.strobe || w.last != last_w_.last ||
                          std::memcmp(w.data.data(), last_w_.data.data(), 32) != 0))
    fail(format("%s: wvalid dropped or payload changed before wready", name_.c_str()));

  if (aw.valid && !last_aw_stalled_) aw_valid_since_ = cycle;
  const bool aw_fire = aw.valid && awready;
  const bool w_fire = wvalid && wready;
  const bool b_fire = bvalid && bready;
  last_aw_stalled_ = aw.valid && !awready;
  last_aw_ = aw;
  last_w_stalled_ = wvalid && !wready;
  last_w_ = w;

  if (aw_fire) {
    check_request(aw);
    if (on_address) on_address(aw, cycle);
    WriteBurst burst;
    burst.id = aw.id;
    burst.address = aw.address;
    burst.beats = aw.len + 1;
    burst.valid_cycle = aw_valid_since_;
    burst.accept_cycle = cycle;
    burst.data.assign(32 * burst.beats, 0);
    burst.strobes.assign(burst.beats, 0);
    burst.last_flags.assign(burst.beats, false);
    open_.push_back(burst);
    // write data may come ahead of its address
    while (!early_beats_.empty() && open_.back().received < open_.back().beats) {
      attach(open_.back(), early_beats_.front());
      early_beats_.pop_front();
    }
  }

  if (w_fire) {
    WriteBurst* target = nullptr;
    for (WriteBurst& burst : open_)
      if (burst.received < burst.beats) {
        target = &burst;
        break;
      }
    if (target && early_beats_.empty()) attach(*target, w);
    else early_beats_.push_back(w);
    if (early_beats_.size() > 64) fail(format("%s: more than 64 write beats ahead of their address", name_.c_str()));
  }

  while (!open_.empty() && open_.front().received == open_.front().beats) {
    finish(open_.front(), cycle);
    open_.pop_front();
  }

  if (b_fire) {
    WriteBurst& burst = responses_[bid].front();
    if (on_response) on_response(burst, cycle);
    responses_[bid].pop_front();
    responses_outstanding_--;
    holding_b_ = false;
  }

  awready = rng_.chance(knobs.ready_percent) && !hold_address;
  wready = rng_.chance(knobs.ready_percent);
  if (bvalid && !b_fire) return;
  bvalid = false;
  if (!rng_.chance(knobs.valid_percent)) return;
  int candidates[16];
  int count = 0;
  for (int i = 0; i < 16; i++)
    if (!responses_[i].empty() && responses_[i].front().ready_cycle <= cycle + 1) candidates[count++] = i;
  if (count == 0) return;
  const int id = candidates[rng_.range(0, count - 1)];
  bvalid = true;
  bid = id;
  bresp = responses_[id].front().response;
}

RowWriteSubordinate::RowWriteSubordinate(std::string name, SparseMemory& memory,
                                         const std::vector<mk::ErrorRange>& errors, PendingWrites& pending, Rng& rng)
    : name_(std::move(name)), memory_(memory), errors_(errors), pending_(pending), rng_(rng) {}

void RowWriteSubordinate::reset() {
  open_.clear();
  for (auto& queue : responses_) queue.clear();
  responses_outstanding_ = 0;
  awready = false;
  wready = false;
  bvalid = false;
  bid = 0;
  bresp = 0;
  last_aw_stalled_ = false;
  last_w_stalled_ = false;
}

void RowWriteSubordinate::clear_statistics() {
  beats_accepted = 0;
  bursts_accepted = 0;
  first_request_cycle = UINT64_MAX;
  last_data_cycle = 0;
  max_outstanding = 0;
  slverr_responses = 0;
  decerr_responses = 0;
}

size_t RowWriteSubordinate::outstanding_in(uint64_t base, uint64_t size) const {
  size_t count = 0;
  auto inside = [&](const RowWriteBurst& burst) {
    return burst.address < base + size && base < burst.address + 64ull * burst.beats;
  };
  for (const RowWriteBurst& burst : open_) count += inside(burst);
  for (const auto& queue : responses_)
    for (const RowWriteBurst& burst : queue) count += inside(burst);
  return count;
}

void RowWriteSubordinate::check_request(const AddressChannel& aw) {
  if (aw.burst != kBurstIncr) fail(format("%s: awburst %u is not INCR", name_.c_str(), aw.burst));
  if (aw.size != 6) fail(format("%s: awsize %u, expected 6", name_.c_str(), aw.size));
  if (aw.address % 64)
    fail(format("%s: awaddr 0x%llx not aligned to 64 bytes", name_.c_str(), (unsigned long long)aw.address));
  if (aw.len + 1 > 64) fail(format("%s: awlen %u above 64 beats", name_.c_str(), aw.len));
  if ((aw.address % kBoundary) + 64ull * (aw.len + 1) > kBoundary)
    fail(format("%s: burst at 0x%llx len %u crosses 4 KB", name_.c_str(), (unsigned long long)aw.address, aw.len));
  if (aw.cache != kCacheModifiableBufferable) fail(format("%s: awcache %u", name_.c_str(), aw.cache));
  if (aw.prot != 0) fail(format("%s: awprot %u", name_.c_str(), aw.prot));
  if (aw.id > 15) fail(format("%s: awid %u", name_.c_str(), aw.id));
}

void RowWriteSubordinate::attach(RowWriteBurst& burst, const RowWriteBeat& beat) {
  const uint32_t index = burst.received++;
  std::memcpy(&burst.data[64ull * index], beat.data.data(), 64);
  burst.strobes[index] = beat.strobe;
  const bool should_be_last = burst.received == burst.beats;
  if (beat.last != should_be_last)
    fail(format("%s: wlast %d on beat %u of a %u-beat burst at 0x%llx", name_.c_str(), beat.last, index, burst.beats,
                (unsigned long long)burst.address));
  const uint64_t line = burst.address / 64 + index;
  if (!pending_.add(line, beat.strobe))
    fail(format("%s: write beat at 0x%llx strobes 0x%016llx, bytes already under an outstanding write (0x%016llx)",
                name_.c_str(), (unsigned long long)(line * 64), (unsigned long long)beat.strobe,
                (unsigned long long)(pending_.mask(line) & beat.strobe)));
  if (on_beat) on_beat(burst, index);
}

void RowWriteSubordinate::finish(RowWriteBurst& burst, uint64_t cycle) {
  burst.response = 0;
  for (uint32_t beat = 0; beat < burst.beats; beat++) {
    const uint64_t line_base = burst.address + 64ull * beat;
    for (uint32_t lane = 0; lane < 64; lane++)
      if (burst.strobes[beat] >> lane & 1) {
        const uint32_t response = response_for(errors_, true, line_base + lane, 1);
        if (response) burst.response = response;
      }
  }
  if (on_data) on_data(burst);
  if (burst.response == 0)
    for (uint32_t beat = 0; beat < burst.beats; beat++) {
      const uint64_t line_base = burst.address + 64ull * beat;
      for (uint32_t lane = 0; lane < 64; lane++)
        if (burst.strobes[beat] >> lane & 1) memory_.write(line_base + lane, &burst.data[64ull * beat + lane], 1);
    }
  burst.ready_cycle = cycle + 1 + rng_.range(knobs.latency_min, knobs.latency_max);
  responses_[burst.id].push_back(std::move(burst));
  responses_outstanding_++;
}

void RowWriteSubordinate::clock(const AddressChannel& aw, bool wvalid, const RowWriteBeat& w, bool bready,
                                uint64_t cycle) {
  if (last_aw_stalled_ && (!aw.valid || !aw.same_payload(last_aw_)))
    fail(format("%s: awvalid dropped or payload changed before awready", name_.c_str()));
  if (last_w_stalled_ && (!wvalid || w.strobe != last_w_.strobe || w.last != last_w_.last ||
                          std::memcmp(w.data.data(), last_w_.data.data(), 64) != 0))
    fail(format("%s: wvalid dropped or payload changed before wready", name_.c_str()));

  if (aw.valid && !last_aw_stalled_) aw_valid_since_ = cycle;
  const bool aw_fire = aw.valid && awready;
  const bool w_fire = wvalid && wready;
  const bool b_fire = bvalid && bready;
  last_aw_stalled_ = aw.valid && !awready;
  last_aw_ = aw;
  last_w_stalled_ = wvalid && !wready;
  last_w_ = w;

  // a burst's first beat may come in the cycle of its address handshake, never before
  if (aw_fire) {
    check_request(aw);
    RowWriteBurst burst;
    burst.id = aw.id;
    burst.address = aw.address;
    burst.beats = aw.len + 1;
    burst.valid_cycle = aw_valid_since_;
    burst.accept_cycle = cycle;
    burst.data.assign(64ull * burst.beats, 0);
    burst.strobes.assign(burst.beats, 0);
    bursts_accepted++;
    if (first_request_cycle == UINT64_MAX) first_request_cycle = cycle;
    open_.push_back(std::move(burst));
    if (on_address) on_address(open_.back(), cycle);
  }

  if (w_fire) {
    if (open_.empty()) fail(format("%s: write beat before its burst's address handshake", name_.c_str()));
    attach(open_.front(), w);
    beats_accepted++;
    last_data_cycle = cycle;
  }

  while (!open_.empty() && open_.front().received == open_.front().beats) {
    finish(open_.front(), cycle);
    open_.pop_front();
  }
  max_outstanding = std::max(max_outstanding, outstanding());

  if (b_fire) {
    RowWriteBurst& burst = responses_[bid].front();
    for (uint32_t beat = 0; beat < burst.beats; beat++) pending_.remove(burst.address / 64 + beat, burst.strobes[beat]);
    if (burst.response == kRespSlverr) slverr_responses++;
    if (burst.response == kRespDecerr) decerr_responses++;
    if (on_response) on_response(burst, cycle);
    responses_[bid].pop_front();
    responses_outstanding_--;
  }

  awready = rng_.chance(knobs.ready_percent) && !hold_address;
  wready = rng_.chance(knobs.ready_percent) && !hold_data;
  if (bvalid && !b_fire) return;
  bvalid = false;
  if (!rng_.chance(knobs.valid_percent)) return;
  int candidates[16];
  int count = 0;
  for (int i = 0; i < 16; i++)
    if (!responses_[i].empty() && responses_[i].front().ready_cycle <= cycle + 1) candidates[count++] = i;
  if (count == 0) return;
  const int id = candidates[rng_.range(0, count - 1)];
  bvalid = true;
  bid = id;
  bresp = responses_[id].front().response;
}

}  // namespace tb
