#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "test_steps.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kAddressTop = 1ull << 48;

const uint32_t kScatterFormats[] = {mk::kFp32, mk::kFp16, mk::kBf16};
const uint32_t kScatterPoolings[] = {mk::kSum, mk::kWeightedSum, mk::kMean};

std::string latency_for(Env& env) {
  static const char* const profiles[] = {"zero", "short", "long", "fast"};
  return env.h.options.get("latency", profiles[env.h.options.seed % 4]);
}

Table random_table(Env& env, uint32_t index, uint32_t format, uint64_t most_rows, bool cacheable) {
  const uint32_t dim = static_cast<uint32_t>(env.h.rng.chance(75) ? env.h.rng.range(8, 160) : env.h.rng.range(8, 1024));
  const uint32_t size = mk::row_bytes(format, dim);
  const uint32_t pitch =
      ((size + 3) / 4) * 4 + 4 * static_cast<uint32_t>(env.h.rng.chance(50) ? 0 : env.h.rng.range(0, 24));
  const Values values = env.h.rng.chance(25) ? Values::kSpecials : Values::kSmall;
  return env.create_table(index, env.h.rng.range(8, most_rows), dim, format, pitch, values, cacheable,
                          4 * static_cast<uint32_t>(env.h.rng.range(0, 15)));
}

JobSpec random_job(Env& env, const Table& table, bool scatter, uint32_t out_of_range_percent) {
  const uint32_t max_bag = table.dim() > 256 ? 6 : 24;
  const Bags bags = env.random_bags(static_cast<uint32_t>(env.h.rng.range(0, 30)), 0, max_bag, table.rows(),
                                    env.h.rng.chance(25) ? out_of_range_percent : 0);
  JobSpec spec = scatter ? scatter_spec(table, bags, kScatterPoolings[env.h.rng.range(0, 2)],
                                        static_cast<uint32_t>(env.h.rng.range(0, 2)))
                         : spec_for(table, bags, static_cast<uint32_t>(env.h.rng.range(0, 3)),
                                    static_cast<uint32_t>(env.h.rng.range(0, 2)));
  spec.index64 = env.h.rng.chance(40);
  spec.irq = env.h.rng.chance(50);
  spec.weights = env.h.rng.chance(20) ? Values::kSpecials : Values::kSmall;
  spec.gradients = env.h.rng.chance(20) ? Values::kSpecials : Values::kSmall;
  spec.stride_extra = env.h.rng.chance(30) ? 4 * static_cast<uint32_t>(env.h.rng.range(1, 20)) : 0;
  spec.first_position = env.h.rng.range(0, 5);
  return spec;
}

bool is_scatter_format(uint32_t format) { return format <= mk::kBf16; }

// transactions outstanding on every manager
size_t transfers_outstanding(Env& env) {
  size_t count = env.h.control_read.outstanding() + env.h.control_write.outstanding();
  for (int port = 0; port < 2; port++) count += env.h.row[port].outstanding() + env.h.row_write[port].outstanding();
  return count;
}

uint64_t bursts_seen(Env& env) {
  uint64_t count = env.h.control_read.bursts_accepted;
  for (int port = 0; port < 2; port++) count += env.h.row[port].bursts_accepted + env.h.row_write[port].bursts_accepted;
  return count;
}

// Gather and scatter-add jobs mixed in one ring, with software aborts of running, waiting, held,
// finished and unposted jobs, queue aborts and doorbells behind them. A table that a scatter-add job
// of a batch updates takes no later job of the batch, because an abort leaves it at an unknown prefix.
void test_hunt_abort_mix(Env& env) {
  const char* name = "hunt_abort_mix";
  env.h.set_knobs(knobs_for(latency_for(env)));
  const bool errors = env.h.options.has("errors");
  start(env, env.h.rng.chance(50), static_cast<uint32_t>(env.h.rng.range(2, 5)),
        static_cast<uint32_t>(env.h.rng.range(1, 5)));

  std::vector<Table> tables;
  for (uint32_t t = 0; t < 7; t++) {
    const uint32_t format =
        t < 4 ? kScatterFormats[env.h.rng.range(0, 2)] : static_cast<uint32_t>(env.h.rng.range(0, 4));
    tables.push_back(random_table(env, 700 + t, format, 300, env.h.rng.chance(60)));
  }
  if (errors)
    for (const Table& table : tables) {
      if (env.h.rng.chance(40)) continue;
      const uint32_t size = mk::row_bytes(table.format(), table.dim());
      add_read_error(env, row_address(table, env.h.rng.range(0, table.rows() - 1)) + env.h.rng.range(0, size - 1),
                     env.h.rng.chance(50) ? 2 : 3);
    }

  const uint32_t batches = static_cast<uint32_t>(env.h.options.number("batches", 10));
  uint32_t taken = 0;
  uint32_t held = 0;
  uint32_t ignored = 0;
  uint32_t queue_aborts = 0;
  uint32_t scatter_jobs = 0;
  uint32_t quiescent = 0;
  for (uint32_t batch = 0; batch < batches; batch++) {
    std::set<uint32_t> closed;
    std::vector<uint32_t> batch_seqs;
    const bool paused = env.h.rng.chance(25);
    auto post_some = [&](uint32_t count) {
      for (uint32_t j = 0; j < count; j++) {
        std::vector<size_t> open;
        for (size_t t = 0; t < tables.size(); t++)
          if (!closed.count(tables[t].index)) open.push_back(t);
        if (open.empty()) return;
        const Table& table = tables[open[env.h.rng.range(0, open.size() - 1)]];
        const bool scatter = is_scatter_format(table.format()) && env.h.rng.chance(45);
        JobSpec spec = random_job(env, table, scatter, 4);
        spec.abort_rule = errors && env.h.rng.chance(25);
        if (scatter) {
          closed.insert(table.index);
          scatter_jobs++;
        }
        batch_seqs.push_back(env.post(env.build_job(spec)));
      }
    };
    auto abort_some = [&] {
      const uint32_t wait = static_cast<uint32_t>(env.h.rng.range(0, 3));
      if (wait == 1) env.h.run(env.h.rng.range(0, 1500));
      if (wait == 2) {
        const size_t depth = env.h.rng.range(1, 60);
        const uint64_t begin = env.h.cycle;
        env.h.run_until([&] { return rows_in_flight(env) >= depth || env.h.cycle - begin > 3000; }, 20000,
                        "row reads before the abort");
      }
      if (wait == 3) {
        const uint64_t begin = env.h.cycle;
        env.h.run_until(
            [&] {
              return env.h.row_write[0].outstanding() + env.h.row_write[1].outstanding() > 0 ||
                     env.h.cycle - begin > 3000;
            },
            20000, "row writes before the abort");
      }
      if (env.h.rng.chance(15)) {
        env.abort_queue();
        queue_aborts++;
        return;
      }
      const uint32_t first = batch_seqs.empty() ? env.posted() : batch_seqs.front();
      const uint32_t victim = static_cast<uint32_t>(env.h.rng.range(first, env.posted() + 1));
      const AbortResult result = env.abort_job(victim);
      taken += result.outcome == reg::kAbortTaken;
      held += result.outcome == reg::kAbortHeld;
      ignored += result.outcome == reg::kAbortIgnored;
    };

    // a quiescence request while aborts drain is accepted only with nothing left to do
    auto try_quiescence = [&] {
      env.h.apb_wait_idle();
      if (!env.h.request_quiescence()) {
        env.h.release_quiescence();
        return;
      }
      quiescent++;
      if (transfers_outstanding(env) || env.record_count() != env.posted())
        fail(format("%s: quiescence accepted in cycle %llu with %zu transfers outstanding and %zu of %u records", name,
                    (unsigned long long)env.h.cycle, transfers_outstanding(env), env.record_count(), env.posted()));
      env.h.run(env.h.rng.range(0, 40));
      env.h.release_quiescence();
    };

    // the completion ring may stay full for a while, so finished jobs wait in their slots
    env.auto_consume = !paused;
    post_some(static_cast<uint32_t>(env.h.rng.range(1, 6)));
    env.ring();
    for (int k = static_cast<int>(env.h.rng.range(1, 3)); k > 0; k--) {
      abort_some();
      if (env.h.rng.chance(30)) try_quiescence();
    }
    if (paused) {
      env.h.run(env.h.rng.range(0, 2000));
      if (env.h.rng.chance(50)) abort_some();
      env.auto_consume = true;
    }
    if (env.h.rng.chance(50)) {
      post_some(static_cast<uint32_t>(env.h.rng.range(1, 4)));
      env.ring();
      if (env.h.rng.chance(50)) abort_some();
    }
    check_finished(env, name);
  }
  printf(
      "%s: %u jobs, %u scatter-add, aborts taken %u, held %u, ignored %u, queue aborts %u, quiescence accepted "
      "%u times\n",
      name, env.posted(), scatter_jobs, taken, held, ignored, queue_aborts, quiescent);
}

