#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kNever = UINT64_MAX;

// the queue halts this many cycles after the failing response, and an abort lets at most this many
// descriptor reads requested before it go on
constexpr uint64_t kHaltDelay = 2;
constexpr uint32_t kReadsAfterAbort = 2;
constexpr uint32_t kReadsAfterHalt = 2;
constexpr uint32_t kRecordsAfterHalt = 4;
constexpr uint32_t kReservedControlBit = 1u << 31;

// one descriptor burst on ID 0 of the control manager
struct DescriptorRead {
  uint32_t slot = 0;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = kNever;
  bool error = false;
  uint32_t seq = 0;
};

// a doorbell whose write completed in one of these cycles
struct Doorbell {
  uint32_t tail = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
};

struct QueueAbort {
  uint32_t tail = 0;
  uint64_t cycle = 0;
};

// times that the doorbells and aborts met a descriptor read
struct Meetings {
  uint64_t doorbells = 0;
  uint64_t doorbell_at_accept = 0;
  uint64_t doorbell_at_return = 0;
  uint64_t doorbell_in_flight = 0;
  uint64_t doorbell_under_hold = 0;
  uint64_t full_doorbell_in_flight = 0;
  uint64_t aborts_in_flight = 0;
  uint64_t aborts_under_hold = 0;
};

// Descriptor fetches checked against the doorbells, aborts, halts and ring enables: ring order, never
// past SQ_TAIL, never requested after an abort that skips the descriptor or after the halt, at most two
// requested before an abort read after it, and SQ_HEAD never past a descriptor whose read has not
// returned.
class FetchWatch {
 public:
  FetchWatch(Env& env, const char* name) : env_(env), name_(name) {
    env_.h.control_read.on_accept = [this](const ReadBurst& burst, uint64_t cycle) { on_accept(burst, cycle); };
    previous_address_ = env_.h.control_write.on_address;
    env_.h.control_write.on_address = [this](const AddressChannel& aw, uint64_t cycle) {
      if (previous_address_) previous_address_(aw, cycle);
      on_record_address(aw, cycle);
    };
    previous_response_ = env_.h.control_write.on_response;
    env_.h.control_write.on_response = [this](const WriteBurst& burst, uint64_t cycle) {
      if (previous_response_) previous_response_(burst, cycle);
      on_record_response(burst, cycle);
    };
    hook_ = env_.h.cycle_hooks.size();
    env_.h.cycle_hooks.push_back([this] { on_cycle(); });
    beats_seen_ = env_.h.control_read.beats_returned;
    enabled();
  }

  ~FetchWatch() {
    env_.h.control_read.on_accept = nullptr;
    env_.h.control_write.on_address = previous_address_;
    env_.h.control_write.on_response = previous_response_;
    env_.h.cycle_hooks[hook_] = [] {};
  }

  Meetings meetings;

  uint32_t tail() const { return doorbells_.back().tail; }
  uint32_t head() const { return head_; }
  size_t in_flight() const { return pending_.size(); }
  bool holding() const { return env_.h.cycle < hold_until_; }

  // arready of the control manager stays low up to this cycle
  void hold_arready(uint64_t until) { hold_until_ = until; }

  void enabled() {
    if (!pending_.empty())
      fail(format("%s: ring enabled with %zu descriptor reads outstanding", name_, pending_.size()));
    if (!enabled_) env_.auto_consume = true;
    enabled_ = true;
    next_ = 0;
    head_ = 0;
    checked_ = reads_.size();
    doorbells_ = {{0, env_.h.cycle, env_.h.cycle}};
    halt_cycle_ = kNever;
    records_since_halt_ = 0;
    reads_since_halt_ = 0;
    record_issues_.clear();
    record_responses_ = 0;
    counted_records_ = 0;
    record_failed_ = false;
    held_.clear();
    queue_aborts_.clear();
    by_seq_.clear();
  }

  void enable() {
    env_.enable_ring();
    enabled();
  }

  // A write of 0 to CONTROL, which the block refuses while BUSY. Records are not consumed while the ring
  // is disabled, because CQ_HEAD writes are refused then.
  bool try_disable() {
    const bool consume = env_.auto_consume;
    env_.auto_consume = false;
    const ApbResult result = env_.h.apb_write(reg::kControl, 0);
    if (result.error) {
      env_.auto_consume = consume;
      return false;
    }
    validate();
    if (!pending_.empty())
      fail(format("%s: RING_ENABLE cleared in cycle %llu with the read of descriptor slot %u outstanding since cycle "
                  "%llu", name_, (unsigned long long)result.end_cycle, reads_[pending_.front()].slot,
                  (unsigned long long)reads_[pending_.front()].accept_cycle));
    if (env_.h.control_read.outstanding() || env_.h.control_write.outstanding())
      fail(format("%s: RING_ENABLE cleared in cycle %llu with %zu control reads and %zu control writes outstanding",
                  name_, (unsigned long long)result.end_cycle, env_.h.control_read.outstanding(),
                  env_.h.control_write.outstanding()));
    enabled_ = false;
    return true;
  }

  void rang(uint32_t tail, uint64_t first_cycle, uint64_t last_cycle) {
    doorbells_.push_back({tail, first_cycle, last_cycle});
    if (first_cycle != last_cycle) return;
    meetings.doorbells++;
    for (auto it = reads_.rbegin(); it != reads_.rend() && it - reads_.rbegin() < 8; ++it) {
      meetings.doorbell_at_accept += it->accept_cycle == last_cycle;
      meetings.doorbell_at_return += it->done_cycle == last_cycle;
    }
    if (!pending_.empty()) meetings.doorbell_in_flight++;
    if (!pending_.empty() && tail - head_ == env_.sq_size()) meetings.full_doorbell_in_flight++;
    if (holding()) meetings.doorbell_under_hold++;
  }

  void ring() {
    env_.ring();
    rang(env_.posted(), env_.h.cycle - 1, env_.h.cycle - 1);
  }

  // the environment rings by itself when it waits for room with descriptors not yet rung
  uint32_t post(const mk::JobDescriptor& descriptor) {
    const uint64_t before = env_.h.cycle;
    const uint32_t seq = env_.post(descriptor);
    if (env_.h.cycle != before) {
      const uint32_t now = env_.read(reg::kSqTail);
      if (now != tail()) rang(now, before, env_.h.cycle);
    }
    return seq;
  }

  AbortResult abort_job(uint32_t seq) {
    const bool in_flight = !pending_.empty();
    const bool hold = holding();
    const size_t records = env_.record_count();
    const AbortResult result = env_.abort_job(seq);
    meetings.aborts_in_flight += in_flight;
    meetings.aborts_under_hold += hold;

    // the block's answer is known for a descriptor never posted and for a record already written
    const bool posted = seq < tail();
    if (!posted && result.outcome != reg::kAbortIgnored)
      fail(format("%s: ABORT_JOB %u with SQ_TAIL %u answered %u, expected ignored", name_, seq, tail(),
                  result.outcome));
    if (posted && seq < records && result.outcome != reg::kAbortIgnored)
      fail(format("%s: ABORT_JOB %u after its record was written answered %u, expected ignored", name_, seq,
                  result.outcome));
    if (result.outcome == reg::kAbortHeld) held_[seq] = result.cycle;
    return result;
  }

  AbortResult abort_queue() {
    const bool in_flight = !pending_.empty();
    const bool hold = holding();
    const AbortResult result = env_.abort_queue();
    meetings.aborts_in_flight += in_flight;
    meetings.aborts_under_hold += hold;
    queue_aborts_.push_back({tail(), result.cycle});
    return result;
  }

