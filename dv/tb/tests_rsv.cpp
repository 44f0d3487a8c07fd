#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <vector>

#include "regs.h"
#include "tag_model.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kConflictLines = 0x500000000ull / kLineBytes;

// the counters that the tag model keeps
constexpr int kClassEvents[] = {kEvAccess, kEvDirectHit, kEvIndirectHit, kEvMiss,
                                kEvEvict,  kEvWriteback, kEvSwap,        kEvMove};
const char* const kEventNames[] = {"ACCESS",  "DIRECT_HIT", "INDIRECT_HIT", "MISS",  "EVICT",
                                   "WRITEBACK", "ECC_CORR", "ECC_UNCORR",   "SWAP", "MOVE"};

// the k-th line at or after from that the reset bucket table puts in the given slice and set
uint64_t conflict_line(const Sim& sim, int slice, int set, int k) {
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  uint64_t line = (kConflictLines / sets) * sets + static_cast<uint64_t>(set);
  if (line < kConflictLines) line += sets;
  for (;; line += sets) {
    if (static_cast<int>(bucket_of(line) % sim.opt.num_slices) == slice && k-- == 0) return line;
  }
}

uint32_t misses_of(Sim& sim, const std::vector<int>& slices) {
  uint32_t total = 0;
  for (int s : slices) total += sim.apb_read(reg_event(s, kEvMiss));
  return total;
}

// One pass of the trace from a cold cache, with reserve storage on or off in every slice.
uint32_t conflict_pass(Sim& sim, bool reserve, const std::vector<uint64_t>& trace,
                       const std::vector<int>& slices) {
  sim.reset(8);
  sim.wait_tags_ready();
  bool refused = false;
  sim.apb_write(kRegRsvEnable, reserve ? 0xffffu : 0u, 0xf, &refused);
  if (refused) fail("RSV_ENABLE write answered PSLVERR");
  const uint32_t before = misses_of(sim, slices);
  size_t next = 0;
  sim.per_cycle = [&] {
    for (int p = 0; p < kPorts && next < trace.size(); p++) {
      if (sim.masters[p].outstanding() < 16) {
        sim.submit(sim.read(p, static_cast<int>(next % 16), trace[next] * kLineBytes, 1, 5));
        next++;
      }
    }
  };
  sim.wait_until([&] { return next == trace.size(); }, 2000000, "conflict trace issue");
  sim.per_cycle = nullptr;
  sim.drain();
  return misses_of(sim, slices) - before;
}

bool memory_idle(const Sim& sim) {
  for (const auto& m : sim.mems) {
    if (!m.idle()) return false;
  }
  return true;
}

}  // namespace

TxnP atomic_add8(Sim& sim, Rng& r, int port, int id, uint64_t addr, bool load) {
  TxnP x = sim.write(port, id, addr, 0, 3, kIncr, 0, r, 0);
  x->atop = load ? 0x20 : 0x10;
  x->atomic_returns = load;
  const int lane = static_cast<int>(addr % kBusBytes);
  uint64_t original = 0, operand = 0;
  for (int i = 0; i < 8; i++) {
    uint8_t byte;
    if (!sim.model.settled_value(addr + i, &byte)) fail("atomic: ambiguous model value");
    x->wstrb[0] |= 1u << (lane + i);
    if (load) x->atomic_expect.push_back(byte);
    original |= static_cast<uint64_t>(byte) << (8 * i);
    operand |= static_cast<uint64_t>(x->wdata[0][lane + i]) << (8 * i);
  }
  const uint64_t sum = original + operand;
  for (int i = 0; i < 8; i++) x->atomic_written.push_back({addr + i, static_cast<uint8_t>(sum >> (8 * i))});
  x->atomic_model = true;
  return x;
}