// Quiescence requests at random points of gather and scatter-add traffic. An accept must find no job
// posted without its record and no transaction outstanding, nothing may start while stopped, a block
// idle for a while must accept, and the block must keep running while denied.
void test_hunt_qchannel_traffic(Env& env) {
  const char* name = "hunt_qchannel_traffic";
  env.h.set_knobs(knobs_for(latency_for(env)));
  start(env, true);
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 5; t++) {
    const uint32_t format = t < 3 ? kScatterFormats[t] : static_cast<uint32_t>(env.h.rng.range(3, 4));
    tables.push_back(random_table(env, 720 + t, format, 300, env.h.rng.chance(50)));
  }

  // qactive must be high in every cycle that follows one with a transfer outstanding
  size_t outstanding_before = 0;
  uint64_t qactive_misses = 0;
  uint64_t idle_since = env.h.cycle;
  uint64_t changes = 0;
  env.h.cycle_hooks.push_back([&] {
    const size_t now = transfers_outstanding(env);
    if (now && outstanding_before && !env.h.qactive() && env.h.qacceptn()) qactive_misses++;
    changes += now != outstanding_before;
    outstanding_before = now;
    if (now || env.record_count() < env.posted() || env.h.apb_busy()) idle_since = env.h.cycle;
  });
  auto idle = [&] { return env.record_count() == env.posted() && transfers_outstanding(env) == 0; };

  uint32_t accepts = 0;
  uint32_t denies = 0;
  uint32_t idle_accepts = 0;
  uint32_t stopped_doorbells = 0;
  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 40));
  for (uint32_t round = 0; round < rounds; round++) {
    if (env.h.rng.chance(60)) {
      const Table& table = tables[env.h.rng.range(0, tables.size() - 1)];
      const bool scatter = is_scatter_format(table.format()) && env.h.rng.chance(40);
      env.h.apb_wait_idle();
      const bool was_idle = idle() && env.h.cycle - idle_since >= 200;
      for (uint32_t j = static_cast<uint32_t>(env.h.rng.range(1, 3)); j > 0; j--)
        env.post(env.build_job(random_job(env, table, scatter, 0)));
      if (was_idle && env.h.rng.chance(30)) {
        // the doorbell waits on APB while stopped, and the jobs start once running again
        if (!env.h.request_quiescence()) fail(format("%s: quiescence denied with the jobs only posted", name));
        accepts++;
        stopped_doorbells++;
        const uint64_t bursts = bursts_seen(env);
        env.ring_start();
        env.h.run(env.h.rng.range(5, 100));
        if (!env.h.apb_busy()) fail(format("%s: doorbell completed while stopped", name));
        if (bursts_seen(env) != bursts) fail(format("%s: a transfer started while stopped", name));
        env.h.release_quiescence();
      } else {
        env.ring();
      }
    }
    env.h.run(env.h.rng.range(0, 600));

    // a block that has been idle for 200 cycles must accept
    env.h.apb_wait_idle();
    const bool long_idle = idle() && env.h.cycle - idle_since >= 200;
    if (!env.h.qacceptn() || env.h.qdeny()) fail(format("%s: q-channel not running before a request", name));
    const uint64_t request_cycle = env.h.cycle;
    const bool accepted = env.h.request_quiescence();
    if (accepted) {
      accepts++;
      idle_accepts += long_idle;
      if (transfers_outstanding(env))
        fail(format("%s: accepted in cycle %llu (request %llu) with %zu transfers outstanding", name,
                    (unsigned long long)env.h.cycle, (unsigned long long)request_cycle, transfers_outstanding(env)));
      if (env.record_count() != env.posted())
        fail(format("%s: accepted in cycle %llu with %u jobs posted and %zu records", name,
                    (unsigned long long)env.h.cycle, env.posted(), env.record_count()));
      const uint64_t bursts = bursts_seen(env);
      const uint64_t held_for = env.h.rng.range(0, 300);
      for (uint64_t c = 0; c < held_for; c++) {
        env.h.step();
        if (env.h.qacceptn()) fail(format("%s: qacceptn rose while qreqn is low", name));
      }
      if (bursts_seen(env) != bursts) fail(format("%s: a transfer started while stopped", name));
      env.h.release_quiescence();
    } else {
      denies++;
      if (long_idle)
        fail(format("%s: denied in cycle %llu with the block idle since cycle %llu", name,
                    (unsigned long long)env.h.cycle, (unsigned long long)idle_since));
      // the block keeps running while denied
      const uint64_t progress = changes;
      const uint64_t held_for = env.h.rng.range(0, 1500);
      env.h.run(held_for);
      if (held_for > 1000 && changes == progress && env.record_count() < env.posted())
        fail(format("%s: no transfer began or ended in %llu cycles while denied with jobs to run", name,
                    (unsigned long long)held_for));
      env.h.release_quiescence();
    }
    if (env.h.rng.chance(20)) check_finished(env, name);
  }
  check_finished(env, name);
  env.h.run(300);
  if (!env.h.request_quiescence()) fail(format("%s: quiescence denied at the end", name));
  env.h.release_quiescence();
  env.h.cycle_hooks.pop_back();
  printf("%s: %u accepts (%u after a long idle, %u with a doorbell waiting), %u denies, %u jobs\n", name, accepts,
         idle_accepts, stopped_doorbells, denies, env.posted());
  if (qactive_misses)
    fail(
        format("%s: qactive low in %llu cycles with a transfer outstanding", name, (unsigned long long)qactive_misses));
  if (denies == 0 || idle_accepts == 0) fail(format("%s: the rounds need denies and idle accepts", name));
}

