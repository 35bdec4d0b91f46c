#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

// count register values by write cycle
class CountHistory {
 public:
  void set(uint64_t cycle, uint32_t value) { values_.push_back({cycle, value}); }

  // a request in a later cycle than the write sees its value
  uint32_t at(uint64_t cycle) const {
    uint32_t value = 0;
    for (const auto& [written, held] : values_)
      if (written < cycle) value = held;
    return value;
  }
  uint32_t last() const { return values_.empty() ? 0 : values_.back().second; }

 private:
  std::vector<std::pair<uint64_t, uint32_t>> values_;
};

// Descriptor reads and record offers, checked against the SQ_TAIL or CQ_HEAD held when each was made.
// Problems are collected rather than raised, so that a failing run also reports what the block did next.
class RingWatch {
 public:
  explicit RingWatch(Env& env) : env_(env) {
    previous_read_ = env.h.control_read.on_request;
    previous_data_ = env.h.control_write.on_data;
    env.h.control_read.on_request = [this](const ReadBurst& burst, uint64_t cycle) {
      on_read(burst, cycle);
      if (previous_read_) previous_read_(burst, cycle);
    };
    env.h.control_write.on_data = [this](WriteBurst& burst) {
      on_record(burst);
      if (previous_data_) previous_data_(burst);
    };
  }

  ~RingWatch() {
    env_.h.control_read.on_request = previous_read_;
    env_.h.control_write.on_data = previous_data_;
  }

  uint32_t descriptor_reads = 0;
  uint32_t records_offered = 0;
  // awvalid cycle of each record
  std::vector<uint64_t> offer_cycles;
  // arready held once this many descriptor reads are accepted
  uint32_t hold_after_reads = UINT32_MAX;

  void problem(const std::string& text) {
    if (shown_ < 8) problems_ += (problems_.empty() ? " " : "; ") + text;
    else hidden_++;
    shown_++;
  }

  std::string problems() const {
    std::string text = problems_;
    if (hidden_) text += format("; and %u more", hidden_);
    if (!failure_.empty()) text += (text.empty() ? " " : "; then ") + failure_;
    return text;
  }

  void ring() {
    env_.ring();
    tail_.set(env_.h.cycle - 1, env_.posted());
  }

  // CQ_TAIL may count a record a few cycles after its write response
  void consume(uint32_t value) {
    env_.h.run_until([&] { return env_.read(reg::kCqTail) >= value; }, 2000, "CQ_TAIL to count the records");
    env_.set_cq_head(value);
    head_.set(env_.h.cycle - 1, value);
  }

  // backward write, refused and without effect
  ApbResult write_back(uint32_t address, uint32_t value) {
    const bool tail = address == reg::kSqTail;
    const char* name = tail ? "SQ_TAIL" : "CQ_HEAD";
    CountHistory& history = tail ? tail_ : head_;
    const uint32_t held = history.last();
    const ApbResult result = env_.h.apb_write(address, value);
    if (!result.error) {
      problem(format("%s write of %u, holding %u, completed without pslverr in cycle %llu", name, value, held,
                     (unsigned long long)result.end_cycle));
      history.set(result.end_cycle, value);
    }
    const uint32_t now = env_.read(address);
    if (now != held) problem(format("%s reads %u after the write of %u, expected %u", name, now, value, held));
    if (now != history.last()) history.set(result.end_cycle, now);
    return result;
  }

  // write of the value held, accepted
  void write_same(uint32_t address) {
    const bool tail = address == reg::kSqTail;
    const uint32_t held = (tail ? tail_ : head_).last();
    const ApbResult result = env_.h.apb_write(address, held);
    const uint32_t now = env_.read(address);
    if (result.error || now != held)
      problem(format("%s write of the value held (%u): pslverr %d, reads %u", tail ? "SQ_TAIL" : "CQ_HEAD", held,
                     result.error, now));
  }

  // stretch whose failure joins the problems
  std::string collect(const std::function<void()>& stretch) {
    try {
      stretch();
    } catch (const TestFailure& failure) {
      failure_ = failure.message;
    }
    return problems();
  }

  void finish(const char* what, const std::function<void()>& stretch) {
    const std::string found = collect(stretch);
    if (!found.empty()) fail(std::string(what) + ":" + found);
  }

