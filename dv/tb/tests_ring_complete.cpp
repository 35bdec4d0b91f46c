#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

// one record write, address to answer
struct RecordWrite {
  uint64_t offered = 0;
  uint64_t accepted = 0;
  bool data = false;
  uint32_t seq = 0;
  bool answered = false;
  uint64_t answer_cycle = 0;
  uint32_t response = 0;
};

enum class JobKind { kGather, kEmpty, kInvalid };

// record writes in flight at most, and the halt's delay after a failing answer
constexpr uint32_t kRecordsInFlight = 4;
constexpr uint64_t kHaltDelay = 2;

// Record writes and the completion ring registers. The watch keeps its own view of CQ_HEAD, checks
// each record write against it, and gates the control manager's write channels, so that a register
// write can be placed on a chosen cycle of a record's life.
class RingWatch {
 public:
  RingWatch(Env& env, const char* name) : env_(env), name_(name) {
    WriteSubordinate& port = env_.h.control_write;
    forward_address_ = port.on_address;
    forward_data_ = port.on_data;
    forward_response_ = port.on_response;
    port.on_address = [this](const AddressChannel& aw, uint64_t cycle) {
      if (forward_address_) forward_address_(aw, cycle);
      if (aw.id == 0) on_address(aw, cycle);
    };
    port.on_data = [this](WriteBurst& burst) {
      if (forward_data_) forward_data_(burst);
      if (burst.id == 0) on_data(burst);
    };
    port.on_response = [this](const WriteBurst& burst, uint64_t cycle) {
      if (forward_response_) forward_response_(burst, cycle);
      if (burst.id == 0) on_response(burst, cycle);
    };
    hook_ = env_.h.cycle_hooks.size();
    env_.h.cycle_hooks.push_back([this] { on_cycle(); });
    ready_ = port.knobs.ready_percent;
    valid_ = port.knobs.valid_percent;
    restart();
  }

  ~RingWatch() { stop(); }

  // CQ_HEAD handed back to the environment
  void stop() {
    if (stopped_) return;
    stopped_ = true;
    WriteSubordinate& port = env_.h.control_write;
    port.on_address = forward_address_;
    port.on_data = forward_data_;
    port.on_response = forward_response_;
    env_.h.cycle_hooks[hook_] = [] {};
    port.knobs.ready_percent = ready_;
    port.knobs.valid_percent = valid_;
  }

  std::vector<RecordWrite> writes;
  uint32_t head = 0;
  uint32_t tail_seen = 0;
  // first error answer, or UINT64_MAX
  uint64_t error_cycle = UINT64_MAX;
  // record event cycles
  std::set<uint64_t> offer_cycles, accept_cycles, answer_cycles;

  uint32_t size() const { return env_.cq_size(); }

  // counts start again from zero
  void restart() {
    writes.clear();
    head = 0;
    tail_seen = 0;
    heads_ = {{0, 0}};
    error_cycle = UINT64_MAX;
    offering_ = false;
  }

  // record and answer gates
  void gate_records(bool open) {
    records_open_ = open;
    apply_gates();
  }
  void gate_answers(bool open) {
    answers_open_ = open;
    apply_gates();
  }
  void open_all() {
    records_open_ = answers_open_ = true;
    apply_gates();
  }

  // action after a number of cycles
  void after(uint64_t cycles, std::function<void()> action) {
    if (cycles == 0) action();
    else actions_[env_.h.cycle + cycles].push_back(std::move(action));
  }

  // records counted by a cycle
  uint32_t counted_by(uint64_t cycle) const {
    uint32_t count = 0;
    for (const RecordWrite& w : writes) {
      if (!w.answered || w.answer_cycle > cycle || w.response != 0) break;
      count++;
    }
    return count;
  }
  // first cycle from which record k has room, UINT64_MAX if never
  uint64_t room_from(uint32_t k) const {
    for (const auto& [at, value] : heads_)
      if (k - value < size()) return at;
    return UINT64_MAX;
  }

  // Earliest cycle in which the block may request each record: it needs room, at most three other
  // record writes in flight and the record ahead of it requested. A record's job is taken as
  // finished, so the bound can only be early.
  std::vector<uint64_t> request_bounds(uint32_t count) const {
    std::vector<uint64_t> bounds(count, UINT64_MAX);
    uint64_t previous = 0;
    for (uint32_t k = 0; k < count; k++) {
      uint64_t bound = std::max(previous, room_from(k));
      if (k >= kRecordsInFlight) {
        const uint32_t freed = k - kRecordsInFlight;
        const bool answered = freed < writes.size() && writes[freed].answered;
        bound = std::max(bound, answered ? writes[freed].answer_cycle : UINT64_MAX);
      }
      bounds[k] = previous = bound;
    }
    return bounds;
  }

  uint32_t answered() const {
    uint32_t count = 0;
    for (const RecordWrite& w : writes) count += w.answered;
    return count;
  }
  bool in_flight() const { return offering_ || answered() != writes.size(); }
  bool offering() const { return offering_; }
  // end of the last CQ_HEAD write
  uint64_t last_end = 0;

  uint32_t read_tail() {
    const ApbResult result = env_.h.apb_read(reg::kCqTail);
    if (result.error) fail(format("%s: CQ_TAIL read completed with pslverr", name_));
    const uint32_t counted = counted_by(result.end_cycle);
    if (result.data - head > counted - head || result.data - head > size())
      fail(format("%s: CQ_TAIL reads %u in cycle %llu with CQ_HEAD %u, but %u records were answered without error in "
                  "sequence order by then", name_, result.data, (unsigned long long)result.end_cycle, head, counted));
    if (result.data - tail_seen > 0x80000000u)
      fail(format("%s: CQ_TAIL went back from %u to %u", name_, tail_seen, result.data));
    tail_seen = result.data;
    return result.data;
  }

  uint32_t read_head() {
    const ApbResult result = env_.h.apb_read(reg::kCqHead);
    if (result.error) fail(format("%s: CQ_HEAD read completed with pslverr", name_));
    if (result.data != head) fail(format("%s: CQ_HEAD reads %u, last written %u", name_, result.data, head));
    return result.data;
  }

  // A CQ_HEAD write whose pslverr is checked against the write rules. A value from CQ_HEAD up to the
  // last CQ_TAIL read must be taken, and one beyond the records answered by the end of the write must
  // be refused. Between the two the count may or may not have moved in time, so either is allowed.
  bool write_head(uint32_t value, const char* what) {
    env_.h.apb_wait_idle();
    const uint32_t distance = value - head;
    if (distance <= tail_seen - head) {
      try {
        env_.set_cq_head(value);
      } catch (const TestFailure& failure) {
        fail(format("%s: %s (CQ_HEAD %u, CQ_TAIL read as %u: %s)", name_, failure.message.c_str(), head, tail_seen,
                    what));
      }
      last_end = env_.h.apb_last().end_cycle;
      note_head(last_end, value);
      return true;
    }

    // records held until the environment has the value
    ApbResult result;
    bool done = false;
    env_.h.apb_start(true, reg::kCqHead, value, 0xF, [this, &result, &done](const ApbResult& ended) {
      result = ended;
      done = true;
      if (!ended.error) {
        syncing_ = true;
        apply_gates();
      }
    });
    env_.h.run_until([&] { return done; }, 20000, "a CQ_HEAD write");
    last_end = result.end_cycle;
    const uint32_t counted = counted_by(result.end_cycle);
    if (!result.error && distance > counted - head)
      fail(format("%s: CQ_HEAD write of %u taken in cycle %llu with CQ_HEAD %u and %u records answered (%s)", name_,
                  value, (unsigned long long)result.end_cycle, head, counted, what));
    if (result.error) return false;
    note_head(result.end_cycle, value);
    env_.set_cq_head(value);
    syncing_ = false;
    apply_gates();
    return true;
  }

  // refused whatever the timing
  void write_head_refused(uint32_t value, const char* what) {
    const ApbResult result = env_.h.apb_write(reg::kCqHead, value);
    if (!result.error)
      fail(format("%s: CQ_HEAD write of %u taken with CQ_HEAD %u and CQ_TAIL read as %u (%s)", name_, value, head,
                  tail_seen, what));
  }

  // ring count registers
  void check_ring(const char* what) {
    read_head();
    const uint32_t tail = read_tail();
    if (tail - head > size())
      fail(format("%s: CQ_TAIL %u and CQ_HEAD %u are more than the ring of %u apart (%s)", name_, tail, head, size(),
                  what));
  }

