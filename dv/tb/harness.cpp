#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vmk_emb.h"
#include "Vmk_emb__Dpi.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace tb {

namespace {

ReadRules row_rules() {
  ReadRules rules;
  rules.beat_bytes = 64;
  rules.required_size = 6;
  rules.max_beats = 64;
  rules.max_outstanding = 256;
  rules.max_per_id = 16;
  return rules;
}

ReadRules control_rules() {
  ReadRules rules;
  rules.beat_bytes = 32;
  rules.required_size = 5;
  rules.max_beats = 16;
  rules.max_outstanding = 1024;
  rules.max_per_id = 1024;
  return rules;
}

template <size_t Words>
void load_wide(VlWide<Words>& wide, const uint8_t* bytes) {
  for (size_t i = 0; i < Words; i++)
    wide[i] = bytes[4 * i] | (bytes[4 * i + 1] << 8) | (bytes[4 * i + 2] << 16) |
              (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
}

template <size_t Words>
void store_wide(const VlWide<Words>& wide, uint8_t* bytes) {
  for (size_t i = 0; i < Words; i++)
    for (int b = 0; b < 4; b++) bytes[4 * i + b] = static_cast<uint8_t>(wide[i] >> (8 * b));
}

}  // namespace

Options Options::parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; i++) {
    std::string argument = argv[i];
    if (argument.rfind("+verilator", 0) == 0 || argument[0] != '+') continue;
    const size_t equals = argument.find('=');
    if (equals == std::string::npos) options.values[argument.substr(1)] = "1";
    else options.values[argument.substr(1, equals - 1)] = argument.substr(equals + 1);
  }
  options.test = options.get("test", "");
  options.seed = options.number("seed", 1);
  return options;
}

std::string Options::get(const std::string& key, const std::string& fallback) const {
  auto it = values.find(key);
  return it == values.end() ? fallback : it->second;
}

uint64_t Options::number(const std::string& key, uint64_t fallback) const {
  auto it = values.find(key);
  return it == values.end() ? fallback : std::strtoull(it->second.c_str(), nullptr, 0);
}

EventPeaks event_peaks;

Knobs knobs_for(const std::string& profile) {
  Knobs knobs;
  if (profile == "zero") {
    knobs.latency_min = knobs.latency_max = 0;
  } else if (profile == "short") {
    knobs.latency_min = 1;
    knobs.latency_max = 20;
    knobs.ready_percent = 70;
    knobs.valid_percent = 80;
  } else if (profile == "perf") {
    knobs.latency_min = 200;
    knobs.latency_max = 264;
  } else if (profile == "lat200" || profile == "lat264") {
    knobs.latency_min = knobs.latency_max = profile == "lat200" ? 200 : 264;
  } else if (profile == "long") {
    knobs.latency_min = 200;
    knobs.latency_max = 264;
    knobs.ready_percent = 80;
    knobs.valid_percent = 90;
  } else if (profile == "fast") {
    knobs.latency_min = 0;
    knobs.latency_max = 4;
  } else {
    fail("unknown latency profile " + profile);
  }
  return knobs;
}

Harness::Harness(const Options& options_in, int argc, char** argv)
    : options(options_in),
      rng(options_in.seed * 0x9E3779B97F4A7C15ull + 17),
      memory(options_in.seed),
      row{ReadSubordinate("row manager 0", memory, errors, row_rules(), rng),
          ReadSubordinate("row manager 1", memory, errors, row_rules(), rng)},
      control_read("control manager read", memory, errors, control_rules(), rng),
      control_write("control manager write", memory, errors, rng),
      write_rng(options_in.seed * 0xD1B54A32D192ED03ull + 29),
      row_write{RowWriteSubordinate("row manager 0 write", memory, errors, pending_writes, write_rng),
                RowWriteSubordinate("row manager 1 write", memory, errors, pending_writes, write_rng)},
      context_(new VerilatedContext) {
  row[0].pending_writes = row[1].pending_writes = &pending_writes;
  shared_bandwidth = options_in.has("shared");
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed & 0x7FFFFFFF));
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_.reset(new Vmk_emb(context_.get(), "mk_emb"));
  verbose = options.has("verbose");
  watchdog_cycles = options.number("watchdog", watchdog_cycles);
  half_period_ = options.number("half_period", 1);
  set_knobs(knobs_for(options.get("latency", "short")));
}

Harness::~Harness() {
  trace_stop();
#if VM_TRACE
  delete trace_;
#endif
  if (top_) top_->final();
}