  uint32_t read_head() {
    const ApbResult result = env_.h.apb_read(reg::kSqHead);
    if (result.error) fail(format("%s: SQ_HEAD read completed with pslverr", name_));
    validate();
    const uint32_t head = result.data;
    const uint64_t cycle = result.end_cycle;
    const uint32_t tail = tail_at(cycle);
    if (head - head_ > tail - head_)
      fail(format("%s: SQ_HEAD reads %u in cycle %llu, outside %u (its last value) to SQ_TAIL %u", name_, head,
                  (unsigned long long)cycle, head_, tail));
    for (uint32_t seq = head_; seq != head; seq++) {
      auto read = by_seq_.find(seq);
      if (read != by_seq_.end() && reads_[read->second].done_cycle <= cycle) continue;
      const uint64_t skip = skip_cycle(seq);
      if (skip <= cycle) continue;
      fail(format("%s: SQ_HEAD reads %u in cycle %llu, past descriptor %u, %s", name_, head,
                  (unsigned long long)cycle, seq,
                  read == by_seq_.end() ? "which was never read"
                                        : format("whose read accepted in cycle %llu has not returned its last beat",
                                                 (unsigned long long)reads_[read->second].accept_cycle)
                                              .c_str()));
    }
    head_ = head;
    return head;
  }

  // the sequence number of every descriptor read, in ring order
  void validate() {
    const uint32_t size = env_.sq_size();
    for (; checked_ < reads_.size(); checked_++) {
      DescriptorRead& read = reads_[checked_];
      const uint32_t tail = tail_at(read.accept_cycle);
      const uint32_t nearest = next_ + ((read.slot - next_) & (size - 1));
      uint32_t seq = nearest;

      // a lap of skipped descriptors may lie between, since a queue abort passes them all
      while (seq - next_ < tail - next_ && skip_cycle(seq) < read.accept_cycle) seq += size;

      // The request of the next descriptor may have waited on arready since before an abort that skips
      // it, and AXI keeps it up until taken. Such a read is kept as a late read.
      if (seq - next_ >= tail - next_ && nearest - next_ < tail - next_) {
        const uint64_t skip = skip_cycle(nearest);
        const char* kind = held_.count(nearest) ? "ABORT_JOB held" : "ABORT_QUEUE";
        if (requested_after(read, skip))
          fail(format("%s: descriptor %u (ring slot %u) read in cycle %llu, requested after an abort that skips it "
                      "ended in cycle %llu (%s), with SQ_TAIL %u", name_, nearest, read.slot,
                      (unsigned long long)read.accept_cycle, (unsigned long long)skip, kind, tail));
        if (++late_per_abort_[skip] > kReadsAfterAbort)
          fail(format("%s: descriptor %u read in cycle %llu, more than %u reads after the abort that ended in cycle "
                      "%llu", name_, nearest, (unsigned long long)read.accept_cycle, kReadsAfterAbort,
                      (unsigned long long)skip));
        late_reads_.push_back(format("descriptor %u (ring slot %u) read in cycle %llu after %s in cycle %llu, its "
                                     "request possibly waiting on arready since before the abort",
                                     nearest, read.slot, (unsigned long long)read.accept_cycle, kind,
                                     (unsigned long long)skip));
        if (env_.h.verbose) printf("%s: late read: %s\n", name_, late_reads_.back().c_str());
        seq = nearest;
      }
      if (seq - next_ >= tail - next_)
        fail(format("%s: descriptor read of ring slot %u in cycle %llu, beyond SQ_TAIL %u (next descriptor %u)",
                    name_, read.slot, (unsigned long long)read.accept_cycle, tail, next_));
      for (uint32_t skipped = next_; skipped != seq; skipped++)
        if (skip_cycle(skipped) == kNever)
          fail(format("%s: descriptor %u read in cycle %llu ahead of descriptor %u, which no abort skips", name_, seq,
                      (unsigned long long)read.accept_cycle, skipped));
      read.seq = seq;
      by_seq_[seq] = checked_;
      next_ = seq + 1;
    }
  }

  // descriptors read after an abort that skips them
  const std::vector<std::string>& late_reads() {
    validate();
    return late_reads_;
  }

  const DescriptorRead* read_of(uint32_t seq) {
    validate();
    auto read = by_seq_.find(seq);
    return read == by_seq_.end() ? nullptr : &reads_[read->second];
  }

  // records issued before the halt and answered without error, in sequence order, which CQ_TAIL counts
  uint32_t counted_records() const { return counted_records_; }

  // descriptor reads and completion records requested after the response that halted the queue
  void check_quiet_after_halt() const {
    std::string problems;
    for (const auto* kind : {&fetches_after_halt_, &late_records_}) {
      if (kind->empty()) continue;
      std::string spread;
      uint32_t count = 0;
      for (const auto& [when, times] : *kind) {
        spread += format("%s%u at %llu cycles after %s", spread.empty() ? "" : ", ", times,
                         (unsigned long long)when.second, when.first.c_str());
        count += times;
      }
      const bool reads = kind == &fetches_after_halt_;
      problems += format("%s%u %s requested after the queue halted (%s); the first: %s", problems.empty() ? "" : ". ",
                         count, reads ? "descriptor reads" : "completion records", spread.c_str(),
                         reads ? first_fetch_after_halt_.c_str() : first_late_record_.c_str());
    }
    if (!problems.empty()) fail(format("%s: %s", name_, problems.c_str()));
  }

  void report() const {
    printf("%s: %zu descriptor reads, %llu doorbells: %llu in the cycle of a descriptor AR handshake, %llu in the "
           "cycle of its last beat, %llu with a descriptor read in flight (%llu of them filling the ring), %llu "
           "under an arready hold; aborts with a read in flight %llu, under a hold %llu; %zu descriptors read after an "
           "abort that skips them; %llu descriptor reads and %llu records taken after a halt, possibly requested "
           "before it\n",
           name_, reads_.size(), (unsigned long long)meetings.doorbells,
           (unsigned long long)meetings.doorbell_at_accept, (unsigned long long)meetings.doorbell_at_return,
           (unsigned long long)meetings.doorbell_in_flight, (unsigned long long)meetings.full_doorbell_in_flight,
           (unsigned long long)meetings.doorbell_under_hold, (unsigned long long)meetings.aborts_in_flight,
           (unsigned long long)meetings.aborts_under_hold, late_reads_.size(), (unsigned long long)reads_after_halt_,
           (unsigned long long)records_after_halt_);
  }

 private:
  void on_accept(const ReadBurst& burst, uint64_t cycle) {
    if (burst.id != 0) return;
    if (!enabled_)
      fail(format("%s: descriptor read at 0x%llx in cycle %llu with RING_ENABLE cleared", name_,
                  (unsigned long long)burst.address, (unsigned long long)cycle));
    if (burst.beats != 2 || burst.address % 64)
      fail(format("%s: descriptor read at 0x%llx of %u beats", name_, (unsigned long long)burst.address, burst.beats));
    DescriptorRead read;
    read.slot = static_cast<uint32_t>((burst.address - env_.sq_base()) / 64);
    read.accept_cycle = cycle;
    // A read requested before the halt can reach the pins after it, so only the two descriptor reads
    // that may be requested before the halt are let through.
    if (halt_cycle_ != kNever && cycle > halt_cycle_ + kHaltDelay) {
      if (++reads_since_halt_ > kReadsAfterHalt) {
        if (fetches_after_halt_.empty())
          first_fetch_after_halt_ = format("descriptor read of ring slot %u in cycle %llu, requested after the queue "
                                           "halted by %s in cycle %llu", read.slot, (unsigned long long)cycle,
                                           halt_cause_, (unsigned long long)halt_cycle_);
        fetches_after_halt_[{halt_cause_, cycle - halt_cycle_}]++;
      } else {
        reads_after_halt_++;
      }
    }
    reads_.push_back(read);
    pending_.push_back(reads_.size() - 1);
    if (env_.h.verbose)
      printf("[%llu] descriptor read of ring slot %u%s\n", (unsigned long long)cycle, read.slot,
             hold_until_ ? format(", arready hold to cycle %llu", (unsigned long long)hold_until_).c_str() : "");
  }

