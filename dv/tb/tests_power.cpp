#include <cstdio>

#include "test_steps.h"
#include "tests.h"

// lane clock events reported by the lanes probe of each port (+lane_probe)
namespace {

constexpr int kPorts = 2;
constexpr int kGroups = 8;
constexpr int kFmaStages = 5;
constexpr int kUnpackStages = 3;

enum LaneEvent { kFmaEdge, kFmaIdleEdge, kFloatEdge, kDequantEdge, kStep, kLaneEvents };

uint64_t lane_events[kPorts][kGroups][kLaneEvents];

}  // namespace

extern "C" void mk_probe_lane(int port, int group, int lane_event) {
  if (port >= 0 && port < kPorts && group >= 0 && group < kGroups && lane_event >= 0 && lane_event < kLaneEvents)
    lane_events[port][group][lane_event]++;
}

namespace tb {

namespace {

// FP32 rows of dimension 64 on both ports: every lane clock ticks only for a step of its own group,
// and the dequantize lanes never tick
void test_lanes_fp32_d64(Env& env) {
  if (!env.h.options.has("lane_probe")) fail("lanes_fp32_d64 needs +lane_probe");
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "perf")));
  start(env);
  const Table table = env.create_table(310, 1u << 20, 64, mk::kFp32, 0, Values::kHashed);
  const uint32_t bags = static_cast<uint32_t>(env.h.options.number("bags", 24));
  submit(env, spec_for(table, env.random_bags(bags, 40, 40, table.rows())));
  run_and_check(env);
  expect_both_ports(env);

  for (int port = 0; port < kPorts; port++) {
    for (int group = 0; group < kGroups; group++) {
      const uint64_t* events = lane_events[port][group];
      printf("lanes_fp32_d64: port %d group %d: %llu steps, fma %llu edges, unpack %llu float and %llu dequantize edges\n",
             port, group, (unsigned long long)events[kStep], (unsigned long long)events[kFmaEdge],
             (unsigned long long)events[kFloatEdge], (unsigned long long)events[kDequantEdge]);
      if (events[kFmaIdleEdge])
        fail(format("port %d group %d: %llu fma lane clock edges without a step in the group", port, group,
                    (unsigned long long)events[kFmaIdleEdge]));
      if (events[kDequantEdge])
        fail(format("port %d group %d: dequantize lanes clocked %llu times for fp32 rows", port, group,
                    (unsigned long long)events[kDequantEdge]));
      if (events[kStep] == 0 || events[kFmaEdge] == 0 || events[kFloatEdge] == 0)
        fail(format("port %d group %d: no work seen in a group that dimension 64 fills", port, group));
      if (events[kFmaEdge] > events[kStep] * (kFmaStages + 1) ||
          events[kFloatEdge] > events[kStep] * (kUnpackStages + 1))
        fail(format("port %d group %d: %llu fma and %llu unpack edges for %llu steps", port, group,
                    (unsigned long long)events[kFmaEdge], (unsigned long long)events[kFloatEdge],
                    (unsigned long long)events[kStep]));
    }
  }
}

// Gather jobs of every format on both ports, with a scatter-add job between two batches of them.
// The update table and row writer of each port must see no clock edge while only gather jobs hold
// slots (mk_emb_power_chk), and the scatter-add job must still update its rows.
void test_power_write_path_gather(Env& env) {
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, true);
  std::vector<Table> tables;
  const uint32_t formats[] = {mk::kFp32, mk::kFp16, mk::kBf16, mk::kInt8, mk::kInt4};
  for (uint32_t t = 0; t < 5; t++)
    tables.push_back(env.create_table(330 + t, 400, 16 + 24 * t, formats[t], 0, Values::kSmall, t % 2 == 0));
  const Table training = env.create_table(335, 300, 64, mk::kFp16);

  auto gather_batch = [&](uint32_t jobs) {
    for (uint32_t job = 0; job < jobs; job++) {
      const Table& table = tables[env.h.rng.range(0, tables.size() - 1)];
      env.post(env.build_job(spec_for(table, env.random_bags(static_cast<uint32_t>(env.h.rng.range(10, 30)), 0, 16,
                                                             table.rows(), 5),
                                      static_cast<uint32_t>(env.h.rng.range(0, 3)))));
    }
    env.ring();
  };

  gather_batch(6);
  run_and_check(env);
  const uint64_t written = env.rows_written();
  submit(env, scatter_spec(training, env.random_bags(20, 1, 12, training.rows())));
  gather_batch(6);
  run_and_check(env);
  expect_both_ports(env);
  if (env.rows_written() == written) fail("power_write_path_gather: the scatter-add job wrote no row");
  printf("power_write_path_gather: %u jobs, %llu rows written by the scatter-add job\n", env.posted(),
         (unsigned long long)(env.rows_written() - written));
}

static TestRegistration lanes_fp32_d64("lanes_fp32_d64", test_lanes_fp32_d64);
static TestRegistration power_write_path_gather("power_write_path_gather", test_power_write_path_gather);

}  // namespace

}  // namespace tb