// Serialized single-port traffic on one fellow group in each of two slices. The trace first fills one set
// and then pushes 20 more of its lines through the set, so the reserve row fills in entry order and four
// victims overflow it. Indirect hits then move lines back and forth, the other three sets push their
// victims into the full row, and random accesses over more lines than the group holds keep it overflowing.
// Every access's class, the lines written to memory and the slice counters are checked against the tag
// model.
IDL_TEST(hitclass_reserve_lru, 103, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  Rng r(sim.opt.seed);
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  const int groups = sim.opt.sets / kGroupSets;
  const int group = 5;
  const std::vector<int> slices = {scaled_slice(sim, 2), scaled_slice(sim, 9)};
  auto line_of = [&](int slice, int member, int k) { return conflict_line(sim, slice, member * groups + group, k); };
  std::array<std::array<uint32_t, kEvents>, 16> base{};
  for (int s : slices) {
    for (int e = 0; e < kEvents; e++) base[s][e] = sim.apb_read(reg_event(s, e));
  }
  std::map<uint64_t, int> predicted, predicted_before, written;
  std::vector<size_t> logged(kMemPorts, 0);
  auto collect_written = [&] {
    for (int p = 0; p < kMemPorts; p++) {
      const std::vector<uint64_t>& log = sim.mems[p].write_log;
      for (; logged[p] < log.size(); logged[p]++) written[log[logged[p]]]++;
    }
  };
  // a write-back may still be on its way after the next access, but never before its own access
  auto check_written = [&](const char* when, bool settled) {
    collect_written();
    for (const auto& [line, count] : written) {
      auto it = predicted.find(line);
      if (it == predicted.end() || count > it->second) {
        fail("%s: line %#llx written to memory %d times, the model wrote it back %d times", when,
             (unsigned long long)line, count, it == predicted.end() ? 0 : it->second);
      }
    }
    for (const auto& [line, count] : settled ? predicted : predicted_before) {
      auto it = written.find(line);
      const int seen = it == written.end() ? 0 : it->second;
      if (seen < count) {
        fail("%s: line %#llx written to memory %d times, the model wrote it back %d times", when,
             (unsigned long long)line, seen, count);
      }
    }
  };

  static const char* names[] = {"direct hit", "indirect hit", "miss"};
  int accesses = 0;
  int classes[3] = {};
  auto access = [&](uint64_t line, bool write) {
    const int slice = tags.slice_of(line);
    uint32_t before[3];
    for (int c = 0; c < 3; c++) before[c] = sim.apb_read(reg_event(slice, kEvDirectHit + c));
    TxnP x = write ? sim.write(0, 1, line * kLineBytes + 8 * r.range(0, 7), 0, 3, kIncr, 0, r, 100)
                   : sim.read(0, 2, line * kLineBytes, 1, 5);
    sim.submit(x);
    sim.wait_until([&] { return x->done; }, 40000, "access");
    // a write's B can come back before its fetch has reached memory
    sim.run(50);
    sim.wait_until([&] { return memory_idle(sim); }, 5000, "memory idle");
    sim.run(80);
    const HitClass want = tags.access(line, write, 0);
    predicted_before = predicted;
    for (uint64_t l : tags.take_writebacks()) predicted[l]++;
    int got = -1;
    for (int c = 0; c < 3; c++) {
      const uint32_t v = sim.apb_read(reg_event(slice, kEvDirectHit + c));
      if (v != before[c]) {
        if (got >= 0 || v != before[c] + 1) fail("access %d: several class counters moved", accesses);
        got = c;
      }
    }
    if (got != static_cast<int>(want)) {
      fail("access %d (%s line %#llx slice %d set %d, %u reserve evictions so far): expected %s, counters show %s",
           accesses, write ? "write" : "read", (unsigned long long)line, slice, static_cast<int>(line % sim.opt.sets),
           tags.reserve_evictions(), names[want], got < 0 ? "no class" : names[got]);
    }
    char when[64];
    snprintf(when, sizeof when, "after access %d", accesses);
    check_written(when, false);
    classes[want]++;
    accesses++;
  };

  for (int slice : slices) {
    // fill one set, then 16 victims fill the row in entry order and four more overflow it
    for (int k = 0; k < kWays; k++) access(line_of(slice, 0, k), false);
    for (int k = kWays; k < kWays + kRsvEntries; k++) access(line_of(slice, 0, k), k % 2 == 0);
    const uint32_t evicted = tags.reserve_evictions();
    for (int k = kWays + kRsvEntries; k < kWays + kRsvEntries + 4; k++) access(line_of(slice, 0, k), true);
    if (tags.reserve_evictions() != evicted + 4) fail("harness: the full row of slice %d did not overflow", slice);

    // indirect hits on what the row still holds, as writes, so dirty victims take the entries
    int swapped = 0;
    for (int k = 0; k < kWays + kRsvEntries + 4 && swapped < 6; k++) {
      const uint64_t line = line_of(slice, 0, k);
      if (!tags.in_reserve(line)) continue;
      access(line, true);
      swapped++;
    }

    // the other members push their victims into the full row
    for (int member = 1; member < kGroupSets; member++) {
      for (int k = 0; k < kWays + 2; k++) access(line_of(slice, member, k), (k + member + slice) % 3 == 0);
    }

    // every line of the first set again: direct and indirect hits, and misses for the lines the row lost
    for (int k = 0; k < kWays + kRsvEntries + 4; k++) access(line_of(slice, 0, k), (k + slice) % 4 == 1);
    printf("slice %d: %d accesses, %u reserve evictions at cycle %llu\n", slice, accesses, tags.reserve_evictions(),
           (unsigned long long)sim.now);
  }

  // random accesses over 76 lines of each group, which holds 64
  std::vector<uint64_t> pool;
  for (int slice : slices) {
    for (int member = 0; member < kGroupSets; member++) {
      const int lines = member == 0 ? 32 : kWays + 2;
      for (int k = 0; k < lines; k++) pool.push_back(line_of(slice, member, k));
    }
  }
  for (int i = 0; i < 60; i++) access(pool[r.range(0, static_cast<int>(pool.size()) - 1)], r.percent(40));

  sim.run(2000);
  check_written("at the end", true);
  for (int s : slices) {
    for (int e : kClassEvents) {
      const uint32_t got = sim.apb_read(reg_event(s, e)) - base[s][e];
      if (got != tags.count(s, e)) fail("slice %d %s counted %u, model %u", s, kEventNames[e], got, tags.count(s, e));
    }
  }
  printf("%d accesses: %d direct hits, %d indirect hits, %d misses, %u reserve evictions, %zu lines written back\n",
         accesses, classes[kDirectHit], classes[kIndirectHit], classes[kMiss], tags.reserve_evictions(),
         predicted.size());
  if (tags.reserve_evictions() < 16) fail("harness: only %u reserve row overflows", tags.reserve_evictions());
  if (predicted.empty()) fail("harness: no dirty line left a reserve row");
  sim.check_image_by_readback(0);
}