  // The beat presented in a cycle was taken when the beat count moved at its edge. Descriptor bursts
  // share ID 0, so they return in request order.
  void on_cycle() {
    ReadSubordinate& port = env_.h.control_read;
    if (port.beats_returned != beats_seen_) {
      beats_seen_ = port.beats_returned;
      if (presented_id_ == 0) {
        if (pending_.empty()) fail(format("%s: descriptor beat taken with no descriptor read outstanding", name_));
        DescriptorRead& read = reads_[pending_.front()];
        read.error |= presented_response_ != 0;
        if (presented_last_) {
          read.done_cycle = env_.h.cycle - 1;
          pending_.pop_front();
          if (read.error) halted(read.done_cycle, "the last beat of a descriptor read error");
          if (env_.h.verbose)
            printf("[%llu] descriptor read of ring slot %u returned%s\n", (unsigned long long)read.done_cycle,
                   read.slot, read.error ? " with an error" : "");
        }
      }
    }
    if (holding()) port.arready = false;
    if (!port.arready) {
      if (!ready_low_.empty() && ready_low_.back().second + 1 == env_.h.cycle) ready_low_.back().second = env_.h.cycle;
      else ready_low_.push_back({env_.h.cycle, env_.h.cycle});
    }
    presented_id_ = port.rid;
    presented_last_ = port.rlast;
    presented_response_ = port.rresp;
  }

  void halted(uint64_t cycle, const char* cause) {
    if (halt_cycle_ != kNever) return;
    halt_cycle_ = cycle;
    halt_cause_ = cause;
  }

  // A record requested before the halt can reach the pins after it, so only the four record writes
  // that may be requested before the halt are let through.
  void on_record_address(const AddressChannel& aw, uint64_t cycle) {
    if (aw.id != 0) return;
    record_issues_.push_back(cycle);
    if (env_.h.verbose)
      printf("[%llu] completion address 0x%llx\n", (unsigned long long)cycle, (unsigned long long)aw.address);
    if (halt_cycle_ == kNever || cycle <= halt_cycle_ + kHaltDelay) return;
    records_after_halt_++;
    if (++records_since_halt_ <= kRecordsAfterHalt) return;
    if (late_records_.empty())
      first_late_record_ = format("completion record at 0x%llx requested in cycle %llu, after the queue halted by %s "
                                  "in cycle %llu", (unsigned long long)aw.address, (unsigned long long)cycle,
                                  halt_cause_, (unsigned long long)halt_cycle_);
    late_records_[{halt_cause_, cycle - halt_cycle_}]++;
  }

  void on_record_response(const WriteBurst& burst, uint64_t cycle) {
    if (burst.id != 0) return;
    if (env_.h.verbose)
      printf("[%llu] completion response %u for 0x%llx\n", (unsigned long long)cycle, burst.response,
             (unsigned long long)burst.address);
    if (burst.response != 0) halted(cycle, "a completion write error response");
    const size_t k = record_responses_++;
    if (burst.response == 0 && !record_failed_ && k < record_issues_.size())
      counted_records_++;
    else
      record_failed_ = true;
  }

  // arready was low at an edge from first to before last
  bool ready_low_between(uint64_t first, uint64_t last) const {
    for (auto it = ready_low_.rbegin(); it != ready_low_.rend(); ++it) {
      if (it->second < first) return false;
      if (it->first < last) return true;
    }
    return false;
  }

  // the request of a read accepted after a cycle was made after that cycle
  bool requested_after(const DescriptorRead& read, uint64_t cycle) const {
    return read.accept_cycle > cycle && !ready_low_between(cycle, read.accept_cycle);
  }

  // SQ_TAIL as the block may have seen it at an edge
  uint32_t tail_at(uint64_t cycle) const {
    uint32_t tail = doorbells_.front().tail;
    for (const Doorbell& doorbell : doorbells_)
      if (doorbell.first_cycle < cycle) tail = doorbell.tail;
    return tail;
  }

  // the end of the earliest abort that skips a descriptor, or never
  uint64_t skip_cycle(uint32_t seq) const {
    uint64_t cycle = kNever;
    auto held = held_.find(seq);
    if (held != held_.end()) cycle = held->second;
    for (const QueueAbort& abort : queue_aborts_)
      if (seq < abort.tail) {
        cycle = std::min(cycle, abort.cycle);
        break;
      }
    return cycle;
  }

  Env& env_;
  const char* name_;
  size_t hook_ = 0;
  bool enabled_ = true;
  uint64_t hold_until_ = 0;
  uint64_t beats_seen_ = 0;
  uint32_t presented_id_ = 0;
  bool presented_last_ = false;
  uint32_t presented_response_ = 0;

  std::vector<DescriptorRead> reads_;
  std::deque<size_t> pending_;
  std::vector<std::pair<uint64_t, uint64_t>> ready_low_;
  std::vector<std::string> late_reads_;
  std::map<uint64_t, uint32_t> late_per_abort_;
  uint64_t halt_cycle_ = kNever;
  const char* halt_cause_ = "";
  std::map<std::pair<std::string, uint64_t>, uint32_t> fetches_after_halt_;
  std::string first_fetch_after_halt_;
  std::map<std::pair<std::string, uint64_t>, uint32_t> late_records_;
  std::string first_late_record_;
  std::vector<uint64_t> record_issues_;
  size_t record_responses_ = 0;
  uint32_t counted_records_ = 0;
  bool record_failed_ = false;
  uint64_t reads_after_halt_ = 0;
  uint64_t records_after_halt_ = 0;
  uint32_t records_since_halt_ = 0;
  uint32_t reads_since_halt_ = 0;
  std::function<void(const AddressChannel&, uint64_t)> previous_address_;
  std::function<void(const WriteBurst&, uint64_t)> previous_response_;
  size_t checked_ = 0;
  uint32_t next_ = 0;
  uint32_t head_ = 0;
  std::vector<Doorbell> doorbells_;
  std::map<uint32_t, uint64_t> held_;
  std::vector<QueueAbort> queue_aborts_;
  std::map<uint32_t, size_t> by_seq_;
};

// mostly jobs that finish soon after their fetch, so that fetching and doorbells stay busy
mk::JobDescriptor short_job(Env& env, const Table& table, bool allow_invalid = true) {
  Rng& rng = env.h.rng;
  const uint64_t pick = rng.range(0, 99);
  Bags bags;
  if (pick >= 40 && pick < 85) bags = env.random_bags(static_cast<uint32_t>(rng.range(1, 3)), 0, 3, table.rows());
  if (pick >= 85) bags = env.random_bags(static_cast<uint32_t>(rng.range(4, 10)), 1, 6, table.rows());
  JobSpec spec = spec_for(table, bags, static_cast<uint32_t>(rng.range(0, 3)));
  spec.irq = rng.chance(30);
  spec.index64 = rng.chance(30);
  mk::JobDescriptor descriptor = env.build_job(spec);
  if (allow_invalid && pick >= 95) descriptor.control |= kReservedControlBit;
  return descriptor;
}