 private:
  void on_read(const ReadBurst& burst, uint64_t cycle) {
    if (burst.id != 0) return;
    const uint32_t count = descriptor_reads++;
    const uint64_t slot = env_.sq_base() + 64ull * (count % env_.sq_size());
    if (burst.address != slot)
      problem(format("descriptor read %u at 0x%llx, expected 0x%llx", count, (unsigned long long)burst.address,
                     (unsigned long long)slot));
    const uint32_t tail = tail_.at(cycle);
    if (count >= tail)
      problem(format("descriptor %u (slot %u) read in cycle %llu with SQ_TAIL %u", count, count % env_.sq_size(),
                     (unsigned long long)cycle, tail));
    if (descriptor_reads == hold_after_reads) env_.h.control_read.hold_address = true;
  }

  void on_record(WriteBurst& burst) {
    if (burst.id != 0) return;
    const uint32_t count = records_offered++;
    offer_cycles.push_back(burst.valid_cycle);
    const uint32_t head = head_.at(burst.valid_cycle);
    if (count - head >= env_.cq_size())
      problem(format("record %u offered in cycle %llu with CQ_HEAD %u, over the unconsumed record %u", count,
                     (unsigned long long)burst.valid_cycle, head, count - env_.cq_size()));
    const mk::CompletionRecord record = mk::CompletionRecord::decode(burst.data.data());
    if (record.seq != count) problem(format("record %u carries seq %u", count, record.seq));
  }

  Env& env_;
  std::function<void(const ReadBurst&, uint64_t)> previous_read_;
  std::function<void(WriteBurst&)> previous_data_;
  CountHistory tail_;
  CountHistory head_;
  std::string problems_;
  std::string failure_;
  uint32_t shown_ = 0;
  uint32_t hidden_ = 0;
};

void expect_value(Env& env, uint32_t address, uint32_t expected, const char* what) {
  const uint32_t value = env.read(address);
  if (value != expected) fail(format("%s: 0x%04x reads %u, expected %u", what, address, value, expected));
}

// SQ_TAIL written back below descriptors whose reads wait at the pins, or in flight with their data
// held back

class DescriptorHold {
 public:
  DescriptorHold(Env& env, RingWatch& watch, bool in_flight) : env_(env), watch_(watch), in_flight_(in_flight) {}

  void start() {
    base_ = watch_.descriptor_reads;
    if (in_flight_) {
      env_.h.control_read.hold_data = true;
      watch_.hold_after_reads = base_ + 2;
    } else {
      env_.h.control_read.hold_address = true;
    }
  }

  // reads held where the case needs them, none fetched
  void check(uint32_t sq_head) {
    ReadSubordinate& control = env_.h.control_read;
    const uint32_t reads = watch_.descriptor_reads - base_;
    if (in_flight_ && (reads != 2 || control.outstanding() != 2))
      fail(format("%u descriptor reads accepted and %zu outstanding, expected two held in flight", reads,
                  control.outstanding()));
    if (!in_flight_ && (reads != 0 || !control.address_waiting()))
      fail(format("%u descriptor reads accepted and arvalid %s, expected the first read waiting at the pins", reads,
                  control.address_waiting() ? "waiting" : "low"));
    expect_value(env_, reg::kSqHead, sq_head, "SQ_HEAD with the descriptor reads held");
  }

  void release() {
    env_.h.control_read.hold_address = false;
    env_.h.control_read.hold_data = false;
    watch_.hold_after_reads = UINT32_MAX;
  }

 private:
  Env& env_;
  RingWatch& watch_;
  bool in_flight_;
  uint32_t base_ = 0;
};

