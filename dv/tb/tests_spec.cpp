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

constexpr uint64_t kAddressTop = 1ull << 48;

struct Register {
  uint32_t address;
  const char* name;
};

// registers that software writes, compared before and after writes that must have no effect
const Register kWritable[] = {
    {reg::kControl, "CONTROL"},       {reg::kSqBaseLo, "SQ_BASE_LO"},     {reg::kSqBaseHi, "SQ_BASE_HI"},
    {reg::kSqSize, "SQ_SIZE"},        {reg::kSqTail, "SQ_TAIL"},          {reg::kCqBaseLo, "CQ_BASE_LO"},
    {reg::kCqBaseHi, "CQ_BASE_HI"},   {reg::kCqSize, "CQ_SIZE"},          {reg::kCqHead, "CQ_HEAD"},
    {reg::kIrqStatus, "IRQ_STATUS"},  {reg::kIrqEnable, "IRQ_ENABLE"},    {reg::kLogStatus, "LOG_STATUS"},
    {reg::kCacheControl, "CACHE_CONTROL"}, {reg::kPowerControl, "POWER_CONTROL"},
};

std::vector<uint32_t> snapshot(Env& env) {
  std::vector<uint32_t> values;
  for (const Register& r : kWritable) values.push_back(env.read(r.address));
  return values;
}

void expect_unchanged(Env& env, const std::vector<uint32_t>& before, const char* what) {
  const std::vector<uint32_t> after = snapshot(env);
  for (size_t i = 0; i < after.size(); i++)
    if (after[i] != before[i])
      fail(format("%s: %s changed from 0x%08x to 0x%08x", what, kWritable[i].name, before[i], after[i]));
}

void expect_read(Env& env, uint32_t address, uint32_t expected, const char* what) {
  const uint32_t value = env.read(address);
  if (value != expected)
    fail(format("%s: 0x%04x reads 0x%08x, expected 0x%08x", what, address, value, expected));
}

// a write that breaks a rule completes with pslverr and leaves the register as it was
void expect_refused(Env& env, uint32_t address, uint32_t value, const char* what) {
  const uint32_t before = env.read(address);
  const ApbResult result = env.h.apb_write(address, value);
  if (!result.error) fail(format("%s: write of 0x%08x to 0x%04x completed without pslverr", what, value, address));
  const uint32_t after = env.read(address);
  if (after != before)
    fail(format("%s: refused write of 0x%08x to 0x%04x changed it from 0x%08x to 0x%08x", what, value, address,
                before, after));
}

void wait_status_clear(Env& env, uint32_t bit, const char* what) {
  env.h.run_until([&] { return (env.read(reg::kStatus) & bit) == 0; }, 400000, what);
}

std::vector<uint8_t> read_bytes(Env& env, uint64_t address, size_t size) {
  std::vector<uint8_t> bytes(size);
  env.h.memory.read(address, bytes.data(), size);
  return bytes;
}

// moves an array so that it starts the given number of bytes below the top of the address space
// and runs on from address zero
uint64_t move_below_top(Env& env, uint64_t base, uint64_t size, uint64_t below_top) {
  const std::vector<uint8_t> bytes = read_bytes(env, base, size);
  const uint64_t moved = kAddressTop - below_top;
  for (uint64_t i = 0; i < size; i++) env.h.memory.write((moved + i) & (kAddressTop - 1), &bytes[i], 1);
  return moved;
}

uint64_t index_count(const JobSpec& spec) {
  uint64_t count = spec.first_position;
  for (const auto& bag : spec.bags) count += bag.size();
  return count;
}

// register map: address decode and read-only registers

void test_spec_register_access(Env& env) {
  env.boot();

  // paddr bits [1:0] are ignored
  for (uint32_t offset = 1; offset < 4; offset++) {
    const ApbResult result = env.h.apb_read(reg::kId + offset);
    if (result.error || result.data != reg::kIdValue)
      fail(format("read of 0x%04x: 0x%08x pslverr %d, expected ID", offset, result.data, result.error));
  }
  const ApbResult unaligned = env.h.apb_write(reg::kSqBaseLo + 3, 0x00ABCD40);
  if (unaligned.error) fail("write of SQ_BASE_LO at 0x0013 completed with pslverr");
  expect_read(env, reg::kSqBaseLo, 0x00ABCD40, "write at 0x0013");
  env.write(reg::kSqBaseLo, 0);

  // unmapped addresses
  const uint32_t unmapped[] = {0x000C, 0x0024, 0x002C, 0x0044, 0x004C, 0x005C, 0x0068, 0x006C,
                               0x0088, 0x008C, 0x00B4, 0x00CC, 0x00D8, 0x00FC, 0x0100, 0x4000, 0x7FFC};
  std::vector<uint32_t> before = snapshot(env);
  for (uint32_t address : unmapped) {
    const ApbResult read = env.h.apb_read(address);
    if (!read.error) fail(format("read of unmapped 0x%04x completed without pslverr", address));
    const ApbResult write = env.h.apb_write(address, 0xFFFFFFFF);
    if (!write.error) fail(format("write of unmapped 0x%04x completed without pslverr", address));
  }
  expect_unchanged(env, before, "writes to unmapped addresses");

  // read-only registers refuse writes and keep their values
  const Register read_only[] = {
      {reg::kId, "ID"},
      {reg::kSqHead, "SQ_HEAD"},
      {reg::kCqTail, "CQ_TAIL"},
      {reg::kAbortStatus, "ABORT_STATUS"},
      {reg::kLogEntry0, "LOG_ENTRY0"},
      {reg::kLogEntry1, "LOG_ENTRY1"},
      {reg::kLogEntry2, "LOG_ENTRY2"},
      {reg::kLogEntry3, "LOG_ENTRY3"},
      {reg::kCountBytes, "COUNT_BYTES_LO"},
      {reg::kCountBytes + 4, "COUNT_BYTES_HI"},
      {reg::kCountHits, "COUNT_HITS_LO"},
      {reg::kCountHits + 4, "COUNT_HITS_HI"},
      {reg::kCountCoalesced, "COUNT_COALESCED_LO"},
      {reg::kCountCoalesced + 4, "COUNT_COALESCED_HI"},
      {reg::kCountStalls, "COUNT_STALLS_LO"},
      {reg::kCountStalls + 4, "COUNT_STALLS_HI"},
      {reg::kCountRowsWritten, "COUNT_ROWS_WRITTEN_LO"},
      {reg::kCountRowsWritten + 4, "COUNT_ROWS_WRITTEN_HI"},
      {reg::kCacheStatus, "CACHE_STATUS"},
  };
  before = snapshot(env);
  for (const Register& r : read_only) expect_refused(env, r.address, 0xFFFFFFFF, r.name);
  for (uint32_t address : {reg::kStatus, reg::kPowerStatus}) {
    const ApbResult write = env.h.apb_write(address, 0xFFFFFFFF);
    if (!write.error) fail(format("write of read-only 0x%04x completed without pslverr", address));
  }
  expect_unchanged(env, before, "writes to read-only registers");

  // a pop of the empty log breaks no rule
  if (env.h.apb_write(reg::kLogPop, 1).error) fail("LOG_POP with the log empty completed with pslverr");
  expect_read(env, reg::kLogStatus, 0, "LOG_STATUS after a pop of the empty log");
  if (env.read(reg::kStatus) & (reg::kStatusBusy | reg::kStatusHalted))
    fail("STATUS shows BUSY or HALTED after a write to it");

  // the block still runs a job
  env.configure();
  const Table table = env.create_table(3, 40, 16, mk::kFp32);
  submit(env, spec_for(table, env.random_bags(6, 1, 5, table.rows())));
  run_and_check(env);
}

// register map: reserved bits, field widths and byte strobes