  // every record with room written and answered
  void settle(const char* what, uint64_t limit = 100000) {
    open_all();
    env_.h.apb_wait_idle();
    const uint32_t rung = env_.posted();
    uint64_t quiet = 0;
    env_.h.run_until(
        [&] {
          const uint32_t issued = static_cast<uint32_t>(writes.size());
          const bool done = !in_flight() && (issued == rung || issued - head == size());
          quiet = done ? quiet + 1 : 0;
          return quiet > 60;
        },
        limit, what);
    check_ring(what);
    const uint32_t issued = static_cast<uint32_t>(writes.size());
    if (tail_seen != issued)
      fail(format("%s: CQ_TAIL %u with %u records answered and nothing in flight (%s)", name_, tail_seen, issued,
                  what));
  }

  // every record consumed
  void drain(const char* what) {
    while (head != env_.posted()) {
      settle(what);
      if (tail_seen != head) write_head(tail_seen, what);
    }
  }

  // submission ring kept full
  void top_up(const Table& table, uint32_t irq_percent, uint32_t empty_percent, uint32_t invalid_percent) {
    env_.h.apb_wait_idle();
    const uint32_t fetched = env_.read(reg::kSqHead);
    uint32_t posted = 0;
    while (env_.posted() - fetched < env_.sq_size()) {
      const uint32_t pick = static_cast<uint32_t>(env_.h.rng.range(0, 99));
      const JobKind kind = pick < empty_percent                     ? JobKind::kEmpty
                           : pick < empty_percent + invalid_percent ? JobKind::kInvalid
                                                                    : JobKind::kGather;
      env_.post(job(table, kind, env_.h.rng.chance(irq_percent)));
      posted++;
    }
    if (posted) env_.ring();
  }

  mk::JobDescriptor job(const Table& table, JobKind kind, bool irq) {
    Bags bags;
    if (kind != JobKind::kEmpty)
      bags = env_.random_bags(static_cast<uint32_t>(env_.h.rng.range(1, 3)), 1, 4, table.rows());
    JobSpec spec = spec_for(table, bags);
    spec.irq = irq;
    mk::JobDescriptor d = env_.build_job(spec);
    if (kind == JobKind::kInvalid) d.control |= 3u << 18;
    return d;
  }

 private:
  void apply_gates() {
    WriteSubordinate& port = env_.h.control_write;
    const bool records = records_open_ && !syncing_;
    port.knobs.ready_percent = records ? ready_ : 0;
    port.knobs.valid_percent = answers_open_ ? valid_ : 0;
    if (!records) port.awready = port.wready = false;
  }

  void note_head(uint64_t cycle, uint32_t value) {
    head = value;
    heads_.push_back({cycle, value});
  }

  // CQ_HEAD after the edge of a cycle
  uint32_t head_at(uint64_t cycle) const {
    uint32_t value = heads_.front().second;
    for (const auto& [at, written] : heads_)
      if (at <= cycle) value = written;
    return value;
  }

  void on_cycle() {
    const AddressChannel& aw = env_.h.write_address();
    const bool offered = aw.valid && aw.id == 0;
    if (offered && !offering_) {
      if (env_.h.verbose)
        printf("[%llu] record offered at 0x%llx\n", (unsigned long long)env_.h.cycle - 1,
               (unsigned long long)aw.address);
      offer_start_ = env_.h.cycle - 1;
      offer_cycles.insert(offer_start_);
    }
    offering_ = offered && !fired_;
    fired_ = false;
    auto due = actions_.find(env_.h.cycle);
    if (due != actions_.end()) {
      std::vector<std::function<void()>> list = std::move(due->second);
      actions_.erase(due);
      for (auto& action : list) action();
    }
  }

  void on_address(const AddressChannel& aw, uint64_t cycle) {
    RecordWrite w;
    w.offered = offering_ ? offer_start_ : cycle;
    if (!offering_) offer_cycles.insert(cycle);
    w.accepted = cycle;
    accept_cycles.insert(cycle);
    fired_ = true;

    // slot, and room at the offer
    const uint32_t k = static_cast<uint32_t>(writes.size());
    const uint64_t slot = env_.cq_base() + 32ull * (k % size());
    if (aw.address != slot)
      fail(format("%s: record write %u at 0x%llx, expected slot %u at 0x%llx", name_, k,
                  (unsigned long long)aw.address, k % size(), (unsigned long long)slot));
    const uint32_t head_then = head_at(w.offered - 1);
    if (k - head_then >= size())
      fail(format("%s: record %u offered in cycle %llu with CQ_HEAD %u, so the ring of %u was full", name_, k,
                  (unsigned long long)w.offered, head_then, size()));
    writes.push_back(w);
  }

  void on_data(const WriteBurst& burst) {
    for (size_t k = 0; k < writes.size(); k++) {
      RecordWrite& w = writes[k];
      if (w.data) continue;
      w.data = true;
      w.seq = mk::CompletionRecord::decode(burst.data.data()).seq;
      if (w.seq != k) fail(format("%s: record write %zu carries seq %u", name_, k, w.seq));
      return;
    }
    fail(format("%s: record data without its address", name_));
  }

  void on_response(const WriteBurst& burst, uint64_t cycle) {
    if (env_.h.verbose) printf("[%llu] record answered %u\n", (unsigned long long)cycle, burst.response);
    for (RecordWrite& w : writes) {
      if (w.answered) continue;
      w.answered = true;
      w.answer_cycle = cycle;
      w.response = burst.response;
      answer_cycles.insert(cycle);
      if (burst.response != 0 && error_cycle == UINT64_MAX) error_cycle = cycle;
      return;
    }
    fail(format("%s: record answer without a record write", name_));
  }

  Env& env_;
  const char* name_;
  std::function<void(const AddressChannel&, uint64_t)> forward_address_;
  std::function<void(WriteBurst&)> forward_data_;
  std::function<void(const WriteBurst&, uint64_t)> forward_response_;
  size_t hook_ = 0;
  uint32_t ready_ = 100;
  uint32_t valid_ = 100;
  bool records_open_ = true;
  bool answers_open_ = true;
  bool syncing_ = false;
  bool stopped_ = false;
  bool offering_ = false;
  bool fired_ = false;
  uint64_t offer_start_ = 0;
  std::vector<std::pair<uint64_t, uint32_t>> heads_;
  std::map<uint64_t, std::vector<std::function<void()>>> actions_;
};

uint32_t cq_log_option(Env& env, uint32_t fallback) {
  return static_cast<uint32_t>(env.h.options.number("cq_log", fallback));
}

bool busy(Env& env) { return (env.read(reg::kStatus) & reg::kStatusBusy) != 0; }
bool halted(Env& env) { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }

// CQ_HEAD writes against records offered, accepted, answered and counted. Each trial closes or opens
// the record and answer gates, writes CQ_HEAD with a value drawn around the current counts, and opens
// a gate a few cycles into the write, so that the write meets a record's handshake or answer.

void test_ring_complete_head_races(Env& env) {
  const char* name = "ring_complete_head_races";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, false, 4, cq_log_option(env, 1));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(900, 64, 16, mk::kFp32);
  const uint32_t trials = static_cast<uint32_t>(env.h.options.number("trials", 300));
  Rng& rng = env.h.rng;

  uint32_t meet_offer = 0, meet_accept = 0, meet_answer = 0, taken = 0, refused = 0;
  for (uint32_t trial = 0; trial < trials; trial++) {
    watch.top_up(table, 20, 40, 10);
    watch.gate_records(rng.chance(60));
    watch.gate_answers(rng.chance(40));
    env.h.run(rng.range(0, 30));
    watch.read_tail();

    const uint32_t issued = static_cast<uint32_t>(watch.writes.size());
    uint32_t value = watch.head;
    const char* what = "";
    switch (rng.range(0, 7)) {
      case 0:
        value = watch.head;
        what = "the value held";
        break;
      case 1:
      case 2:
        value = watch.tail_seen;
        what = "every counted record";
        break;
      case 3:
        value = watch.tail_seen + 1;
        what = "one past CQ_TAIL";
        break;
      case 4:
        value = issued;
        what = "every record issued";
        break;
      case 5:
        value = watch.head + static_cast<uint32_t>(rng.range(1, watch.size()));
        what = "part of the ring";
        break;
      case 6:
        value = watch.head - static_cast<uint32_t>(rng.range(1, 3));
        what = "below CQ_HEAD";
        break;
      default:
        value = watch.tail_seen + watch.size() + static_cast<uint32_t>(rng.range(0, 2));
        what = "a ring past CQ_TAIL";
        break;
    }

    // gates open around the write's end
    const uint64_t delay = rng.range(0, 4);
    const uint32_t opening = static_cast<uint32_t>(rng.range(0, 2));
    watch.after(delay, [&watch, opening] {
      if (opening != 1) watch.gate_records(true);
      if (opening != 0) watch.gate_answers(true);
    });
    const bool accepted = watch.write_head(value, what);
    const uint64_t end = watch.last_end;
    (accepted ? taken : refused)++;
    for (uint64_t cycle = end - 1; cycle <= end + 1; cycle++) {
      meet_offer += watch.offer_cycles.count(cycle);
      meet_accept += watch.accept_cycles.count(cycle);
      meet_answer += watch.answer_cycles.count(cycle);
    }
    env.h.run(rng.range(0, 12));

    // second write behind the first
    if (rng.chance(40)) {
      watch.read_tail();
      watch.write_head(rng.chance(50) ? watch.tail_seen : static_cast<uint32_t>(watch.writes.size()),
                       "the second of two writes");
    }
    if (trial % 8 == 7) watch.settle("settling between trials");
  }
  watch.settle("the last trial");
  watch.stop();
  printf("%s: %u writes taken, %u refused; writes ending within a cycle of an offer %u, a handshake %u, an answer "
         "%u\n", name, taken, refused, meet_offer, meet_accept, meet_answer);
  if (!meet_accept || !meet_answer)
    fail(format("%s: no CQ_HEAD write met a record handshake or answer (scenario not reached)", name));
  env.auto_consume = true;
  run_and_check(env);
}