void Harness::finish() {
  trace_stop();
  top_->final();
}

void Harness::trace_start() {
#if VM_TRACE
  if (!options.has("vcd") || tracing_) return;
  if (!trace_) {
    context_->traceEverOn(true);
    trace_ = new VerilatedVcdC;
    top_->trace(trace_, 99);
    trace_->open(options.get("vcd", "").c_str());
  }
  tracing_ = true;
  printf("trace from cycle %llu\n", (unsigned long long)cycle);
#endif
}

void Harness::trace_stop() {
#if VM_TRACE
  if (!tracing_) return;
  tracing_ = false;
  trace_->flush();
  printf("trace to cycle %llu\n", (unsigned long long)cycle);
#endif
}

void Harness::set_knobs(const Knobs& base) {
  Knobs knobs = base;
  if (options.has("ready")) knobs.ready_percent = static_cast<uint32_t>(options.number("ready", 100));
  if (options.has("valid")) knobs.valid_percent = static_cast<uint32_t>(options.number("valid", 100));
  row[0].knobs = row[1].knobs = control_read.knobs = control_write.knobs = knobs;
  row_write[0].knobs = row_write[1].knobs = knobs;
}

void Harness::clear_activity() {
  for (auto& port : activity) port = PortActivity();
}

void Harness::drive_inputs() {
  Vmk_emb& t = *top_;
  t.rst_n = rst_n_;
  t.qreqn = qreqn_;

  t.psel = apb_state_ != ApbState::kIdle;
  t.penable = apb_state_ == ApbState::kAccess;
  t.pwrite = apb_write_;
  t.paddr = apb_address_;
  t.pwdata = apb_data_;
  t.pstrb = apb_strobe_;
  t.pprot = 0;

  t.m0_arready = row[0].arready;
  t.m0_rvalid = row[0].rvalid;
  t.m0_rid = row[0].rid;
  t.m0_rresp = row[0].rresp;
  t.m0_rlast = row[0].rlast;
  load_wide(t.m0_rdata, row[0].rdata.data());

  t.m1_arready = row[1].arready;
  t.m1_rvalid = row[1].rvalid;
  t.m1_rid = row[1].rid;
  t.m1_rresp = row[1].rresp;
  t.m1_rlast = row[1].rlast;
  load_wide(t.m1_rdata, row[1].rdata.data());

  t.m0_awready = row_write[0].awready;
  t.m0_wready = row_write[0].wready;
  t.m0_bvalid = row_write[0].bvalid;
  t.m0_bid = row_write[0].bid;
  t.m0_bresp = row_write[0].bresp;
  t.m1_awready = row_write[1].awready;
  t.m1_wready = row_write[1].wready;
  t.m1_bvalid = row_write[1].bvalid;
  t.m1_bid = row_write[1].bid;
  t.m1_bresp = row_write[1].bresp;

  t.mc_arready = control_read.arready;
  t.mc_rvalid = control_read.rvalid;
  t.mc_rid = control_read.rid;
  t.mc_rresp = control_read.rresp;
  t.mc_rlast = control_read.rlast;
  load_wide(t.mc_rdata, control_read.rdata.data());

  t.mc_awready = control_write.awready;
  t.mc_wready = control_write.wready;
  t.mc_bvalid = control_write.bvalid;
  t.mc_bid = control_write.bid;
  t.mc_bresp = control_write.bresp;
}

