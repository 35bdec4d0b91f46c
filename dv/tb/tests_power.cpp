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

static TestRegistration lanes_fp32_d64("lanes_fp32_d64", test_lanes_fp32_d64);

}  // namespace

}  // namespace tb