void test_spec_register_fields(Env& env) {
  env.boot();

  // reserved bits read as zero with the ring disabled
  struct Field {
    uint32_t address;
    uint32_t written;
    uint32_t expected;
    const char* name;
  };
  const Field fields[] = {
      {reg::kControl, 0xFFFFFFFE, 0x00000000, "CONTROL"},
      {reg::kSqBaseLo, 0xFFFFFFFF, 0xFFFFFFC0, "SQ_BASE_LO"},
      {reg::kSqBaseHi, 0xFFFFFFFF, 0x0000FFFF, "SQ_BASE_HI"},
      {reg::kCqBaseLo, 0xFFFFFFFF, 0xFFFFFFE0, "CQ_BASE_LO"},
      {reg::kCqBaseHi, 0xFFFFFFFF, 0x0000FFFF, "CQ_BASE_HI"},
      {reg::kIrqEnable, 0xFFFFFFFF, 0x0000003F, "IRQ_ENABLE"},
      {reg::kIrqEnable, 0x00000000, 0x00000000, "IRQ_ENABLE"},
      {reg::kIrqStatus, 0xFFFFFFFF, 0x00000000, "IRQ_STATUS"},
      {reg::kCacheControl, 0xFFFFFF00, 0x0000FF00, "CACHE_CONTROL"},
      {reg::kPowerControl, 0xFFFFFFFE, 0x00000000, "POWER_CONTROL"},
      {reg::kPowerControl, 0xFFFFFFFF, 0x00000001, "POWER_CONTROL"},
  };
  for (const Field& f : fields) {
    env.write(f.address, f.written);
    expect_read(env, f.address, f.expected, f.name);
  }

  // byte strobes
  env.write(reg::kSqBaseLo, 0x12345680);
  if (env.h.apb_write(reg::kSqBaseLo, 0xAABBCCDD, 0x4).error) fail("strobed write of SQ_BASE_LO refused");
  expect_read(env, reg::kSqBaseLo, 0x12BB5680, "SQ_BASE_LO after a write of byte 2");
  if (env.h.apb_write(reg::kSqBaseLo, 0xFFFFFFFF, 0x0).error) fail("write of SQ_BASE_LO with no strobe refused");
  expect_read(env, reg::kSqBaseLo, 0x12BB5680, "SQ_BASE_LO after a write with no strobe");
  env.write(reg::kCqBaseHi, 0x00001234);
  if (env.h.apb_write(reg::kCqBaseHi, 0x0000ABCD, 0x1).error) fail("strobed write of CQ_BASE_HI refused");
  expect_read(env, reg::kCqBaseHi, 0x000012CD, "CQ_BASE_HI after a write of byte 0");
  env.write(reg::kIrqEnable, 0x3F);
  if (env.h.apb_write(reg::kIrqEnable, 0x00000000, 0x2).error) fail("strobed write of IRQ_ENABLE refused");
  expect_read(env, reg::kIrqEnable, 0x3F, "IRQ_ENABLE after a write of byte 1 only");
  env.write(reg::kIrqEnable, 0);

  // table descriptor words keep only their fields
  const uint32_t last = reg::kTable + 32 * 1023;
  const uint32_t visible[8] = {0xFFFFFFFF, 0x0000FFFF, 0xFFFFFFFF, 0x0000FFFF,
                               0x07FFFFFF, 0x00000107, 0xFFFFFFFF, 0x0000FFFF};
  for (uint32_t word = 0; word < 8; word++) env.write(last + 4 * word, 0xFFFFFFFF);
  for (uint32_t word = 0; word < 8; word++) {
    const uint32_t value = env.read(last + 4 * word);
    if (value != visible[word])
      fail(format("TABLE[1023] word %u reads 0x%08x after a write of all ones, expected 0x%08x", word, value,
                  visible[word]));
  }
  env.write(last + 8, 0x11223344);
  if (env.h.apb_write(last + 8, 0xAABBCCDD, 0xA).error) fail("strobed write of a table word refused");
  expect_read(env, last + 8, 0xAA22CC44, "TABLE[1023] word 2 after a write of bytes 1 and 3");

  // a job on a table written through the same decoder
  env.configure();
  const Table table = env.create_table(1023, 40, 16, mk::kFp16);
  submit(env, spec_for(table, env.random_bags(6, 1, 5, table.rows()), mk::kMean));
  run_and_check(env);
}

// a reset keeps the table RAM and clears the cache

void test_spec_table_reset(Env& env) {
  start(env, true);
  const Table table = env.create_table(700, 64, 32, mk::kBf16, 0, Values::kSmall, true);
  const mk::TableDescriptor other = mk::TableDescriptor::make(0x123456789A40ull, 1000, 128, 64, mk::kInt8, true);
  env.write_table(0, other);
  const Bags bags = split_bags(permutation(env, 0, table.rows()), 8);
  submit(env, spec_for(table, bags));
  run_and_check(env);
  env.clear_counters();
  submit(env, spec_for(table, bags, mk::kMax));
  run_and_check(env);
  const Counts before = read_counts(env);
  if (before.hits != table.rows()) fail(format("rows read again before the reset: %s", before.text().c_str()));

  env.h.assert_reset();
  env.h.run(8);
  first_access_after_reset(env);
  for (const auto& [index, descriptor] : {std::pair<uint32_t, mk::TableDescriptor>{700, table.descriptor},
                                          std::pair<uint32_t, mk::TableDescriptor>{0, other}})
    for (uint32_t word = 0; word < 8; word++) {
      const uint32_t value = env.read(reg::kTable + 32 * index + 4 * word);
      if (value != descriptor.word[word])
        fail(format("TABLE[%u] word %u reads 0x%08x after a reset, written 0x%08x", index, word, value,
                    descriptor.word[word]));
    }

  // the table left from before the reset, not written again, and no line kept
  env.configure(8, 8, true);
  env.clear_counters();
  submit(env, spec_for(table, bags, mk::kMean));
  run_and_check(env);
  const Counts after = read_counts(env);
  printf("before the reset: %s, after it: %s\n", before.text().c_str(), after.text().c_str());
  if (after.hits) fail(format("%llu hits on lines filled before a reset", (unsigned long long)after.hits));
  env.check_count_bytes("after the reset");
}

// ring registers: sizes, locks, doorbell rules and the zeroing of the counts

void test_spec_ring_rules(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  env.boot();

  // doorbell and consumption need the ring enabled
  expect_refused(env, reg::kSqTail, 0, "SQ_TAIL with RING_ENABLE 0");
  expect_refused(env, reg::kCqHead, 0, "CQ_HEAD with RING_ENABLE 0");

  // sizes 1 to 16
  for (uint32_t size_register : {reg::kSqSize, reg::kCqSize}) {
    expect_refused(env, size_register, 0, "size 0");
    expect_refused(env, size_register, 17, "size 17");
    env.write(size_register, 16);
    expect_read(env, size_register, 16, "size 16");
    env.write(size_register, 1);
    expect_read(env, size_register, 1, "size 1");
  }

  // ring of four descriptors and four records, so a doorbell may post at most four
  env.configure(2, 2);
  const Register locked[] = {{reg::kSqBaseLo, "SQ_BASE_LO"}, {reg::kSqBaseHi, "SQ_BASE_HI"},
                             {reg::kSqSize, "SQ_SIZE"},      {reg::kCqBaseLo, "CQ_BASE_LO"},
                             {reg::kCqBaseHi, "CQ_BASE_HI"}, {reg::kCqSize, "CQ_SIZE"}};
  for (const Register& r : locked) {
    const bool size = r.address == reg::kSqSize || r.address == reg::kCqSize;
    expect_refused(env, r.address, size ? 3 : 0x40, r.name);
  }
  expect_refused(env, reg::kSqTail, 5, "SQ_TAIL five beyond SQ_HEAD in a ring of four");
  expect_refused(env, reg::kSqTail, 0xFFFFFFFF, "SQ_TAIL below SQ_HEAD");
  expect_refused(env, reg::kCqHead, 1, "CQ_HEAD beyond CQ_TAIL");

  // four descriptors posted by one doorbell, the most the ring holds
  const Table table = env.create_table(5, 2000, 256, mk::kFp32);
  for (int i = 0; i < 4; i++) env.post(env.build_job(spec_for(table, env.random_bags(3, 1, 3, table.rows()))));
  env.ring();
  run_and_check(env);

  // the ring stays enabled while busy, and writes of 0 to the bit-0 command registers do nothing
  delay_rows(env, table, 0, table.rows(), 3000);
  const uint32_t slow = submit(env, spec_for(table, env.random_bags(20, 4, 8, table.rows())));
  env.h.run_until([&] { return rows_in_flight(env) > 8; }, 20000, "row reads of the slow job");
  expect_refused(env, reg::kControl, 0, "RING_ENABLE 1 to 0 while BUSY");
  if (!(env.read(reg::kStatus) & reg::kStatusBusy)) fail("STATUS.BUSY low with a job in flight");
  if (env.h.apb_write(reg::kAbortQueue, 0).error) fail("ABORT_QUEUE write of 0 completed with pslverr");
  env.write(reg::kCountClear, 0);
  env.write(reg::kCountClear, 2);
  run_and_check(env);
  expect_status(env, slow, mk::kStatusOk);
  clear_delays(env);
  env.check_count_bytes("after writes of 0 and 2 to COUNT_CLEAR");

  // disabling and enabling the ring again zeroes the four counts, and sequence numbers start again
  submit(env, spec_for(table, env.random_bags(3, 1, 3, table.rows())));
  run_and_check(env);
  expect_read(env, reg::kSqTail, 6, "SQ_TAIL after six jobs");
  expect_read(env, reg::kSqHead, 6, "SQ_HEAD after six jobs");
  expect_read(env, reg::kCqTail, 6, "CQ_TAIL after six jobs");
  env.h.run_until([&] { return env.read(reg::kCqHead) == 6; }, 2000, "CQ_HEAD to reach the last record");

  // CQ_HEAD never goes back, even within a full ring, and SQ_TAIL and CQ_HEAD may repeat their values
  expect_refused(env, reg::kCqHead, 1, "CQ_HEAD five records below CQ_TAIL in a ring of four");
  expect_refused(env, reg::kCqHead, 7, "CQ_HEAD above CQ_TAIL");
  expect_refused(env, reg::kSqTail, 11, "SQ_TAIL five beyond SQ_HEAD");
  expect_refused(env, reg::kSqTail, 5, "SQ_TAIL below SQ_HEAD");
  env.auto_consume = false;
  expect_refused(env, reg::kCqHead, 2, "CQ_HEAD back from 6 to 2, four records below CQ_TAIL");
  env.set_cq_head(6);
  env.auto_consume = true;
  env.write(reg::kSqTail, 6);
  env.disable_ring();
  env.enable_ring();
  for (const Register& r : {Register{reg::kSqTail, "SQ_TAIL"}, Register{reg::kSqHead, "SQ_HEAD"},
                            Register{reg::kCqHead, "CQ_HEAD"}, Register{reg::kCqTail, "CQ_TAIL"}})
    expect_read(env, r.address, 0, r.name);
  const uint32_t first = submit(env, spec_for(table, env.random_bags(3, 1, 3, table.rows())));
  if (first != 0) fail(format("first job after enabling the ring again posted as %u", first));
  run_and_check(env);
  expect_status(env, first, mk::kStatusOk);
}