// Indices at the row-count limit of tables past 2^32 rows, with 64-bit indices whose bits above the
// row count are set, a table of no rows, and tables that end just below the top of the address space.
void test_hunt_row_limit(Env& env) {
  const char* name = "hunt_row_limit";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);

  const uint64_t huge_rows = (1ull << 33) + 3;
  const Table huge = env.create_table(740, huge_rows, 8, mk::kFp16, 16, Values::kHashed);
  const Table huge32 = env.create_table(741, huge_rows, 8, mk::kFp32, 32, Values::kHashed);
  const std::vector<uint64_t> inside = {0,
                                        1,
                                        huge_rows - 1,
                                        huge_rows - 2,
                                        0xFFFFFFFFull,
                                        1ull << 32,
                                        (1ull << 32) + 1,
                                        1ull << 33,
                                        (1ull << 33) + 2,
                                        0x1FFFFFFFFull,
                                        0x155555555ull,
                                        0x1AAAAAAAAull};
  const std::vector<uint64_t> outside = {
      huge_rows,        huge_rows + 1, 1ull << 34,      1ull << 47,
      kAddressTop - 1,  kAddressTop,   kAddressTop + 5, kAddressTop + (1ull << 32) + 1,
      (1ull << 63) + 1, ~0ull,         (1ull << 40) + 7};

  // zero rule: every mode and output format, the outside indices flagged
  for (uint32_t pooling = 0; pooling < 4; pooling++) {
    Bags bags;
    for (size_t k = 0; k < inside.size(); k += 3)
      bags.push_back(
          {inside[k], outside[k % outside.size()], inside[(k + 1) % inside.size()], inside[(k + 2) % inside.size()]});
    bags.push_back(outside);
    bags.push_back(inside);
    JobSpec spec = spec_for(huge, bags, pooling, pooling % 3);
    spec.index64 = true;
    submit(env, spec);
  }

  // abort rule: each outside index alone ends its job with INDEX_ERROR
  std::vector<uint32_t> aborting;
  for (uint64_t index : outside) {
    JobSpec spec = spec_for(huge, {{inside[3], inside[5]}, {inside[7], index, inside[1]}}, mk::kSum);
    spec.index64 = true;
    spec.abort_rule = true;
    aborting.push_back(submit(env, spec));
  }
  JobSpec clean = spec_for(huge, {inside, {huge_rows - 1}}, mk::kMean, mk::kOutBf16);
  clean.index64 = true;
  clean.abort_rule = true;
  const uint32_t clean_seq = submit(env, clean);

  // 32-bit indices cannot leave a table of more than 2^32 rows
  JobSpec narrow =
      spec_for(huge, {{0xFFFFFFFFull, 0xFFFFFFFEull, 0, 0x80000000ull}, {0x7FFFFFFFull}}, mk::kWeightedSum);
  narrow.abort_rule = true;
  const uint32_t narrow_seq = submit(env, narrow);
  check_finished(env, name);
  for (uint32_t seq : aborting) expect_status(env, seq, mk::kStatusIndexError);
  expect_status(env, clean_seq, mk::kStatusOk);
  expect_status(env, narrow_seq, mk::kStatusOk);

  // tables of exactly 2^32 and 2^32 - 1 rows under 32-bit indices
  const Table exact = env.create_table(742, 1ull << 32, 8, mk::kBf16, 16, Values::kHashed);
  const Table below = env.create_table(743, (1ull << 32) - 1, 8, mk::kInt8, 16, Values::kHashed);
  JobSpec at_limit = spec_for(exact, {{0xFFFFFFFFull, 0xFFFFFFFEull}, {0}}, mk::kMax);
  at_limit.abort_rule = true;
  const uint32_t exact_seq = submit(env, at_limit);
  JobSpec over_limit = spec_for(below, {{0xFFFFFFFEull, 0xFFFFFFFFull, 5}, {0xFFFFFFFFull}}, mk::kSum, mk::kOutFp16);
  const uint32_t below_seq = submit(env, over_limit);
  JobSpec over_abort = over_limit;
  over_abort.abort_rule = true;
  const uint32_t below_abort_seq = submit(env, over_abort);

  // a table of no rows
  const Table none = env.create_table(744, 0, 16, mk::kFp32);
  const uint32_t none_seq = submit(env, spec_for(none, {{0, 1}, {}, {7}}, mk::kMean));
  JobSpec none_abort = spec_for(none, {{}, {0}});
  none_abort.abort_rule = true;
  const uint32_t none_abort_seq = submit(env, none_abort);
  // scatter-add jobs with nothing in range, and with bags that are all empty
  const Table none_fp16 = env.create_table(748, 0, 24, mk::kFp16);
  const Table few = env.create_table(739, 16, 24, mk::kFp16);
  const uint32_t scatter_none_seq = submit(env, scatter_spec(none_fp16, {{0, 1}, {}, {3}}, mk::kMean, mk::kOutBf16));
  JobSpec scatter_none_abort = scatter_spec(none_fp16, {{}, {5}});
  scatter_none_abort.abort_rule = true;
  const uint32_t scatter_none_abort_seq = submit(env, scatter_none_abort);
  JobSpec empty_bags = scatter_spec(few, Bags(5), mk::kWeightedSum);
  empty_bags.first_position = 3;
  const uint32_t empty_bags_seq = submit(env, empty_bags);
  const uint32_t outside_seq = submit(env, scatter_spec(few, {{16, 17, 1ull << 31}, {}, {0xFFFFFFFFull}}));
  check_finished(env, name);
  expect_status(env, scatter_none_seq, mk::kStatusOkFlagged);
  expect_status(env, scatter_none_abort_seq, mk::kStatusIndexError);
  expect_status(env, empty_bags_seq, mk::kStatusOk);
  expect_status(env, outside_seq, mk::kStatusOkFlagged);
  expect_status(env, exact_seq, mk::kStatusOk);
  expect_status(env, below_seq, mk::kStatusOkFlagged);
  expect_status(env, below_abort_seq, mk::kStatusIndexError);
  expect_status(env, none_seq, mk::kStatusOkFlagged);
  expect_status(env, none_abort_seq, mk::kStatusIndexError);

  // scatter-add on the table past 2^32 rows: the port is the parity of all 64 bits
  std::vector<uint32_t> scatter_seqs;
  for (uint32_t pooling : kScatterPoolings) {
    Bags bags;
    for (size_t k = 0; k < inside.size(); k += 2)
      bags.push_back({inside[k], inside[(k + 1) % inside.size()], inside[k]});
    bags.push_back({inside[2], outside[2], outside[6], inside[2]});
    JobSpec spec = scatter_spec(huge32, bags, pooling, pooling);
    spec.index64 = true;
    scatter_seqs.push_back(submit(env, spec));
  }
  JobSpec scatter_abort = scatter_spec(huge32, {{inside[4], inside[5]}, {outside[6]}}, mk::kSum);
  scatter_abort.index64 = true;
  scatter_abort.abort_rule = true;
  const uint32_t scatter_abort_seq = submit(env, scatter_abort);
  check_finished(env, name);
  for (uint32_t seq : scatter_seqs) expect_status(env, seq, mk::kStatusOkFlagged);
  expect_status(env, scatter_abort_seq, mk::kStatusIndexError);

  // tables whose last row ends just below 2^48, read and updated at the top of the address space
  for (uint32_t format : {mk::kFp32, mk::kFp16, mk::kInt4}) {
    const uint32_t dim = format == mk::kInt4 ? 61 : 40;
    const uint32_t pitch = static_cast<uint32_t>(((mk::row_bytes(format, dim) + 3) / 4) * 4 + 8);
    const uint64_t rows = 300;
    Table top;
    top.index = 745 + format;
    top.region_bytes = rows * pitch;
    const uint64_t base = kAddressTop - rows * pitch - 4 * (format + 1);
    top.descriptor = mk::TableDescriptor::make(base, rows, pitch, dim, format, false);
    for (uint64_t row = 0; row < rows; row++) env.fill_row(top, row, Values::kSmall);
    env.write_table(top.index, top.descriptor);
    Bags bags = env.random_bags(6, 1, 8, rows, 5);
    bags.push_back({rows - 1, rows - 2, rows, rows - 1});
    submit(env, spec_for(top, bags, mk::kSum, mk::kOutFp16));
    if (format != mk::kInt4) {
      submit(env, scatter_spec(top, bags, mk::kWeightedSum));
      submit(env, spec_for(top, bags, mk::kMax));
    }
    check_finished(env, name);
  }

  // table ends past 2^48 that a product of row count and pitch cut to 48 bits would hide
  struct Extent {
    uint64_t base;
    uint64_t rows;
    uint32_t pitch;
    uint32_t format;
  };
  const Extent extents[] = {
      {0x1000, 1ull << 45, 8, mk::kInt4},
      {0, (1ull << 45) - 1, 8, mk::kInt4},
      {0x1000, (1ull << 45) - 1, 8, mk::kInt4},
      {0x40, (1ull << 45) + 1, 8, mk::kInt4},
      {0x2000, (1ull << 48) - 1, 65532, mk::kFp32},
      {0x100, 1ull << 32, 65528, mk::kFp16},
      {0, 1ull << 40, 256, mk::kFp32},
      {252, (1ull << 40) - 1, 256, mk::kFp32},
      {256, (1ull << 40) - 1, 256, mk::kFp32},
      {0x80, (1ull << 47) + 3, 16, mk::kInt8},
  };
  uint32_t extent_index = 800;
  for (const Extent& extent : extents) {
    Table far;
    far.index = extent_index++;
    far.descriptor = mk::TableDescriptor::make(extent.base, extent.rows, extent.pitch, 8, extent.format, false);
    env.write_table(far.index, far.descriptor);
    JobSpec spec = spec_for(far, {{0, extent.rows - 1, extent.rows / 2}, {extent.rows, extent.rows - 2}});
    spec.index64 = true;
    const uint32_t seq = submit(env, spec);
    check_finished(env, name);
    const unsigned __int128 end = static_cast<unsigned __int128>(extent.rows) * extent.pitch + extent.base;
    const bool valid = end < kAddressTop;
    const uint32_t status = env.record(seq).code();
    if ((status == mk::kStatusInvalid) == valid)
      fail(format("%s: table at 0x%llx of %llu rows of pitch %u ends %s 2^48, job completed with %s", name,
                  (unsigned long long)extent.base, (unsigned long long)extent.rows, extent.pitch,
                  valid ? "below" : "at or past", mk::status_name(status)));
  }

  // a table that would end at 2^48 is invalid, one that ends 4 bytes below is not
  for (uint64_t gap : {0ull, 4ull}) {
    Table edge;
    edge.index = 750 + static_cast<uint32_t>(gap);
    const uint64_t rows = 64;
    const uint32_t pitch = 64;
    edge.descriptor = mk::TableDescriptor::make(kAddressTop - rows * pitch - gap, rows, pitch, 16, mk::kFp32, false);
    for (uint64_t row = 0; row < rows; row++) env.fill_row(edge, row, Values::kSmall);
    env.write_table(edge.index, edge.descriptor);
    const uint32_t seq = submit(env, spec_for(edge, {{0, 63}, {62}}));
    check_finished(env, name);
    expect_status(env, seq, gap == 0 ? mk::kStatusInvalid : mk::kStatusOk);
  }
}