// The same meetings placed on purpose. A CQ_HEAD write ends a set number of cycles before or after
// the answer of a record held at B, the handshake of a record held at AW, or the end of a write that
// let records out. The jobs are empty or invalid, so that they write no output for the gates to hold.

void test_ring_complete_head_sweep(Env& env) {
  const char* name = "ring_complete_head_sweep";
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, 4, cq_log_option(env, 1));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(901, 64, 16, mk::kFp32);

  // write latency
  watch.top_up(table, 20, 80, 20);
  watch.settle("the first records");
  env.h.apb_wait_idle();
  const uint64_t begin = env.h.cycle;
  watch.write_head(watch.head, "the value held");
  const int64_t latency = static_cast<int64_t>(watch.last_end - begin);

  std::map<int64_t, uint32_t> reached[2];
  for (int kind = 0; kind < 3; kind++)
    for (int offset = -3; offset <= 4; offset++)
      for (int choice = 0; choice < 4; choice++) {
        watch.top_up(table, 20, 80, 20);
        watch.settle("before a meeting");
        if (watch.tail_seen - watch.head != watch.size())
          fail(format("%s: the ring is not full before a meeting", name));
        if (kind < 2) {
          // records held at B or AW
          if (kind == 0) watch.gate_answers(false);
          else watch.gate_records(false);
          watch.write_head(watch.tail_seen, "room for the records to hold");
          env.h.run_until([&] { return kind == 0 ? watch.answered() < watch.writes.size() && !watch.offering()
                                                 : watch.offering(); },
                          2000, "a record held at its gate");
          env.h.run(10);
          watch.read_tail();
          const size_t held = kind == 0 ? watch.answered() : watch.writes.size();
          uint32_t value = watch.head;
          if (choice == 1) value = watch.tail_seen + 1;
          if (choice == 2) value = static_cast<uint32_t>(watch.writes.size()) + (kind == 1 ? 1 : 0);
          if (choice == 3) value = watch.tail_seen + watch.size();

          // a gate opens a cycle before its event
          const int64_t delay = latency + offset - 1;
          auto open = [&watch, kind] {
            if (kind == 0) watch.gate_answers(true);
            else watch.gate_records(true);
          };
          if (delay < 0) {
            open();
            env.h.run(static_cast<uint64_t>(-delay));
          } else {
            watch.after(static_cast<uint64_t>(delay), open);
          }
          watch.write_head(value, kind == 0 ? "a write meeting a record's answer" : "a write meeting a handshake");
          const uint64_t end = watch.last_end;
          env.h.run_until([&] { return watch.writes.size() > held && (kind == 1 || watch.writes[held].answered); },
                          2000, "the held record");
          const uint64_t event = kind == 0 ? watch.writes[held].answer_cycle : watch.writes[held].accepted;
          reached[kind][static_cast<int64_t>(event) - static_cast<int64_t>(end)]++;
        } else {
          // second write after a gap
          watch.write_head(watch.tail_seen, "room for records");
          const uint32_t first = watch.head;
          env.h.run(static_cast<uint64_t>(offset + 3));
          const uint32_t values[] = {first, first + 1, first + watch.size(), first + watch.size() + 1};
          watch.write_head(values[choice], "a write behind one that let records out");
        }
        env.h.run(20);
        watch.settle("after a meeting");
      }

  for (int kind = 0; kind < 2; kind++) {
    std::string line;
    for (const auto& [offset, count] : reached[kind]) line += format(" %+lld:%u", (long long)offset, count);
    printf("%s: %s cycle minus the write's end cycle:%s\n", name, kind == 0 ? "answer" : "handshake", line.c_str());
    if (!reached[kind].count(0) || !reached[kind].count(-1) || !reached[kind].count(1))
      fail(format("%s: no write ended on the cycle of a held record's %s or next to it (scenario not reached)", name,
                  kind == 0 ? "answer" : "handshake"));
  }
  watch.stop();
  env.auto_consume = true;
  run_and_check(env);
}

// A full completion ring with every job slot held by a job that waits for room, two descriptors
// fetched beyond them and more posted. Software aborts each kind of job, aborts the queue, or aborts
// the oldest waiting job a few cycles after a CQ_HEAD write has given it room. An invalid or empty
// descriptor and one skipped by a held abort commit as they leave the descriptor check, whatever the
// room, so their aborts are ignored. CQ_HEAD writes then let the records out one or several at a time.