// held aborts: HELD_FULL, a repeated abort, and held aborts dropped with the ring

void test_spec_held_aborts(Env& env) {
  env.h.set_knobs(knobs_for("perf"));
  start(env);
  const Table table = env.create_table(710, 4096, 256, mk::kFp32);
  const Table small = env.create_table(711, 64, 16, mk::kFp32);

  // four long jobs hold the slots, and at most two descriptors are fetched beyond them
  for (int i = 0; i < 4; i++) env.post(env.build_job(spec_for(table, env.random_bags(60, 40, 40, table.rows()))));
  std::vector<uint32_t> later;
  for (int i = 0; i < 8; i++)
    later.push_back(env.post(env.build_job(spec_for(small, env.random_bags(4, 1, 4, small.rows())))));
  env.ring();
  env.h.run_until([&] { return env.read(reg::kSqHead) >= 4; }, 50000, "the four long jobs to be fetched");
  env.h.run(200);
  const uint32_t head = env.read(reg::kSqHead);
  if (head > 6) fail(format("SQ_HEAD %u with four long jobs in the slots", head));
  const std::vector<uint32_t> unfetched(later.begin() + 2, later.end());
  for (int i = 0; i < 3; i++) {
    const AbortResult result = env.abort_job(unfetched[i]);
    if (result.error || result.outcome != reg::kAbortHeld || result.held != static_cast<uint32_t>(i + 1))
      fail(format("abort of unfetched job %u: pslverr %d outcome %u with %u held", unfetched[i], result.error,
                  result.outcome, result.held));
  }
  if (env.read(reg::kStatus) & reg::kStatusHeldFull) fail("HELD_FULL set with three aborts held");

  // an abort of a job already held answers held and adds none
  const AbortResult again = env.abort_job(unfetched[1]);
  if (again.error || again.outcome != reg::kAbortHeld || again.held != 3)
    fail(format("second abort of held job %u: pslverr %d outcome %u with %u held, expected held with 3",
                unfetched[1], again.error, again.outcome, again.held));
  const AbortResult fourth = env.abort_job(unfetched[3]);
  if (fourth.error || fourth.outcome != reg::kAbortHeld || fourth.held != 4)
    fail(format("fourth held abort: pslverr %d outcome %u with %u held", fourth.error, fourth.outcome, fourth.held));
  if (!(env.read(reg::kStatus) & reg::kStatusHeldFull)) fail("HELD_FULL clear with four aborts held");

  // with four held, an abort of a held job still answers held, and a new one is rejected
  const AbortResult repeat = env.abort_job(unfetched[0]);
  if (repeat.error || repeat.outcome != reg::kAbortHeld || repeat.held != 4)
    fail(format("abort of held job %u with four held: pslverr %d outcome %u with %u held, expected held",
                unfetched[0], repeat.error, repeat.outcome, repeat.held));
  const AbortResult fifth = env.abort_job(unfetched[4]);
  if (!fifth.error || fifth.outcome != reg::kAbortRejected || fifth.held != 4)
    fail(format("fifth held abort: pslverr %d outcome %u with %u held", fifth.error, fifth.outcome, fifth.held));
  for (uint32_t seq = 0; seq < 4; seq++) env.abort_job(seq);
  run_and_check(env);
  for (int i = 0; i < 4; i++) expect_status(env, unfetched[i], mk::kStatusAborted);
  expect_status(env, unfetched[4], mk::kStatusOk);
  if (env.read(reg::kStatus) & reg::kStatusHeldFull) fail("HELD_FULL set after every held abort was used");
  if ((env.read(reg::kAbortStatus) >> 4) & 7) fail("ABORT_STATUS counts held aborts after every one was used");

  // a queue halted by a descriptor read error leaves jobs posted and never fetched
  env.h.set_knobs(knobs_for("short"));
  env.disable_ring();
  env.enable_ring();
  for (int i = 0; i < 10; i++) env.post(env.build_job(spec_for(small, env.random_bags(4, 1, 4, small.rows()))));
  mk::ErrorRange range;
  range.base = env.sq_base() + 64 * 2 + 8;
  range.size = 4;
  env.h.errors.push_back(range);
  env.halted = true;
  env.ring();
  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
  wait_status_clear(env, reg::kStatusBusy, "BUSY to fall after the halt");

  // the specification does not say whether descriptors behind a halt are waiting to be fetched
  env.h.run(20);
  const bool active = env.h.qactive();
  const bool accepted = env.h.request_quiescence();
  printf("halted with jobs posted and never fetched: qactive %d, quiescence %s\n", active,
         accepted ? "accepted" : "denied");
  env.h.release_quiescence();
  for (uint32_t seq : {8u, 9u, 8u}) {
    const AbortResult held = env.abort_job(seq);
    if (held.error || held.outcome != reg::kAbortHeld)
      fail(format("abort of job %u, posted behind a halted queue: pslverr %d outcome %u, expected held", seq,
                  held.error, held.outcome));
  }
  const uint32_t held_count = (env.read(reg::kAbortStatus) >> 4) & 7;
  if (held_count != 2) fail(format("ABORT_STATUS counts %u held aborts, expected 2", held_count));
  env.drain_log();
  env.h.errors.clear();
  env.disable_ring();
  const uint32_t dropped = (env.read(reg::kAbortStatus) >> 4) & 7;
  if (dropped != 0) fail(format("ABORT_STATUS counts %u held aborts after the ring was disabled", dropped));
  env.write(reg::kIrqStatus, reg::kIrqAll);

  // the sequence numbers of the dropped aborts are posted again and run normally
  env.enable_ring();
  for (int i = 0; i < 10; i++) env.post(env.build_job(spec_for(small, env.random_bags(4, 1, 4, small.rows()))));
  env.ring();
  run_and_check(env);
  for (uint32_t seq = 0; seq < 10; seq++) expect_status(env, seq, mk::kStatusOk);
}

// descriptor bytes 0x30 to 0x3F are ignored by gather and scatter-add jobs