void Harness::sample_and_check() {
  const Vmk_emb& t = *top_;
  auto read_address = [](AddressChannel& ar, bool valid, uint32_t id, uint64_t address, uint32_t len, uint32_t size,
                         uint32_t burst, uint32_t cache, uint32_t prot) {
    ar.valid = valid;
    ar.id = id;
    ar.address = address;
    ar.len = len;
    ar.size = size;
    ar.burst = burst;
    ar.cache = cache;
    ar.prot = prot;
  };
  read_address(ar_[0], t.m0_arvalid, t.m0_arid, t.m0_araddr, t.m0_arlen, t.m0_arsize, t.m0_arburst, t.m0_arcache,
               t.m0_arprot);
  read_address(ar_[1], t.m1_arvalid, t.m1_arid, t.m1_araddr, t.m1_arlen, t.m1_arsize, t.m1_arburst, t.m1_arcache,
               t.m1_arprot);
  read_address(ar_[2], t.mc_arvalid, t.mc_arid, t.mc_araddr, t.mc_arlen, t.mc_arsize, t.mc_arburst, t.mc_arcache,
               t.mc_arprot);
  read_address(aw_, t.mc_awvalid, t.mc_awid, t.mc_awaddr, t.mc_awlen, t.mc_awsize, t.mc_awburst, t.mc_awcache,
               t.mc_awprot);
  read_address(row_aw_[0], t.m0_awvalid, t.m0_awid, t.m0_awaddr, t.m0_awlen, t.m0_awsize, t.m0_awburst,
               t.m0_awcache, t.m0_awprot);
  read_address(row_aw_[1], t.m1_awvalid, t.m1_awid, t.m1_awaddr, t.m1_awlen, t.m1_awsize, t.m1_awburst,
               t.m1_awcache, t.m1_awprot);
  row_wvalid_[0] = t.m0_wvalid;
  row_wvalid_[1] = t.m1_wvalid;
  store_wide(t.m0_wdata, row_w_[0].data.data());
  store_wide(t.m1_wdata, row_w_[1].data.data());
  row_w_[0].strobe = t.m0_wstrb;
  row_w_[1].strobe = t.m1_wstrb;
  row_w_[0].last = t.m0_wlast;
  row_w_[1].last = t.m1_wlast;
  row_bready_[0] = t.m0_bready;
  row_bready_[1] = t.m1_bready;
  rready_[0] = t.m0_rready;
  rready_[1] = t.m1_rready;
  rready_[2] = t.mc_rready;
  wvalid_ = t.mc_wvalid;
  store_wide(t.mc_wdata, w_.data.data());
  w_.strobe = t.mc_wstrb;
  w_.last = t.mc_wlast;
  bready_ = t.mc_bready;
  pready_ = t.pready;
  prdata_ = t.prdata;
  pslverr_ = t.pslverr;
  irq_ = t.irq;
  qacceptn_ = t.qacceptn;
  qdeny_ = t.qdeny;
  qactive_ = t.qactive;

  if (!rst_n_) {
    check_reset_outputs();
  } else {
    check_qchannel();
    const bool fired = (ar_[0].valid && row[0].arready) || (ar_[1].valid && row[1].arready) ||
                       (ar_[2].valid && control_read.arready) || (row[0].rvalid && rready_[0]) ||
                       (row[1].rvalid && rready_[1]) || (control_read.rvalid && rready_[2]) ||
                       (aw_.valid && control_write.awready) || (wvalid_ && control_write.wready) ||
                       (control_write.bvalid && bready_);
    bool row_write_fired = false;
    for (int port = 0; port < 2; port++) {
      if (!row_bready_[port]) fail(format("m%d_bready low out of reset", port));
      row_write_fired |= (row_aw_[port].valid && row_write[port].awready) ||
                         (row_wvalid_[port] && row_write[port].wready) || row_write[port].bvalid;
    }
    if (fired || row_write_fired) last_progress_cycle = cycle;
  }
  if (irq_ && !previous_irq_) irq_rises++;
  previous_irq_ = irq_;
  previous_qacceptn_ = qacceptn_;
  previous_qdeny_ = qdeny_;
}

void Harness::check_reset_outputs() {
  // the first cycle of the power-on reset still shows the random initial state
  if (power_on_reset_ && reset_cycles_ == 0) return;
  const bool valid = ar_[0].valid || ar_[1].valid || ar_[2].valid || aw_.valid || wvalid_ || row_aw_[0].valid ||
                     row_aw_[1].valid || row_wvalid_[0] || row_wvalid_[1];
  const bool ready = rready_[0] || rready_[1] || rready_[2] || bready_ || row_bready_[0] || row_bready_[1];
  if (valid) fail(format("an AXI valid output is high in reset cycle %llu", (unsigned long long)reset_cycles_));
  if (ready) fail(format("an AXI ready output is high in reset cycle %llu", (unsigned long long)reset_cycles_));
  if (pready_) fail(format("pready is high in reset cycle %llu", (unsigned long long)reset_cycles_));
  if (reset_cycles_ >= 1 && qacceptn_)
    fail("qacceptn is high after a reset edge");
  if (reset_cycles_ >= 1 && qdeny_) fail("qdeny is high after a reset edge");
}

void Harness::check_qchannel() {
  if (!qacceptn_ && qdeny_) fail("qacceptn low and qdeny high together");
  if (previous_qacceptn_ && !qacceptn_ && (qreqn_ || previous_qdeny_))
    fail("qacceptn fell without a quiescence request");
  if (!previous_qacceptn_ && qacceptn_ && !qreqn_) fail("qacceptn rose while qreqn is low");
  if (!previous_qdeny_ && qdeny_ && (qreqn_ || !previous_qacceptn_)) fail("qdeny rose without a request");
  if (previous_qdeny_ && !qdeny_ && !qreqn_) fail("qdeny fell while qreqn is low");
}