void tail_back(Env& env, bool in_flight) {
  const uint32_t jobs = 4;
  start(env, false, 4, 4);
  env.auto_consume = false;
  const Table table = env.create_table(160, 64, 16, mk::kFp32);
  RowTraffic traffic(env);
  RingWatch watch(env);
  DescriptorHold hold(env, watch, in_flight);

  for (uint32_t job = 0; job < jobs; job++) env.post(env.build_job(spec_for(table, {{5 * job + 2}})));
  hold.start();
  watch.ring();
  const uint64_t doorbell = env.h.cycle - 1;
  env.h.run(doorbell + 30 - env.h.cycle);
  hold.check(0);
  env.h.run(doorbell + 40 - env.h.cycle);

  // no record is consumed, so a block that reads past SQ_TAIL fills the completion ring with reruns
  uint32_t highest = 0;
  const std::string found = watch.collect([&] {
    watch.write_back(reg::kSqTail, 1);
    hold.release();
    bool passed = false;
    const uint64_t end = env.h.cycle + 3000;
    while (env.h.cycle < end) {
      const uint32_t head = env.read(reg::kSqHead);
      const uint32_t tail = env.read(reg::kSqTail);
      highest = std::max(highest, head);
      if (!passed && (tail - head > env.sq_size() || head > jobs)) {
        passed = true;
        watch.problem(
            format("SQ_HEAD %u passed SQ_TAIL %u in cycle %llu", head, tail, (unsigned long long)env.h.cycle));
      }
      env.h.run(16);
    }
    if (watch.descriptor_reads != jobs || env.record_count() != jobs)
      watch.problem(format("%u descriptor reads and %zu records after 3000 cycles, expected %u each",
                           watch.descriptor_reads, env.record_count(), jobs));
  });
  if (!found.empty())
    fail(format("SQ_TAIL written back from 4 to 1 (%u descriptor reads, %zu records, SQ_HEAD up to %u):",
                watch.descriptor_reads, env.record_count(), highest) +
         found);

  env.auto_consume = true;
  run_and_check(env);
  if (traffic.bursts() != jobs) fail(format("%zu row bursts for %u jobs of one row each", traffic.bursts(), jobs));

  // back to exactly SQ_HEAD, then the value held
  for (uint32_t job = 0; job < jobs; job++) env.post(env.build_job(spec_for(table, {{5 * job + 3}})));
  hold.start();
  watch.ring();
  const uint64_t second = env.h.cycle - 1;
  env.h.run(second + 30 - env.h.cycle);
  hold.check(jobs);
  watch.finish("SQ_TAIL written back from 8 to SQ_HEAD", [&] {
    watch.write_back(reg::kSqTail, jobs);
    watch.write_same(reg::kSqTail);
    hold.release();
    run_and_check(env);
    if (watch.descriptor_reads != 2 * jobs || traffic.bursts() != 2 * jobs)
      watch.problem(format("%u descriptor reads and %zu row bursts for %u jobs", watch.descriptor_reads,
                           traffic.bursts(), 2 * jobs));
  });
}

void test_ring_tail_back_waiting(Env& env) { tail_back(env, false); }

void test_ring_tail_back_in_flight(Env& env) { tail_back(env, true); }

// CQ_HEAD written back while records of committed jobs wait to be written

void post_empty_jobs(Env& env, const Table& table, uint32_t count) {
  for (uint32_t job = 0; job < count; job++) env.post(env.build_job(spec_for(table, {})));
}

void test_ring_head_back_held(Env& env) {
  const uint32_t ring = 4;
  start(env, false, 4, 2);
  env.auto_consume = false;
  const Table table = env.create_table(161, 16, 16, mk::kFp32);
  RingWatch watch(env);

  // records 0 to 3 written and consumed
  post_empty_jobs(env, table, ring);
  watch.ring();
  env.wait_records(ring);
  watch.consume(ring);

  // records 4 to 7 committed with room, their addresses held at awready
  env.h.control_write.hold_address = true;
  post_empty_jobs(env, table, ring);
  watch.ring();
  env.h.run(300);
  expect_value(env, reg::kSqHead, 2 * ring, "SQ_HEAD 300 cycles after the doorbell");
  expect_value(env, reg::kCqTail, ring, "CQ_TAIL with the record addresses held");
  if (!env.h.control_write.address_waiting()) fail("no record address waiting at awready");

  watch.finish("CQ_HEAD written back from 4 to 1", [&] {
    watch.write_back(reg::kCqHead, 1);
    env.h.run(20);
    env.h.control_write.hold_address = false;
    env.wait_records(2 * ring, 3000);
    env.h.run(100);
    const uint32_t head = env.read(reg::kCqHead);
    const uint32_t tail = env.read(reg::kCqTail);
    if (head != ring || tail != 2 * ring || watch.records_offered != 2 * ring)
      watch.problem(format("CQ_HEAD %u, CQ_TAIL %u and %u records offered, expected %u, %u and %u", head, tail,
                           watch.records_offered, ring, 2 * ring, 2 * ring));
  });

  env.auto_consume = true;
  run_and_check(env);
}