void test_spec_descriptor_reserved(Env& env) {
  start(env);
  const Table table = env.create_table(720, 300, 24, mk::kFp16);
  const uint32_t poolings[] = {mk::kSum, mk::kWeightedSum, mk::kMean, mk::kMax};
  for (uint32_t pooling : poolings) {
    JobSpec spec = spec_for(table, env.random_bags(10, 0, 8, table.rows()), pooling, mk::kOutBf16);
    spec.index64 = pooling == mk::kMean;
    const uint32_t seq = env.post(env.build_job(spec));
    std::vector<uint8_t> junk(16);
    for (auto& byte : junk) byte = static_cast<uint8_t>(env.h.rng.next() | 0x80);
    env.h.memory.write(env.sq_base() + 64ull * (seq % env.sq_size()) + 0x30, junk.data(), junk.size());
  }
  JobSpec scatter = spec_for(table, env.random_bags(6, 1, 5, table.rows()), mk::kWeightedSum, mk::kOutFp16);
  scatter.scatter = true;
  const uint32_t seq = env.post(env.build_job(scatter));
  const std::vector<uint8_t> ones(16, 0xFF);
  env.h.memory.write(env.sq_base() + 64ull * (seq % env.sq_size()) + 0x30, ones.data(), ones.size());
  env.ring();
  run_and_check(env);
  for (uint32_t k = 0; k < env.posted(); k++) {
    const uint32_t code = env.record(k).code();
    if (code != mk::kStatusOk)
      fail(format("job %u with reserved descriptor bytes set ended %s", k, mk::status_name(code)));
  }
}

// the weight array is read in weighted-sum mode only

void test_spec_weights_unread(Env& env) {
  start(env);
  const Table table = env.create_table(730, 200, 16, mk::kFp32);
  const Table rows = env.create_table(731, 200, 32, mk::kBf16);
  struct Case {
    const Table* table;
    uint32_t pooling;
    bool scatter;
  };
  const Case cases[] = {{&table, mk::kSum, false},  {&table, mk::kMean, false}, {&table, mk::kMax, false},
                        {&rows, mk::kSum, true},    {&rows, mk::kMean, true}};
  for (const Case& c : cases) {
    JobSpec spec = spec_for(*c.table, env.random_bags(12, 0, 9, c.table->rows()), c.pooling);
    spec.scatter = c.scatter;
    mk::JobDescriptor d = env.build_job(spec);
    const uint64_t bytes = 4 * index_count(spec) + 64;
    d.weight_base = env.allocate(bytes, 64) + 4;
    env.forbid_reads(d.weight_base & ~31ull, bytes + 64);
    env.submit(d);
  }
  run_and_check(env);
  for (uint32_t k = 0; k < env.posted(); k++) expect_status(env, k, mk::kStatusOk);
}

// arrays that run past the top of the address space continue at address zero

void test_spec_array_wrap(Env& env) {
  start(env);
  const Table table = env.create_table(740, 500, 16, mk::kFp32);
  const Table rows = env.create_table(741, 500, 16, mk::kFp16);
  struct Case {
    const Table* table;
    int array;  // 0 offsets, 1 indices, 2 weights
    bool index64;
    bool scatter;
    uint64_t below_top;
  };
  const Case cases[] = {{&table, 0, false, false, 36},  {&table, 0, true, false, 72},
                        {&table, 1, false, false, 100}, {&table, 1, true, false, 8},
                        {&table, 2, false, false, 52},  {&rows, 1, true, true, 168},
                        {&rows, 2, false, true, 20}};
  for (const Case& c : cases) {
    JobSpec spec = spec_for(*c.table, env.random_bags(24, 0, 12, c.table->rows()), mk::kWeightedSum);
    spec.index64 = c.index64;
    spec.scatter = c.scatter;
    mk::JobDescriptor d = env.build_job(spec);
    const uint32_t index_bytes = c.index64 ? 8 : 4;
    const uint64_t count = index_count(spec);
    if (c.array == 0) d.offset_base = move_below_top(env, d.offset_base, (d.bags + 1ull) * index_bytes, c.below_top);
    if (c.array == 1) d.index_base = move_below_top(env, d.index_base, count * index_bytes, c.below_top);
    if (c.array == 2) d.weight_base = move_below_top(env, d.weight_base, count * 4, c.below_top);
    const uint32_t seq = env.submit(d);
    run_and_check(env);
    expect_status(env, seq, mk::kStatusOk);
  }
}

// control manager: each stream on its own ID, and descriptors read as two beats

void test_spec_control_streams(Env& env) {
  start(env, false, 3, 8);
  struct Stream {
    uint64_t base;
    uint64_t end;
    uint32_t id;
  };
  std::vector<Stream> streams;
  uint64_t bursts[4] = {};
  uint64_t outside = 0;
  auto previous = env.h.control_read.on_request;
  env.h.control_read.on_request = [&, previous](const ReadBurst& burst, uint64_t cycle) {
    if (previous) previous(burst, cycle);
    if (burst.address >= env.sq_base() && burst.address < env.sq_base() + 64ull * env.sq_size()) {
      if (burst.id != 0 || burst.beats != 2 || burst.address % 64)
        fail(format("descriptor read at 0x%llx on ID %u with %u beats, expected two beats of one slot on ID 0",
                    (unsigned long long)burst.address, burst.id, burst.beats));
      bursts[0]++;
      return;
    }
    for (const Stream& stream : streams)
      if (burst.address >= (stream.base & ~31ull) && burst.address < stream.end) {
        if (burst.id != stream.id)
          fail(format("read at 0x%llx (%u beats) of the %s array on ID %u, expected ID %u",
                      (unsigned long long)burst.address, burst.beats,
                      stream.id == 1 ? "offset" : stream.id == 2 ? "index" : "weight", burst.id, stream.id));
        bursts[stream.id]++;
        return;
      }
    outside++;
  };

  const Table table = env.create_table(750, 4000, 16, mk::kFp32);
  const Table rows = env.create_table(751, 4000, 16, mk::kBf16);
  for (int round = 0; round < 6; round++) {
    JobSpec spec = spec_for(round < 4 ? table : rows, env.random_bags(40, 0, 30, 4000), mk::kWeightedSum);
    spec.index64 = round & 1;
    spec.scatter = round >= 4;
    spec.first_position = round == 2 ? 5 : 0;
    const mk::JobDescriptor d = env.build_job(spec);
    const uint32_t index_bytes = spec.index64 ? 8 : 4;
    const uint64_t count = index_count(spec);
    streams.push_back({d.offset_base, d.offset_base + (d.bags + 1ull) * index_bytes, 1});
    streams.push_back({d.index_base, d.index_base + count * index_bytes, 2});
    streams.push_back({d.weight_base, d.weight_base + count * 4, 3});
    env.post(d);
  }
  env.ring();
  run_and_check(env);
  env.h.control_read.on_request = previous;
  printf("control reads: %llu descriptor, %llu offset, %llu index, %llu weight bursts, %llu outside the arrays\n",
         (unsigned long long)bursts[0], (unsigned long long)bursts[1], (unsigned long long)bursts[2],
         (unsigned long long)bursts[3], (unsigned long long)outside);
  if (bursts[0] != env.posted()) fail(format("%llu descriptor reads for %u jobs", (unsigned long long)bursts[0],
                                             env.posted()));
  for (int id = 1; id < 4; id++)
    if (!bursts[id]) fail(format("no read on ID %d", id));
  if (outside) fail(format("%llu control reads outside every ring slot and array", (unsigned long long)outside));
}

// at most 128 output bursts await their write responses

void test_spec_output_bursts(Env& env) {
  env.h.set_knobs(knobs_for("zero"));
  start(env);
  env.h.control_write.knobs.latency_min = 1500;
  env.h.control_write.knobs.latency_max = 1700;
  const Table table = env.create_table(760, 64, 8, mk::kFp32);

  int64_t awaiting = 0;
  int64_t peak = 0;
  auto previous_address = env.h.control_write.on_address;
  auto previous_response = env.h.control_write.on_response;
  env.h.control_write.on_address = [&, previous_address](const AddressChannel& aw, uint64_t cycle) {
    if (previous_address) previous_address(aw, cycle);
    if (aw.id != 1) return;
    peak = std::max(peak, ++awaiting);
    if (awaiting > 128) fail(format("%lld output bursts awaiting their write responses", (long long)awaiting));
  };
  env.h.control_write.on_response = [&, previous_response](const WriteBurst& burst, uint64_t cycle) {
    if (previous_response) previous_response(burst, cycle);
    if (burst.id == 1) awaiting--;
  };

  for (int round = 0; round < 2; round++) {
    const uint32_t output_format = round ? mk::kOutFp16 : mk::kOutFp32;
    JobSpec spec = spec_for(table, env.random_bags(400, 0, 2, table.rows()), mk::kSum, output_format);
    spec.stride_extra = 64;
    submit(env, spec);
  }
  run_and_check(env);
  env.h.control_write.on_address = previous_address;
  env.h.control_write.on_response = previous_response;
  printf("output bursts awaiting write responses: at most %lld\n", (long long)peak);
}

// the dropped-entry count of the error log saturates, and clearing OVERFLOW clears it