mk::JobDescriptor slow_job(Env& env, const Table& table) {
  return env.build_job(spec_for(table, env.random_bags(static_cast<uint32_t>(env.h.rng.range(1, 4)), 1, 4,
                                                       table.rows())));
}

// descriptor reads with their own latency, handshakes and sometimes one slow ring slot
void shake_control_reads(Env& env) {
  Rng& rng = env.h.rng;
  Knobs knobs;
  knobs.latency_min = static_cast<uint32_t>(rng.range(0, 8));
  knobs.latency_max = knobs.latency_min + static_cast<uint32_t>(rng.range(0, 40));
  knobs.ready_percent = static_cast<uint32_t>(rng.chance(30) ? 100 : rng.range(15, 100));
  knobs.valid_percent = static_cast<uint32_t>(rng.chance(30) ? 100 : rng.range(20, 100));
  knobs.interleave_percent = 50;
  env.h.control_read.knobs = knobs;
  env.h.control_read.delays.clear();
  if (rng.chance(40)) {
    DelayRange slow;
    slow.base = env.sq_base() + 64 * rng.range(0, env.sq_size() - 1);
    slow.size = 64;
    slow.cycles = static_cast<uint32_t>(rng.range(20, 300));
    env.h.control_read.delays.push_back(slow);
  }
}

// backward values and values past a full ring, refused whatever SQ_HEAD is at the write
void try_refused_doorbell(Env& env, FetchWatch& watch, const char* name) {
  Rng& rng = env.h.rng;
  const uint32_t tail = watch.tail();
  const uint32_t size = env.sq_size();
  uint32_t value = 0;
  switch (rng.range(0, 5)) {
    case 0: value = tail - 1; break;
    case 1: value = tail - static_cast<uint32_t>(rng.range(1, size)); break;
    case 2: value = tail + size + 1 + static_cast<uint32_t>(rng.range(0, 3)); break;
    case 3: value = tail + 0x80000000u; break;
    case 4: value = tail + size * 2; break;
    default:
      value = static_cast<uint32_t>(rng.next());
      if (value - tail <= size) value = tail - 1;
      break;
  }
  const ApbResult result = env.h.apb_write(reg::kSqTail, value);
  if (!result.error)
    fail(format("%s: SQ_TAIL write of %u accepted with SQ_TAIL %u in a ring of %u", name, value, tail, size));
}

void expect_no_held_aborts(Env& env, const char* name) {
  const uint32_t status = env.read(reg::kAbortStatus);
  if ((status >> 4) & 7) fail(format("%s: ABORT_STATUS 0x%08x with every job complete", name, status));
  if (env.read(reg::kStatus) & reg::kStatusHeldFull) fail(format("%s: HELD_FULL set with every job complete", name));
}

void finish_round(Env& env, FetchWatch& watch, const char* name) {
  env.h.control_read.delays.clear();
  clear_delays(env);
  watch.hold_arready(0);
  run_and_check(env);
  const uint32_t head = watch.read_head();
  if (head != watch.tail())
    fail(format("%s: SQ_HEAD %u with SQ_TAIL %u and every job complete", name, head, watch.tail()));
  expect_no_held_aborts(env, name);
}

// Doorbells of one descriptor to a full ring, written while descriptor reads are requested, held by
// arready, in flight and returning, with refused doorbells in between.
void test_ring_submit_doorbells(Env& env) {
  const char* name = "ring_submit_doorbells";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 1));
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  const Table table = env.create_table(900, 64, 8, mk::kFp32);
  const uint32_t size = env.sq_size();
  const uint64_t rounds = env.h.options.number("rounds", 30);
  for (uint64_t round = 0; round < rounds; round++) {
    shake_control_reads(env);
    const uint32_t jobs = static_cast<uint32_t>(env.h.rng.range(4, 3 * size + 6));
    uint32_t posted = 0;
    while (posted < jobs) {
      const uint32_t batch = std::min<uint32_t>(jobs - posted, static_cast<uint32_t>(env.h.rng.range(1, size)));
      for (uint32_t b = 0; b < batch; b++) watch.post(short_job(env, table));
      posted += batch;
      if (env.h.rng.chance(25)) try_refused_doorbell(env, watch, name);
      if (env.h.rng.chance(20)) watch.hold_arready(env.h.cycle + env.h.rng.range(2, 60));
      env.h.run(env.h.rng.range(0, 12));
      watch.ring();
      if (env.h.rng.chance(20)) watch.ring();
      if (env.h.rng.chance(40)) watch.read_head();
      if (env.h.rng.chance(20)) env.h.run(env.h.rng.range(0, 40));
    }
    finish_round(env, watch, name);
  }
  watch.report();
  if (!watch.meetings.doorbell_in_flight) fail(format("%s: no doorbell met a descriptor read in flight", name));
}

// Descriptor data returns late, so the environment rewrites a slot as soon as SQ_HEAD passes it while
// later reads are still in flight. A slot rewritten before its own read returns shows as a wrong record.
void test_ring_submit_slot_reuse(Env& env) {
  const char* name = "ring_submit_slot_reuse";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 1));
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  const Table table = env.create_table(901, 64, 8, mk::kFp32);
  const uint32_t size = env.sq_size();
  const uint64_t rounds = env.h.options.number("rounds", 12);
  for (uint64_t round = 0; round < rounds; round++) {
    Knobs knobs;
    knobs.ready_percent = static_cast<uint32_t>(env.h.rng.chance(50) ? 100 : env.h.rng.range(5, 60));
    env.h.control_read.knobs = knobs;
    DelayRange slow;
    slow.base = env.sq_base();
    slow.size = 64ull * size;
    slow.cycles = static_cast<uint32_t>(env.h.rng.range(100, 400));
    env.h.control_read.delays = {slow};
    const uint32_t jobs = 3 * size + 4;
    for (uint32_t j = 0; j < jobs; j++) {
      watch.post(short_job(env, table));
      if (env.h.rng.chance(70)) watch.ring();
      for (int poll = 0; poll < 3; poll++) {
        watch.read_head();
        env.h.run(env.h.rng.range(0, 20));
      }
    }
    watch.ring();
    finish_round(env, watch, name);
  }
  watch.report();
  if (!watch.meetings.full_doorbell_in_flight)
    fail(format("%s: no doorbell filled the ring with a descriptor read in flight", name));
}