void Harness::step() {
  drive_inputs();
  context_->timeInc(half_period_);
  top_->clk = 0;
  top_->eval();
  sample_and_check();
#if VM_TRACE
  if (tracing_) trace_->dump(context_->time());
#endif
  context_->timeInc(half_period_);
  top_->clk = 1;
  top_->eval();
#if VM_TRACE
  if (tracing_) trace_->dump(context_->time());
#endif
  if (context_->gotError()) fail("the design reported an assertion failure");
  if (context_->gotFinish()) fail("the design called $finish or $stop");

  if (!rst_n_) {
    row[0].reset();
    row[1].reset();
    control_read.reset();
    control_write.reset();
    row_write[0].reset();
    row_write[1].reset();
    pending_writes.clear();
    reset_cycles_++;
  } else {
    for (int port = 0; port < 2; port++) count_activity(port);
    row[0].clock(ar_[0], rready_[0], cycle);
    row[1].clock(ar_[1], rready_[1], cycle);
    control_read.clock(ar_[2], rready_[2], cycle);
    control_write.clock(aw_, wvalid_, w_, bready_, cycle);
    for (int port = 0; port < 2; port++) {
      row_write[port].clock(row_aw_[port], row_wvalid_[port], row_w_[port], row_bready_[port], cycle);
      if (shared_bandwidth) share_bandwidth(port);
    }
  }

  if (apb_state_ == ApbState::kSetup) {
    apb_state_ = ApbState::kAccess;
  } else if (apb_state_ == ApbState::kAccess && pready_) {
    apb_result_.data = prdata_;
    apb_result_.error = pslverr_;
    apb_result_.end_cycle = cycle;
    apb_state_ = ApbState::kIdle;
    if (apb_done_) {
      auto done = std::move(apb_done_);
      apb_done_ = nullptr;
      done(apb_result_);
    }
  }

  cycle++;
  for (auto& hook : cycle_hooks) hook();

  if (!work_pending || !work_pending()) last_progress_cycle = cycle;
  if (cycle - last_progress_cycle > watchdog_cycles)
    fail(format("watchdog: no AXI transfer for %llu cycles with work pending (row bursts %llu and %llu, %zu and %zu "
                "outstanding, row writes %zu and %zu outstanding, control reads %llu with %zu outstanding, %zu writes "
                "outstanding)",
                (unsigned long long)watchdog_cycles, (unsigned long long)row[0].bursts_accepted,
                (unsigned long long)row[1].bursts_accepted, row[0].outstanding(), row[1].outstanding(),
                row_write[0].outstanding(), row_write[1].outstanding(),
                (unsigned long long)control_read.bursts_accepted, control_read.outstanding(),
                control_write.outstanding()));
}

void Harness::count_activity(int port) {
  PortActivity& a = activity[port];
  const bool read_request = ar_[port].valid && row[port].arready;
  const bool write_request = row_aw_[port].valid && row_write[port].awready;
  const bool read_beat = row[port].rvalid && rready_[port];
  const bool write_beat = row_wvalid_[port] && row_write[port].wready;
  if ((read_request || write_request) && a.first_request_cycle == UINT64_MAX) a.first_request_cycle = cycle;
  if (read_beat || write_beat) {
    a.data_cycles++;
    a.last_data_cycle = cycle;
  }
  a.read_beats += read_beat;
  a.write_beats += write_beat;
}

// A read beat already presented must stay, so wready waits for it. A new read beat and a waiting
// write take turns.
void Harness::share_bandwidth(int port) {
  ReadSubordinate& read = row[port];
  RowWriteSubordinate& write = row_write[port];
  if (read.serving()) {
    write.hold_wready();
    return;
  }
  if (read.presented_new() && write.wready && write.wants_data()) {
    if (write_turn_[port]) read.withdraw();
    else write.hold_wready();
    write_turn_[port] = !write_turn_[port];
    return;
  }
  if (read.presented_new()) write.hold_wready();
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Harness::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t start = cycle;
  while (!done()) {
    if (cycle - start > limit) fail(format("timeout after %llu cycles waiting for %s", (unsigned long long)limit, what));
    step();
  }
}

void Harness::assert_reset() {
  rst_n_ = false;
  qreqn_ = false;
  reset_cycles_ = 0;
  apb_abandon();
}