void test_spec_log_saturation(Env& env) {
  env.h.set_knobs(knobs_for("zero"));
  start(env);
  const Table table = env.create_table(770, 16, 8, mk::kFp32);
  // one index a bag, so that no accumulator chain holds the flagged rows back
  Bags bags(66300);
  uint64_t next = 0;
  std::vector<uint64_t> order;
  for (auto& bag : bags) {
    bag.push_back(table.rows() + next % 1000);
    if (order.size() < 32) order.push_back(bag.back());
    next++;
  }
  const uint32_t seq = submit(env, spec_for(table, bags, mk::kSum, mk::kOutFp16));
  env.wait_all(4000000);

  const uint32_t status = env.read(reg::kLogStatus);
  printf("LOG_STATUS 0x%08x after %llu flagged rows\n", status, (unsigned long long)next);
  if ((status & 0x3F) != 32 || !((status >> 8) & 1) || (status >> 16) != 0xFFFF)
    fail(format("LOG_STATUS 0x%08x after %llu log events, expected 32 entries, OVERFLOW and 65,535 dropped", status,
                (unsigned long long)next));
  const LogContents log = env.drain_log();
  for (size_t i = 0; i < log.entries.size(); i++)
    if (log.entries[i].code != mk::kLogIndexRange || log.entries[i].seq != seq || log.entries[i].detail != order[i])
      fail(format("log entry %zu: %s, expected index %llu", i, log.entries[i].text().c_str(),
                  (unsigned long long)order[i]));
  expect_read(env, reg::kLogStatus, 0, "LOG_STATUS after the pops and the OVERFLOW clear");
  env.check_all(false);
  if (env.record(seq).flagged_rows != next)
    fail(format("FLAGGED_ROWS %u, expected %llu", env.record(seq).flagged_rows, (unsigned long long)next));
}

// a write to WAY_ENABLE during a way change is refused as a whole

void test_spec_way_enable_busy(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env, true);
  set_ways(env, 0x01);
  const Table table = env.create_table(780, 256, 16, mk::kFp32, 64, Values::kSmall, true);
  delay_rows(env, table, 0, 8, 3000);
  RowTraffic traffic(env);
  submit(env, spec_for(table, {{0, 20, 1, 21}, {2, 3, 22}, {4, 5, 6, 7, 23}}));
  env.h.run_until([&] {
    for (uint64_t row = 0; row < 8; row++)
      if (!traffic.row_read(table, row)) return false;
    return true;
  }, 20000, "the late rows to be requested");
  env.h.run(50);

  env.write(reg::kIrqStatus, reg::kIrqWayChange);
  env.write(reg::kCacheControl, 0x0001);
  if (!(env.read(reg::kCacheStatus) & 1)) fail("WAY_CHANGE_BUSY low with fills of way 0 pending");
  const ApbResult refused = env.h.apb_write(reg::kCacheControl, 0xFF00);
  const uint32_t control = env.read(reg::kCacheControl);
  const bool busy = env.read(reg::kCacheStatus) & 1;
  if (!busy) fail("the way change ended before the test could check its refusal");
  if (!refused.error) fail("write of WAY_ENABLE 0xFF during a way change completed without pslverr");
  if (control != 0x0001)
    fail(format("CACHE_CONTROL reads 0x%08x after a refused write of 0x0000FF00, expected 0x00000001", control));

  // an invalidate breaks no rule during a way change
  if (env.h.apb_write(reg::kCacheInvalidate, 1).error)
    fail("CACHE_INVALIDATE during a way change completed with pslverr");

  // the same mask with CACHE_ENABLE changed, which the specification does not rule on
  const ApbResult same_mask = env.h.apb_write(reg::kCacheControl, 0x0000);
  printf("write of the mask in force with CACHE_ENABLE cleared during a way change: pslverr %d, CACHE_CONTROL "
         "0x%08x\n", same_mask.error, env.read(reg::kCacheControl));
  if (!same_mask.error) env.h.apb_write(reg::kCacheControl, 0x0001);

  wait_way_change(env);
  if (!(env.read(reg::kIrqStatus) & reg::kIrqWayChange)) fail("WAY_CHANGE not set after the way change");
  env.write(reg::kIrqStatus, reg::kIrqWayChange);
  run_and_check(env);
  clear_delays(env);
  set_ways(env, 0xFF);
  submit(env, spec_for(table, env.random_bags(8, 1, 6, table.rows())));
  run_and_check(env);
}

// invalid descriptors and jobs of zero bags read no array and no row

void forbid_arrays(Env& env, const mk::JobDescriptor& d, uint64_t count) {
  const uint64_t index_bytes = d.index_bytes();
  env.forbid_reads(d.offset_base & ~31ull, (d.bags + 1ull) * index_bytes + 64);
  env.forbid_reads(d.index_base & ~31ull, count * index_bytes + 64);
  env.forbid_reads(d.weight_base & ~31ull, count * 4 + 64);
}

void test_spec_nothing_read(Env& env) {
  start(env);
  const Table table = env.create_table(790, 100, 16, mk::kFp32);
  env.write_table(791, mk::TableDescriptor::make(table.base(), 100, 64, 7, mk::kFp32, false));
  env.write_table(792, mk::TableDescriptor::make(table.base(), 100, 64, 16, mk::kInt8, false));
  RowTraffic traffic(env);
  struct Case {
    uint32_t table;
    uint32_t pooling;
    bool index64;
    bool scatter;
    uint32_t bags;
    uint32_t status;
  };
  const Case cases[] = {
      {790, mk::kSum, false, false, 0, mk::kStatusOk},
      {790, mk::kWeightedSum, true, false, 0, mk::kStatusOk},
      {790, mk::kMean, false, true, 0, mk::kStatusOk},
      {791, mk::kWeightedSum, false, false, 6, mk::kStatusInvalid},
      {791, mk::kSum, true, false, 0, mk::kStatusInvalid},
      {790, mk::kMax, false, true, 6, mk::kStatusInvalid},
      {792, mk::kWeightedSum, true, true, 6, mk::kStatusInvalid},
  };
  for (const Case& c : cases) {
    JobSpec spec = spec_for(table, env.random_bags(c.bags, 1, 6, table.rows()), c.pooling);
    spec.index64 = c.index64;
    spec.scatter = c.scatter;
    mk::JobDescriptor d = env.build_job(spec);
    d.control = (d.control & ~0x3FFu) | c.table;
    forbid_arrays(env, d, index_count(spec));
    env.post(d);
  }
  env.ring();
  run_and_check(env);
  for (uint32_t k = 0; k < env.posted(); k++) expect_status(env, k, cases[k].status);
  if (traffic.bursts()) fail(format("%zu row bursts for jobs that read nothing", traffic.bursts()));
}

// a completion write still awaiting its response keeps the block busy and active, and a quiescence
// request is denied

void test_spec_qchannel_completion(Env& env) {
  env.h.set_knobs(knobs_for("zero"));
  start(env);
  env.h.control_write.knobs.latency_min = env.h.control_write.knobs.latency_max = 3000;
  const Table table = env.create_table(795, 64, 16, mk::kFp32);

  uint64_t completion_address_cycle = 0;
  auto previous = env.h.control_write.on_address;
  env.h.control_write.on_address = [&, previous](const AddressChannel& aw, uint64_t cycle) {
    if (previous) previous(aw, cycle);
    if (aw.id == 0) completion_address_cycle = cycle;
  };
  submit(env, spec_for(table, env.random_bags(4, 1, 4, table.rows())));
  env.h.run_until([&] { return completion_address_cycle != 0; }, 40000, "the completion record write");
  env.h.run_until([&] { return env.h.control_write.outstanding() == 1; }, 40000,
                  "every write but the completion record to be answered");
  env.h.run(20);
  if (env.h.control_write.outstanding() != 1) fail("the completion write was answered before the check");
  if (!env.h.qactive()) fail("qactive low with a completion write awaiting its response");
  if (!(env.read(reg::kStatus) & reg::kStatusBusy))
    fail("STATUS.BUSY low with a completion write awaiting its response");
  if (env.h.request_quiescence()) fail("quiescence accepted with a completion write awaiting its response");
  if (!(env.read(reg::kPowerStatus) & 2)) fail("POWER_STATUS does not show DENIED");
  env.h.release_quiescence();
  if (env.h.control_write.outstanding() != 1) fail("the completion write was answered during the request");
  run_and_check(env);
  env.h.control_write.on_address = previous;

  // accepted once the response is in
  env.h.run(50);
  if (!env.h.request_quiescence()) fail("quiescence denied once the completion write was answered");
  env.h.release_quiescence();

  // the Denied state runs normally and lasts until qreqn rises, even once the block is idle
  env.h.control_write.knobs.latency_min = env.h.control_write.knobs.latency_max = 200;
  submit(env, spec_for(table, env.random_bags(30, 4, 8, table.rows())));
  if (env.h.request_quiescence()) fail("quiescence accepted with a job running");
  submit(env, spec_for(table, env.random_bags(10, 1, 8, table.rows()), mk::kMean));
  run_and_check(env);
  env.h.run(200);
  if (!env.h.qdeny() || !env.h.qacceptn()) fail("the Denied state left while qreqn is low");
  env.h.release_quiescence();
  if (!env.h.request_quiescence()) fail("quiescence denied with the block idle after the Denied state");
  env.h.release_quiescence();
}