// copies an array to a base whose bytes run past the top of the address space and continue at 0
uint64_t wrap_array(Env& env, uint64_t base, uint64_t bytes, uint64_t before_top) {
  std::vector<uint8_t> data(bytes);
  env.h.memory.read(base, data.data(), bytes);
  const uint64_t moved = kAddressTop - before_top;
  for (uint64_t i = 0; i < bytes; i++) env.h.memory.write((moved + i) & (kAddressTop - 1), &data[i], 1);
  return moved;
}

// Offset, index and weight arrays that run past the top of the address space and continue at
// address 0, one array of a job at a time, under gather and scatter-add jobs.
void test_hunt_array_wrap(Env& env) {
  const char* name = "hunt_array_wrap";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  const Table gather_table = env.create_table(760, 500, 24, mk::kInt8);
  const Table scatter_table = env.create_table(761, 300, 40, mk::kBf16);
  // control reads at the top of the address space and at its bottom, where the arrays continue
  uint64_t top_reads = 0;
  uint64_t bottom_reads = 0;
  const auto control_hook = env.h.control_read.on_request;
  env.h.control_read.on_request = [&](const ReadBurst& burst, uint64_t cycle) {
    control_hook(burst, cycle);
    top_reads += burst.address >= kAddressTop - 4096;
    bottom_reads += burst.address < 4096;
  };
  uint32_t jobs = 0;
  for (uint32_t round = 0; round < 12; round++) {
    const bool scatter = round % 4 == 3;
    const Table& table = scatter ? scatter_table : gather_table;
    const bool wide = round % 2 == 1;
    JobSpec spec = scatter ? scatter_spec(table, env.random_bags(40, 0, 20, table.rows(), 2), mk::kWeightedSum)
                           : spec_for(table, env.random_bags(40, 0, 20, table.rows(), 2), mk::kWeightedSum, round % 3);
    spec.index64 = wide;
    spec.first_position = env.h.rng.range(0, 3);
    mk::JobDescriptor d = env.build_job(spec);
    uint64_t total = spec.first_position;
    for (const auto& bag : spec.bags) total += bag.size();
    const uint64_t index_bytes = wide ? 8 : 4;
    // the wrap falls at a random element, sometimes in the first 32-byte beat
    const uint32_t which = round % 3;
    if (which == 0) {
      const uint64_t bytes = (d.bags + 1ull) * index_bytes;
      d.offset_base = wrap_array(env, d.offset_base, bytes, index_bytes * env.h.rng.range(1, d.bags));
    } else if (which == 1) {
      const uint64_t bytes = total * index_bytes;
      d.index_base = wrap_array(env, d.index_base, bytes, index_bytes * env.h.rng.range(1, total));
    } else {
      const uint64_t bytes = total * 4;
      d.weight_base = wrap_array(env, d.weight_base, bytes, 4 * env.h.rng.range(1, total));
    }
    const uint32_t seq = env.submit(d);
    check_finished(env, name);
    const uint32_t status = env.record(seq).code();
    if (status != mk::kStatusOk && status != mk::kStatusOkFlagged)
      fail(format("%s: job %u with a wrapped array completed with %s", name, seq, mk::status_name(status)));
    jobs++;
  }
  env.h.control_read.on_request = control_hook;
  printf("%s: %u jobs, %llu control reads below 2^48 and %llu from address 0\n", name, jobs,
         (unsigned long long)top_reads, (unsigned long long)bottom_reads);
  if (top_reads < jobs || bottom_reads < jobs) fail(format("%s: the arrays were not read across the top", name));
}