// ABORT_JOB and ABORT_QUEUE against doorbells just before and after them, descriptor reads in flight,
// jobs that hold every slot, held aborts up to four and past them, and sequence numbers that alias posted
// ones in the ring. Requests held by arready across an abort are left to ring_submit_abort_fetch.
void test_ring_submit_aborts(Env& env) {
  const char* name = "ring_submit_aborts";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 1));
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  Rng& rng = env.h.rng;
  const Table fast = env.create_table(902, 64, 8, mk::kFp32);
  const Table slow = env.create_table(903, 256, 16, mk::kFp32);
  const uint32_t size = env.sq_size();
  const uint64_t rounds = env.h.options.number("rounds", 40);
  std::map<uint32_t, uint32_t> outcomes;
  for (uint64_t round = 0; round < rounds; round++) {
    shake_control_reads(env);
    if (rng.chance(50)) delay_rows(env, slow, 0, slow.rows(), static_cast<uint32_t>(rng.range(200, 1500)));

    // jobs that may fill the slots, then a few short ones behind them
    const uint32_t jobs = static_cast<uint32_t>(rng.range(1, std::max<uint32_t>(10, size + 4)));
    for (uint32_t j = 0; j < jobs; j++) {
      watch.post(rng.chance(50) ? slow_job(env, slow) : short_job(env, fast));
      if (rng.chance(60) || j + 1 == jobs) watch.ring();
      if (rng.chance(30)) env.h.run(rng.range(0, 6));
    }
    if (rng.chance(35)) watch.hold_arready(env.h.cycle + rng.range(20, 300));
    env.h.run(rng.range(0, 30));

    // arready stays high from here on, so that a descriptor read after an abort was requested after it
    if (rng.chance(50)) env.h.run(rng.range(0, 300));
    watch.hold_arready(0);
    env.h.control_read.knobs.ready_percent = 100;
    env.h.control_read.arready = true;

    const uint32_t actions = static_cast<uint32_t>(rng.range(1, 3));
    for (uint32_t a = 0; a < actions; a++) {
      const uint32_t tail = watch.tail();
      const uint32_t head = rng.chance(30) ? watch.read_head() : watch.head();
      const uint64_t pick = rng.range(0, 99);
      if (pick < 70) {
        uint32_t seq = 0;
        switch (rng.range(0, 9)) {
          case 0: seq = tail; break;
          case 1: seq = tail + static_cast<uint32_t>(rng.range(1, 3)); break;
          case 2: seq = tail - 1; break;
          case 3: seq = head; break;
          case 4: seq = tail - 1 + size; break;
          case 5: seq = head + size * static_cast<uint32_t>(rng.range(1, 4)); break;
          case 6: seq = head - 1; break;
          case 7: seq = tail + 0x80000000u; break;
          case 8: seq = 0xFFFFFFFFu; break;
          default: seq = head + static_cast<uint32_t>(rng.range(0, std::max<uint32_t>(tail - head, 1) - 1)); break;
        }
        outcomes[watch.abort_job(seq).outcome]++;
      } else if (pick < 80) {
        watch.abort_queue();
      } else if (pick < 90) {
        // the newest descriptors, which fill the held aborts when fetching has stopped
        for (uint32_t k = 1; k <= 5 && k <= tail - head; k++) outcomes[watch.abort_job(tail - k).outcome]++;
      } else {
        watch.post(short_job(env, fast));
        watch.ring();
      }

      // a doorbell right behind the abort posts jobs that run normally
      if (rng.chance(50)) {
        const uint32_t more = static_cast<uint32_t>(rng.range(1, size));
        for (uint32_t m = 0; m < more; m++) watch.post(short_job(env, fast));
        watch.ring();
      }
      if (rng.chance(30)) env.h.run(rng.range(0, 20));
    }
    finish_round(env, watch, name);
  }
  watch.report();
  printf("%s: abort outcomes taken %u, held %u, ignored %u, rejected %u\n", name, outcomes[0], outcomes[1],
         outcomes[2], outcomes[3]);
  if (!watch.meetings.aborts_in_flight || !outcomes[reg::kAbortHeld])
    fail(format("%s: no abort met a descriptor read in flight, or none was held", name));
}

// ABORT_JOB and ABORT_QUEUE of the descriptor being fetched, swept over the cycles after its doorbell,
// with its read request held by arready or its read data held back, and on odd offsets the ring filled
// again at once. A held abort and a queue abort leave the descriptor unread unless its read was
// requested before the abort, and the record of such a descriptor is ABORTED with TAG 0.
void test_ring_submit_abort_fetch(Env& env) {
  const char* name = "ring_submit_abort_fetch";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 1));
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  const Table table = env.create_table(904, 64, 8, mk::kFp32);
  const uint32_t offsets = static_cast<uint32_t>(env.h.options.number("offsets", 24));
  const char* const holds[] = {"no hold", "arready held", "data held"};
  const char* const states[] = {"not accepted before the abort ended",
                                "accepted or returned while the abort was written",
                                "accepted before the abort, returned after it", "returned before the abort began"};
  const char* const outcomes[] = {"taken", "held", "ignored", "rejected"};
  for (uint32_t queue = 0; queue < 2; queue++)
    for (uint32_t hold = 0; hold < 3; hold++) {
      uint32_t tally[4][4] = {};
      size_t late = watch.late_reads().size();
      uint32_t late_reads = 0;
      for (uint32_t offset = 0; offset < offsets; offset++) {
        const uint32_t seq = watch.post(short_job(env, table, false));
        const uint64_t slot = env.sq_base() + 64ull * (seq % env.sq_size());
        if (hold == 1) watch.hold_arready(env.h.cycle + offset + 300);
        if (hold == 2) env.h.control_read.delays = {{slot, 64, 300}};
        watch.ring();
        env.h.run(offset);
        env.h.apb_wait_idle();
        const uint64_t begin = env.h.cycle;
        const AbortResult result = queue ? watch.abort_queue() : watch.abort_job(seq);
        const uint32_t outcome = queue ? 0 : result.outcome;

        // on odd offsets the slots are posted again at once, behind the late descriptor data
        if (offset % 2)
          for (uint32_t j = 0; j < env.sq_size(); j++) {
            watch.post(short_job(env, table, false));
            watch.ring();
          }
        run_and_check(env);
        env.h.control_read.delays.clear();
        const DescriptorRead* read = watch.read_of(seq);
        uint32_t state = 1;
        if (!read || read->accept_cycle > result.cycle) state = 0;
        else if (read->done_cycle < begin) state = 3;
        else if (read->accept_cycle < begin && read->done_cycle > result.cycle) state = 2;
        tally[outcome][state]++;
        const bool late_read = watch.late_reads().size() != late;
        late = watch.late_reads().size();
        late_reads += late_read;
        if (env.h.verbose)
          printf("%s: %s, %s, abort %u cycles after the doorbell, written in cycles %llu to %llu: %s, read %s "
                 "(accepted %llu, returned %llu), record %s\n", name, queue ? "ABORT_QUEUE" : "ABORT_JOB",
                 holds[hold], offset, (unsigned long long)begin, (unsigned long long)result.cycle, outcomes[outcome],
                 states[state], (unsigned long long)(read ? read->accept_cycle : 0),
                 (unsigned long long)(read ? read->done_cycle : 0), env.record(seq).text().c_str());
      }
      for (uint32_t outcome = 0; outcome < 4; outcome++)
        for (uint32_t state = 0; state < 4; state++)
          if (tally[outcome][state])
            printf("%s: %s, %s: %s with the descriptor read %s: %u\n", name, queue ? "ABORT_QUEUE" : "ABORT_JOB",
                   holds[hold], outcomes[outcome], states[state], tally[outcome][state]);
      printf("%s: %s, %s: %u descriptors read after the abort that skips them\n", name,
             queue ? "ABORT_QUEUE" : "ABORT_JOB", holds[hold], late_reads);
    }
  expect_no_held_aborts(env, name);
  watch.report();
}