void test_ring_complete_full_aborts(Env& env) {
  const char* name = "ring_complete_full_aborts";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, 5, cq_log_option(env, 1));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(902, 200, 16, mk::kFp32);
  const uint32_t size = watch.size();
  Rng& rng = env.h.rng;

  // descriptors skipped by an abort
  std::set<uint64_t> unread;
  const auto read_hook = env.h.control_read.on_request;
  env.h.control_read.on_request = [&](const ReadBurst& burst, uint64_t cycle) {
    read_hook(burst, cycle);
    if (burst.id == 0 && unread.count(burst.address & ~63ull))
      fail(format("%s: descriptor at 0x%llx read after its job was aborted unfetched", name,
                  (unsigned long long)burst.address));
  };

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 12));
  uint32_t race_taken = 0, race_ignored = 0, checked_committed = 0, checked_open = 0;
  for (uint32_t round = 0; round < rounds; round++) {
    const uint32_t mode = round % 3;
    const uint32_t first = env.posted();
    const uint32_t jobs = size + 6 + static_cast<uint32_t>(rng.range(2, 6));
    const bool all_gather = round % 2 == 0;
    std::vector<mk::JobDescriptor> descriptors;
    std::vector<JobKind> kinds;
    for (uint32_t j = 0; j < jobs; j++) {
      const uint32_t pick = static_cast<uint32_t>(rng.range(0, 99));
      const JobKind kind = all_gather || pick >= 40 ? JobKind::kGather
                           : pick < 20                ? JobKind::kEmpty
                                                      : JobKind::kInvalid;
      descriptors.push_back(watch.job(table, kind, rng.chance(30)));
      kinds.push_back(kind);
      env.post(descriptors.back());
    }
    env.ring();

    // ring full and fetch stopped
    uint32_t sq_head = 0;
    uint64_t stable_since = env.h.cycle;
    env.h.run_until(
        [&] {
          if (env.h.apb_busy()) return false;
          const uint32_t now = env.read(reg::kSqHead);
          if (now != sq_head) {
            sq_head = now;
            stable_since = env.h.cycle;
          }
          return watch.counted_by(env.h.cycle) == first + size && env.h.cycle - stable_since > 400;
        },
        40000, "the completion ring to fill and fetching to stop");
    watch.read_tail();
    const uint32_t beyond = sq_head - first - size;
    if (beyond == 0 || (all_gather && beyond != 6))
      fail(format("%s: %u descriptors fetched beyond a full ring of %u with gather jobs only, expected 6", name, beyond,
                  size));

    // aborted jobs and their tags
    std::map<uint32_t, uint32_t> aborted;
    std::set<uint32_t> skipped;
    auto settled = [&](uint32_t seq) { return skipped.count(seq) != 0; };
    auto unfetched = [&](uint32_t seq) {
      const mk::JobDescriptor& d = descriptors[seq - first];
      aborted[seq] = 0;
      skipped.insert(seq);
      unread.insert(env.sq_base() + 64ull * (seq % env.sq_size()));
      env.forbid_reads(d.offset_base, (d.bags + 1ull) * d.index_bytes());
    };
    // The gather jobs read after the full ring hold the four slots, so the fifth waits for one.
    auto behind_waiting_gather = [&](uint32_t seq, uint32_t now) {
      uint32_t gathers = 0;
      for (uint32_t s = first + size; s < seq && s < now; s++)
        if (kinds[s - first] == JobKind::kGather && !settled(s) && ++gathers > 4) return true;
      return false;
    };
    if (mode == 0) {
      // SQ_HEAD and the held count are read before each abort, because a held abort of the next
      // descriptor may be applied at once
      std::vector<uint32_t> targets = {first + static_cast<uint32_t>(rng.range(0, size - 1)),
                                       first + size + static_cast<uint32_t>(rng.range(0, 3)),
                                       first + size + static_cast<uint32_t>(rng.range(0, beyond - 1)),
                                       first + jobs + 3};
      for (uint32_t seq = first + size; seq < sq_head; seq++)
        if (kinds[seq - first] != JobKind::kGather) targets.push_back(seq);
      for (uint32_t seq = sq_head; seq < first + jobs; seq++)
        if (rng.chance(70)) targets.push_back(seq);
      for (uint32_t seq : targets) {
        const uint32_t now = env.read(reg::kSqHead);
        const uint32_t held = (env.read(reg::kAbortStatus) >> 4) & 7;
        uint32_t expected = reg::kAbortIgnored;
        if (seq >= first + size && seq < now) expected = reg::kAbortTaken;
        if (seq >= now && seq < first + jobs) expected = held < 4 ? reg::kAbortHeld : reg::kAbortRejected;

        // An invalid, empty or skipped descriptor commits as it leaves the check, room or not, so its
        // abort is ignored. Behind a gather job that waits for a slot it may still wait for its check,
        // where its abort is taken, so there either outcome is allowed.
        bool open = false;
        if (expected == reg::kAbortTaken && (settled(seq) || kinds[seq - first] != JobKind::kGather)) {
          if (behind_waiting_gather(seq, now)) open = true;
          else expected = reg::kAbortIgnored;
          (open ? checked_open : checked_committed)++;
        }
        const AbortResult result = env.abort_job(seq);
        if (result.outcome != expected && !(open && result.outcome == reg::kAbortIgnored))
          fail(format("%s: ABORT_JOB %u (ring full from %u, SQ_HEAD %u, %u held): outcome %u, expected %u", name, seq,
                      first + size, now, held, result.outcome, expected));
        if (result.outcome == reg::kAbortTaken && !aborted.count(seq)) aborted[seq] = descriptors[seq - first].tag;
        if (result.outcome == reg::kAbortHeld) unfetched(seq);
      }
    } else if (mode == 1) {
      for (uint32_t seq = first + size; seq < sq_head; seq++)
        if (kinds[seq - first] == JobKind::kGather) aborted[seq] = descriptors[seq - first].tag;
      for (uint32_t seq = sq_head; seq < first + jobs; seq++) unfetched(seq);
      env.abort_queue();
      for (int j = 0; j < 2; j++) env.post(watch.job(table, JobKind::kGather, false));
      env.ring();
    } else {
      // waiting job aborted after room
      const uint32_t victim =
          std::min(first + size + static_cast<uint32_t>(rng.range(0, std::min(size, 4u) - 1)), sq_head - 1);
      const uint64_t gap = rng.range(0, 14);
      watch.write_head(watch.tail_seen, "room for the waiting jobs");
      env.h.run(gap);
      const AbortResult result = env.abort_job(victim);
      if (kinds[victim - first] != JobKind::kGather && result.outcome != reg::kAbortIgnored)
        fail(format("%s: ABORT_JOB %u of an %s job that left the check behind a full ring: outcome %u, expected "
                    "ignored", name, victim, kinds[victim - first] == JobKind::kEmpty ? "empty" : "invalid",
                    result.outcome));
      if (result.outcome == reg::kAbortTaken) {
        aborted[victim] = descriptors[victim - first].tag;
        race_taken++;
      } else if (result.outcome == reg::kAbortIgnored) {
        race_ignored++;
      } else {
        fail(format("%s: ABORT_JOB %u of a waiting job given room %llu cycles before: outcome %u", name, victim,
                    (unsigned long long)gap, result.outcome));
      }
    }

    // records let out
    const uint32_t total = env.posted();
    while (watch.head != total) {
      watch.settle("records let out after the aborts");
      if (watch.tail_seen == watch.head) continue;
      const uint32_t step = static_cast<uint32_t>(rng.range(1, watch.tail_seen - watch.head));
      watch.write_head(rng.chance(50) ? watch.tail_seen : watch.head + step, "records consumed after the aborts");
    }
    run_and_check(env);
    for (const auto& [seq, tag] : aborted) {
      const mk::CompletionRecord& record = env.record(seq);
      if (record.code() != mk::kStatusAborted || record.tag != tag || record.causes())
        fail(format("%s: job %u aborted (ring full from %u, SQ_HEAD %u): record %s, expected ABORTED with tag 0x%x",
                    name, seq, first + size, sq_head, record.text().c_str(), tag));
    }
    unread.clear();
  }
  printf("%s: abort after room given: %u taken, %u ignored\n", name, race_taken, race_ignored);
  printf("%s: aborts of fetched invalid, empty or skipped descriptors: %u past the check, %u behind a gather job "
         "waiting for a slot\n", name, checked_committed, checked_open);
  if (!checked_committed)
    fail(format("%s: no abort of an invalid, empty or skipped descriptor past the check (scenario not reached)", name));
  env.h.control_read.on_request = read_hook;
}

// An abort held for the next descriptor while a full completion ring has stopped fetching may be
// applied at once, SQ_HEAD passing the descriptor without reading it, and a queue abort does the same
// for every descriptor posted. The skipped jobs' records wait for room and come out ABORTED with tag 0
// in sequence order, and the descriptors are never read. A skipped descriptor commits as it leaves
// the descriptor check, room or not, so a second ABORT_JOB of one that SQ_HEAD has passed is ignored.
// One that SQ_HEAD has not reached is posted and not fetched, so its abort is held, or ignored if
// SQ_HEAD passes it in the meantime.

void abort_skipped(Env& env, const char* name, bool queue) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, 5, cq_log_option(env, 1));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(908, 200, 16, mk::kFp32);
  const uint32_t size = watch.size();

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 3));
  for (uint32_t round = 0; round < rounds; round++) {
    const uint32_t first = env.posted();
    const uint32_t jobs = size + 8;
    for (uint32_t j = 0; j < jobs; j++) env.post(watch.job(table, JobKind::kGather, false));
    env.ring();
    uint32_t sq_head = 0;
    uint64_t stable_since = env.h.cycle;
    env.h.run_until(
        [&] {
          if (env.h.apb_busy()) return false;
          const uint32_t now = env.read(reg::kSqHead);
          if (now != sq_head) {
            sq_head = now;
            stable_since = env.h.cycle;
          }
          return watch.counted_by(env.h.cycle) == first + size && env.h.cycle - stable_since > 400;
        },
        40000, "the completion ring to fill and fetching to stop");
    watch.read_tail();

    // descriptors skipped
    std::vector<uint32_t> skipped = {sq_head, sq_head + 1};
    if (queue) {
      env.abort_queue();
      for (uint32_t seq = sq_head + 2; seq < first + jobs; seq++) skipped.push_back(seq);
    } else {
      for (uint32_t seq : skipped) {
        const AbortResult result = env.abort_job(seq);
        if (result.outcome != reg::kAbortHeld)
          fail(format("%s: ABORT_JOB %u, posted and not fetched: outcome %u, expected held", name, seq,
                      result.outcome));
      }
    }
    env.h.run(50);
    const uint32_t now = env.read(reg::kSqHead);
    const uint32_t status = env.read(reg::kAbortStatus);
    printf("%s: round %u: SQ_HEAD %u before the aborts, %u after, ABORT_STATUS 0x%02x\n", name, round, sq_head, now,
           status);
    for (uint32_t seq : skipped) {
      const bool passed = now - first > seq - first;
      const AbortResult again = env.abort_job(seq);
      const bool allowed = again.outcome == reg::kAbortIgnored || (!passed && again.outcome == reg::kAbortHeld);
      if (!allowed)
        fail(format("%s: second ABORT_JOB %u: outcome %u with SQ_HEAD %u, expected %s", name, seq, again.outcome, now,
                    passed ? "ignored, since the skipped job has committed" : "held or ignored"));
    }

    watch.drain("records let out after the aborts");
    run_and_check(env);
    for (uint32_t seq : skipped) {
      const mk::CompletionRecord& record = env.record(seq);
      if (record.code() != mk::kStatusAborted || record.tag != 0)
        fail(format("%s: skipped job %u: record %s, expected ABORTED with tag 0", name, seq, record.text().c_str()));
    }
  }
}

