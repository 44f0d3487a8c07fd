#include <algorithm>
#include <cstdio>
#include <vector>

#include "idl_regs.h"
#include "regs.h"
#include "tag_model.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kDrainLines = 0x700000000ull / kLineBytes;  // lines of the moved bucket
constexpr uint64_t kSequenceLimit = 200000;                    // cycles for one move
constexpr uint32_t kLongPeriod = 0xFFFFFFFFu;
constexpr int kBucket = 16;  // home slice 0
constexpr int kStateDraining = 1;

void start(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, kLongPeriod);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
}

void move_and_wait(Sim& sim, int target, const char* what) {
  sim.move_bucket(kBucket, target);
  const uint32_t irq = sim.wait_irq(IDL_IRQ_RECONFIG_DONE, kSequenceLimit, what);
  if (irq & (IDL_IRQ_CMD_REFUSED | IDL_IRQ_MOVE_REJECTED)) fail("%s: refused or rejected (IRQ_STATUS %#x)", what, irq);
  const BucketEntry entry = sim.read_bucket(kBucket);
  if (entry.slice != target) fail("%s: bucket in slice %d, expected %d", what, entry.slice, target);
}

uint32_t event_count(Sim& sim, int slice, int event) { return sim.apb_read(reg_event(slice, event)); }

}  // namespace