// Serialized single-port traffic on one fellow group of one slice, in which every access to a line that the
// tag model places in reserve storage is an atomic. Each atomic must be an indirect hit that returns the
// line's value before it, and every class and counter must match the tag model.
IDL_TEST(atomic_reserve, 104, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  Rng r(sim.opt.seed);
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  const int groups = sim.opt.sets / kGroupSets;
  const int slice = scaled_slice(sim, 5);
  std::vector<uint64_t> pool;
  for (int member = 0; member < kGroupSets; member++) {
    for (int k = 0; k < 18; k++) pool.push_back(conflict_line(sim, slice, member * groups + 3, k));
  }
  std::array<uint32_t, kEvents> base{};
  for (int e = 0; e < kEvents; e++) base[e] = sim.apb_read(reg_event(slice, e));
  static const char* names[] = {"direct hit", "indirect hit", "miss"};
  int reserve_atomics = 0;
  int other_atomics = 0;
  for (int i = 0; i < 160; i++) {
    const uint64_t line = pool[r.range(0, static_cast<int>(pool.size()) - 1)];
    const bool reserve = tags.in_reserve(line);
    const int pick = r.range(0, 9);
    const bool atomic = reserve || pick == 0;
    const bool write = !atomic && pick < 4;
    uint32_t before[3];
    for (int c = 0; c < 3; c++) before[c] = sim.apb_read(reg_event(slice, kEvDirectHit + c));
    const uint64_t addr = line * kLineBytes + 8 * r.range(0, 7);
    TxnP x = atomic  ? atomic_add8(sim, r, 0, 3, addr, r.percent(70))
             : write ? sim.write(0, 1, addr, 0, 3, kIncr, 0, r, 100)
                     : sim.read(0, 2, line * kLineBytes, 1, 5);
    sim.submit(x);
    sim.wait_until([&] { return x->done; }, 40000, "access");
    sim.run(50);
    sim.wait_until([&] { return memory_idle(sim); }, 5000, "memory idle");
    sim.run(80);
    const HitClass want = tags.access(line, write || atomic, 0);
    if (reserve && want != kIndirectHit) fail("harness: the tag model moved line %#llx", (unsigned long long)line);
    int got = -1;
    for (int c = 0; c < 3; c++) {
      const uint32_t v = sim.apb_read(reg_event(slice, kEvDirectHit + c));
      if (v != before[c]) {
        if (got >= 0 || v != before[c] + 1) fail("access %d: several class counters moved", i);
        got = c;
      }
    }
    if (got != static_cast<int>(want)) {
      fail("access %d (%s line %#llx): expected %s, counters show %s", i,
           atomic ? "atomic" : (write ? "write" : "read"), (unsigned long long)line, names[want],
           got < 0 ? "no class" : names[got]);
    }
    reserve_atomics += reserve ? 1 : 0;
    other_atomics += (atomic && !reserve) ? 1 : 0;
  }
  for (int e : kClassEvents) {
    const uint32_t got = sim.apb_read(reg_event(slice, e)) - base[e];
    if (got != tags.count(slice, e)) fail("%s counted %u, model %u", kEventNames[e], got, tags.count(slice, e));
  }
  printf("atomics on reserve lines %d, on other lines %d\n", reserve_atomics, other_atomics);
  if (reserve_atomics < 10) fail("harness: only %d atomics met a line in reserve storage", reserve_atomics);
  sim.check_image_by_readback(0);
}

