#include <cstdio>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

// A row whose window match points at the oldest slot, while the row ahead of it allocates and
// overwrites that slot, loses its match and is read again. Row 0 answers late, so the port's 256
// entries fill and stay unreleased: the 257th row waits in the allocation stage and the 258th,
// a repeat of the leader in the oldest of the 64 slots, waits in the select stage behind it.
void test_window_overwrite(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env);
  const uint32_t entries = 256;
  const uint32_t slots = 64;
  const Table table = env.create_table(150, entries + 16, 16, mk::kFp32);
  delay_rows(env, table, 0, 1, 3000);

  std::vector<uint64_t> bag;
  for (uint64_t row = 0; row <= entries; row++) bag.push_back(row);
  const uint64_t oldest = entries - slots;
  bag.push_back(oldest);

  env.write(reg::kCountClear, 1);
  RowTraffic traffic(env);
  submit(env, spec_for(table, {bag}));
  run_and_check(env);

  const Counts counts = read_counts(env);
  const auto line = row_lines(table, oldest).first;
  if (traffic.reads_of(line) != 2 || counts.coalesced != 0)
    fail(format("row %llu: %u reads and %s, expected its match dropped by the overwrite and two reads",
                (unsigned long long)oldest, traffic.reads_of(line), counts.text().c_str()));

  // the same repeat with its leader held in flight and no overwrite coalesces
  clear_delays(env);
  delay_rows(env, table, entries + 1, 1, 500);
  env.write(reg::kCountClear, 1);
  submit(env, spec_for(table, {{entries + 1, entries + 2, entries + 1}}));
  run_and_check(env);
  if (read_counts(env).coalesced != 1) fail("a repeat next to its leader was not coalesced");
}

const TestRegistration window_overwrite("window_overwrite", test_window_overwrite);

}  // namespace

}  // namespace tb