void test_ring_complete_held_skip(Env& env) { abort_skipped(env, "ring_complete_held_skip", false); }
void test_ring_complete_queue_skip(Env& env) { abort_skipped(env, "ring_complete_queue_skip", true); }

// Many empty and invalid jobs behind a full ring, which leave the check without reading arrays, mixed
// with gather jobs that hold slots and with aborts held for descriptors not yet fetched. CQ_HEAD
// writes of one to all records then let them out, each once, in its own slot and in sequence order.

void test_ring_complete_record_queue(Env& env) {
  const char* name = "ring_complete_record_queue";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, 6, cq_log_option(env, 1));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(909, 200, 16, mk::kFp32);
  Rng& rng = env.h.rng;

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 4));
  for (uint32_t round = 0; round < rounds; round++) {
    const uint32_t first = env.posted();
    const uint32_t jobs = 56;
    for (uint32_t j = 0; j < jobs; j++) {
      const uint32_t pick = static_cast<uint32_t>(rng.range(0, 99));
      const JobKind kind = pick < 45 ? JobKind::kEmpty : pick < 75 ? JobKind::kInvalid : JobKind::kGather;
      env.post(watch.job(table, kind, rng.chance(20)));
    }
    env.ring();
    env.h.run(3000);
    watch.read_tail();
    const uint32_t fetched = env.read(reg::kSqHead);
    printf("%s: round %u: %u of %u descriptors fetched behind a full ring of %u\n", name, round, fetched - first, jobs,
           watch.size());
    if (watch.tail_seen - first != watch.size())
      fail(format("%s: CQ_TAIL %u with nothing consumed since %u", name, watch.tail_seen, first));

    // held aborts or a queue abort
    if (round % 2 == 1) {
      env.abort_queue();
    } else {
      for (uint32_t k = 0; k < 4 && fetched + 2 * k < first + jobs; k++) env.abort_job(fetched + 2 * k);
    }

    // records let out, jobs added
    while (watch.head != env.posted()) {
      watch.settle("records let out behind a full ring");
      if (watch.tail_seen == watch.head) continue;
      const uint32_t step = static_cast<uint32_t>(rng.range(1, watch.tail_seen - watch.head));
      watch.write_head(rng.chance(30) ? watch.tail_seen : watch.head + step, "records consumed one by one");
      if (rng.chance(10) && env.posted() - first < jobs + 4) {
        env.post(watch.job(table, JobKind::kEmpty, false));
        env.ring();
      }
    }
    run_and_check(env);
  }
}

// CQ_HEAD writes with partial strobes, where the bytes written and the rest of CQ_HEAD make the value
// that the write rules judge. A write whose resulting value breaks a rule is refused even when its
// write data alone would be allowed, since CQ_HEAD would otherwise leave the ring. Whether a write
// whose resulting value is allowed may be refused for its write data is open, and is printed.

void test_ring_complete_head_strobes(Env& env) {
  const char* name = "ring_complete_head_strobes";
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, 9, 9);
  const Table table = env.create_table(910, 64, 16, mk::kFp32);

  // CQ_HEAD 0xFF, CQ_TAIL 0x101
  for (uint32_t j = 0; j < 0xFF; j++) env.post(env.build_job(spec_for(table, Bags())));
  env.ring();
  env.wait_all();
  env.h.run_until([&] { return env.read(reg::kCqHead) == 0xFF; }, 4000, "CQ_HEAD to reach 0xFF");
  env.auto_consume = false;
  for (uint32_t j = 0; j < 2; j++) env.post(env.build_job(spec_for(table, Bags())));
  env.ring();
  env.wait_all();
  if (env.read(reg::kCqTail) != 0x101) fail(format("%s: CQ_TAIL is not 0x101", name));

  struct Case {
    uint32_t data;
    uint32_t strobe;
  };
  const Case cases[] = {{0x100, 0x1}, {0x101, 0x1}, {0x001, 0x2}, {0x100, 0x3}, {0x001, 0x1}, {0x101, 0x1},
                        {0xFFFFFFFF, 0x0}, {0x000, 0x2}, {0x10000, 0xC}, {0x1FF, 0x3}, {0x101, 0xF}};
  std::string open;
  for (const Case& c : cases) {
    const uint32_t head = env.read(reg::kCqHead);
    const uint32_t tail = env.read(reg::kCqTail);
    uint32_t mask = 0;
    for (int b = 0; b < 4; b++)
      if (c.strobe >> b & 1) mask |= 0xFFu << (8 * b);
    const uint32_t value = (head & ~mask) | (c.data & mask);
    const bool allowed = value - head <= tail - head;
    const bool data_allowed = c.data - head <= tail - head;
    const ApbResult result = env.h.apb_write(reg::kCqHead, c.data, c.strobe);
    const uint32_t after = env.read(reg::kCqHead);
    const std::string text = format("write of 0x%08x with pstrb 0x%x over CQ_HEAD 0x%x and CQ_TAIL 0x%x", c.data,
                                    c.strobe, head, tail);
    if (!allowed && !result.error)
      fail(format("%s: %s taken, giving CQ_HEAD 0x%x outside CQ_HEAD to CQ_TAIL", name, text.c_str(), after));
    if (allowed && data_allowed && result.error) fail(format("%s: %s refused", name, text.c_str()));
    if (allowed && !data_allowed)
      open += format(" 0x%x/0x%x %s;", c.data, c.strobe, result.error ? "refused" : "taken");
    const uint32_t expected = result.error ? head : value;
    if (after != expected)
      fail(format("%s: CQ_HEAD reads 0x%x after the %s %s, expected 0x%x", name, after,
                  result.error ? "refused" : "taken", text.c_str(), expected));
  }
  printf("%s: writes allowed by their resulting value but not by their data:%s\n", name, open.c_str());

  // ring goes on
  env.set_cq_head(env.read(reg::kCqHead));
  env.auto_consume = true;
  for (uint32_t j = 0; j < 4; j++) submit(env, spec_for(table, {{1, 2}}));
  run_and_check(env);
}

// Polls STATUS until BUSY reads 0, which it may only do with no record offered or waiting for its
// answer, since software disables the ring on it.
void wait_not_busy(Env& env, RingWatch& watch, const char* name) {
  const uint64_t begin = env.h.cycle;
  while (true) {
    const ApbResult result = env.h.apb_read(reg::kStatus);
    if (result.data & reg::kStatusBusy) {
      if (env.h.cycle - begin > 100000) fail(format("%s: BUSY does not fall", name));
      continue;
    }
    bool waiting = watch.offering();
    for (const RecordWrite& w : watch.writes) waiting |= !w.answered || w.answer_cycle >= result.end_cycle;
    if (waiting) fail(format("%s: BUSY reads 0 in cycle %llu with a record in flight", name,
                             (unsigned long long)result.end_cycle));
    return;
  }
}

// Recovery from a halted queue: BUSY falls without any CQ_HEAD write, the ring is disabled and
// enabled again, the counts read zero and no record from before shows up.
void recover(Env& env, RingWatch& watch, const char* name) {
  wait_not_busy(env, watch, name);
  const size_t writes = watch.writes.size();
  env.h.run(500);
  if (watch.writes.size() != writes || watch.offering())
    fail(format("%s: record written by a halted queue", name));
  clear_errors(env);
  env.drain_log();
  env.disable_ring();
  env.write(reg::kIrqStatus, reg::kIrqAll);
  env.enable_ring();
  watch.restart();
  env.halted = false;
  for (uint32_t address : {reg::kSqTail, reg::kSqHead, reg::kCqHead, reg::kCqTail})
    if (env.read(address) != 0)
      fail(format("%s: register 0x%04x not zero after the ring was enabled again", name, address));
  env.h.run(300);
  if (!watch.writes.empty() || watch.offering()) fail(format("%s: record written with no job posted", name));
}

// the log of a halt holds the queue halted entry and nothing else
void expect_halt_log(Env& env, const char* name, uint64_t low, uint64_t high) {
  const LogContents log = env.drain_log();
  if (log.entries.size() != 1 || log.entries[0].code != mk::kLogQueueHalted ||
      log.entries[0].source != mk::kSourceJobEngine || log.entries[0].detail < low || log.entries[0].detail > high)
    fail(format("%s: %zu log entries after the halt, first %s, expected one queue halted entry for 0x%llx", name,
                log.entries.size(), log.entries.empty() ? "none" : log.entries[0].text().c_str(),
                (unsigned long long)low));
  const uint32_t irq = env.read(reg::kIrqStatus);
  if (!(irq & reg::kIrqQueueHalt)) fail(format("%s: QUEUE_HALT not set after the halt", name));
  if (!halted(env)) fail(format("%s: HALTED not set after the halt", name));
}