// Serialized single-port traffic on one fellow group of one slice while the slice's RSV_ENABLE bit is
// cleared, a reserve disable walk empties its reserve rows, and the bit is set again. Every access's class
// and the counters must match the tag model, which keeps lines in reserve storage while the bit is clear.
IDL_TEST(rsv_enable_classes, 105, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  Rng r(sim.opt.seed);
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  const int groups = sim.opt.sets / kGroupSets;
  const int slice = scaled_slice(sim, 7);
  std::vector<uint64_t> pool;
  for (int member = 0; member < kGroupSets; member++) {
    for (int k = 0; k < 18; k++) pool.push_back(conflict_line(sim, slice, member * groups + 2, k));
  }
  std::array<uint32_t, kEvents> base{};
  for (int e = 0; e < kEvents; e++) base[e] = sim.apb_read(reg_event(slice, e));
  static const char* names[] = {"direct hit", "indirect hit", "miss"};
  int indirect_while_off = 0;
  auto accesses = [&](int count, bool reserve_on) {
    for (int i = 0; i < count; i++) {
      const uint64_t line = pool[r.range(0, static_cast<int>(pool.size()) - 1)];
      const bool write = r.percent(40);
      uint32_t before[3];
      for (int c = 0; c < 3; c++) before[c] = sim.apb_read(reg_event(slice, kEvDirectHit + c));
      TxnP x = write ? sim.write(0, 1, line * kLineBytes + 8 * r.range(0, 7), 0, 3, kIncr, 0, r, 100)
                     : sim.read(0, 2, line * kLineBytes, 1, 5);
      sim.submit(x);
      sim.wait_until([&] { return x->done; }, 40000, "access");
      sim.run(50);
      sim.wait_until([&] { return memory_idle(sim); }, 5000, "memory idle");
      sim.run(80);
      const HitClass want = tags.access(line, write, 0);
      indirect_while_off += (!reserve_on && want == kIndirectHit) ? 1 : 0;
      int got = -1;
      for (int c = 0; c < 3; c++) {
        const uint32_t v = sim.apb_read(reg_event(slice, kEvDirectHit + c));
        if (v != before[c]) {
          if (got >= 0 || v != before[c] + 1) fail("access %d: several class counters moved", i);
          got = c;
        }
      }
      if (got != static_cast<int>(want)) {
        fail("access %d with reserve storage %s (%s line %#llx): expected %s, counters show %s", i,
             reserve_on ? "on" : "off", write ? "write" : "read", (unsigned long long)line, names[want],
             got < 0 ? "no class" : names[got]);
      }
    }
  };
  auto check_counts = [&](const char* when) {
    for (int e : kClassEvents) {
      const uint32_t got = sim.apb_read(reg_event(slice, e)) - base[e];
      if (got != tags.count(slice, e)) {
        fail("%s: %s counted %u, model %u", when, kEventNames[e], got, tags.count(slice, e));
      }
    }
  };

  accesses(60, true);
  check_counts("reserve storage on");
  const uint32_t present = static_cast<uint32_t>((1ull << sim.opt.num_slices) - 1);
  sim.apb_write(kRegRsvEnable, 0xffffu & ~(1u << slice));
  if (sim.apb_read(kRegRsvEnable) != (present & ~(1u << slice))) fail("RSV_ENABLE does not read back");
  tags.set_reserve_enabled(slice, false);
  accesses(60, false);
  check_counts("reserve storage off");

  WalkSpec walk;
  walk.op = IDL_WALK_OP_RSV_DISABLE;
  walk.slice = slice;
  sim.start_walk(walk);
  sim.wait_walk_done(slice, 400000);
  sim.run(200);
  tags.reserve_walk(slice);
  check_counts("reserve disable walk");
  for (uint64_t line : pool) {
    if (tags.in_reserve(line)) fail("harness: the model kept line %#llx in reserve storage", (unsigned long long)line);
  }
  accesses(30, false);

  sim.apb_write(kRegRsvEnable, 0xffffu);
  tags.set_reserve_enabled(slice, true);
  accesses(50, true);
  check_counts("reserve storage on again");
  printf("indirect hits while off %d\n", indirect_while_off);
  if (indirect_while_off == 0) fail("harness: no indirect hit while reserve storage was off");
  sim.check_image_by_readback(0);
}