// Register traffic while gather and scatter-add jobs run: reads of every register, writes that the
// rules refuse, clock gating switched, invalidates, interrupt enables changed and table descriptors
// of unused tables written and read back. None of it may change a result.
void test_hunt_register_noise(Env& env) {
  const char* name = "hunt_register_noise";
  env.h.set_knobs(knobs_for(latency_for(env)));
  start(env, true, 4, 3);
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 5; t++) {
    const uint32_t format = t < 3 ? kScatterFormats[t] : static_cast<uint32_t>(env.h.rng.range(3, 4));
    tables.push_back(random_table(env, 770 + t, format, 300, env.h.rng.chance(60)));
  }

  // reserved bits of the descriptors in use are written as ones and must be ignored
  const uint32_t table_masks[8] = {0xFFFFFFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0x0000FFFFu,
                                   0x07FFFFFFu, 0x00000107u, 0xFFFFFFFFu, 0x0000FFFFu};
  for (Table& table : tables) {
    for (uint32_t word = 0; word < 8; word++) table.descriptor.word[word] |= ~table_masks[word];
    env.write_table(table.index, table.descriptor);
    for (uint32_t word = 0; word < 8; word++) {
      const uint32_t seen = env.read(reg::kTable + 32 * table.index + 4 * word);
      if (seen != (table.descriptor.word[word] & table_masks[word]))
        fail(format("%s: table %u word %u written 0x%08x reads 0x%08x", name, table.index, word,
                    table.descriptor.word[word], seen));
    }
  }
  uint32_t sq_head = 0;
  uint32_t cq_tail = 0;
  uint64_t counters[5] = {};
  const uint32_t counter_addresses[5] = {reg::kCountBytes, reg::kCountHits, reg::kCountCoalesced, reg::kCountStalls,
                                         reg::kCountRowsWritten};
  uint32_t operations = 0;
  uint32_t refused = 0;

  auto noise = [&] {
    operations++;
    switch (env.h.rng.range(0, 11)) {
      case 0: {
        const uint32_t id = env.read(reg::kId);
        if (id != reg::kIdValue) fail(format("%s: ID reads 0x%08x under traffic", name, id));
        const uint32_t status = env.read(reg::kStatus);
        if (status & ~0x1Fu) fail(format("%s: STATUS 0x%08x has reserved bits set", name, status));
        break;
      }
      case 1: {
        const uint32_t head = env.read(reg::kSqHead);
        const uint32_t tail = env.read(reg::kCqTail);
        if (head - sq_head > 0x80000000u || head > env.posted())
          fail(format("%s: SQ_HEAD %u after %u, with %u posted", name, head, sq_head, env.posted()));
        if (tail - cq_tail > 0x80000000u || tail > env.posted())
          fail(format("%s: CQ_TAIL %u after %u, with %u posted", name, tail, cq_tail, env.posted()));
        sq_head = head;
        cq_tail = tail;
        break;
      }
      case 2:
        for (int k = 0; k < 5; k++) {
          const uint64_t value = env.read_counter(counter_addresses[k]);
          if (value < counters[k])
            fail(format("%s: counter at 0x%04x fell from %llu to %llu", name, counter_addresses[k],
                        (unsigned long long)counters[k], (unsigned long long)value));
          counters[k] = value;
        }
        break;
      case 3: {
        // ring registers are locked while the ring is enabled
        const uint32_t address =
            std::vector<uint32_t>{reg::kSqBaseLo, reg::kSqBaseHi, reg::kSqSize,
                                  reg::kCqBaseLo, reg::kCqBaseHi, reg::kCqSize}[env.h.rng.range(0, 5)];
        const uint32_t before = env.read(address);
        env.write(address, before ^ 0x40u ^ (address == reg::kSqSize || address == reg::kCqSize ? 3u : 0u), true);
        if (env.read(address) != before) fail(format("%s: refused write changed register 0x%04x", name, address));
        refused++;
        break;
      }
      case 4:
        // with a row read outstanding a job holds a slot, so the ring cannot be disabled
        if (rows_in_flight(env) > 0) {
          env.write(reg::kControl, 0, true);
          if ((env.read(reg::kControl) & 1) == 0) fail(format("%s: refused ring disable cleared RING_ENABLE", name));
          refused++;
        }
        break;
      case 5:
        env.write(reg::kPowerControl, static_cast<uint32_t>(env.h.rng.range(0, 1)));
        break;
      case 6:
        env.write(reg::kCacheInvalidate, 1);
        break;
      case 7: {
        // a word of an unused table descriptor written through random strobes and read back through its field mask
        const uint32_t index = 1000 + static_cast<uint32_t>(env.h.rng.range(0, 23));
        const uint32_t address = reg::kTable + 32 * index + 4 * static_cast<uint32_t>(env.h.rng.range(0, 7));
        const uint32_t word = (address / 4) % 8;
        const uint32_t before = env.read(address);
        const uint32_t value = static_cast<uint32_t>(env.h.rng.next());
        const uint32_t strobe = static_cast<uint32_t>(env.h.rng.range(0, 15));
        const ApbResult written = env.h.apb_write(address, value, strobe);
        if (written.error) fail(format("%s: table %u word %u write completed with pslverr", name, index, word));
        uint32_t bytes = 0;
        for (int b = 0; b < 4; b++)
          if (strobe >> b & 1) bytes |= 0xFFu << (8 * b);
        const uint32_t expected = ((before & ~bytes) | (value & bytes)) & table_masks[word];
        const uint32_t seen = env.read(address);
        if (seen != expected)
          fail(
              format("%s: table %u word %u held 0x%08x, written 0x%08x with strobes 0x%x, reads 0x%08x, expected "
                     "0x%08x",
                     name, index, word, before, value, strobe, seen, expected));
        break;
      }
      case 8: {
        const uint32_t enable = env.read(reg::kIrqEnable);
        env.h.apb_write(reg::kIrqEnable, static_cast<uint32_t>(env.h.rng.next()),
                        static_cast<uint32_t>(env.h.rng.range(0, 15)));
        env.write(reg::kIrqEnable, enable);
        break;
      }
      case 9: {
        // unmapped addresses and read-only registers answer with pslverr
        const uint32_t unmapped = std::vector<uint32_t>{
            0x000C, 0x0024, 0x0044, 0x005C, 0x008C, 0x00CC, 0x00DC, 0x7FFC}[env.h.rng.range(0, 7)];
        if (!env.h.apb_read(unmapped).error)
          fail(format("%s: read of unmapped 0x%04x without pslverr", name, unmapped));
        const uint32_t read_only = std::vector<uint32_t>{reg::kId,          reg::kStatus,      reg::kSqHead,
                                                         reg::kCqTail,      reg::kAbortStatus, reg::kCacheStatus,
                                                         reg::kPowerStatus, reg::kCountBytes}[env.h.rng.range(0, 7)];
        env.write(read_only, 0xFFFFFFFFu, true);
        refused++;
        break;
      }
      case 10:
        // an abort of a job never posted is ignored
        env.abort_job(env.posted() + 3);
        break;
      default: {
        const uint32_t power = env.read(reg::kPowerStatus);
        if (power & ~0x3F03u) fail(format("%s: POWER_STATUS 0x%08x has reserved bits set", name, power));
        if (power & 3) fail(format("%s: POWER_STATUS 0x%08x shows STOPPED or DENIED while running", name, power));
        break;
      }
    }
  };

  const uint32_t jobs = static_cast<uint32_t>(env.h.options.number("jobs", 24));
  for (uint32_t j = 0; j < jobs; j++) {
    const Table& table = tables[env.h.rng.range(0, tables.size() - 1)];
    const bool scatter = is_scatter_format(table.format()) && env.h.rng.chance(35);
    const uint32_t seq = env.post(env.build_job(random_job(env, table, scatter, 3)));

    // the reserved bytes at the end of the descriptor are ignored
    if (env.h.rng.chance(50)) {
      uint8_t junk[16];
      for (uint8_t& byte : junk) byte = static_cast<uint8_t>(env.h.rng.next());
      env.h.memory.write(env.sq_base() + 64ull * (seq % env.sq_size()) + 0x30, junk, sizeof junk);
    }
    if (env.h.rng.chance(50)) {
      env.ring();
      for (int k = static_cast<int>(env.h.rng.range(1, 6)); k > 0; k--) {
        env.h.run(env.h.rng.range(0, 150));
        noise();
      }
    }
  }
  env.ring();
  while (env.record_count() < env.posted()) {
    env.h.run(env.h.rng.range(0, 200));
    noise();
  }
  env.write(reg::kPowerControl, 1);
  check_finished(env, name);
  printf("%s: %u jobs, %u register operations, %u refused writes\n", name, env.posted(), operations, refused);
}

// a byte of a row split at 4 KB: the first byte of its second part, the last of its first, or its last
uint64_t split_byte(Env& env, const Table& table, uint64_t row) {
  const uint64_t address = row_address(table, row);
  const uint64_t end = address + mk::row_bytes(table.format(), table.dim());
  const uint64_t page = (address / 4096 + 1) * 4096;
  switch (env.h.rng.range(0, 2)) {
    case 0:
      return page;
    case 1:
      return page - 1;
    default:
      return end - 1;
  }
}