// checks before a halted ring is disabled: records written before the halt and the halt's log entry
void check_halted(Env& env, const char* name, uint64_t first_address, uint64_t last_address) {
  // a record issued before the halt may follow the one whose write failed
  for (size_t k = 0; k < env.record_count(); k++) {
    const mk::CompletionRecord& record = env.record(k);
    if (record.seq >= env.posted()) fail(format("%s: record %s of a job never posted", name, record.text().c_str()));
    const std::string problem = env.prediction(record.seq).check_record(record);
    if (!problem.empty())
      fail(format("%s: record %s around the halt: %s", name, record.text().c_str(), problem.c_str()));
    if (k && record.seq <= env.record(k - 1).seq)
      fail(format("%s: record %s out of order", name, record.text().c_str()));
  }
  const LogContents log = env.drain_log();
  uint32_t halts = 0;
  for (const mk::LogEntry& entry : log.entries) {
    if (entry.code == mk::kLogQueueHalted && entry.source == mk::kSourceJobEngine) {
      if (entry.detail < first_address || entry.detail > last_address)
        fail(format("%s: queue halt logged at 0x%llx, expected 0x%llx to 0x%llx", name,
                    (unsigned long long)entry.detail, (unsigned long long)first_address,
                    (unsigned long long)last_address));
      halts++;
      continue;
    }
    bool recorded = false;
    for (size_t k = 0; k < env.record_count(); k++) recorded |= env.record(k).seq == entry.seq;
    if (entry.code == mk::kLogJobAborted && recorded) continue;
    fail(format("%s: unexpected log entry after a halt: %s", name, entry.text().c_str()));
  }
  if (halts != 1) fail(format("%s: %u queue halt entries", name, halts));
}

// A halt by a descriptor read error or a completion write error while later descriptor reads are in
// flight or held by arready. RING_ENABLE can be cleared only once BUSY falls, and the ring enabled
// again, with another size at times, starts from sequence number 0.
void test_ring_submit_halt(Env& env) {
  const char* name = "ring_submit_halt";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 1));
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  Rng& rng = env.h.rng;
  const Table table = env.create_table(905, 64, 8, mk::kFp32);
  const uint64_t rounds = env.h.options.number("rounds", 12);
  uint64_t refused = 0;
  uint64_t reads_at_halt = 0;
  for (uint64_t round = 0; round < rounds; round++) {
    const uint32_t size = env.sq_size();
    const uint32_t mode = static_cast<uint32_t>(round % 3);
    env.h.control_read.knobs = Knobs();
    env.h.control_read.delays.clear();

    // awready stays high, and write responses come late enough for records to be issued behind a failing one
    Knobs writes;
    writes.latency_min = static_cast<uint32_t>(rng.range(0, 10));
    writes.latency_max = writes.latency_min + static_cast<uint32_t>(rng.range(0, 30));
    env.h.control_write.knobs = writes;

    // The first job runs and the others are fetched slowly behind it. Errors and delays are set before
    // the posts, since the environment may ring while it waits for room.
    const uint32_t first = env.posted();
    const uint32_t jobs = std::min<uint32_t>(size, static_cast<uint32_t>(rng.range(2, 6)));
    auto slot_address = [&](uint32_t j) { return env.sq_base() + 64ull * ((first + j) % size); };
    const uint32_t failing = mode == 1 ? 0 : static_cast<uint32_t>(rng.range(0, jobs - 2));
    uint64_t first_address = 0;
    uint64_t last_address = 0;
    if (mode == 1) {
      first_address = last_address = env.cq_base() + 32ull * (first % env.cq_size());
      add_error(env, error_at(first_address, kRespSlverr, true, 32));
    } else {
      first_address = slot_address(failing);
      last_address = first_address + 63;
      env.h.errors.push_back(error_at(first_address + 32 * rng.range(0, 1), kRespDecerr, false, 4));
      env.h.control_read.delays.push_back({first_address, 64, static_cast<uint32_t>(rng.range(30, 60))});
    }
    for (uint32_t j = failing + 1; j < jobs; j++)
      env.h.control_read.delays.push_back({slot_address(j), 64, static_cast<uint32_t>(rng.range(100, 500))});
    env.halted = true;
    if (env.h.verbose)
      printf("%s: round %llu: jobs %u to %u, %s of job %u at 0x%llx\n", name, (unsigned long long)round, first,
             first + jobs - 1, mode == 1 ? "completion write error" : "descriptor read error", first + failing,
             (unsigned long long)first_address);
    for (uint32_t j = 0; j < jobs; j++) watch.post(short_job(env, table, false));
    watch.ring();

    // the reads behind the failing one are requested under an arready hold
    if (mode == 2) {
      env.h.run_until([&] { return watch.read_of(first + failing) != nullptr; }, 20000, "the failing descriptor read");
      watch.hold_arready(env.h.cycle + rng.range(100, 400));
    }

    // an abort for the last descriptor, held when the halted queue has not fetched it
    if (rng.chance(50)) watch.abort_job(first + jobs - 1);
    env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
    if (watch.in_flight() || watch.holding()) reads_at_halt++;

    // RING_ENABLE 1 to 0 is refused while BUSY and taken once it falls, which on a halted queue it never
    // rises again
    bool disabled = false;
    const uint64_t begin = env.h.cycle;
    while (!disabled) {
      if (env.h.cycle - begin > 100000) fail(format("%s: RING_ENABLE still refused after 100000 cycles", name));
      const bool busy = env.read(reg::kStatus) & reg::kStatusBusy;
      disabled = watch.try_disable();
      if (!disabled && !busy) fail(format("%s: RING_ENABLE 1 to 0 refused on a halted queue with BUSY low", name));
      refused += !disabled;
      if (!disabled) env.h.run(rng.range(0, 40));
    }
    if (!(env.read(reg::kIrqStatus) & reg::kIrqQueueHalt)) fail(format("%s: QUEUE_HALT clear after the halt", name));
    const uint32_t cq_tail = env.read(reg::kCqTail);
    if (cq_tail != watch.counted_records())
      fail(format("%s: CQ_TAIL %u after the halt, expected the %u records issued before it and acknowledged in order",
                  name, cq_tail, watch.counted_records()));
    const uint32_t held = (env.read(reg::kAbortStatus) >> 4) & 7;
    if (held) fail(format("%s: %u aborts still held with the ring disabled", name, held));

    // nothing more is fetched or written with the ring disabled
    const size_t records = env.record_count();
    const uint64_t rows = env.h.row[0].bursts_accepted + env.h.row[1].bursts_accepted;
    env.h.run(300);
    if (env.record_count() != records || env.h.row[0].bursts_accepted + env.h.row[1].bursts_accepted != rows)
      fail(format("%s: records or row reads after RING_ENABLE was cleared", name));
    check_halted(env, name, first_address, last_address);

    // enabled again, at times with another ring size
    clear_errors(env);
    env.h.control_read.delays.clear();
    watch.hold_arready(0);
    env.write(reg::kIrqStatus, reg::kIrqAll);
    env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
    if (rng.chance(40)) {
      env.configure(static_cast<uint32_t>(rng.range(1, 4)), 8);
      watch.enabled();
    } else {
      watch.enable();
    }
    for (uint32_t j = 0; j < 2 * env.sq_size() + 1; j++) {
      const uint32_t seq = watch.post(short_job(env, table));
      if (j == 0 && seq != 0) fail(format("%s: first job after enabling the ring posted as %u", name, seq));
      if (rng.chance(60)) watch.ring();
    }
    watch.ring();
    finish_round(env, watch, name);
  }
  watch.report();
  printf("%s: %llu refused RING_ENABLE clears, %llu halts with a descriptor read in flight or held\n", name,
         (unsigned long long)refused, (unsigned long long)reads_at_halt);
  if (!reads_at_halt || !refused) fail(format("%s: no halt met a descriptor read in flight or a refused clear", name));
  watch.check_quiet_after_halt();
}