// Target 4: in each of four slices, one set of every other fellow group holds four times as many lines,
// and takes four times as many accesses, as each other set, so one eighth of the sets carry four times
// the conflict pressure. The same trace runs with reserve storage off and on.
IDL_TEST(conflict_relief, 181, true) {
  Rng r(sim.opt.seed);
  const int groups = sim.opt.sets / kGroupSets;
  const int used_groups = 8;
  const int cold_lines = 4;
  const int hot_lines = 4 * cold_lines;
  const std::vector<int> slices = {1, 6, 11, 14};
  std::vector<uint64_t> pool;
  int hot_sets = 0;
  int sets = 0;
  for (int slice : slices) {
    for (int g = 0; g < used_groups; g++) {
      for (int member = 0; member < kGroupSets; member++) {
        const int set = member * groups + g * 3;
        const bool hot = (g % 2 == 0) && (member == (g / 2) % kGroupSets);
        const int count = hot ? hot_lines : cold_lines;
        for (int k = 0; k < count; k++) pool.push_back(conflict_line(sim, slice, set, k));
        hot_sets += hot ? 1 : 0;
        sets++;
      }
    }
  }
  if (hot_sets * 8 != sets) fail("harness: %d hot sets of %d", hot_sets, sets);
  std::vector<uint64_t> trace;
  for (int i = 0; i < 12000; i++) trace.push_back(pool[r.range(0, static_cast<int>(pool.size()) - 1)]);

  const uint32_t off = conflict_pass(sim, false, trace, slices);
  const uint32_t on = conflict_pass(sim, true, trace, slices);
  const double reduction = off == 0 ? 0.0 : 100.0 * (static_cast<double>(off) - on) / off;
  printf("conflict relief: %u misses with reserve storage off, %u on, %.1f%% fewer (target >= 15%%)\n", off,
         on, reduction);
  sim.figure("conflict_relief", reduction >= 15.0, "misses fell %.1f%% with reserve storage, target 15%%", reduction);
  sim.check_image_by_readback(0);
}

}  // namespace idl