// The invalidating walk of a handoff. Lines of the bucket are cached in slice 0, the bucket moves to slice
// 1, its lines are written there and it moves back. Had the move held the bucket after the cleaning walk
// alone, slice 0 would still hold the old lines valid and clean, and the reads after the return would hit
// them.
IDL_TEST(drain_invalidating_walk, 603, any) {
  start(sim);
  const std::vector<uint64_t> lines = bucket_lines(kBucket, 12, kDrainLines);
  for (size_t i = 0; i < lines.size(); i++) {
    sim.submit(sim.write(static_cast<int>(i % kPorts), 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  }
  quiesce(sim);
  for (size_t i = 0; i < lines.size(); i++) finish_txn(sim, sim.read(static_cast<int>(i % kPorts), 2, lines[i] * kLineBytes, 1, 5));

  move_and_wait(sim, 1, "move of the bucket to slice 1");
  for (size_t i = 0; i < lines.size(); i++) {
    sim.submit(sim.write(static_cast<int>((i + 3) % kPorts), 3, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 60));
  }
  quiesce(sim);

  move_and_wait(sim, 0, "return of the bucket to slice 0");
  const uint32_t misses0 = event_count(sim, 0, IDL_EVENT_MISS);
  const uint32_t hits0 = event_count(sim, 0, IDL_EVENT_DIRECT_HIT) + event_count(sim, 0, IDL_EVENT_INDIRECT_HIT);
  for (size_t i = 0; i < lines.size(); i++) finish_txn(sim, sim.read(static_cast<int>(i % kPorts), 4, lines[i] * kLineBytes, 1, 5));
  quiesce(sim);
  const uint32_t misses = event_count(sim, 0, IDL_EVENT_MISS) - misses0;
  const uint32_t hits = event_count(sim, 0, IDL_EVENT_DIRECT_HIT) + event_count(sim, 0, IDL_EVENT_INDIRECT_HIT) - hits0;
  printf("reads after the return: %u misses, %u hits in slice 0\n", misses, hits);
  if (misses != lines.size() || hits != 0) {
    fail("slice 0 kept lines of the bucket through its move: %u of %zu reads missed", misses, lines.size());
  }
  sim.check_final_image(5);
}

// Writes to a draining bucket keep their lines. During a move, once the bucket is DRAINING, a full-line
// write and a partial write hit lines of the bucket in slice 0, and a read of each line follows. Both reads
// hit and return the writes, and memory holds them after the move.
IDL_TEST(drain_write_update_hits, 604, any) {
  start(sim);
  const std::vector<uint64_t> lines = bucket_lines(kBucket, 4, kDrainLines + 0x1000);
  // lines 0 and 1 dirty, lines 2 and 3 clean
  for (size_t i = 0; i < 2; i++) sim.submit(sim.write(1, 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  for (size_t i = 2; i < 4; i++) sim.submit(sim.read(2, 1, lines[i] * kLineBytes, 1, 5));
  quiesce(sim);

  // the slowest steal rate keeps the cleaning walk going for over a thousand cycles
  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  sim.move_bucket(kBucket, 1);
  sim.wait_until([&] { return sim.read_bucket(kBucket).state == kStateDraining; }, 2000, "bucket DRAINING");
  const uint32_t misses0 = event_count(sim, 0, IDL_EVENT_MISS);
  const uint32_t hits0 = event_count(sim, 0, IDL_EVENT_DIRECT_HIT);
  // a full-line write to a dirty line and a partial write to a clean one
  finish_txn(sim, sim.write(3, 5, lines[0] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  finish_txn(sim, sim.write(3, 5, lines[2] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 40));
  const uint64_t start_time = sim.now;
  finish_txn(sim, sim.read(4, 6, lines[0] * kLineBytes, 1, 5));
  finish_txn(sim, sim.read(4, 6, lines[2] * kLineBytes, 1, 5));
  const BucketEntry during = sim.read_bucket(kBucket);
  const uint32_t misses = event_count(sim, 0, IDL_EVENT_MISS) - misses0;
  const uint32_t hits = event_count(sim, 0, IDL_EVENT_DIRECT_HIT) - hits0;
  printf("during the drain: %u hits and %u misses in slice 0, bucket state %d in slice %d\n", hits, misses,
         during.state, during.slice);
  if (during.slice != 0 || during.state != kStateDraining) {
    fail("harness: the move got past its drain before the reads (state %d, slice %d)", during.state, during.slice);
  }
  if (hits != 4 || misses != 0) fail("writes and reads of the draining bucket: %u hits and %u misses, expected 4 and 0", hits, misses);

  if (!(sim.wait_irq(IDL_IRQ_RECONFIG_DONE, kSequenceLimit, "move of the bucket") & IDL_IRQ_RECONFIG_DONE)) {
    fail("move did not finish");
  }
  quiesce(sim);
  const size_t checked = sim.check_memory_latest(lines, start_time, "memory after the move");
  if (checked != lines.size()) fail("harness: %zu of %zu lines checked", checked, lines.size());
  sim.check_final_image(6);
}

// Draining writes and atomics that hit keep their lines, in normal ways and in reserve entries. Sixteen
// lines of the moved bucket share one set of slice 0, so four of them sit in its reserve row. During the
// move, once the bucket is DRAINING, partial writes and AtomicLoad ADDs hit dirty and clean lines of both
// storages, and a read of each line follows. No access misses, the reads and atomics return the latest
// data, and memory holds it after the move.
IDL_TEST(drain_merge_through_hits, 605, any) {
  start(sim);
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  // a set near the end, which the cleaning walk reaches late
  const uint64_t set = sets - 3;
  std::vector<uint64_t> lines;
  for (uint64_t line = (kDrainLines + 0x3000) / sets * sets + set; lines.size() < 16; line += sets) {
    if (bucket_of(line) == kBucket) lines.push_back(line);
  }
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  for (size_t i = 0; i < lines.size(); i++) {
    const bool dirty = i % 4 != 3;
    finish_txn(sim, dirty ? sim.write(1, 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100)
                          : sim.read(2, 1, lines[i] * kLineBytes, 1, 5));
    quiesce(sim);
    tags.access(lines[i], dirty, 0);
  }
  std::vector<uint64_t> normal, reserve;
  for (uint64_t line : lines) (tags.in_reserve(line) ? reserve : normal).push_back(line);
  printf("%zu lines in normal ways, %zu in the reserve row\n", normal.size(), reserve.size());
  if (reserve.size() < 2 || normal.size() < 4) fail("harness: the set did not spread its lines over both storages");

  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  sim.move_bucket(kBucket, 1);
  sim.wait_until([&] { return sim.read_bucket(kBucket).state == kStateDraining; }, 2000, "bucket DRAINING");
  auto hits = [&] {
    return event_count(sim, 0, IDL_EVENT_DIRECT_HIT) + event_count(sim, 0, IDL_EVENT_INDIRECT_HIT);
  };
  const uint32_t misses0 = event_count(sim, 0, IDL_EVENT_MISS);
  const uint32_t hits0 = hits();
  const uint32_t indirect0 = event_count(sim, 0, IDL_EVENT_INDIRECT_HIT);
  // partial writes, then atomics, on the first lines of each storage, each read back at once
  std::vector<uint64_t> touched = {normal[0], normal[1], normal[2], reserve[0], reserve[1]};
  int accesses = 0;
  for (size_t i = 0; i < touched.size(); i++) {
    const uint64_t addr = touched[i] * kLineBytes;
    finish_txn(sim, sim.write(3, 5, addr, 1, 5, kIncr, 0, sim.rng, 40));
    finish_txn(sim, sim.read(4, 6, addr, 1, 5));
    finish_txn(sim, atomic_add8(sim, sim.rng, 5, 7, addr + 8 * (i + 1), true));
    finish_txn(sim, sim.read(4, 6, addr, 1, 5));
    accesses += 4;
  }
  const uint64_t start_time = sim.now;
  const BucketEntry during = sim.read_bucket(kBucket);
  const uint32_t misses = event_count(sim, 0, IDL_EVENT_MISS) - misses0;
  const uint32_t hit_count = hits() - hits0;
  const uint32_t indirect = event_count(sim, 0, IDL_EVENT_INDIRECT_HIT) - indirect0;
  printf("during the drain: %u hits (%u indirect) and %u misses in slice 0 for %d accesses, bucket state %d\n",
         hit_count, indirect, misses, accesses, during.state);
  if (misses != 0 || hit_count != static_cast<uint32_t>(accesses)) {
    fail("draining writes and atomics dropped their lines: %u hits and %u misses, expected %d and 0", hit_count,
         misses, accesses);
  }
  if (during.slice != 0 || during.state != kStateDraining) {
    fail("harness: the move got past its drain before the accesses (state %d, slice %d)", during.state, during.slice);
  }
  if (indirect == 0) fail("harness: no access found its line in the reserve row");

  if (!(sim.wait_irq(IDL_IRQ_RECONFIG_DONE, kSequenceLimit, "move of the bucket") & IDL_IRQ_RECONFIG_DONE)) {
    fail("move did not finish");
  }
  quiesce(sim);
  const size_t checked = sim.check_memory_latest(lines, start_time, "memory after the move");
  if (checked != lines.size()) fail("harness: %zu of %zu lines checked", checked, lines.size());
  sim.check_final_image(7);
}

// A miss entry of a draining bucket serves a hot line from its fill buffer. Eight ports keep reads of one
// uncached line of the moved bucket outstanding for 1,500 cycles of the drain, with memory answering in 300
// cycles. The entry reopens for the requests that wait for it, so memory sees one read of the line in that
// time instead of one for each round trip, and every read completes within the bound.
IDL_TEST(dp4_hot_line_one_fetch, 606, any) {
  constexpr size_t kReadsPerPort = 4;
  constexpr uint64_t kHotCycles = 1500;
  start(sim);
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = 300;
    m.ready_percent = 100;
  }
  const uint64_t x = bucket_lines(kBucket, 1, kDrainLines + 0x4000).front();
  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  sim.move_bucket(kBucket, 1);
  sim.wait_until([&] { return sim.read_bucket(kBucket).state == kStateDraining; }, 2000, "bucket DRAINING");

  std::vector<std::vector<TxnP>> outstanding(kPorts);
  bool on = true;
  int reads = 0;
  sim.per_cycle = [&] {
    for (int p = 0; p < kPorts; p++) {
      auto& port = outstanding[p];
      port.erase(std::remove_if(port.begin(), port.end(), [](const TxnP& t) { return t->done; }), port.end());
      if (on && port.size() < kReadsPerPort && (sim.now + p) % 3 == 0) {
        TxnP r = sim.read(p, p, x * kLineBytes, 1, 5);
        sim.submit(r);
        port.push_back(r);
        reads++;
      }
    }
  };
  const uint64_t first = sim.now;
  sim.run(kHotCycles);
  on = false;
  const uint64_t last = sim.now;
  const BucketEntry during = sim.read_bucket(kBucket);
  sim.wait_until([&] {
    for (const auto& port : outstanding) if (!port.empty()) return false;
    return true;
  }, 20000, "the hot line's reads");
  sim.per_cycle = nullptr;
  int fetches = 0;
  for (const auto& m : sim.mems) {
    for (const auto& [line, cycle] : m.read_log) fetches += (line == x && cycle >= first && cycle <= last) ? 1 : 0;
  }
  printf("%d reads of the hot line, %d fetched from memory in %llu cycles, bucket state %d at the end\n", reads,
         fetches, (unsigned long long)kHotCycles, during.state);
  if (during.slice != 0 || during.state != kStateDraining) {
    fail("harness: the drain ended within the hot traffic (state %d, slice %d)", during.state, during.slice);
  }
  if (reads < 100) fail("harness: only %d reads issued", reads);
  if (fetches != 1) fail("the hot line of the draining bucket was fetched %d times, expected once", fetches);

  if (!(sim.wait_irq(IDL_IRQ_RECONFIG_DONE, kSequenceLimit, "move of the bucket") & IDL_IRQ_RECONFIG_DONE)) {
    fail("move did not finish");
  }
  quiesce(sim);
  for (auto& m : sim.mems) {
    m.min_latency = 150;
    m.max_latency = 300;
  }
  sim.check_final_image(8);
}

}  // namespace idl