// records are the model's, and those behind a failed one keep their own sequence numbers
void expect_records(Env& env, const char* name) {
  for (size_t k = 0; k < env.record_count(); k++) {
    const mk::CompletionRecord& record = env.record(k);
    const std::string problem = env.prediction(record.seq).check_record(record);
    if (!problem.empty()) fail(format("%s: record of job %u: %s", name, record.seq, problem.c_str()));
  }
}

// records that became possible to request near the halt
struct HaltReach {
  uint32_t before = 0;
  uint32_t after = 0;
};

// Records of one round against the halt two cycles after the first failing answer. Problems are
// collected, so that a failing run still reports every round.
void check_halt(const RingWatch& watch, uint32_t records, const std::string& round, HaltReach& reach,
                std::vector<std::string>& problems) {
  const uint64_t failed = watch.error_cycle;
  const uint64_t halt = failed + kHaltDelay;
  const std::vector<uint64_t> bounds = watch.request_bounds(records);
  uint32_t in_flight = 0;
  for (uint32_t k = 0; k < records; k++) {
    const RecordWrite* w = k < watch.writes.size() ? &watch.writes[k] : nullptr;
    const uint64_t bound = bounds[k];
    if (w && bound > halt)
      problems.push_back(format("%s: record %u offered in cycle %llu, %lld cycles from the failing answer, but it "
                                "could not be requested before %s, and the halt is in cycle %llu",
                                round.c_str(), k, (unsigned long long)w->offered,
                                (long long)w->offered - (long long)failed,
                                bound == UINT64_MAX ? "the end of the round"
                                                    : format("cycle %llu", (unsigned long long)bound).c_str(),
                                (unsigned long long)halt));
    if (w && (!w->answered || w->answer_cycle > halt)) in_flight++;

    // the sweep's reach
    if (bound > halt && bound <= halt + 8) reach.after++;
    if (bound <= halt && bound + 8 > halt && (!w || w->offered > failed)) reach.before++;
  }
  if (in_flight > kRecordsInFlight)
    problems.push_back(format("%s: %u record writes in flight after the halt in cycle %llu, counting those offered "
                              "later", round.c_str(), in_flight, (unsigned long long)halt));
}

// every problem printed, the first raised
void report_halt(const char* name, const HaltReach& reach, const std::vector<std::string>& problems) {
  printf("%s: records that could be requested up to 8 cycles before the halt and were still waiting at the failing "
         "answer %u, that could be requested only in the 8 cycles after it %u\n", name, reach.before, reach.after);
  for (const std::string& line : problems) printf("%s: %s\n", name, line.c_str());
  if (!problems.empty())
    fail(format("%s: %zu problems with records around the halt, first in %s", name, problems.size(),
                problems.front().c_str()));
  if (!reach.before || !reach.after)
    fail(format("%s: no record could be requested just %s the halt (scenario not reached)", name,
                reach.before ? "after" : "before"));
}

// A record write answered with an error while the records behind it are already issued. A CQ_HEAD
// write ends a set number of cycles from the error answer, with a value up to the failed record or
// past it, and the queue halts two cycles after the error answer. A record offered after the error
// answer must have become possible to request by the halt cycle, that is its room under CQ_HEAD, the
// answer that left at most three other record writes in flight and the record ahead of it all came
// by then, and a record that became possible only later is never offered. At most four record
// writes are in flight after the halt cycle, counting those offered later. Every record lands in its
// own slot with room under the CQ_HEAD in force, and CQ_TAIL counts none of those behind the failed
// record, stopping at it, while CQ_HEAD can reach the failed record but not pass it. The sweep must
// place records that became possible to request on both sides of the halt cycle.

void test_ring_complete_halt_queued(Env& env) {
  const char* name = "ring_complete_halt_queued";
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, 4, cq_log_option(env, 3));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(903, 64, 16, mk::kFp32);
  const uint32_t size = watch.size();
  Rng& rng = env.h.rng;

  env.h.apb_wait_idle();
  const uint64_t begin = env.h.cycle;
  watch.write_head(0, "the value held");
  const int64_t latency = static_cast<int64_t>(watch.last_end - begin);

  // records held at B
  auto post_held = [&] {
    watch.gate_answers(false);
    for (uint32_t j = 0; j < size + 4; j++) env.post(watch.job(table, JobKind::kEmpty, rng.chance(30)));
    env.ring();
    size_t issued = 0;
    uint64_t stable_since = env.h.cycle;
    env.h.run_until(
        [&] {
          if (watch.writes.size() != issued || watch.offering()) {
            issued = watch.writes.size();
            stable_since = env.h.cycle;
          }
          return issued >= 2 && env.h.cycle - stable_since > 200;
        },
        20000, "records waiting for their answers");
    return static_cast<uint32_t>(issued);
  };
  const uint32_t in_flight = post_held();
  printf("%s: %u records in flight at once\n", name, in_flight);
  watch.drain("the records of the first jobs");
  run_and_check(env);
  env.disable_ring();
  env.enable_ring();
  watch.restart();

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 16));
  HaltReach reach;
  std::vector<std::string> problems;
  for (uint32_t round = 0; round < rounds; round++) {
    const int64_t offset = static_cast<int64_t>(round % 8) - 3;
    const uint32_t choice = round / 8 % 2 == 0 ? 0 : 1;
    const uint32_t failing = static_cast<uint32_t>(rng.range(1, in_flight - 1));
    add_error(env, error_at(env.cq_base() + 32ull * failing, kRespSlverr, true, 32));
    env.halted = true;
    if (post_held() != in_flight) fail(format("%s: the number of records in flight changed", name));
    watch.read_tail();

    // Answers come one a cycle once the gate opens, so the failed record is answered failing + 1
    // cycles after it opens.
    const uint32_t values[] = {failing, failing + 1};
    const int64_t delay = latency + offset - 1 - static_cast<int64_t>(failing);
    auto open = [&watch] { watch.gate_answers(true); };
    if (delay < 0) {
      open();
      env.h.run(static_cast<uint64_t>(-delay));
    } else {
      watch.after(static_cast<uint64_t>(delay), open);
    }
    watch.write_head(values[choice], choice == 0 ? "up to the failed record" : "past the failed record");
    const uint64_t end = watch.last_end;
    wait_not_busy(env, watch, name);
    env.h.run_until([&] { return watch.answered() == watch.writes.size(); }, 20000, "every record's answer");
    if (watch.error_cycle == UINT64_MAX) fail(format("%s: the failing record was answered without error", name));
    printf("%s: round %u: record %u failed, CQ_HEAD write of %u ended %lld cycles from its answer\n", name, round,
           failing, values[choice], (long long)end - (long long)watch.error_cycle);

    // ring stops at the failed record
    env.h.run(100);
    watch.check_ring("after the halt");
    if (watch.tail_seen != failing)
      fail(format("%s: CQ_TAIL %u after record %u failed with every record ahead of it answered", name, watch.tail_seen,
                  failing));
    watch.write_head(failing, "CQ_HEAD up to the failed record");
    watch.write_head_refused(failing + 1, "CQ_HEAD past the failed record");
    watch.write_head_refused(watch.head - 1, "CQ_HEAD back after the halt");
    watch.check_ring("after CQ_HEAD writes on the halted queue");
    expect_records(env, name);
    expect_halt_log(env, name, env.cq_base() + 32ull * failing, env.cq_base() + 32ull * failing);
    check_halt(watch, env.posted(), format("round %u, record %u failed", round, failing), reach, problems);
    recover(env, watch, name);
    submit(env, spec_for(table, {{1, 2}}));
    run_and_check(env);
    env.disable_ring();
    env.enable_ring();
    watch.restart();
  }
  report_halt(name, reach, problems);
}

// A ring of two, full, with every job slot held by a job that waits for room. A CQ_HEAD write lets
// out one record, whose write fails, and a second CQ_HEAD write that gives room to the next job ends a
// set number of cycles after the first. The queue halts two cycles after the error answer, so the
// next record may be offered only when the second write ended by the halt cycle, and is never
// offered when it ended later. At most four record writes are in flight after the halt cycle. Every
// record lands in its own slot with room under the CQ_HEAD in force, CQ_TAIL stops at the failed
// record, and BUSY falls with the waiting jobs dropped. The sweep must end the second write on both
// sides of the halt cycle.