// rows of a table the cache does not serve are read as their beats in one burst per 4 KB page

void test_spec_row_bursts(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env, true);
  std::map<std::pair<uint64_t, uint32_t>, int> seen;
  for (int port = 0; port < 2; port++)
    env.h.row[port].on_request = [&seen](const ReadBurst& burst, uint64_t) { seen[{burst.address, burst.beats}]++; };

  struct Shape {
    uint32_t dim;
    uint32_t format;
    uint32_t pitch;
    uint32_t base_offset;
  };
  const Shape shapes[] = {{1024, mk::kFp32, 4100, 36}, {1000, mk::kFp16, 2008, 60}, {100, mk::kBf16, 200, 20},
                          {60, mk::kInt8, 68, 4},      {33, mk::kInt4, 24, 8},      {16, mk::kFp32, 64, 0}};
  uint32_t index = 800;
  for (bool cache_enable : {true, false})
    for (const Shape& shape : shapes) {
      // cacheable only while CACHE_ENABLE is 0, so that the cache never serves the table
      const Table table = env.create_table(index++, 96, shape.dim, shape.format, shape.pitch, Values::kSmall,
                                           !cache_enable, shape.base_offset);
      write_cache_enable(env, cache_enable);
      seen.clear();
      const std::vector<uint64_t> rows = permutation(env, 0, table.rows());
      submit(env, spec_for(table, split_bags(rows, 8), mk::kSum, mk::kOutFp16));
      run_and_check(env);

      std::map<std::pair<uint64_t, uint32_t>, int> expected;
      for (uint64_t row : rows) {
        const uint64_t start = row_address(table, row);
        const uint64_t end = start + mk::row_bytes(table.format(), table.dim());
        for (uint64_t part = start; part < end;) {
          const uint64_t page_end = std::min(end, (part / 4096 + 1) * 4096);
          const uint64_t first = part & ~63ull;
          expected[{first, static_cast<uint32_t>(((page_end + 63) & ~63ull) - first) / 64}]++;
          part = page_end;
        }
      }
      if (seen != expected) {
        std::string differ;
        int shown = 0;
        for (const auto& [burst, count] : seen) {
          auto it = expected.find(burst);
          if ((it == expected.end() || it->second != count) && shown++ < 4)
            differ += format(" 0x%llx+%u x%d (expected x%d);", (unsigned long long)burst.first, burst.second, count,
                             it == expected.end() ? 0 : it->second);
        }
        fail(format("%u-byte rows at pitch %u, CACHE_ENABLE %d, cacheable %d: row bursts are not whole 4 KB parts of "
                    "the rows:%s", mk::row_bytes(table.format(), table.dim()), shape.pitch, cache_enable, !cache_enable,
                    differ.c_str()));
      }
    }
  for (auto& port : env.h.row) port.on_request = nullptr;
}

// scatter-add reads are never looked up or coalesced, even over lines the cache holds

void test_spec_scatter_counters(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env, true);
  const Table table = env.create_table(820, 64, 32, mk::kFp32, 0, Values::kSmall, true);
  Bags bags;
  for (int b = 0; b < 16; b++) {
    bags.emplace_back();
    for (int i = 0; i < 12; i++) bags.back().push_back(env.h.rng.range(0, 7));
  }
  submit(env, spec_for(table, bags));
  run_and_check(env);
  const Counts gather = read_counts(env);
  if (gather.hits + gather.coalesced == 0) fail("the gather job neither hit nor coalesced, so the case is not set up");

  env.clear_counters();
  JobSpec spec = spec_for(table, bags, mk::kMean);
  spec.scatter = true;
  submit(env, spec);
  run_and_check(env);
  const Counts scatter = read_counts(env);
  printf("gather: %s, scatter-add: %s, %llu rows written\n", gather.text().c_str(), scatter.text().c_str(),
         (unsigned long long)env.rows_written());
  if (scatter.hits || scatter.coalesced)
    fail(format("scatter-add job counted %llu hits and %llu coalesced rows", (unsigned long long)scatter.hits,
                (unsigned long long)scatter.coalesced));
  env.check_count_bytes("after the scatter-add job");
  env.check_rows_written("after the scatter-add job");
  if (env.rows_written() == 0) fail("the scatter-add job wrote no row");

  // a gather job reads the updated rows, not lines filled before the scatter-add job
  submit(env, spec_for(table, bags, mk::kMax));
  run_and_check(env);
}

// a scatter-add job that never starts does not wait for the jobs ahead of it to leave their slots

void test_spec_scatter_no_start(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env);
  const Table slow = env.create_table(830, 200, 16, mk::kFp32);
  const Table fast = env.create_table(831, 200, 16, mk::kFp16);
  delay_rows(env, slow, 0, slow.rows(), 6000);
  for (int variant = 0; variant < 2; variant++) {
    const uint32_t first = submit(env, spec_for(slow, env.random_bags(4, 2, 4, slow.rows())));
    env.h.run_until([&] { return rows_in_flight(env) > 0; }, 20000, "the rows of the slow job");

    // a valid scatter-add job of zero bags, or an invalid one (max pooling), then a gather job
    JobSpec scatter = spec_for(fast, variant ? env.random_bags(3, 1, 3, fast.rows()) : Bags(),
                               variant ? mk::kMax : mk::kSum);
    scatter.scatter = true;
    env.post(env.build_job(scatter));
    submit(env, spec_for(fast, env.random_bags(4, 1, 4, fast.rows())));
    bool read_early = false;
    env.h.run_until([&] {
      read_early |= outstanding_rows(env, fast, 0, fast.rows()) > 0;
      return read_early || env.record_count() > first;
    }, 40000, "the gather job behind the scatter-add job to read its rows");
    if (!read_early)
      fail(format("%s scatter-add job held back the gather job behind it until the job ahead completed",
                  variant ? "an invalid" : "a zero-bag"));
    run_and_check(env);
    for (uint32_t k = first; k < env.posted(); k++)
      expect_status(env, k, k == first + 1 && variant ? mk::kStatusInvalid : mk::kStatusOk);
  }
}

// log details that name a transfer carry the address of the burst that failed

void expect_burst_addresses(const LogContents& log, uint32_t code, uint32_t seq, const std::set<uint64_t>& failed,
                            const char* what) {
  std::set<uint64_t> logged;
  for (const mk::LogEntry& entry : log.entries) {
    if (entry.code != code || entry.seq != seq) continue;
    if (!failed.count(entry.detail))
      fail(format("%s: %s does not name a burst answered with an error", what, entry.text().c_str()));
    logged.insert(entry.detail);
  }
  if (logged.empty()) fail(format("%s: no entry with code %u", what, code));
  printf("%s: %zu bursts answered with an error, %zu of them logged\n", what, failed.size(), logged.size());
}