std::vector<uint64_t> split_rows(const Table& table) {
  std::vector<uint64_t> rows;
  const uint32_t size = mk::row_bytes(table.format(), table.dim());
  for (uint64_t row = 0; row < table.rows(); row++) {
    const uint64_t address = row_address(table, row);
    if (address / 4096 != (address + size - 1) / 4096) rows.push_back(row);
  }
  return rows;
}

// Error responses on either side of the 4 KB split of long rows, in gather jobs with the cache on and
// off and under both rules, and on reads and writes of scatter-add rows, some jobs aborted while
// their row writes are in flight.
void test_hunt_split_errors(Env& env) {
  const char* name = "hunt_split_errors";
  env.h.set_knobs(knobs_for(latency_for(env)));
  start(env, true);
  std::vector<Table> gathers;
  gathers.push_back(env.create_table(780, 64, 1000, mk::kFp32, 4004, Values::kSmall, true, 12));
  gathers.push_back(env.create_table(781, 96, 1020, mk::kInt8, 1036, Values::kSmall, true, 40));
  gathers.push_back(env.create_table(782, 64, 1024, mk::kFp16, 2052, Values::kSpecials, false, 8));
  std::vector<Table> scatters;
  scatters.push_back(env.create_table(783, 64, 700, mk::kFp32, 2804, Values::kSmall, false, 20));
  scatters.push_back(env.create_table(784, 64, 1024, mk::kBf16, 2060, Values::kSmall, false, 4));

  for (const Table& table : gathers) {
    const std::vector<uint64_t> rows = split_rows(table);
    for (int k = 0; k < 3 && !rows.empty(); k++)
      add_read_error(env, split_byte(env, table, rows[env.h.rng.range(0, rows.size() - 1)]),
                     env.h.rng.chance(50) ? 2 : 3);
  }
  std::vector<std::vector<uint64_t>> write_failing(scatters.size());
  for (size_t t = 0; t < scatters.size(); t++) {
    const std::vector<uint64_t> rows = split_rows(scatters[t]);
    if (rows.size() < 4) fail(format("%s: table %u has %zu rows across 4 KB", name, scatters[t].index, rows.size()));
    for (int k = 0; k < 2; k++) {
      add_read_error(env, split_byte(env, scatters[t], rows[env.h.rng.range(0, rows.size() - 1)]), 2);
      const uint64_t row = rows[env.h.rng.range(0, rows.size() - 1)];
      add_error(env, error_at(split_byte(env, scatters[t], row), env.h.rng.chance(50) ? 2 : 3, true));
      write_failing[t].push_back(row);
    }
  }

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 8));
  uint32_t aborts = 0;
  uint32_t gradient_errors = 0;
  for (uint32_t round = 0; round < rounds; round++) {
    for (uint32_t j = static_cast<uint32_t>(env.h.rng.range(1, 3)); j > 0; j--) {
      const Table& table = gathers[env.h.rng.range(0, gathers.size() - 1)];
      JobSpec spec =
          spec_for(table, env.random_bags(static_cast<uint32_t>(env.h.rng.range(4, 12)), 0, 6, table.rows(), 3),
                   static_cast<uint32_t>(env.h.rng.range(0, 3)), static_cast<uint32_t>(env.h.rng.range(0, 2)));
      spec.abort_rule = env.h.rng.chance(30);
      spec.index64 = env.h.rng.chance(30);
      env.post(env.build_job(spec));
    }
    const size_t t = env.h.rng.range(0, scatters.size() - 1);
    const Table& table = scatters[t];
    Bags bags = env.random_bags(static_cast<uint32_t>(env.h.rng.range(4, 10)), 0, 6, table.rows(), 3);
    bags.back().push_back(write_failing[t][env.h.rng.range(0, write_failing[t].size() - 1)]);
    JobSpec spec = scatter_spec(table, bags, kScatterPoolings[env.h.rng.range(0, 2)],
                                static_cast<uint32_t>(env.h.rng.range(0, 2)));
    spec.abort_rule = env.h.rng.chance(30);
    spec.stride_extra = 4 * static_cast<uint32_t>(env.h.rng.range(0, 300));
    const mk::JobDescriptor descriptor = env.build_job(spec);

    // an error on either side of the 4 KB split of a gradient vector
    const uint32_t vector_bytes = table.dim() * mk::output_element_bytes(spec.output_format);
    std::vector<uint32_t> split_vectors;
    for (uint32_t bag = 0; bag < descriptor.bags; bag++) {
      const uint64_t address = descriptor.gradient_address(bag);
      if (address / 4096 != (address + vector_bytes - 1) / 4096) split_vectors.push_back(bag);
    }
    bool gradient_error = false;
    if (!split_vectors.empty() && env.h.rng.chance(40)) {
      const uint64_t address = descriptor.gradient_address(split_vectors[env.h.rng.range(0, split_vectors.size() - 1)]);
      const uint64_t page = (address / 4096 + 1) * 4096;
      add_read_error(env, env.h.rng.chance(50) ? page : page - 1, env.h.rng.chance(50) ? 2 : 3);
      gradient_error = true;
    }
    const uint32_t seq = env.post(descriptor);
    env.ring();
    if (env.h.rng.chance(35)) {
      const uint64_t begin = env.h.cycle;
      env.h.run_until(
          [&] {
            return env.h.row_write[0].outstanding() + env.h.row_write[1].outstanding() > 0 ||
                   env.h.cycle - begin > 20000;
          },
          40000, "row writes before the abort");
      env.h.run(env.h.rng.range(0, 40));
      aborts += env.abort_job(seq).outcome == reg::kAbortTaken;
    }
    check_finished(env, name);
    if (gradient_error) {
      env.h.errors.pop_back();
      env.model.clear_errors();
      for (const mk::ErrorRange& range : env.h.errors) env.model.add_error(range);
      gradient_errors++;
    }

    // rows whose write failed hold undefined bytes, so they are written again before the next round
    for (const mk::ScatterRow& row : env.prediction(seq).scatter.rows)
      if (row.write_error) env.fill_row(table, row.index, Values::kSmall);
    env.write(reg::kCacheInvalidate, 1);
  }
  printf("%s: %u jobs, %u scatter-add jobs aborted, %u with a gradient error, %llu error beats read\n", name,
         env.posted(), aborts, gradient_errors, (unsigned long long)env.row_error_beats());
}