void test_ring_complete_halt_full(Env& env) {
  const char* name = "ring_complete_halt_full";
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, 4, 1);
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(904, 64, 16, mk::kFp32);
  Rng& rng = env.h.rng;

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 16));
  HaltReach reach;
  std::vector<std::string> problems;
  for (uint32_t round = 0; round < rounds; round++) {
    const uint64_t gap = round % 8;
    for (uint32_t j = 0; j < 10; j++) env.post(watch.job(table, JobKind::kGather, rng.chance(30)));
    env.ring();
    uint32_t sq_head = 0;
    uint64_t stable_since = env.h.cycle;
    env.h.run_until(
        [&] {
          if (env.h.apb_busy()) return false;
          const uint32_t now = env.read(reg::kSqHead);
          if (now != sq_head) {
            sq_head = now;
            stable_since = env.h.cycle;
          }
          return watch.counted_by(env.h.cycle) == 2 && env.h.cycle - stable_since > 400;
        },
        40000, "a full ring and every slot waiting");
    watch.read_tail();

    // record 2 fails, record 3 given room after a gap
    add_error(env, error_at(env.cq_base(), kRespSlverr, true, 32));
    env.halted = true;
    watch.write_head(1, "room for one record");
    const uint64_t first_end = watch.last_end;
    env.h.run(gap);
    watch.write_head(2, "room for the next job");
    const uint64_t second_end = watch.last_end;
    wait_not_busy(env, watch, name);
    env.h.run_until([&] { return watch.writes.size() > 2 && watch.answered() == watch.writes.size(); }, 20000,
                    "the answer of record 2");
    env.h.run(100);
    if (watch.error_cycle == UINT64_MAX) fail(format("%s: record 2 was answered without error", name));
    printf("%s: round %u: CQ_HEAD writes ended %lld and %lld cycles from the error answer, %zu records written\n",
           name, round, (long long)first_end - (long long)watch.error_cycle,
           (long long)second_end - (long long)watch.error_cycle, watch.writes.size());

    // waiting jobs dropped
    env.h.run_until([&] { return !busy(env); }, 40000, "BUSY to fall with jobs waiting for room on a halted queue");
    watch.check_ring("after the halt");
    if (watch.tail_seen != 2) fail(format("%s: CQ_TAIL %u after record 2 failed", name, watch.tail_seen));
    watch.write_head_refused(3, "CQ_HEAD past the failed record");
    expect_records(env, name);
    expect_halt_log(env, name, env.cq_base(), env.cq_base());
    check_halt(watch, env.posted(), format("round %u, gap %llu", round, (unsigned long long)gap), reach, problems);
    recover(env, watch, name);
    for (uint32_t j = 0; j < 2; j++) submit(env, spec_for(table, {{3}}));
    run_and_check(env);
    env.disable_ring();
    env.enable_ring();
    watch.restart();
  }
  report_halt(name, reach, problems);
}

// A descriptor read fails while records let out by a CQ_HEAD write wait for their answers. Those
// records were issued before the halt, so they are counted once answered, and a CQ_HEAD write that
// then gives room to the waiting jobs lets no record out. A job that the halt drops counts as
// committed, so an abort of it is ignored, while an abort of a job still running is taken.

void test_ring_complete_halt_fetch(Env& env) {
  const char* name = "ring_complete_halt_fetch";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "zero")));
  start(env, false, 4, 1);
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(905, 64, 16, mk::kFp32);
  Rng& rng = env.h.rng;

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 6));
  for (uint32_t round = 0; round < rounds; round++) {
    const uint32_t failing = 9;
    const uint64_t slot = env.sq_base() + 64ull * failing;
    env.h.errors.push_back(error_at(slot + 8 * rng.range(0, 7), kRespSlverr, false, 4));
    env.halted = true;
    for (uint32_t j = 0; j < 12; j++) env.post(watch.job(table, JobKind::kGather, false));
    env.ring();
    uint32_t sq_head = 0;
    uint64_t stable_since = env.h.cycle;
    env.h.run_until(
        [&] {
          if (env.h.apb_busy()) return false;
          const uint32_t now = env.read(reg::kSqHead);
          if (now != sq_head) {
            sq_head = now;
            stable_since = env.h.cycle;
          }
          return watch.counted_by(env.h.cycle) == 2 && env.h.cycle - stable_since > 400;
        },
        40000, "a full ring and every slot waiting");
    if (sq_head != 8) fail(format("%s: SQ_HEAD %u with a full ring of two, expected 8", name, sq_head));
    watch.read_tail();

    // records held at B during the fetch
    watch.gate_answers(false);
    watch.write_head(2, "room for two waiting jobs");
    env.h.run_until([&] { return halted(env); }, 20000, "HALTED");
    const uint64_t halt_seen = env.h.cycle;
    const size_t issued = watch.writes.size();
    env.h.run(rng.range(0, 200));

    // BUSY holds with records in flight
    if (watch.answered() == watch.writes.size()) fail(format("%s: no record waits for its answer at the halt", name));
    if (!busy(env)) fail(format("%s: BUSY low with records waiting for their answers", name));
    if (!env.h.apb_write(reg::kControl, 0).error)
      fail(format("%s: RING_ENABLE cleared with records waiting for their answers on a halted queue", name));

    // Job 4 has finished and waits for room, so the halt has dropped it and its abort is ignored.
    // Jobs 6 and 7 took the slots that the two records freed, so job 6 is still running with its
    // output write answers held, and its abort is taken. Job 8 is fetched without a slot, and whether
    // the halt drops such a job is not specified, so its abort may be taken or ignored.
    struct Expected {
      uint32_t seq;
      bool taken;
      bool ignored;
      const char* state;
    };
    const Expected expected[] = {{4, false, true, "finished and waiting for room"},
                                 {6, true, false, "running with its output write answers held"},
                                 {8, true, true, "fetched and waiting for a slot"}};
    for (const Expected& e : expected) {
      const AbortResult result = env.abort_job(e.seq);
      const bool allowed = (e.taken && result.outcome == reg::kAbortTaken) ||
                           (e.ignored && result.outcome == reg::kAbortIgnored);
      if (!allowed)
        fail(format("%s: round %u: ABORT_JOB %u on the halted queue, job %s: outcome %u", name, round, e.seq,
                    e.state, result.outcome));
    }
    watch.gate_answers(true);
    env.h.run_until([&] { return watch.answered() == watch.writes.size() && !watch.offering(); }, 20000,
                    "the records' answers");
    for (size_t k = 0; k < watch.writes.size(); k++)
      if (watch.writes[k].offered > halt_seen)
        fail(format("%s: record %zu offered in cycle %llu, after HALTED was read in cycle %llu", name, k,
                    (unsigned long long)watch.writes[k].offered, (unsigned long long)halt_seen));
    env.h.run(50);
    watch.check_ring("after the records issued before the halt were answered");
    printf("%s: round %u: %zu records issued when HALTED was read, CQ_TAIL %u\n", name, round, issued,
           watch.tail_seen);
    if (watch.tail_seen != watch.writes.size() || watch.tail_seen < 2)
      fail(format("%s: CQ_TAIL %u with %zu records answered without error", name, watch.tail_seen,
                  watch.writes.size()));

    // room on a halted queue
    watch.write_head(watch.tail_seen, "room on the halted queue");
    expect_records(env, name);
    expect_halt_log(env, name, slot, slot + 63);
    recover(env, watch, name);
    submit(env, spec_for(table, {{1}}));
    run_and_check(env);
    env.disable_ring();
    env.enable_ring();
    watch.restart();
  }
}

// RING_ENABLE cleared while a record is offered, accepted or waiting for its answer must be refused,
// since BUSY covers a completion transfer in flight. Each round runs one job and keeps writing 0 to
// CONTROL, or reading STATUS, while the record gates open at random, until the clear is taken.