// The halt swept across the work around it: a doorbell moved cycle by cycle over the error response of
// a completion write, and the error of a descriptor read moved over the record of the job ahead of it and
// the fetch of the one behind. The queue halts two cycles after the response, so no descriptor read is
// offered after that cycle, and at most four record writes requested before it follow.
void test_ring_submit_halt_window(Env& env) {
  const char* name = "ring_submit_halt_window";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 2));
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  const Table table = env.create_table(910, 64, 8, mk::kFp32);
  const uint32_t offsets = static_cast<uint32_t>(env.h.options.number("offsets", 40));
  const char* const causes[] = {"completion write error", "descriptor read error"};
  for (uint32_t cause = 0; cause < 2; cause++)
    for (uint32_t offset = 0; offset < offsets; offset++) {
      Knobs writes;
      writes.latency_min = writes.latency_max = 16;
      env.h.control_write.knobs = writes;
      env.h.control_read.knobs = Knobs();
      env.halted = true;
      if (cause == 0) {
        add_error(env, error_at(env.cq_base(), kRespSlverr, true, 32));
        watch.post(env.build_job(spec_for(table, {})));
        watch.ring();
        env.h.run(offset);
        watch.post(env.build_job(spec_for(table, {})));
        watch.ring();
      } else {
        const uint64_t failing = env.sq_base() + 64;
        env.h.errors.push_back(error_at(failing, kRespDecerr, false, 4));
        env.h.control_read.delays = {{failing, 64, offset}};
        watch.post(env.build_job(spec_for(table, env.random_bags(2, 1, 3, table.rows()))));
        watch.post(env.build_job(spec_for(table, {})));
        watch.post(env.build_job(spec_for(table, {})));
        watch.ring();
      }
      env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 20000, "HALTED");
      env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 20000, "BUSY to fall");
      if (!watch.try_disable()) fail(format("%s: RING_ENABLE 1 to 0 refused with BUSY low", name));
      const uint32_t cq_tail = env.read(reg::kCqTail);
      if (env.h.verbose)
        printf("%s: %s, offset %u: %zu records written, CQ_TAIL %u\n", name, causes[cause], offset,
               env.record_count(), cq_tail);
      if (cq_tail != watch.counted_records())
        fail(format("%s: %s, offset %u: CQ_TAIL %u after the halt, expected the %u records issued before it and "
                    "acknowledged in order", name, causes[cause], offset, cq_tail, watch.counted_records()));
      check_halted(env, name, cause == 0 ? env.cq_base() : env.sq_base() + 64,
                   cause == 0 ? env.cq_base() : env.sq_base() + 127);
      clear_errors(env);
      env.h.control_read.delays.clear();
      env.write(reg::kIrqStatus, reg::kIrqAll);
      watch.enable();
    }
  watch.report();
  watch.check_quiet_after_halt();
}

// RING_ENABLE written with 1 while enabled changes nothing, and RING_ENABLE cleared right after a
// doorbell is refused while BUSY. A clear that is taken stops every fetch.
void test_ring_submit_enable(Env& env) {
  const char* name = "ring_submit_enable";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 1));
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  Rng& rng = env.h.rng;
  const Table table = env.create_table(906, 64, 8, mk::kFp32);
  const uint32_t size = env.sq_size();

  // 1 to 1 with descriptors in flight
  for (uint32_t round = 0; round < 16; round++) {
    shake_control_reads(env);
    for (uint32_t j = 0; j < size; j++) watch.post(short_job(env, table));
    watch.ring();
    env.h.run(rng.range(0, 10));
    env.write(reg::kControl, 1);
    const uint32_t tail = env.read(reg::kSqTail);
    if (tail != watch.tail()) fail(format("%s: SQ_TAIL %u after RING_ENABLE was written with 1, expected %u", name,
                                          tail, watch.tail()));
    watch.read_head();
    finish_round(env, watch, name);
  }

  // 1 to 0 at each cycle after a doorbell, and with the descriptor request held by arready
  const uint32_t offsets = static_cast<uint32_t>(env.h.options.number("offsets", 24));
  std::map<uint32_t, std::vector<uint32_t>> taken;
  for (uint32_t offset = 0; offset < 2 * offsets; offset++) {
    env.h.control_read.knobs = Knobs();
    env.h.control_read.delays.clear();
    const uint32_t first = watch.tail();
    const uint32_t jobs = static_cast<uint32_t>(rng.range(1, size));
    for (uint32_t j = 0; j < jobs; j++) watch.post(short_job(env, table, false));
    if (offset >= offsets) watch.hold_arready(env.h.cycle + 200);
    watch.ring();
    env.h.run(offset % offsets);
    const size_t records = env.record_count();
    if (!watch.try_disable()) {
      finish_round(env, watch, name);
      continue;
    }

    // the clear was taken: descriptors not fetched are dropped and nothing more is read or written
    const uint32_t head = env.read(reg::kSqHead);
    taken[offset].push_back(head - first);
    const uint64_t rows = env.h.row[0].bursts_accepted + env.h.row[1].bursts_accepted;
    env.h.run(300);
    if (env.record_count() != records || env.h.row[0].bursts_accepted + env.h.row[1].bursts_accepted != rows)
      fail(format("%s: records or row reads after RING_ENABLE was cleared %u cycles after a doorbell", name, offset));
    for (size_t k = 0; k < env.record_count(); k++) {
      const std::string problem = env.prediction(static_cast<uint32_t>(k)).check_record(env.record(k));
      if (!problem.empty()) fail(format("%s: record %zu: %s", name, k, problem.c_str()));
    }
    env.drain_log();
    env.write(reg::kIrqStatus, reg::kIrqAll);
    watch.enable();
    for (uint32_t j = 0; j < size; j++) watch.post(short_job(env, table));
    watch.ring();
    finish_round(env, watch, name);
  }
  for (const auto& [offset, fetched] : taken)
    for (uint32_t count : fetched)
      printf("%s: RING_ENABLE cleared %u cycles after a doorbell%s, taken with %u of the posted descriptors "
             "fetched\n", name, offset % offsets, offset >= offsets ? " under an arready hold" : "", count);
  watch.report();
}