// Resets at random points: under gather or scatter-add traffic, while stopped, while an abort
// drains and right after a doorbell. The table RAM keeps its descriptors across a reset, so they are
// not written again, while the counters, the cache and the windows start empty: rows changed in
// memory before the reset without an invalidate must be read fresh.
void test_hunt_reset_random(Env& env) {
  const char* name = "hunt_reset_random";
  env.h.set_knobs(knobs_for(latency_for(env)));
  start(env, true);
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 4; t++)
    tables.push_back(random_table(env, 790 + t, static_cast<uint32_t>(env.h.rng.range(0, 4)), 120, true));
  Table scratch = random_table(env, 795, kScatterFormats[env.h.rng.range(0, 2)], 200, false);

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 4));
  for (uint32_t round = 0; round < rounds; round++) {
    // warm the cache on every table
    for (const Table& table : tables) {
      std::vector<uint64_t> all(table.rows());
      for (uint64_t row = 0; row < table.rows(); row++) all[row] = row;
      submit(env, spec_for(table, split_bags(all, 12)));
    }
    check_finished(env, name);

    // traffic, then a reset at one of several points
    const uint32_t point = static_cast<uint32_t>(env.h.rng.range(0, 4));
    for (uint32_t j = static_cast<uint32_t>(env.h.rng.range(1, 4)); j > 0; j--) {
      const bool scatter = point == 1 || env.h.rng.chance(30);
      const Table& table = scatter ? scratch : tables[env.h.rng.range(0, tables.size() - 1)];
      env.post(env.build_job(random_job(env, table, scatter, 3)));
    }
    const char* where = "";
    if (point == 0) {
      where = "row reads in flight";
      env.ring();
      const uint64_t begin = env.h.cycle;
      const size_t depth = env.h.rng.range(1, 40);
      env.h.run_until([&] { return rows_in_flight(env) >= depth || env.h.cycle - begin > 3000; }, 20000, "row reads");
    } else if (point == 1) {
      where = "row writes in flight";
      env.ring();
      const uint64_t begin = env.h.cycle;
      env.h.run_until(
          [&] {
            return env.h.row_write[0].outstanding() + env.h.row_write[1].outstanding() > 0 ||
                   env.h.cycle - begin > 20000;
          },
          40000, "row writes");
    } else if (point == 2) {
      where = "stopped";
      check_finished(env, name);
      if (!env.h.request_quiescence()) fail(format("%s: quiescence denied with the block idle", name));
      env.h.run(env.h.rng.range(0, 50));
    } else if (point == 3) {
      where = "an abort draining";
      env.ring();
      env.h.run_until([&] { return rows_in_flight(env) >= 4 || env.record_count() == env.posted(); }, 40000,
                      "row reads");
      env.abort_queue();
      env.h.run(env.h.rng.range(0, 30));
    } else {
      where = "a doorbell";
      env.ring();
      env.h.run(env.h.rng.range(0, 12));
    }
    printf("%s: round %u reset with %s, %zu row reads and %zu row write bursts outstanding\n", name, round, where,
           env.h.row[0].outstanding() + env.h.row[1].outstanding(),
           env.h.row_write[0].outstanding() + env.h.row_write[1].outstanding());
    env.h.assert_reset();
    env.h.run(env.h.rng.range(1, 12));
    first_access_after_reset(env);
    const uint32_t counters[] = {reg::kCountBytes, reg::kCountHits, reg::kCountCoalesced, reg::kCountStalls,
                                 reg::kCountRowsWritten};
    for (uint32_t address : counters)
      if (env.read_counter(address) != 0) fail(format("%s: counter 0x%04x not zero after reset", name, address));
    env.h.row[0].clear_statistics();
    env.h.row[1].clear_statistics();
    env.h.row_write[0].clear_statistics();
    env.h.row_write[1].clear_statistics();
    env.scatter_traffic[0] = env.scatter_traffic[1] = ScatterTraffic();

    // rows changed behind the cache, and the scratch table left undefined by the reset
    for (const Table& table : tables)
      for (uint64_t row = 0; row < table.rows(); row++)
        if (env.h.rng.chance(30)) env.fill_row(table, row, Values::kSmall);
    for (uint64_t row = 0; row < scratch.rows(); row++) env.fill_row(scratch, row, Values::kSmall);
    env.configure(static_cast<uint32_t>(env.h.rng.range(2, 6)), static_cast<uint32_t>(env.h.rng.range(1, 6)), true);
    for (const Table& table : tables) {
      std::vector<uint64_t> all(table.rows());
      for (uint64_t row = 0; row < table.rows(); row++) all[row] = row;
      submit(env, spec_for(table, split_bags(all, 12), mk::kMax));
    }
    submit(env, scatter_spec(scratch, env.random_bags(10, 1, 10, scratch.rows()), mk::kWeightedSum));
    check_finished(env, name);
    for (uint32_t seq = 0; seq < env.posted(); seq++) expect_status(env, seq, mk::kStatusOk);
  }
}

// Aborts of a gather job taken while the bursts of its 4 KB output vectors are issued. No output
// burst of the job may raise awvalid after the cycle in which the abort write completes, even one
// that continues a vector whose first bursts are out.
void test_hunt_abort_output(Env& env) {
  const char* name = "hunt_abort_output";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env);
  const Table table = env.create_table(810, 64, static_cast<uint32_t>(env.h.options.number("dim", 1024)), mk::kFp32);

  uint64_t output_addresses = 0;
  const auto address_hook = env.h.control_write.on_address;
  env.h.control_write.on_address = [&](const AddressChannel& aw, uint64_t cycle) {
    address_hook(aw, cycle);
    output_addresses += aw.id == 1;
  };

  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 30));
  uint32_t taken = 0;
  for (uint32_t round = 0; round < rounds; round++) {
    const uint64_t before = output_addresses;
    const uint32_t seq = submit(env, spec_for(table, env.random_bags(30, 1, 2, table.rows()), mk::kSum, round % 3));
    const uint64_t wanted = env.h.rng.range(1, 20);
    env.h.run_until([&] { return output_addresses - before >= wanted || env.record_count() > seq; }, 100000,
                    "output writes");
    env.h.run(round % 8);
    taken += env.abort_job(seq).outcome == reg::kAbortTaken;
    check_finished(env, name);
  }
  env.h.control_write.on_address = address_hook;
  printf("%s: %u of %u aborts taken while output writes ran\n", name, taken, rounds);
  if (taken < rounds / 2) fail(format("%s: only %u aborts taken", name, taken));
}

// Aborts held for descriptors behind a halted queue are dropped when the ring is disabled, so jobs
// posted after the ring is enabled again with the same sequence numbers run normally.
void test_hunt_held_abort_ring(Env& env) {
  const char* name = "hunt_held_abort_ring";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, 4, 4);
  const Table table = env.create_table(815, 200, 48, mk::kFp16);
  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 3));
  for (uint32_t round = 0; round < rounds; round++) {
    const uint32_t failing = static_cast<uint32_t>(env.h.rng.range(0, 3));
    const uint32_t jobs = 12;
    for (uint32_t j = 0; j < jobs; j++)
      env.post(env.build_job(spec_for(table, env.random_bags(10, 1, 8, table.rows()))));
    mk::ErrorRange range;
    range.base = env.sq_base() + 64ull * failing + 8 * env.h.rng.range(0, 7);
    range.size = 4;
    env.h.errors.push_back(range);
    env.halted = true;
    env.ring();

    // four aborts held for the last descriptors, which the halted queue never fetches
    uint32_t held = 0;
    for (uint32_t seq = jobs - 4; seq < jobs; seq++) {
      const AbortResult result = env.abort_job(seq);
      if (result.outcome == reg::kAbortHeld) held++;
    }
    env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
    env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 200000, "BUSY to fall");
    const uint32_t before = env.read(reg::kAbortStatus);
    if (((before >> 4) & 7) != held) fail(format("%s: ABORT_STATUS 0x%08x with %u aborts held", name, before, held));
    if (held == 4 && !(env.read(reg::kStatus) & reg::kStatusHeldFull))
      fail(format("%s: HELD_FULL clear with four aborts held", name));
    env.drain_log();

    // disabling the ring drops the held aborts
    env.h.errors.clear();
    env.disable_ring();
    const uint32_t after = env.read(reg::kAbortStatus);
    if ((after >> 4) & 7) fail(format("%s: ABORT_STATUS 0x%08x after the ring was disabled", name, after));
    if (env.read(reg::kStatus) & reg::kStatusHeldFull) fail(format("%s: HELD_FULL set with the ring disabled", name));
    env.write(reg::kIrqStatus, reg::kIrqAll);
    env.enable_ring();
    printf("%s: round %u: descriptor %u failed, %u aborts held\n", name, round, failing, held);
    if (held == 0) fail(format("%s: no abort was held", name));

    for (uint32_t j = 0; j < jobs; j++)
      env.post(env.build_job(spec_for(table, env.random_bags(10, 1, 8, table.rows()))));
    env.ring();
    run_and_check(env);
    for (uint32_t seq = 0; seq < jobs; seq++) expect_status(env, seq, mk::kStatusOk);
    env.disable_ring();
    env.enable_ring();
  }
}