void test_spec_log_addresses(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env);
  const Table table = env.create_table(840, 100, 64, mk::kFp32);
  std::set<uint64_t> failed_writes;
  std::set<uint64_t> failed_reads;
  auto previous_data = env.h.control_write.on_data;
  auto previous_request = env.h.control_read.on_request;
  env.h.control_write.on_data = [&, previous_data](WriteBurst& burst) {
    if (burst.id == 1 && burst.response) failed_writes.insert(burst.address);
    previous_data(burst);
  };
  env.h.control_read.on_request = [&, previous_request](const ReadBurst& burst, uint64_t cycle) {
    for (const mk::ErrorRange& range : env.h.errors)
      if (range.on_read && range.overlaps(burst.address, 32ull * burst.beats)) failed_reads.insert(burst.address);
    previous_request(burst, cycle);
  };

  // output write errors on two vectors, and an error on the index array of a second job
  const mk::JobDescriptor writes = env.build_job(spec_for(table, env.random_bags(12, 1, 5, table.rows())));
  add_error(env, error_at(writes.output_base + 5 * writes.output_stride + 100, kRespSlverr, true, 4));
  add_error(env, error_at(writes.output_base + 9 * writes.output_stride + 250, kRespDecerr, true, 2));
  const uint32_t write_seq = env.submit(writes);
  JobSpec array_spec = spec_for(table, env.random_bags(30, 2, 6, table.rows()));
  array_spec.index64 = true;
  const mk::JobDescriptor arrays = env.build_job(array_spec);
  add_error(env, error_at(arrays.index_base + 8 * 70, kRespSlverr, false, 8));
  const uint32_t array_seq = env.submit(arrays);
  run_and_check(env);
  expect_status(env, write_seq, mk::kStatusWriteError);
  expect_status(env, array_seq, mk::kStatusArrayError);
  expect_burst_addresses(env.last_log, mk::kLogOutputWrite, write_seq, failed_writes, "output write errors");
  expect_burst_addresses(env.last_log, mk::kLogArrayRead, array_seq, failed_reads, "index read error");
  clear_errors(env);

  // a descriptor read error halts the queue
  failed_reads.clear();
  for (int i = 0; i < 4; i++) env.post(env.build_job(spec_for(table, env.random_bags(4, 1, 4, table.rows()))));
  env.h.errors.push_back(error_at(env.sq_base() + 64ull * ((env.posted() - 2) % env.sq_size()) + 4, kRespDecerr,
                                  false, 4));
  env.halted = true;
  env.ring();
  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
  wait_status_clear(env, reg::kStatusBusy, "BUSY to fall after the halt");
  const LogContents log = env.drain_log();
  std::set<uint64_t> halts;
  for (const mk::LogEntry& entry : log.entries)
    if (entry.code == mk::kLogQueueHalted) halts.insert(entry.detail);
  if (halts.size() != 1 || !failed_reads.count(*halts.begin()))
    fail(format("%zu queue halt entries, the first at 0x%llx, expected the address of the failed descriptor read",
                halts.size(), halts.empty() ? 0ull : (unsigned long long)*halts.begin()));
  env.h.control_write.on_data = previous_data;
  env.h.control_read.on_request = previous_request;
  env.h.errors.clear();
  env.disable_ring();
  env.write(reg::kIrqStatus, reg::kIrqAll);
  env.enable_ring();
  submit(env, spec_for(table, env.random_bags(4, 1, 4, table.rows())));
  run_and_check(env);
}

// COMPLETION follows the IRQ bit of each job's control word, whatever the job's status

void test_spec_irq_per_job(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env);
  const Table table = env.create_table(850, 100, 16, mk::kFp32);
  env.write_table(851, mk::TableDescriptor::make(table.base(), 100, 64, 7, mk::kFp32, false));
  const Table slow = env.create_table(852, 100, 16, mk::kFp16);
  delay_rows(env, slow, 0, slow.rows(), 2000);

  enum class Kind { kNormal, kInvalid, kEmpty, kRangeAbort, kScatter, kSoftwareAbort };
  const Kind kinds[] = {Kind::kNormal, Kind::kInvalid, Kind::kEmpty, Kind::kRangeAbort, Kind::kScatter,
                        Kind::kSoftwareAbort};
  for (const Kind kind : kinds)
    for (bool irq : {true, false}) {
      const Table& used = kind == Kind::kSoftwareAbort ? slow : table;
      Bags bags = kind == Kind::kEmpty ? Bags() : env.random_bags(6, 1, 5, used.rows());
      if (kind == Kind::kRangeAbort) bags[2].push_back(used.rows() + 3);
      JobSpec spec = spec_for(used, bags);
      spec.irq = irq;
      spec.abort_rule = kind == Kind::kRangeAbort;
      spec.scatter = kind == Kind::kScatter;
      mk::JobDescriptor d = env.build_job(spec);
      if (kind == Kind::kInvalid) d.control = (d.control & ~0x3FFu) | 851;
      const uint32_t seq = env.submit(d);
      if (kind == Kind::kSoftwareAbort) {
        env.h.run_until([&] { return rows_in_flight(env) > 0; }, 20000, "row reads of the job to abort");
        if (env.abort_job(seq).outcome != reg::kAbortTaken) fail("abort of a job with rows in flight not taken");
      }
      run_and_check(env);
    }
}

// a finished job that waits for room in the completion ring has not committed, so an abort is taken

void test_spec_abort_waiting_room(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env, false, 8, 1);
  env.auto_consume = false;
  const Table table = env.create_table(860, 100, 32, mk::kFp32);
  for (int i = 0; i < 4; i++) env.post(env.build_job(spec_for(table, env.random_bags(5, 1, 5, table.rows()))));
  env.ring();
  env.wait_records(2);
  env.h.run(3000);
  if (env.record_count() != 2) fail(format("%zu records with a completion ring of two", env.record_count()));
  if (env.h.row[0].outstanding() || env.h.row[1].outstanding() || env.h.control_write.outstanding())
    fail("jobs 2 and 3 have not finished after 3,000 cycles");

  // job 2 finished and waits for room, job 1 has its record written
  const AbortResult waiting = env.abort_job(2);
  if (waiting.error || waiting.outcome != reg::kAbortTaken)
    fail(format("abort of a finished job waiting for room: pslverr %d outcome %u, expected taken", waiting.error,
                waiting.outcome));
  const AbortResult written = env.abort_job(1);
  if (written.outcome != reg::kAbortIgnored)
    fail(format("abort of a job whose record is written: outcome %u, expected ignored", written.outcome));
  for (uint32_t never : {0xFFFFFFFFu, 0x80000002u, 0x7FFFFFFFu}) {
    const AbortResult result = env.abort_job(never);
    if (result.error || result.outcome != reg::kAbortIgnored)
      fail(format("abort of job 0x%08x, never posted: pslverr %d outcome %u, expected ignored", never, result.error,
                  result.outcome));
  }
  env.auto_consume = true;
  run_and_check(env);
  expect_status(env, 2, mk::kStatusAborted);
  expect_status(env, 3, mk::kStatusOk);
  submit(env, spec_for(table, env.random_bags(5, 1, 5, table.rows())));
  run_and_check(env);
}

// descriptors posted to a halted queue count as waiting until RING_ENABLE is cleared

void test_spec_halt_quiescence(Env& env) {
  env.h.set_knobs(knobs_for("short"));
  start(env);
  const Table table = env.create_table(870, 100, 32, mk::kFp32);
  const uint32_t posted = 12;
  for (uint32_t i = 0; i < posted; i++)
    env.post(env.build_job(spec_for(table, env.random_bags(6, 1, 6, table.rows()))));
  mk::ErrorRange range;
  range.base = env.cq_base() + 32 * 2;
  range.size = 32;
  range.on_read = false;
  range.on_write = true;
  env.h.errors.push_back(range);
  env.halted = true;
  env.auto_consume = false;
  env.ring();

  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 200000, "BUSY to fall");
  const uint32_t head = env.read(reg::kSqHead);
  if (head >= posted) fail(format("all %u descriptors fetched before the queue halted", posted));
  env.h.run(200);
  if (!env.h.qactive()) fail(format("qactive low with %u descriptors posted to a halted queue", posted - head));
  if (env.h.request_quiescence()) fail("quiescence accepted with descriptors posted to a halted queue");
  env.h.release_quiescence();

  env.h.errors.clear();
  env.disable_ring();
  env.h.run(50);
  if (env.h.qactive()) fail("qactive high once RING_ENABLE was cleared on the halted queue");
  if (!env.h.request_quiescence()) fail("quiescence denied once RING_ENABLE was cleared on the halted queue");
  env.h.release_quiescence();

  env.drain_log();
  env.write(reg::kIrqStatus, reg::kIrqAll);
  env.enable_ring();
  env.auto_consume = true;
  submit(env, spec_for(table, env.random_bags(6, 1, 6, table.rows())));
  run_and_check(env);
}

// output vectors whose addresses pass 2^48 continue at address zero

void test_spec_output_wrap(Env& env) {
  struct Case {
    uint32_t output_format;
    uint64_t below_top;
  };
  // vector bytes 64 (FP32) and 32 (FP16), so some vectors straddle the top and some lie past it. The
  // cases share the bytes at the top, so each starts from reset.
  const Case cases[] = {{mk::kOutFp32, 3 * 64 + 20}, {mk::kOutFp16, 100}, {mk::kOutBf16, 4}, {mk::kOutFp32, 4096}};
  uint32_t index = 880;
  for (const Case& c : cases) {
    start(env);
    const Table table = env.create_table(index++, 300, 16, mk::kFp32);
    mk::JobDescriptor d = env.build_job(spec_for(table, env.random_bags(12, 1, 6, table.rows()), mk::kSum,
                                                 c.output_format));
    d.output_base = kAddressTop - c.below_top;
    const uint32_t seq = env.submit(d);
    run_and_check(env);
    expect_status(env, seq, mk::kStatusOk);
  }
}

