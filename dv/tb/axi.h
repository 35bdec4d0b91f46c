#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "memory.h"
#include "model.h"

namespace tb {

// xresp codes
constexpr uint32_t kRespSlverr = 2;
constexpr uint32_t kRespDecerr = 3;

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(seed) {}
  void seed(uint64_t value) { engine_.seed(value); }
  uint64_t next() { return engine_(); }
  uint64_t range(uint64_t low, uint64_t high) { return high <= low ? low : low + next() % (high - low + 1); }
  bool chance(uint32_t percent) { return percent >= 100 || range(0, 99) < percent; }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  std::mt19937_64 engine_;
};

// raised by any checker; the harness reports it and ends the test
struct TestFailure {
  std::string message;
};

[[noreturn]] void fail(const std::string& message);
std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

struct Knobs {
  uint32_t latency_min = 0;
  uint32_t latency_max = 0;
  uint32_t ready_percent = 100;  // chance that a ready output is high in a cycle
  uint32_t valid_percent = 100;  // chance that a pending response is presented in a cycle
  uint32_t interleave_percent = 50;  // chance of switching to another ready burst between beats
};

struct AddressChannel {
  bool valid = false;
  uint32_t id = 0;
  uint64_t address = 0;
  uint32_t len = 0;
  uint32_t size = 0;
  uint32_t burst = 0;
  uint32_t cache = 0;
  uint32_t prot = 0;

  bool same_payload(const AddressChannel& other) const {
    return id == other.id && address == other.address && len == other.len && size == other.size &&
           burst == other.burst && cache == other.cache && prot == other.prot;
  }
};

struct ReadBurst {
  uint32_t id = 0;
  uint64_t address = 0;
  uint32_t beats = 0;
  uint32_t sent = 0;
  uint64_t accept_cycle = 0;
  uint64_t ready_cycle = 0;
  // data taken when the request was accepted, for a read served before a later write
  std::vector<uint8_t> data;
};

// bursts touching this range return late
struct DelayRange {
  uint64_t base = 0;
  uint64_t size = 0;
  uint32_t cycles = 0;
};

struct ReadRules {
  uint32_t beat_bytes = 64;
  uint32_t required_size = 6;
  uint32_t max_beats = 64;
  uint32_t max_outstanding = 256;
  uint32_t max_per_id = 16;
};

// strobed bytes of row writes between their W beat and their write response; reads see them as poison
class PendingWrites {
 public:
  static constexpr uint8_t kPoison = 0xDE;

  // false when a byte of the mask is already under another outstanding write
  bool add(uint64_t line, uint64_t mask);
  void remove(uint64_t line, uint64_t mask);
  uint64_t mask(uint64_t line) const;
  void poison(uint64_t address, uint8_t* data, size_t size) const;
  bool empty() const { return lines_.empty(); }
  void clear() { lines_.clear(); }

 private:
  std::unordered_map<uint64_t, uint64_t> lines_;
};

class ReadSubordinate {
 public:
  ReadSubordinate(std::string name, SparseMemory& memory, const std::vector<mk::ErrorRange>& errors,
                  const ReadRules& rules, Rng& rng);

  Knobs knobs;

  // outputs toward the manager
  bool arready = false;
  bool rvalid = false;
  uint32_t rid = 0;
  uint32_t rresp = 0;
  bool rlast = false;
  std::vector<uint8_t> rdata;

  // one clock edge; ar and rready are the manager outputs just before it
  void clock(const AddressChannel& ar, bool rready, uint64_t cycle);
  void reset();
  size_t outstanding() const { return outstanding_; }
  size_t outstanding_in(uint64_t base, uint64_t size) const;

  std::function<void(const ReadBurst&, uint64_t cycle)> on_request;
  // the environment's own check of every accepted burst, left alone by tests that take on_request
  std::function<void(const ReadBurst&, uint64_t cycle)> on_accept;
  const PendingWrites* pending_writes = nullptr;

  // a beat chosen in the last clock() and not yet presented may be taken back for a write beat
  bool presented_new() const { return rvalid && rvalid_new_; }
  void withdraw();
  bool serving() const { return rvalid && !rvalid_new_; }

  std::vector<DelayRange> delays;
  bool snapshot_at_request = false;

  // arready stays low while set
  bool hold_address = false;
  // no new R beat is presented while set, and a beat already presented stays
  bool hold_data = false;
  // arvalid was high without arready at the last edge
  bool address_waiting() const { return last_ar_stalled_; }

  // rready may drop with rvalid high only once CACHE_ENABLE has been set since reset, and then for a bounded run
  bool rready_holds_allowed = false;
  uint64_t hold_limit = 2048;

  // data-cycle measurement
  uint64_t data_cycles = 0;
  uint64_t first_request_cycle = UINT64_MAX;
  uint64_t last_data_cycle = 0;
  uint64_t beats_returned = 0;
  uint64_t error_beats = 0;
  // beats answered with an error since the last reset, by beat number (address / beat size)
  std::set<uint64_t> error_beat_numbers;
  uint64_t held_cycles = 0;
  uint64_t longest_hold = 0;
  uint64_t bursts_accepted = 0;
  size_t max_outstanding = 0;
  void clear_statistics();

 private:
  void check_request(const AddressChannel& ar);
  void choose_beat(uint64_t cycle);

  std::string name_;
  SparseMemory& memory_;
  const std::vector<mk::ErrorRange>& errors_;
  ReadRules rules_;
  Rng& rng_;
  std::array<std::deque<ReadBurst>, 16> queues_;
  size_t outstanding_ = 0;
  int current_id_ = -1;
  AddressChannel last_ar_;
  bool last_ar_stalled_ = false;
  uint64_t hold_run_ = 0;
  bool rvalid_new_ = false;
};