// A queue abort with every job slot held by a job whose rows answer late and two descriptors fetched
// beyond them: the fetched jobs end ABORTED with their tags, every descriptor behind them ends ABORTED
// with tag 0 and is never read, and jobs rung after the abort run normally.
void test_hunt_queue_abort_unfetched(Env& env) {
  const char* name = "hunt_queue_abort_unfetched";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "short")));
  start(env, false, 5, 5);
  const Table table = env.create_table(820, 400, 32, mk::kFp32);
  // descriptor slots that must not be read until the records of the aborted jobs are out
  std::set<uint64_t> skipped;
  const auto read_hook = env.h.control_read.on_request;
  env.h.control_read.on_request = [&](const ReadBurst& burst, uint64_t cycle) {
    read_hook(burst, cycle);
    if (skipped.count(burst.address & ~63ull))
      fail(format("%s: descriptor at 0x%llx read after a queue abort skipped it", name,
                  (unsigned long long)burst.address));
  };
  const uint32_t rounds = static_cast<uint32_t>(env.h.options.number("rounds", 4));
  for (uint32_t round = 0; round < rounds; round++) {
    delay_rows(env, table, 0, table.rows(), 3000);
    const uint32_t first = env.posted();
    const uint32_t jobs = static_cast<uint32_t>(env.h.rng.range(8, 14));
    std::vector<mk::JobDescriptor> descriptors;
    for (uint32_t j = 0; j < jobs; j++) {
      JobSpec spec = spec_for(table, env.random_bags(static_cast<uint32_t>(env.h.rng.range(1, 6)), 1, 6, table.rows()),
                              static_cast<uint32_t>(env.h.rng.range(0, 3)));
      spec.index64 = env.h.rng.chance(50);
      descriptors.push_back(env.build_job(spec));
      env.post(descriptors.back());
    }
    env.ring();

    // fetching stops once four slots hold running jobs and two descriptors wait beyond them
    uint32_t head = 0;
    uint64_t stable_since = env.h.cycle;
    env.h.run_until(
        [&] {
          if (env.h.apb_busy()) return false;
          const uint32_t now = env.read(reg::kSqHead);
          if (now != head) {
            head = now;
            stable_since = env.h.cycle;
          }
          return env.h.cycle - stable_since > 400;
        },
        20000, "fetching to stop");
    if (head - first != 6)
      fail(format("%s: %u descriptors fetched with four slots held, expected six", name, head - first));
    for (uint32_t seq = head; seq < first + jobs; seq++) {
      const mk::JobDescriptor& d = descriptors[seq - first];
      skipped.insert(env.sq_base() + 64ull * (seq % env.sq_size()));
      env.forbid_reads(d.offset_base, (d.bags + 1ull) * d.index_bytes());
    }
    env.abort_queue();

    // jobs rung right after the abort run normally
    clear_delays(env);
    const uint32_t after = env.posted();
    for (uint32_t j = 0; j < 3; j++) env.post(env.build_job(spec_for(table, env.random_bags(4, 1, 6, table.rows()))));
    env.ring();
    env.wait_records(first + jobs);
    skipped.clear();
    run_and_check(env);
    for (uint32_t seq = first; seq < first + jobs; seq++) {
      const mk::CompletionRecord& record = env.record(seq);
      const uint32_t tag = seq < head ? descriptors[seq - first].tag : 0;
      if (record.code() != mk::kStatusAborted || record.tag != tag || record.bags_written || record.flagged_rows)
        fail(format("%s: job %u (%s, SQ_HEAD %u at the abort): record %s, expected ABORTED with tag 0x%x", name, seq,
                    seq < head ? "fetched" : "not fetched", head, record.text().c_str(), tag));
    }
    for (uint32_t seq = after; seq < after + 3; seq++) expect_status(env, seq, mk::kStatusOk);
  }
  env.h.control_read.on_request = read_hook;
}

// The two cases in which row traffic and record addresses disagree about the running job: a
// scatter-add job aborted before its start while a gather job behind it reads rows ahead of its
// record, and a scatter-add job that runs while an earlier record waits for room in the completion
// ring.
void test_hunt_scatter_attribution(Env& env) {
  const char* name = "hunt_scatter_attribution";
  env.h.set_knobs(knobs_for(env.h.options.get("latency", "long")));
  start(env, false, 4, 1);
  const Table gather = env.create_table(830, 2000, 64, mk::kFp16);
  const Table training = env.create_table(831, 300, 32, mk::kFp32);
  const Table spare = env.create_table(832, 300, 32, mk::kBf16);

  // a long gather job, the scatter-add job behind it aborted while it waits, and gather jobs after
  for (int round = 0; round < 3; round++) {
    env.post(env.build_job(spec_for(gather, env.random_bags(40, 10, 30, gather.rows()))));
    const uint32_t victim = env.post(env.build_job(scatter_spec(training, env.random_bags(20, 1, 10, training.rows()))));
    for (int job = 0; job < 2; job++) env.post(env.build_job(spec_for(gather, env.random_bags(30, 5, 20, gather.rows()))));
    env.ring();
    env.h.run(env.h.rng.range(50, 400));
    const AbortResult result = env.abort_job(victim);
    if (result.outcome != reg::kAbortTaken && result.outcome != reg::kAbortHeld)
      fail(format("%s: abort of the waiting scatter-add job %u answered %u", name, victim, result.outcome));
    run_and_check(env);
    expect_status(env, victim, mk::kStatusAborted);
  }

  // two records fill the ring, an invalid job's record waits for room, and the scatter-add job behind
  // it runs meanwhile
  for (int round = 0; round < 2; round++) {
    env.auto_consume = false;
    for (int job = 0; job < 2; job++) env.post(env.build_job(spec_for(gather, env.random_bags(6, 1, 6, gather.rows()))));
    mk::JobDescriptor invalid = env.build_job(spec_for(spare, env.random_bags(4, 1, 4, spare.rows())));
    invalid.index_base += 2;
    const uint32_t waiting = env.post(invalid);
    const uint32_t scatter = env.post(env.build_job(scatter_spec(training, env.random_bags(24, 1, 10, training.rows()))));
    const uint64_t written = env.rows_written();
    env.ring();
    env.h.run_until([&] { return env.rows_written() > written && rows_in_flight(env) == 0; }, 400000,
                    "the scatter-add job's rows behind the waiting record");
    if (env.record_count() > waiting)
      fail(format("%s: record %u written although the ring was full", name, waiting));
    env.auto_consume = true;
    run_and_check(env);
    expect_status(env, waiting, mk::kStatusInvalid);
    expect_status(env, scatter, mk::kStatusOk);
  }
  printf("%s: %u jobs\n", name, env.posted());
}

const TestRegistration registrations[] = {
    {"hunt_abort_mix", test_hunt_abort_mix},
    {"hunt_qchannel_traffic", test_hunt_qchannel_traffic},
    {"hunt_row_limit", test_hunt_row_limit},
    {"hunt_array_wrap", test_hunt_array_wrap},
    {"hunt_register_noise", test_hunt_register_noise},
    {"hunt_split_errors", test_hunt_split_errors},
    {"hunt_reset_random", test_hunt_reset_random},
    {"hunt_abort_output", test_hunt_abort_output},
    {"hunt_held_abort_ring", test_hunt_held_abort_ring},
    {"hunt_queue_abort_unfetched", test_hunt_queue_abort_unfetched},
    {"hunt_scatter_attribution", test_hunt_scatter_attribution},
};

}  // namespace

}  // namespace tb