// One run without stalls, in which CQ_HEAD is written back from 4 to `value` and the write completes
// `landing` cycles after the doorbell of records 4 to 7 (no write for 0). The offers and the write's
// cycle are returned relative to the doorbell.
std::string head_back_race(Env& env, uint64_t landing, uint32_t value, std::vector<uint64_t>& offers,
                           uint64_t& written) {
  const uint32_t ring = 4;
  start(env, false, 4, 2);
  env.auto_consume = false;
  const Table table = env.create_table(162, 16, 16, mk::kFp32);
  RingWatch watch(env);
  uint64_t doorbell = 0;
  written = 0;
  const std::string found = watch.collect([&] {
    post_empty_jobs(env, table, ring);
    watch.ring();
    env.wait_records(ring);
    watch.consume(ring);

    post_empty_jobs(env, table, ring);
    watch.ring();
    doorbell = env.h.cycle - 1;
    if (landing) {
      if (doorbell + landing - 1 < env.h.cycle)
        fail(format("a write cannot complete %llu cycles after the doorbell", (unsigned long long)landing));
      env.h.run(doorbell + landing - 1 - env.h.cycle);
      written = watch.write_back(reg::kCqHead, value).end_cycle - doorbell;
    }
    env.wait_records(2 * ring, 3000);
    env.h.run(50);
    expect_value(env, reg::kCqHead, ring, "CQ_HEAD after the race");
    expect_value(env, reg::kCqTail, 2 * ring, "CQ_TAIL after the race");
    env.auto_consume = true;
    run_and_check(env);
  });
  offers.clear();
  for (size_t count = ring; count < watch.offer_cycles.size(); count++)
    offers.push_back(watch.offer_cycles[count] - doorbell);
  return found;
}

void test_ring_head_back_race(Env& env) {
  env.h.set_knobs(knobs_for("zero"));
  std::vector<uint64_t> offers;
  uint64_t written = 0;
  const std::string reference = head_back_race(env, 0, 0, offers, written);
  if (!reference.empty()) fail("run without a backward write:" + reference);
  if (offers.size() != 4) fail(format("%zu records offered after the doorbell, expected 4", offers.size()));
  const std::vector<uint64_t> reference_offers = offers;

  // Around the offer of record k (5 to 7), CQ_HEAD goes back to k - 4, the lowest value within one
  // ring of CQ_TAIL there, so that record k would have no room.
  std::string problems;
  std::string swept;
  for (uint32_t k = 5; k <= 7; k++) {
    const uint64_t offer = reference_offers[k - 4];
    const uint64_t first = std::max<uint64_t>(offer, 6) - 4;
    std::set<uint64_t> distances;
    swept += format(" +%llu to +%llu", (unsigned long long)first, (unsigned long long)(offer + 1));
    for (uint64_t landing = first; landing <= offer + 1; landing++) {
      const std::string found = head_back_race(env, landing, k - 4, offers, written);
      if (!found.empty())
        problems += format(" [CQ_HEAD 4 to %u in +%llu]", k - 4, (unsigned long long)written) + found;
      if (offers.size() > k - 4 && offers[k - 4] > written) distances.insert(offers[k - 4] - written);
    }
    if (!distances.count(1) || !distances.count(2) || !distances.count(3))
      problems += format(" [record %u] no write completed one, two and three cycles before its offer", k);
  }
  std::string offered;
  for (uint64_t offer : reference_offers) offered += format(" +%llu", (unsigned long long)offer);
  printf("records 4 to 7 offered at%s after the doorbell, writes completed at%s\n", offered.c_str(), swept.c_str());
  if (!problems.empty()) fail("CQ_HEAD written back near record offers:" + problems);
}

const TestRegistration ring_tail_back_waiting("ring_tail_back_waiting", test_ring_tail_back_waiting);
const TestRegistration ring_tail_back_in_flight("ring_tail_back_in_flight", test_ring_tail_back_in_flight);
const TestRegistration ring_head_back_held("ring_head_back_held", test_ring_head_back_held);
const TestRegistration ring_head_back_race("ring_head_back_race", test_ring_head_back_race);

}  // namespace

}  // namespace tb
