#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "axi.h"
#include "memory.h"

class Vmk_emb;
class VerilatedContext;
class VerilatedVcdC;

namespace tb {

struct Options {
  std::string test;
  uint64_t seed = 1;
  std::map<std::string, std::string> values;

  static Options parse(int argc, char** argv);
  bool has(const std::string& key) const { return values.count(key) != 0; }
  std::string get(const std::string& key, const std::string& fallback) const;
  uint64_t number(const std::string& key, uint64_t fallback) const;
};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  uint64_t start_cycle = 0;
  uint64_t end_cycle = 0;
};

// latency profiles named by the test list
Knobs knobs_for(const std::string& profile);

// largest per-slot job-event counts seen in one cycle, reported by the bound probes
struct EventPeaks {
  // [port][source], source 0 the port's discards, 1 and 2 those of its address generator and
  // reduction datapath, 3 its flagged rows
  int port[2][4] = {};
  // bags closed in one cycle as the job engine adds them
  int engine_closed = 0;
};

extern EventPeaks event_peaks;

class Harness {
 public:
  Harness(const Options& options, int argc, char** argv);
  ~Harness();

  const Options& options;
  Rng rng;
  SparseMemory memory;
  std::vector<mk::ErrorRange> errors;
  ReadSubordinate row[2];
  ReadSubordinate control_read;
  WriteSubordinate control_write;
  PendingWrites pending_writes;
  // row writes draw from their own stream, so that gather tests see the timing they always had
  Rng write_rng;
  RowWriteSubordinate row_write[2];
  uint64_t cycle = 0;

  // each row manager moves at most one data beat a cycle, read or write
  bool shared_bandwidth = false;

  // cycles with a read or a write data beat, from the first address handshake to the last data beat
  struct PortActivity {
    uint64_t first_request_cycle = UINT64_MAX;
    uint64_t last_data_cycle = 0;
    uint64_t data_cycles = 0;
    uint64_t read_beats = 0;
    uint64_t write_beats = 0;
    double fraction() const {
      if (first_request_cycle == UINT64_MAX || last_data_cycle < first_request_cycle) return 0.0;
      return double(data_cycles) / double(last_data_cycle - first_request_cycle + 1);
    }
  };
  PortActivity activity[2];
  void clear_activity();
  bool verbose = false;

  // one clock cycle with every model running
  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit, const char* what);

  // reset of the block and every subordinate; qreqn is held low throughout
  void assert_reset();
  void release_reset();
  void reset(uint32_t cycles);
  bool in_reset() const { return !rst_n_; }

  // apb4 driver
  void apb_start(bool write, uint32_t address, uint32_t data, uint32_t strobe = 0xF,
                 std::function<void(const ApbResult&)> done = nullptr);
  void apb_wait_idle();
  bool apb_busy() const { return apb_state_ != ApbState::kIdle; }
  const ApbResult& apb_last() const { return apb_result_; }
  ApbResult apb_write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  ApbResult apb_read(uint32_t address);
  void apb_abandon();

  // q-channel driver
  bool qreqn() const { return qreqn_; }
  void set_qreqn(bool value);
  void start_running(uint32_t delay = 3);
  // returns true when accepted, false when denied
  bool request_quiescence(uint64_t limit = 2000);
  void release_quiescence(uint64_t limit = 2000);

  // design outputs as sampled in the last cycle
  bool irq() const;
  bool qacceptn() const;
  bool qdeny() const;
  bool qactive() const;
  bool pready() const;
  const AddressChannel& write_address() const { return aw_; }

  // watchdog: fails a test when no AXI transfer happens for this long while work is pending
  uint64_t watchdog_cycles = 20000;
  std::function<bool()> work_pending;
  uint64_t last_progress_cycle = 0;

  std::vector<std::function<void()>> cycle_hooks;
  uint64_t irq_rises = 0;

  void set_knobs(const Knobs& knobs);
  void finish();

  // waveform of a stretch of the test, for activity-based power; needs a build with --trace and +vcd=FILE,
  // and +half_period=N sets the time of half a clock cycle in the waveform's unit (1 by default)
  void trace_start();
  void trace_stop();

 private:
  enum class ApbState { kIdle, kSetup, kAccess };

  ApbResult apb_transfer(bool write, uint32_t address, uint32_t data, uint32_t strobe, const char* what);
  void drive_inputs();
  void sample_and_check();
  void check_reset_outputs();
  void check_qchannel();
  void share_bandwidth(int port);
  void count_activity(int port);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmk_emb> top_;
  VerilatedVcdC* trace_ = nullptr;
  bool tracing_ = false;
  uint64_t half_period_ = 1;
  bool rst_n_ = false;
  bool qreqn_ = false;
  uint64_t reset_cycles_ = 0;
  bool power_on_reset_ = true;

  ApbState apb_state_ = ApbState::kIdle;
  bool apb_write_ = false;
  uint32_t apb_address_ = 0;
  uint32_t apb_data_ = 0;
  uint32_t apb_strobe_ = 0xF;
  ApbResult apb_result_;
  std::function<void(const ApbResult&)> apb_done_;

  // values sampled before the edge
  AddressChannel ar_[3];
  AddressChannel aw_;
  WriteBeat w_;
  AddressChannel row_aw_[2];
  RowWriteBeat row_w_[2];
  bool row_wvalid_[2] = {false, false};
  bool row_bready_[2] = {false, false};
  bool write_turn_[2] = {false, false};
  bool wvalid_ = false;
  bool rready_[3] = {false, false, false};
  bool bready_ = false;
  bool pready_ = false;
  uint32_t prdata_ = 0;
  bool pslverr_ = false;
  bool irq_ = false;
  bool qacceptn_ = false;
  bool qdeny_ = false;
  bool qactive_ = false;
  bool previous_qacceptn_ = false;
  bool previous_qdeny_ = false;
  bool previous_irq_ = false;
};

// beats each reorder buffer releases to unpack, reported by its bound probe and keyed by its
// instance path; the window runs from the first row request after the start to the last release,
// in cycles of the harness
struct RobBeats {
  bool requested = false;
  uint64_t first_request = 0;
  uint64_t last_release = 0;
  uint64_t released = 0;
};

extern std::map<std::string, RobBeats> rob_beats;

void start_rob_beats(const Harness& harness);

}  // namespace tb