void Harness::release_reset() {
  rst_n_ = true;
  power_on_reset_ = false;
  last_progress_cycle = cycle;
}

void Harness::reset(uint32_t cycles) {
  assert_reset();
  run(cycles);
  release_reset();
}

void Harness::apb_start(bool write, uint32_t address, uint32_t data, uint32_t strobe,
                        std::function<void(const ApbResult&)> done) {
  if (apb_busy()) fail("apb driver: transfer started while busy");
  apb_write_ = write;
  apb_address_ = address;
  apb_data_ = write ? data : 0;
  apb_strobe_ = write ? strobe : 0;
  apb_state_ = ApbState::kSetup;
  apb_result_ = ApbResult();
  apb_result_.start_cycle = cycle;
  apb_done_ = std::move(done);

  // from the first write that sets CACHE_ENABLE until the next reset, fills and hits may hold rready
  if (write && (address & ~3u) == 0x00C0 && (strobe & 1) && (data & 1))
    row[0].rready_holds_allowed = row[1].rready_holds_allowed = true;
}

void Harness::apb_wait_idle() { run_until([this] { return !apb_busy(); }, 20000, "the APB driver to go idle"); }

void Harness::apb_abandon() {
  apb_state_ = ApbState::kIdle;
  apb_done_ = nullptr;
}

// a cycle hook may start the next transfer in the cycle this one ends, so the result is kept by the
// completion callback rather than read back from the driver
ApbResult Harness::apb_transfer(bool write, uint32_t address, uint32_t data, uint32_t strobe, const char* what) {
  apb_wait_idle();
  ApbResult result;
  bool done = false;
  apb_start(write, address, data, strobe, [&result, &done](const ApbResult& ended) {
    result = ended;
    done = true;
  });
  run_until([&] { return done || !apb_busy(); }, 20000, what);
  if (!done) result = apb_result_;
  return result;
}

ApbResult Harness::apb_write(uint32_t address, uint32_t data, uint32_t strobe) {
  const ApbResult result = apb_transfer(true, address, data, strobe, "an APB write");
  if (verbose) printf("[%llu] apb write 0x%04x = 0x%08x%s\n", (unsigned long long)cycle, address, data,
                      result.error ? " (pslverr)" : "");
  return result;
}

ApbResult Harness::apb_read(uint32_t address) { return apb_transfer(false, address, 0, 0, "an APB read"); }

void Harness::set_qreqn(bool value) { qreqn_ = value; }

void Harness::start_running(uint32_t delay) {
  run(delay);
  release_quiescence();
}

bool Harness::request_quiescence(uint64_t limit) {
  if (!qacceptn_ || qdeny_) fail("q-channel request made outside the running state");
  qreqn_ = false;
  run_until([this] { return !qacceptn_ || qdeny_; }, limit, "a q-channel accept or deny");
  return !qacceptn_;
}

void Harness::release_quiescence(uint64_t limit) {
  qreqn_ = true;
  run_until([this] { return qacceptn_ && !qdeny_; }, limit, "the q-channel to return to running");
}

bool Harness::irq() const { return irq_; }
bool Harness::qacceptn() const { return qacceptn_; }
bool Harness::qdeny() const { return qdeny_; }
bool Harness::qactive() const { return qactive_; }
bool Harness::pready() const { return pready_; }

}  // namespace tb

extern "C" void mk_probe_peak(int unit, int source, int value) {
  if (unit == 2) {
    tb::event_peaks.engine_closed = std::max(tb::event_peaks.engine_closed, value);
  } else if (unit >= 0 && unit < 2 && source >= 0 && source < 4) {
    int& peak = tb::event_peaks.port[unit][source];
    peak = std::max(peak, value);
  }
}

namespace tb {

std::map<std::string, RobBeats> rob_beats;

namespace {
const Harness* rob_beats_harness = nullptr;
}  // namespace

void start_rob_beats(const Harness& harness) {
  rob_beats.clear();
  rob_beats_harness = &harness;
}

}  // namespace tb

extern "C" void mk_probe_rob_event(const char* path, int kind) {
  if (!tb::rob_beats_harness) return;
  const uint64_t cycle = tb::rob_beats_harness->cycle;
  tb::RobBeats& beats = tb::rob_beats[path];
  if (kind == 0) {
    if (!beats.requested) {
      beats.requested = true;
      beats.first_request = cycle;
    }
  } else if (beats.requested) {
    beats.last_release = cycle;
    beats.released++;
  }
}