// control reads stay within the 32-byte beats that hold the entries a job uses

void test_spec_array_ends(Env& env) {
  start(env, false, 3, 8);
  const Table table = env.create_table(885, 3000, 16, mk::kFp32);
  const Table rows = env.create_table(886, 3000, 16, mk::kFp16);
  constexpr uint64_t kGuard = 4096;

  // moves an array to a fresh place a few bytes into a beat, with reads of the beats around it
  // forbidden. An index or weight array is read from the position of the first offset.
  auto relocate = [&](uint64_t base, uint64_t size, uint64_t first, uint32_t shift) {
    const std::vector<uint8_t> bytes = read_bytes(env, base, size);
    const uint64_t region = env.allocate(size + 2 * kGuard + 64, 64);
    const uint64_t moved = region + kGuard + shift;
    env.h.memory.write(moved, bytes.data(), bytes.size());
    env.forbid_reads(region, ((moved + first) & ~31ull) - region);
    const uint64_t end = (moved + size + 31) & ~31ull;
    env.forbid_reads(end, region + size + 2 * kGuard + 64 - end);
    return moved;
  };

  for (int round = 0; round < 8; round++) {
    JobSpec spec = spec_for(round < 6 ? table : rows, env.random_bags(30, 0, 20, 3000), mk::kWeightedSum);
    spec.index64 = round & 1;
    spec.scatter = round >= 6;
    spec.first_position = round == 2 || round == 7 ? 9 : 0;
    mk::JobDescriptor d = env.build_job(spec);
    const uint32_t width = spec.index64 ? 8 : 4;
    const uint64_t count = index_count(spec);
    const uint32_t shift = static_cast<uint32_t>(env.h.rng.range(0, 32 / width - 1)) * width;
    d.offset_base = relocate(d.offset_base, (d.bags + 1ull) * width, 0, shift);
    d.index_base = relocate(d.index_base, count * width, spec.first_position * width, shift);
    d.weight_base = relocate(d.weight_base, count * 4, spec.first_position * 4, (shift + 4 * round) % 32);
    const uint32_t seq = env.submit(d);
    run_and_check(env);
    expect_status(env, seq, mk::kStatusOk);
  }
}

// an entry dropped from a full log does not set LOG, an entry added does

void test_spec_log_irq_drops(Env& env) {
  env.h.set_knobs(knobs_for("zero"));
  start(env);
  const Table table = env.create_table(887, 16, 8, mk::kFp32);
  auto flagged_job = [&](uint32_t count) {
    Bags bags(count);
    for (uint32_t i = 0; i < count; i++) bags[i].push_back(table.rows() + i);
    const uint32_t seq = submit(env, spec_for(table, bags));
    env.wait_all();
    return seq;
  };
  auto log_irq = [&] { return (env.read(reg::kIrqStatus) & reg::kIrqLog) != 0; };

  flagged_job(40);
  expect_read(env, reg::kLogStatus, 32 | 1u << 8 | 8u << 16, "LOG_STATUS after 40 entries");
  if (!log_irq()) fail("LOG not set after entries were added");
  env.write(reg::kIrqStatus, reg::kIrqLog);

  flagged_job(5);
  expect_read(env, reg::kLogStatus, 32 | 1u << 8 | 13u << 16, "LOG_STATUS after 5 more entries to a full log");
  if (log_irq()) fail("LOG set by entries dropped from a full log");

  env.write(reg::kLogPop, 1);
  flagged_job(1);
  expect_read(env, reg::kLogStatus, 32 | 1u << 8 | 13u << 16, "LOG_STATUS after one pop and one entry");
  if (!log_irq()) fail("LOG not set by an entry added once the log had room");

  env.drain_log();
  env.write(reg::kIrqStatus, reg::kIrqAll);
  env.check_all(false);
}

// A record issued before the queue halts and answered without error counts in CQ_TAIL. A record
// answered after one whose write failed does not.

void test_spec_halt_record_count(Env& env) {
  env.h.set_knobs(knobs_for("zero"));
  start(env);
  const Table table = env.create_table(888, 100, 16, mk::kFp32);
  const uint32_t latency = 3000;
  env.h.control_write.knobs.latency_min = latency;
  env.h.control_write.knobs.latency_max = latency;
  auto recover = [&] {
    env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 200000, "BUSY to fall");
    env.h.errors.clear();
    env.drain_log();
    env.write(reg::kIrqStatus, reg::kIrqAll);
    env.disable_ring();
    env.enable_ring();
    env.halted = false;
  };

  // a descriptor read fails while the record ahead of it waits for its response
  env.submit(env.build_job(spec_for(table, env.random_bags(4, 1, 4, table.rows()))));
  env.h.run_until([&] { return env.record_count() == 1; }, 100000, "the first record's write");
  env.h.errors.push_back(error_at(env.sq_base() + 64, 2, false, 64));
  env.halted = true;
  env.submit(env.build_job(spec_for(table, env.random_bags(4, 1, 4, table.rows()))));
  env.h.run_until([&] { return (env.read(reg::kStatus) & reg::kStatusHalted) != 0; }, 100000, "HALTED");
  if (env.h.control_write.outstanding() == 0) fail("the first record was answered before the queue halted");
  env.h.run_until([&] { return env.h.control_write.outstanding() == 0; }, 2 * latency, "the record's response");
  env.h.run(20);
  expect_read(env, reg::kCqTail, 1, "CQ_TAIL with a record answered after a descriptor read error");
  recover();

  // the first of two records in flight fails, and the second, answered after it, is not counted
  env.h.errors.push_back(error_at(env.cq_base(), 2, true, 32));
  env.halted = true;
  env.auto_consume = false;
  for (int job = 0; job < 2; job++) env.post(env.build_job(spec_for(table, env.random_bags(2, 1, 2, table.rows()))));
  env.ring();
  env.h.run_until([&] { return env.record_count() + env.failed_record_writes >= 2; }, 100000,
                  "both record writes");
  env.h.run_until([&] { return env.h.control_write.outstanding() == 0; }, 4 * latency, "both responses");
  env.h.run(20);
  expect_read(env, reg::kCqTail, 0, "CQ_TAIL with a record answered after a failed record");
  if (!(env.read(reg::kStatus) & reg::kStatusHalted)) fail("a failed record write did not halt the queue");
  recover();

  env.h.control_write.knobs.latency_min = 0;
  env.h.control_write.knobs.latency_max = 0;
  env.auto_consume = true;
  submit(env, spec_for(table, env.random_bags(4, 1, 4, table.rows())));
  run_and_check(env);
}

const TestRegistration registrations[] = {
    {"spec_register_access", test_spec_register_access},
    {"spec_register_fields", test_spec_register_fields},
    {"spec_table_reset", test_spec_table_reset},
    {"spec_ring_rules", test_spec_ring_rules},
    {"spec_held_aborts", test_spec_held_aborts},
    {"spec_descriptor_reserved", test_spec_descriptor_reserved},
    {"spec_weights_unread", test_spec_weights_unread},
    {"spec_array_wrap", test_spec_array_wrap},
    {"spec_control_streams", test_spec_control_streams},
    {"spec_output_bursts", test_spec_output_bursts},
    {"spec_log_saturation", test_spec_log_saturation},
    {"spec_way_enable_busy", test_spec_way_enable_busy},
    {"spec_nothing_read", test_spec_nothing_read},
    {"spec_qchannel_completion", test_spec_qchannel_completion},
    {"spec_row_bursts", test_spec_row_bursts},
    {"spec_scatter_counters", test_spec_scatter_counters},
    {"spec_scatter_no_start", test_spec_scatter_no_start},
    {"spec_log_addresses", test_spec_log_addresses},
    {"spec_irq_per_job", test_spec_irq_per_job},
    {"spec_abort_waiting_room", test_spec_abort_waiting_room},
    {"spec_halt_quiescence", test_spec_halt_quiescence},
    {"spec_output_wrap", test_spec_output_wrap},
    {"spec_array_ends", test_spec_array_ends},
    {"spec_log_irq_drops", test_spec_log_irq_drops},
    {"spec_halt_record_count", test_spec_halt_record_count},
};

}  // namespace

}  // namespace tb