struct WriteBurst {
  uint32_t id = 0;
  uint64_t address = 0;
  uint32_t beats = 0;
  uint32_t received = 0;
  uint64_t valid_cycle = 0;
  uint64_t accept_cycle = 0;
  uint64_t ready_cycle = 0;
  uint32_t response = 0;
  std::vector<uint8_t> data;
  std::vector<uint32_t> strobes;
  std::vector<bool> last_flags;

  uint64_t beat_address(uint32_t beat) const { return beat == 0 ? address : (address & ~31ull) + 32ull * beat; }
};

struct WriteBeat {
  std::array<uint8_t, 32> data{};
  uint32_t strobe = 0;
  bool last = false;
};

class WriteSubordinate {
 public:
  WriteSubordinate(std::string name, SparseMemory& memory, const std::vector<mk::ErrorRange>& errors, Rng& rng);

  Knobs knobs;

  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;

  void clock(const AddressChannel& aw, bool wvalid, const WriteBeat& w, bool bready, uint64_t cycle);
  void reset();
  size_t outstanding() const { return open_.size() + responses_outstanding_; }
  // awvalid was high without awready at the last edge
  bool address_waiting() const { return last_aw_stalled_; }
  // awready stays low while set, and write data is still taken ahead of its address
  bool hold_address = false;

  std::function<void(const AddressChannel&, uint64_t cycle)> on_address;
  // called once every beat of a burst is in, before memory is updated
  std::function<void(WriteBurst&)> on_data;
  std::function<void(const WriteBurst&, uint64_t cycle)> on_response;

 private:
  void check_request(const AddressChannel& aw);
  void attach(WriteBurst& burst, const WriteBeat& beat);
  void finish(WriteBurst& burst, uint64_t cycle);

  std::string name_;
  SparseMemory& memory_;
  const std::vector<mk::ErrorRange>& errors_;
  Rng& rng_;
  std::deque<WriteBurst> open_;
  std::deque<WriteBeat> early_beats_;
  std::array<std::deque<WriteBurst>, 16> responses_;
  size_t responses_outstanding_ = 0;
  AddressChannel last_aw_;
  bool last_aw_stalled_ = false;
  uint64_t aw_valid_since_ = 0;
  bool last_w_stalled_ = false;
  WriteBeat last_w_;
  bool holding_b_ = false;
};

struct RowWriteBeat {
  std::array<uint8_t, 64> data{};
  uint64_t strobe = 0;
  bool last = false;
};

struct RowWriteBurst {
  uint32_t id = 0;
  uint64_t address = 0;
  uint32_t beats = 0;
  uint32_t received = 0;
  uint64_t valid_cycle = 0;
  uint64_t accept_cycle = 0;
  uint64_t ready_cycle = 0;
  uint32_t response = 0;
  std::vector<uint8_t> data;
  std::vector<uint64_t> strobes;
  // set by the environment, for the write-response bookkeeping
  int64_t row = -1;
  bool row_end = false;
};

// write channels of a row manager
class RowWriteSubordinate {
 public:
  RowWriteSubordinate(std::string name, SparseMemory& memory, const std::vector<mk::ErrorRange>& errors,
                      PendingWrites& pending, Rng& rng);

  Knobs knobs;

  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bid = 0;
  uint32_t bresp = 0;

  void clock(const AddressChannel& aw, bool wvalid, const RowWriteBeat& w, bool bready, uint64_t cycle);
  void reset();
  size_t outstanding() const { return open_.size() + responses_outstanding_; }
  size_t outstanding_in(uint64_t base, uint64_t size) const;
  // an accepted burst still waits for write data
  bool wants_data() const { return !open_.empty(); }
  // awvalid was high without awready at the last edge
  bool address_waiting() const { return last_aw_stalled_; }
  size_t responses_pending() const { return responses_outstanding_; }
  void hold_wready() { wready = false; }
  // awready stays low while set
  bool hold_address = false;
  // wready stays low while set
  bool hold_data = false;

  // called at the address handshake, at each beat and once every beat is in (before memory is updated)
  std::function<void(RowWriteBurst&, uint64_t cycle)> on_address;
  std::function<void(RowWriteBurst&, uint32_t beat)> on_beat;
  std::function<void(RowWriteBurst&)> on_data;
  std::function<void(const RowWriteBurst&, uint64_t cycle)> on_response;

  uint64_t beats_accepted = 0;
  uint64_t bursts_accepted = 0;
  uint64_t first_request_cycle = UINT64_MAX;
  uint64_t last_data_cycle = 0;
  size_t max_outstanding = 0;
  // error responses handed over on B
  uint64_t slverr_responses = 0;
  uint64_t decerr_responses = 0;
  void clear_statistics();

 private:
  void check_request(const AddressChannel& aw);
  void attach(RowWriteBurst& burst, const RowWriteBeat& beat);
  void finish(RowWriteBurst& burst, uint64_t cycle);

  std::string name_;
  SparseMemory& memory_;
  const std::vector<mk::ErrorRange>& errors_;
  PendingWrites& pending_;
  Rng& rng_;
  std::deque<RowWriteBurst> open_;
  std::array<std::deque<RowWriteBurst>, 16> responses_;
  size_t responses_outstanding_ = 0;
  AddressChannel last_aw_;
  bool last_aw_stalled_ = false;
  uint64_t aw_valid_since_ = 0;
  bool last_w_stalled_ = false;
  RowWriteBeat last_w_;
};

}  // namespace tb