void test_ring_complete_disable(Env& env) {
  const char* name = "ring_complete_disable";
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, 4, cq_log_option(env, 1));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(906, 64, 16, mk::kFp32);
  Rng& rng = env.h.rng;

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 24));
  uint32_t refused_offered = 0, refused_waiting = 0;
  for (uint32_t round = 0; round < rounds; round++) {
    const bool poll_status = round % 2 == 1;
    watch.gate_records(false);
    watch.gate_answers(false);
    const uint64_t reads = env.h.control_read.bursts_accepted;
    const uint32_t seq = env.post(watch.job(table, rng.chance(30) ? JobKind::kEmpty : JobKind::kGather, false));
    env.ring();
    watch.after(rng.range(1, 150), [&watch] { watch.gate_records(true); });
    watch.after(rng.range(1, 250), [&watch] { watch.gate_answers(true); });

    // A posted descriptor is not part of BUSY until it is fetched, so the attempts start there.
    env.h.run_until([&] { return env.h.control_read.bursts_accepted != reads; }, 2000, "the descriptor read");
    bool cleared = false;
    while (!cleared) {
      const ApbResult result = poll_status ? env.h.apb_read(reg::kStatus) : env.h.apb_write(reg::kControl, 0);
      const bool answered = !watch.writes.empty() && watch.writes[0].answered &&
                            watch.writes[0].answer_cycle < result.end_cycle;
      const char* state = watch.writes.empty() ? (watch.offering() ? "offered" : "not yet offered")
                                               : "waiting for its answer";
      const bool idle = poll_status ? !(result.data & reg::kStatusBusy) : !result.error;
      if (idle && !answered)
        fail(format("%s: %s in cycle %llu with the record of job %u %s", name,
                    poll_status ? format("STATUS 0x%08x", result.data).c_str() : "RING_ENABLE cleared",
                    (unsigned long long)result.end_cycle, seq, state));
      if (!idle && !answered && watch.writes.empty() && watch.offering()) refused_offered++;
      if (!idle && !answered && !watch.writes.empty()) refused_waiting++;
      cleared = idle;
      if (env.h.cycle > 400000) fail(format("%s: round %u does not end", name, round));
    }
    watch.open_all();
    if (poll_status) env.disable_ring();
    if (env.read(reg::kControl) & 1) fail(format("%s: RING_ENABLE reads 1 after a clear was taken", name));
    if (env.h.apb_write(reg::kCqHead, 0).error == false)
      fail(format("%s: CQ_HEAD write taken with RING_ENABLE 0", name));
    env.check_all();
    env.enable_ring();
    watch.restart();
    env.h.run(100);
    if (!watch.writes.empty() || watch.offering())
      fail(format("%s: record written after the ring was enabled again", name));
  }
  printf("%s: BUSY or a refused clear with the record offered %u times and waiting for its answer %u times\n", name,
         refused_offered, refused_waiting);
  if (!refused_offered || !refused_waiting)
    fail(format("%s: no clear met a record in flight (scenario not reached)", name));

  // CONTROL rewritten with RING_ENABLE 1
  for (uint32_t j = 0; j < 12; j++) env.post(watch.job(table, JobKind::kEmpty, rng.chance(20)));
  env.ring();
  for (int k = 0; k < 20; k++) {
    env.h.run(rng.range(0, 10));
    env.write(reg::kControl, 1);
    if (watch.tail_seen != watch.head) watch.write_head(watch.tail_seen, "records consumed while CONTROL is rewritten");
    watch.read_tail();
  }
  watch.drain("records after CONTROL writes of 1");
  if (env.read(reg::kSqTail) != env.posted()) fail(format("%s: SQ_TAIL changed by a CONTROL write of 1", name));
  run_and_check(env);
}

// COMPLETION and JOB_ERROR against the record's answer and CQ_TAIL. With only one cause enabled, irq
// must stay low while the record that sets it waits at B, and rise only after its answer, by which
// time CQ_TAIL counts it.

void test_ring_complete_irq_tail(Env& env) {
  const char* name = "ring_complete_irq_tail";
  env.h.set_knobs(knobs_for("zero"));
  start(env, false, 4, cq_log_option(env, 2));
  env.auto_consume = false;
  RingWatch watch(env, name);
  const Table table = env.create_table(907, 64, 16, mk::kFp32);
  Rng& rng = env.h.rng;

  uint64_t first_high = UINT64_MAX;
  env.h.cycle_hooks.push_back([&] {
    if (env.h.irq() && first_high == UINT64_MAX) first_high = env.h.cycle - 1;
  });

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 16));
  for (uint32_t round = 0; round < rounds; round++) {
    const bool completion = round % 2 == 0;
    const uint32_t cause = completion ? reg::kIrqCompletion : reg::kIrqJobError;
    env.write(reg::kIrqEnable, cause);
    watch.gate_answers(false);
    env.h.run(5);
    first_high = UINT64_MAX;

    // one job sets the cause
    const uint32_t base = env.posted();
    const uint32_t count = std::min(3u, watch.size());
    const uint32_t trigger = static_cast<uint32_t>(rng.range(0, count - 1));
    for (uint32_t j = 0; j < count; j++) {
      const bool sets = j == trigger;
      const JobKind kind = !completion && sets ? JobKind::kInvalid : JobKind::kEmpty;
      env.post(watch.job(table, kind, completion && sets));
    }
    env.ring();
    env.h.run_until([&] { return watch.writes.size() == base + count && !watch.offering(); }, 20000,
                    "the records waiting at B");
    env.h.run(50);
    if (first_high != UINT64_MAX)
      fail(format("%s: irq high in cycle %llu with %s enabled and no record answered", name,
                  (unsigned long long)first_high, completion ? "COMPLETION" : "JOB_ERROR"));
    if (env.read(reg::kIrqStatus) & cause)
      fail(format("%s: %s set with the record that sets it waiting for its answer", name,
                  completion ? "COMPLETION" : "JOB_ERROR"));

    watch.after(rng.range(0, 3), [&watch] { watch.gate_answers(true); });
    env.h.run_until([&] { return first_high != UINT64_MAX; }, 2000, "irq");
    const RecordWrite& record = watch.writes[base + trigger];
    if (!record.answered || record.answer_cycle >= first_high)
      fail(format("%s: irq high in cycle %llu for record %u answered in cycle %llu", name,
                  (unsigned long long)first_high, base + trigger,
                  record.answered ? (unsigned long long)record.answer_cycle : 0ull));
    const uint32_t tail = watch.read_tail();
    if (tail - base <= trigger)
      fail(format("%s: CQ_TAIL %u read after irq rose for record %u", name, tail, base + trigger));

    watch.settle("the records of the round");
    watch.write_head(watch.tail_seen, "the records of the round");
    env.write(reg::kIrqEnable, reg::kIrqAll);
    run_and_check(env);
  }

  // A record that CQ_TAIL never counts sets neither COMPLETION nor JOB_ERROR. In each case the write of
  // one record fails while the record behind it is already offered, and that one is answered without
  // error but not counted either.
  for (const bool invalid : {false, true}) {
    const uint32_t cause = invalid ? reg::kIrqJobError : reg::kIrqCompletion;
    const char* cause_name = invalid ? "JOB_ERROR" : "COMPLETION";
    watch.gate_answers(false);
    env.write(reg::kIrqEnable, cause);
    env.write(reg::kIrqStatus, reg::kIrqAll);
    env.h.run(5);
    first_high = UINT64_MAX;
    const uint32_t base = env.posted();
    add_error(env, error_at(env.cq_base() + 32ull * (base % watch.size()), kRespSlverr, true, 32));
    env.halted = true;
    for (int j = 0; j < 2; j++) env.post(watch.job(table, invalid ? JobKind::kInvalid : JobKind::kEmpty, !invalid));
    env.ring();
    env.h.run_until([&] { return watch.writes.size() == base + 2 && !watch.offering(); }, 20000,
                    "the failing record and the one behind it");
    watch.gate_answers(true);
    env.h.run_until([&] { return watch.answered() == watch.writes.size(); }, 20000, "the records' answers");
    env.h.run(100);
    if (watch.writes[base].response == 0 || watch.writes[base + 1].response != 0)
      fail(format("%s: record answers %u and %u, expected an error and then none", name,
                  watch.writes[base].response, watch.writes[base + 1].response));
    const uint32_t tail = watch.read_tail();
    if (tail != base) fail(format("%s: CQ_TAIL %u after the write of record %u failed", name, tail, base));
    if (env.read(reg::kIrqStatus) & cause)
      fail(format("%s: %s set by records %u and %u, which CQ_TAIL never counts", name, cause_name, base, base + 1));
    if (first_high != UINT64_MAX)
      fail(format("%s: irq high in cycle %llu with only %s enabled and no record counted", name,
                  (unsigned long long)first_high, cause_name));
    env.write(reg::kIrqEnable, reg::kIrqAll);
    recover(env, watch, name);
  }
  submit(env, spec_for(table, {{5}}));
  run_and_check(env);
}

const TestRegistration registrations[] = {
    {"ring_complete_head_races", test_ring_complete_head_races},
    {"ring_complete_head_sweep", test_ring_complete_head_sweep},
    {"ring_complete_full_aborts", test_ring_complete_full_aborts},
    {"ring_complete_held_skip", test_ring_complete_held_skip},
    {"ring_complete_queue_skip", test_ring_complete_queue_skip},
    {"ring_complete_record_queue", test_ring_complete_record_queue},
    {"ring_complete_head_strobes", test_ring_complete_head_strobes},
    {"ring_complete_halt_queued", test_ring_complete_halt_queued},
    {"ring_complete_halt_full", test_ring_complete_halt_full},
    {"ring_complete_halt_fetch", test_ring_complete_halt_fetch},
    {"ring_complete_disable", test_ring_complete_disable},
    {"ring_complete_irq_tail", test_ring_complete_irq_tail},
};

}  // namespace

}  // namespace tb