// Aborts, doorbells and CQ_HEAD writes while RING_ENABLE is 0 after a halt that left descriptors posted
// and not fetched. Nothing is read or written while the ring is disabled, and none of it reaches the jobs
// posted once the ring is enabled again, which take the same sequence numbers.
void test_ring_submit_disabled(Env& env) {
  const char* name = "ring_submit_disabled";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 3));
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  Rng& rng = env.h.rng;
  const Table table = env.create_table(908, 64, 8, mk::kFp32);
  const uint32_t size = env.sq_size();
  const uint64_t rounds = env.h.options.number("rounds", 10);
  std::map<uint32_t, uint32_t> outcomes;
  std::map<uint32_t, uint32_t> disabled_outcomes;
  uint32_t held_none = 0;
  for (uint64_t round = 0; round < rounds; round++) {
    // the queue halts on its first descriptor with the others posted behind it
    const uint32_t jobs = static_cast<uint32_t>(rng.range(2, size));
    env.h.errors.push_back(error_at(env.sq_base(), kRespSlverr, false, 4));
    env.h.control_read.delays = {{env.sq_base(), 64, static_cast<uint32_t>(rng.range(0, 100))}};
    env.halted = true;
    for (uint32_t j = 0; j < jobs; j++) watch.post(short_job(env, table, false));
    watch.ring();
    if (rng.chance(50)) outcomes[watch.abort_job(static_cast<uint32_t>(rng.range(1, jobs - 1))).outcome]++;
    env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 100000, "BUSY to fall");
    if (!watch.try_disable()) fail(format("%s: RING_ENABLE 1 to 0 refused with BUSY low", name));
    check_halted(env, name, env.sq_base(), env.sq_base() + 63);
    clear_errors(env);
    env.h.control_read.delays.clear();

    // commands to the disabled ring
    const size_t records = env.record_count();
    const uint64_t control_reads = env.h.control_read.bursts_accepted;
    for (uint32_t a = 0; a < 6; a++) {
      switch (rng.range(0, 4)) {
        case 0:
          watch.abort_queue();
          break;
        case 1: {
          const AbortResult result = watch.abort_job(static_cast<uint32_t>(rng.range(0, jobs + 2)));
          disabled_outcomes[result.outcome]++;
          if (result.outcome == reg::kAbortHeld && result.held == 0) held_none++;
          break;
        }
        case 2:
          if (!env.h.apb_write(reg::kSqTail, static_cast<uint32_t>(rng.range(0, size))).error)
            fail(format("%s: SQ_TAIL write accepted with RING_ENABLE 0", name));
          break;
        case 3:
          if (!env.h.apb_write(reg::kCqHead, static_cast<uint32_t>(rng.range(0, jobs))).error)
            fail(format("%s: CQ_HEAD write accepted with RING_ENABLE 0", name));
          break;
        default:
          env.write(reg::kControl, 0);
          break;
      }
      env.h.run(rng.range(0, 50));
    }
    env.h.run(300);
    if (env.record_count() != records || env.h.control_read.bursts_accepted != control_reads ||
        env.h.control_write.outstanding())
      fail(format("%s: control traffic while RING_ENABLE is 0", name));
    if ((env.read(reg::kAbortStatus) >> 4) & 7) fail(format("%s: an abort held while RING_ENABLE is 0", name));
    env.drain_log();
    env.write(reg::kIrqStatus, reg::kIrqAll);

    // the jobs of the enabled ring run normally
    watch.enable();
    const uint32_t fresh = static_cast<uint32_t>(rng.range(jobs, size + 2));
    for (uint32_t j = 0; j < fresh; j++) {
      watch.post(short_job(env, table));
      if (rng.chance(50)) watch.ring();
    }
    watch.ring();
    finish_round(env, watch, name);
    for (uint32_t seq = 0; seq < fresh; seq++)
      if (env.record(seq).code() == mk::kStatusAborted)
        fail(format("%s: job %u of the enabled ring ended ABORTED", name, seq));
    if (!watch.try_disable()) fail(format("%s: RING_ENABLE 1 to 0 refused with every job complete", name));
    watch.enable();
  }
  watch.report();
  printf("%s: abort outcomes on the halted ring taken %u, held %u, ignored %u, rejected %u\n", name, outcomes[0],
         outcomes[1], outcomes[2], outcomes[3]);
  printf("%s: abort outcomes with RING_ENABLE 0 taken %u, held %u (%u of them with no abort counted as held), "
         "ignored %u, rejected %u\n", name, disabled_outcomes[0], disabled_outcomes[1], held_none,
         disabled_outcomes[2], disabled_outcomes[3]);
}

// A Q-Channel request whose decision falls on a doorbell and the fetch it starts. The block may accept
// only with every posted descriptor fetched and its job complete, and with no transfer outstanding.
void test_ring_submit_qchannel(Env& env) {
  const char* name = "ring_submit_qchannel";
  const uint32_t sq_log = static_cast<uint32_t>(env.h.options.number("sq_log", 1));
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, false, sq_log, 8);
  FetchWatch watch(env, name);
  env.auto_consume = false;
  const Table table = env.create_table(909, 64, 8, mk::kFp32);
  const uint32_t offsets = static_cast<uint32_t>(env.h.options.number("offsets", 48));
  uint32_t accepted = 0;
  for (uint32_t hold = 0; hold < 2; hold++)
    for (uint32_t offset = 0; offset < offsets; offset++) {
      const uint32_t seq = watch.post(short_job(env, table, false));
      if (hold) watch.hold_arready(env.h.cycle + 100);

      // qreqn falls a number of cycles after the doorbell starts on APB
      env.h.apb_wait_idle();
      const uint32_t value = env.posted();
      bool rung = false;
      env.h.apb_start(true, reg::kSqTail, value, 0xF, [&](const ApbResult& result) {
        if (result.error) fail(format("%s: doorbell of %u completed with pslverr", name, value));
        watch.rang(value, result.end_cycle, result.end_cycle);
        rung = true;
      });
      env.h.run(offset);
      env.h.set_qreqn(false);
      env.h.run_until([&] { return !env.h.qacceptn() || env.h.qdeny(); }, 2000, "a Q-Channel accept or deny");
      if (!env.h.qacceptn()) {
        accepted++;
        if (!rung || env.record_count() != seq + 1 || watch.in_flight() || env.h.control_read.outstanding() ||
            env.h.control_write.outstanding())
          fail(format("%s: Q-Channel accepted %u cycles after the doorbell of job %u started, with the doorbell %s, "
                      "%zu records and %zu descriptor reads outstanding", name, offset, seq,
                      rung ? "done" : "on APB", env.record_count(), watch.in_flight()));
      }
      env.h.release_quiescence();
      env.h.apb_wait_idle();
      watch.hold_arready(0);
      env.ring();
      env.wait_all();
      env.set_cq_head(static_cast<uint32_t>(env.record_count()));
      env.check_all();
    }
  printf("%s: %u of %u requests accepted\n", name, accepted, 2 * offsets);
  watch.report();
  if (!accepted || accepted == 2 * offsets) fail(format("%s: the requests were all accepted or all denied", name));
}

// A doorbell of 65,536 descriptors to an empty ring of 65,536, the largest legal step, then a queue
// abort that ends every descriptor not yet fetched.
void test_ring_submit_full_ring(Env& env) {
  const char* name = "ring_submit_full_ring";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "fast")));
  start(env, false, 16, 16);
  FetchWatch watch(env, name);
  const Table table = env.create_table(907, 64, 8, mk::kFp32);
  const uint32_t size = env.sq_size();

  // one past a full ring is refused and the full ring is taken
  for (uint32_t value : {size + 1, size * 2, 0x80000000u, 0xFFFFFFFFu}) {
    if (!env.h.apb_write(reg::kSqTail, value).error)
      fail(format("%s: SQ_TAIL write of %u accepted in an empty ring of %u", name, value, size));
  }
  for (uint32_t j = 0; j < size; j++) watch.post(env.build_job(spec_for(table, {})));
  watch.ring();
  env.h.run(3000);
  watch.read_head();
  watch.abort_queue();
  env.wait_all(20000000);
  env.check_all();
  const uint32_t head = watch.read_head();
  if (head != size) fail(format("%s: SQ_HEAD %u after a full ring, expected %u", name, head, size));
  uint32_t aborted = 0;
  for (uint32_t seq = 0; seq < size; seq++) aborted += env.record(seq).code() == mk::kStatusAborted;
  printf("%s: %u of %u jobs ended by the queue abort\n", name, aborted, size);

  // the ring keeps working past the full lap
  for (uint32_t j = 0; j < 8; j++) watch.post(short_job(env, table));
  watch.ring();
  finish_round(env, watch, name);
  watch.report();
}

const TestRegistration registrations[] = {
    {"ring_submit_doorbells", test_ring_submit_doorbells},
    {"ring_submit_slot_reuse", test_ring_submit_slot_reuse},
    {"ring_submit_aborts", test_ring_submit_aborts},
    {"ring_submit_abort_fetch", test_ring_submit_abort_fetch},
    {"ring_submit_halt", test_ring_submit_halt},
    {"ring_submit_halt_window", test_ring_submit_halt_window},
    {"ring_submit_enable", test_ring_submit_enable},
    {"ring_submit_disabled", test_ring_submit_disabled},
    {"ring_submit_qchannel", test_ring_submit_qchannel},
    {"ring_submit_full_ring", test_ring_submit_full_ring},
};

}  // namespace

}  // namespace tb
