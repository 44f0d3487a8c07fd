#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "ecc_hook.h"
#include "idl_regs.h"
#include "regs.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kWalkLines = 0x800000000ull / kLineBytes;   // lines written before a walk
constexpr uint64_t kCleanLines = 0x840000000ull / kLineBytes;  // lines only read before a walk
constexpr uint64_t kBusyLines = 0x880000000ull / kLineBytes;   // lines under traffic during a walk
// cycles one walk of the reduced build may take, and the wait for a command's refusal
constexpr uint64_t kWalkLimit = 100000;
constexpr uint64_t kRefuseLimit = 400;
// idle cycles after a WALK_CTRL write that puts the next read's setup phase in the third cycle after its access
constexpr uint64_t kBusyGap = 2;

void begin(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
  sim.apb_write(IDL_REG_WALK_STATUS, 0xffffffff);
}

void expect(uint64_t got, uint64_t want, const std::string& what) {
  if (got != want) fail("%s is %#llx, expected %#llx", what.c_str(), (unsigned long long)got, (unsigned long long)want);
}

uint32_t event(Sim& sim, int slice, int e) { return sim.apb_read(reg_event(slice, e)); }

// lines of one slice, one per set and then a second round, so that nothing is evicted
std::vector<uint64_t> spread_in_slice(const Sim& sim, int slice, int count, uint64_t from) {
  std::vector<uint64_t> lines;
  for (int k = 0; k < count; k++) lines.push_back(slice_set_line(sim, slice, k % sim.opt.sets, k / sim.opt.sets, from));
  return lines;
}

// dirty: whole-line writes and 8-byte writes (a fetch and a merge) in turn; clean: read misses
void make_dirty(Sim& sim, const std::vector<uint64_t>& lines) {
  for (size_t i = 0; i < lines.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    if (i % 2) {
      sim.submit(sim.write(port, 1, lines[i] * kLineBytes + 8 * (i % 8), 0, 3, kIncr, 0, sim.rng, 100));
    } else {
      sim.submit(sim.write(port, 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
    }
  }
  quiesce(sim);
}

void make_clean(Sim& sim, const std::vector<uint64_t>& lines) {
  for (size_t i = 0; i < lines.size(); i++) sim.submit(sim.read(static_cast<int>(i % kPorts), 2, lines[i] * kLineBytes, 1, 5));
  quiesce(sim);
}

// lines written to memory at or after a cycle, with their counts
std::map<uint64_t, int> memory_writes_since(Sim& sim, uint64_t t) {
  settle_memory(sim, 20000);
  std::map<uint64_t, int> writes;
  for (const auto& mem : sim.mems) {
    for (size_t i = 0; i < mem.write_log.size(); i++) {
      if (mem.write_time[i] >= t) writes[mem.write_log[i]]++;
    }
  }
  return writes;
}

// each line read alone; the number of them that the slice counted as misses
int serialized_misses(Sim& sim, int slice, const std::vector<uint64_t>& lines) {
  int misses = 0;
  for (uint64_t line : lines) {
    const uint32_t before = event(sim, slice, IDL_EVENT_MISS);
    finish_txn(sim, sim.read(0, 3, line * kLineBytes, 1, 5));
    sim.wait_until([&] { return memory_quiet(sim); }, 5000, "memory idle");
    sim.run(20);
    const uint32_t delta = event(sim, slice, IDL_EVENT_MISS) - before;
    if (delta > 1) fail("one read of line %#llx counted %u misses", (unsigned long long)line, delta);
    misses += static_cast<int>(delta);
  }
  return misses;
}

// Walk of one slice over dirty and clean lines with nothing else running. Checks the lines written to
// memory (exactly the covered dirty ones, once each), WRITEBACK, memory's copy of every covered line, the hit
// or miss of a serialized read of every line afterwards, and a second walk that finds nothing to write.
void quiet_walk(Sim& sim, const WalkSpec& walk, const std::vector<uint64_t>& dirty, const std::vector<uint64_t>& clean,
                const std::function<bool(uint64_t)>& covered, const char* what) {
  make_dirty(sim, dirty);
  make_clean(sim, clean);
  std::vector<uint64_t> covered_dirty, covered_all, uncovered;
  for (uint64_t line : dirty) (covered(line) ? covered_dirty : uncovered).push_back(line);
  for (uint64_t line : dirty) {
    if (covered(line)) covered_all.push_back(line);
  }
  for (uint64_t line : clean) (covered(line) ? covered_all : uncovered).push_back(line);
  if (covered_dirty.empty() || uncovered.empty()) fail("%s: harness chose no covered or no uncovered line", what);

  const uint32_t writebacks0 = event(sim, walk.slice, IDL_EVENT_WRITEBACK);
  const uint64_t start = sim.now;
  sim.start_walk(walk);
  sim.run(kBusyGap);
  const uint32_t service = sim.apb_read(IDL_REG_SLICE_SERVICE);
  if (!((service >> (IDL_SLICE_SERVICE_WALK_BUSY_SHIFT + walk.slice)) & 1)) {
    fail("%s: SLICE_SERVICE %#x shows no walk running on slice %d in the third cycle after the start", what, service, walk.slice);
  }
  sim.wait_walk_done(walk.slice, kWalkLimit);
  const uint64_t duration = sim.now - start;

  const std::map<uint64_t, int> written = memory_writes_since(sim, start);
  for (uint64_t line : covered_dirty) {
    auto it = written.find(line);
    const int count = it == written.end() ? 0 : it->second;
    if (count != 1) fail("%s: covered dirty line %#llx written to memory %d times by the walk", what, (unsigned long long)line, count);
  }
  for (const auto& [line, count] : written) {
    if (std::find(covered_dirty.begin(), covered_dirty.end(), line) == covered_dirty.end()) {
      fail("%s: line %#llx written to memory by the walk, not a covered dirty line (%s)", what, (unsigned long long)line,
           covered(line) ? "covered but clean" : "not covered");
    }
  }
  expect(event(sim, walk.slice, IDL_EVENT_WRITEBACK) - writebacks0, covered_dirty.size(), std::string(what) + ": WRITEBACK count");
  const size_t checked = sim.check_memory_latest(covered_all, start, what);
  if (checked != covered_all.size()) fail("%s: harness: %zu of %zu covered lines checked", what, checked, covered_all.size());

  const bool invalidate = walk.op == static_cast<int>(IDL_WALK_OP_CLEAN_INV);
  const int covered_misses = serialized_misses(sim, walk.slice, covered_all);
  const int expected = invalidate ? static_cast<int>(covered_all.size()) : 0;
  if (covered_misses != expected) {
    fail("%s: %d of %zu covered lines missed after the walk, expected %d", what, covered_misses, covered_all.size(), expected);
  }
  const int other_misses = serialized_misses(sim, walk.slice, uncovered);
  if (other_misses) fail("%s: %d of %zu lines outside the filter missed after the walk", what, other_misses, uncovered.size());
  printf("%s: %zu dirty lines written back in %llu cycles\n", what, covered_dirty.size(), (unsigned long long)duration);

  // every covered line is now clean in the cache or absent
  const uint64_t again = sim.now;
  const uint32_t writebacks1 = event(sim, walk.slice, IDL_EVENT_WRITEBACK);
  sim.start_walk(walk);
  sim.wait_walk_done(walk.slice, kWalkLimit);
  const std::map<uint64_t, int> rewritten = memory_writes_since(sim, again);
  if (!rewritten.empty()) fail("%s: a second walk wrote %zu lines, first %#llx", what, rewritten.size(), (unsigned long long)rewritten.begin()->first);
  expect(event(sim, walk.slice, IDL_EVENT_WRITEBACK) - writebacks1, 0, std::string(what) + ": WRITEBACK of the second walk");
}

// the same walk while traffic writes half of the lines; memory holds the latest data of every covered line
// of the other half at WALK_DONE, and of any line of the busy half not written since the start
void busy_walk(Sim& sim, const WalkSpec& walk, const std::vector<uint64_t>& quiet, const std::vector<uint64_t>& busy,
               const std::function<bool(uint64_t)>& covered, const char* what) {
  make_dirty(sim, quiet);
  make_dirty(sim, busy);
  Traffic traffic(sim.opt.seed + 5);
  traffic.lines = busy;
  traffic.write_percent = 60;
  traffic.max_outstanding = 8;
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(500);
  const uint64_t start = sim.now;
  sim.start_walk(walk);
  sim.wait_walk_done(walk.slice, kWalkLimit);
  std::vector<uint64_t> covered_quiet, covered_busy;
  for (uint64_t line : quiet) {
    if (covered(line)) covered_quiet.push_back(line);
  }
  for (uint64_t line : busy) {
    if (covered(line)) covered_busy.push_back(line);
  }
  const size_t checked = sim.check_memory_latest(covered_quiet, start, what);
  if (checked != covered_quiet.size() || checked == 0) fail("%s: harness: %zu of %zu quiet lines checked", what, checked, covered_quiet.size());
  const size_t busy_checked = sim.check_memory_latest(covered_busy, start, what);
  printf("%s: %zu quiet and %zu busy covered lines checked at WALK_DONE\n", what, checked, busy_checked);
  traffic.enabled = false;
  quiesce(sim);
  sim.per_cycle = nullptr;
}

WalkSpec range_walk(int op, int slice, int steal, uint64_t first_line, uint64_t last_line) {
  WalkSpec walk;
  walk.op = op;
  walk.filter = IDL_WALK_FILTER_RANGE;
  walk.slice = slice;
  walk.steal = steal;
  // the low six bits of both bounds are ignored
  walk.base = first_line * kLineBytes + 37;
  walk.limit = last_line * kLineBytes + 5;
  return walk;
}

void range_case(Sim& sim, int op, const char* name) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 4);
  std::vector<uint64_t> dirty = spread_in_slice(sim, kSlice, 48, kWalkLines);
  std::vector<uint64_t> clean = spread_in_slice(sim, kSlice, 16, kCleanLines);
  std::vector<uint64_t> all = dirty;
  all.insert(all.end(), clean.begin(), clean.end());
  std::sort(all.begin(), all.end());
  // a range whose ends are lines of the pool, covering roughly half of it
  const uint64_t first = all[all.size() / 4];
  const uint64_t last = all[(3 * all.size()) / 4];
  const WalkSpec walk = range_walk(op, kSlice, 2, first, last);
  auto covered = [&](uint64_t line) { return line >= first && line <= last; };
  std::string what = std::string(name) + " without traffic";
  quiet_walk(sim, walk, dirty, clean, covered, what.c_str());

  const std::vector<uint64_t> quiet = spread_in_slice(sim, kSlice, 32, kWalkLines + 0x100000);
  const std::vector<uint64_t> busy = spread_in_slice(sim, kSlice, 32, kBusyLines);
  std::vector<uint64_t> both = quiet;
  both.insert(both.end(), busy.begin(), busy.end());
  const uint64_t low = *std::min_element(both.begin(), both.end());
  const uint64_t high = *std::max_element(both.begin(), both.end());
  what = std::string(name) + " under traffic";
  busy_walk(sim, range_walk(op, kSlice, 4, low, high), quiet, busy, [&](uint64_t line) { return line >= low && line <= high; },
            what.c_str());
  sim.check_final_image(0);
}

// AtomicLoad ADD of eight bytes at the start of a line, its result registered in the model at acceptance
TxnP atomic_load_add(Sim& sim, int port, int id, uint64_t line) {
  const uint64_t addr = line * kLineBytes;
  TxnP x = sim.write(port, id, addr, 0, 3, kIncr, 0, sim.rng, 0);
  x->atop = 0x20;
  x->atomic_returns = true;
  const int lane = static_cast<int>(addr % kBusBytes);
  for (int i = 0; i < 8; i++) x->wstrb[0] |= 1u << (lane + i);
  uint64_t original = 0, operand = 0;
  for (int i = 0; i < 8; i++) {
    uint8_t byte;
    if (!sim.model.settled_value(addr + i, &byte)) fail("atomic: ambiguous model value of line %#llx", (unsigned long long)line);
    x->atomic_expect.push_back(byte);
    original |= static_cast<uint64_t>(byte) << (8 * i);
    operand |= static_cast<uint64_t>(x->wdata[0][lane + i]) << (8 * i);
  }
  const uint64_t sum = original + operand;
  for (int i = 0; i < 8; i++) x->atomic_written.push_back({addr + i, static_cast<uint8_t>(sum >> (8 * i))});
  x->atomic_model = true;
  return x;
}

}  // namespace

// clean by address range, without and with traffic
IDL_TEST(walk_clean_range, 501, any) { range_case(sim, IDL_WALK_OP_CLEAN, "clean by range"); }

// clean and invalidate by address range, without and with traffic
IDL_TEST(walk_clean_inv_range, 502, any) { range_case(sim, IDL_WALK_OP_CLEAN_INV, "clean and invalidate by range"); }

// clean and invalidate by bucket mask: three home buckets of the slice and one bucket of another slice in
// the mask, two home buckets outside it
IDL_TEST(walk_bucket_mask, 503, any) {
  begin(sim);
  // every bucket named here is a home bucket of slice 7, or of slice 3 in a build of four slices
  const int kSlice = 7 % sim.opt.num_slices;
  const int in_mask[] = {7, 39, 247};
  const int out_of_mask[] = {23, 135};
  WalkSpec walk;
  walk.op = IDL_WALK_OP_CLEAN_INV;
  walk.filter = IDL_WALK_FILTER_BUCKET;
  walk.slice = kSlice;
  walk.steal = 1;
  for (int b : in_mask) walk.buckets[b / 32] |= 1u << (b % 32);
  walk.buckets[8 / 32] |= 1u << 8;  // a bucket of slice 8: nothing of it is in slice 7
  std::vector<uint64_t> dirty, clean;
  for (int b : in_mask) {
    const std::vector<uint64_t> lines = bucket_lines(b, 10, kWalkLines);
    dirty.insert(dirty.end(), lines.begin(), lines.begin() + 7);
    clean.insert(clean.end(), lines.begin() + 7, lines.end());
  }
  for (int b : out_of_mask) {
    const std::vector<uint64_t> lines = bucket_lines(b, 10, kWalkLines);
    dirty.insert(dirty.end(), lines.begin(), lines.begin() + 7);
    clean.insert(clean.end(), lines.begin() + 7, lines.end());
  }
  const std::vector<uint64_t> slice8 = bucket_lines(8, 6, kWalkLines);
  make_dirty(sim, slice8);
  const uint64_t start = sim.now;
  auto covered = [&](uint64_t line) {
    const int b = bucket_of(line);
    return b == 7 || b == 39 || b == 247;
  };
  quiet_walk(sim, walk, dirty, clean, covered, "clean and invalidate by bucket mask");
  const std::map<uint64_t, int> written = memory_writes_since(sim, start);
  for (uint64_t line : slice8) {
    if (written.count(line)) fail("line %#llx of slice 8 written by a walk of slice 7", (unsigned long long)line);
  }
  if (serialized_misses(sim, 8 % sim.opt.num_slices, slice8)) fail("lines of slice 8 missed after a walk of slice 7");
  sim.check_final_image(1);
}

// whole-slice clean, then clean and invalidate, with another slice's lines untouched; walks at STEAL 8 and
// STEAL 0 (which acts as 1) against the slot rate of one in STEAL cycles
IDL_TEST(walk_whole_slice, 504, any) {
  begin(sim);
  constexpr int kSlice = 2, kOther = 3;
  const std::vector<uint64_t> dirty = spread_in_slice(sim, kSlice, 2 * sim.opt.sets, kWalkLines);
  const std::vector<uint64_t> clean = spread_in_slice(sim, kSlice, sim.opt.sets, kCleanLines);
  const std::vector<uint64_t> other = spread_in_slice(sim, kOther, 32, kWalkLines);
  const uint64_t start = sim.now;
  make_dirty(sim, other);
  WalkSpec walk;
  walk.filter = IDL_WALK_FILTER_ALL;
  walk.slice = kSlice;
  walk.steal = 1;
  walk.op = IDL_WALK_OP_CLEAN;

  // clean: every dirty line written once, all lines still valid
  make_dirty(sim, dirty);
  make_clean(sim, clean);
  const uint32_t writebacks0 = event(sim, kSlice, IDL_EVENT_WRITEBACK);
  const uint64_t clean_start = sim.now;
  sim.start_walk(walk);
  sim.wait_walk_done(kSlice, kWalkLimit);
  const std::map<uint64_t, int> written = memory_writes_since(sim, clean_start);
  expect(written.size(), dirty.size(), "lines written by the whole-slice clean");
  for (uint64_t line : dirty) {
    if (!written.count(line)) fail("dirty line %#llx not written by the whole-slice clean", (unsigned long long)line);
  }
  expect(event(sim, kSlice, IDL_EVENT_WRITEBACK) - writebacks0, dirty.size(), "WRITEBACK of the whole-slice clean");
  std::vector<uint64_t> all = dirty;
  all.insert(all.end(), clean.begin(), clean.end());
  if (sim.check_memory_latest(all, clean_start, "whole-slice clean") != all.size()) fail("harness: lines written meanwhile");
  if (serialized_misses(sim, kSlice, all)) fail("lines missed after a clean, which keeps them valid");

  // clean and invalidate after new partial writes: memory holds them and every line misses
  walk.op = IDL_WALK_OP_CLEAN_INV;
  for (uint64_t line : dirty) sim.submit(sim.write(1, 4, line * kLineBytes + 48, 0, 4, kIncr, 0, sim.rng, 100));
  quiesce(sim);
  const uint64_t inv_start = sim.now;
  sim.start_walk(walk);
  sim.wait_walk_done(kSlice, kWalkLimit);
  if (sim.check_memory_latest(all, inv_start, "whole-slice clean and invalidate") != all.size()) fail("harness: lines written meanwhile");
  expect(static_cast<uint64_t>(serialized_misses(sim, kSlice, all)), all.size(), "misses after the whole-slice clean and invalidate");

  // the other slice is untouched: its dirty lines were never written and still hit
  const std::map<uint64_t, int> since = memory_writes_since(sim, start);
  for (uint64_t line : other) {
    if (since.count(line)) fail("line %#llx of slice %d written by walks of slice %d", (unsigned long long)line, kOther, kSlice);
  }
  if (serialized_misses(sim, kOther, other)) fail("lines of slice %d missed after walks of slice %d", kOther, kSlice);

  // steal rate: a walk visits every set and every reserve row, one slot in STEAL cycles at most
  const uint64_t slots = static_cast<uint64_t>(sim.opt.sets) + static_cast<uint64_t>(sim.opt.sets) / 4;
  walk.op = IDL_WALK_OP_CLEAN;
  uint64_t durations[2];
  const int steals[] = {8, 0};
  for (int i = 0; i < 2; i++) {
    walk.steal = steals[i];
    const uint64_t t0 = sim.now;
    sim.start_walk(walk);
    sim.wait_walk_done(kSlice, kWalkLimit);
    durations[i] = sim.now - t0;
  }
  printf("walk of %llu slots: %llu cycles at STEAL 8, %llu at STEAL 0\n", (unsigned long long)slots,
         (unsigned long long)durations[0], (unsigned long long)durations[1]);
  if (durations[0] < slots * 8) {
    fail("walk at STEAL 8 took %llu cycles, less than %llu slots at one in 8 cycles", (unsigned long long)durations[0],
         (unsigned long long)slots);
  }
  if (durations[1] >= durations[0]) fail("walk at STEAL 0 (acting as 1) no faster than at STEAL 8");
  sim.check_final_image(2);
}

// walk starts that must be refused, power commands that must be refused, and walks that run together
IDL_TEST(walk_refused_busy, 505, false) {
  begin(sim);
  auto walk_on = [](int slice, int op, int steal) {
    WalkSpec walk;
    walk.op = op;
    walk.filter = IDL_WALK_FILTER_ALL;
    walk.slice = slice;
    walk.steal = steal;
    return walk;
  };
  auto expect_refused = [&](int slice, const char* what) {
    const uint64_t start = sim.now;
    for (;;) {
      const uint32_t status = sim.apb_read(IDL_REG_WALK_STATUS);
      if ((status >> (IDL_WALK_STATUS_REFUSED_SHIFT + slice)) & 1) break;
      if (sim.now - start > kRefuseLimit) fail("%s: WALK_STATUS %#x without REFUSED for slice %d", what, status, slice);
    }
    const uint32_t irq = sim.apb_read(IDL_REG_IRQ_STATUS);
    if (!(irq & IDL_IRQ_CMD_REFUSED)) fail("%s: IRQ_STATUS %#x without CMD_REFUSED", what, irq);
    sim.apb_write(IDL_REG_WALK_STATUS, 1u << (IDL_WALK_STATUS_REFUSED_SHIFT + slice));
    sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_CMD_REFUSED);
  };
  make_dirty(sim, spread_in_slice(sim, 5, 64, kWalkLines));

  // a second walk on a slice whose walk runs
  sim.start_walk(walk_on(5, IDL_WALK_OP_CLEAN, 15));
  sim.start_walk(walk_on(5, IDL_WALK_OP_CLEAN_INV, 1));
  expect_refused(5, "second walk on slice 5");
  // OP 0
  sim.start_walk(walk_on(6, 0, 1));
  expect_refused(6, "walk with OP 0");
  // another slice at the same time is accepted
  sim.start_walk(walk_on(6, IDL_WALK_OP_CLEAN, 1));
  sim.wait_walk_done(6, kWalkLimit);
  sim.wait_walk_done(5, kWalkLimit);
  expect(sim.apb_read(IDL_REG_WALK_STATUS), 0, "WALK_STATUS after both walks were cleared");

  // a slice in a power-down sequence, then out of service
  sim.power_down(9);
  sim.start_walk(walk_on(9, IDL_WALK_OP_CLEAN, 1));
  expect_refused(9, "walk on a slice in power-down");
  sim.power_down(10);
  sim.wait_irq(IDL_IRQ_CMD_REFUSED, kRefuseLimit, "CMD_REFUSED for a power-down while a sequence runs");
  sim.wait_irq(IDL_IRQ_RECONFIG_DONE, 200000, "RECONFIG_DONE of the power-down");
  sim.start_walk(walk_on(9, IDL_WALK_OP_CLEAN, 1));
  expect_refused(9, "walk on a slice out of service");
  sim.power_up(4);
  sim.wait_irq(IDL_IRQ_CMD_REFUSED, kRefuseLimit, "CMD_REFUSED for a power-up of a powered slice");

  // a bucket move involves both its slices
  sim.move_bucket(33, 12);  // from slice 1
  sim.start_walk(walk_on(1, IDL_WALK_OP_CLEAN, 1));
  expect_refused(1, "walk on the old slice of a move");
  sim.start_walk(walk_on(12, IDL_WALK_OP_CLEAN, 1));
  expect_refused(12, "walk on the target of a move");
  sim.wait_irq(IDL_IRQ_RECONFIG_DONE, 200000, "RECONFIG_DONE of the move");
  const uint32_t status = sim.apb_read(IDL_REG_WALK_STATUS);
  expect(status, 0, "WALK_STATUS after the refusals were cleared");

  sim.power_up(9);
  sim.wait_irq(IDL_IRQ_RECONFIG_DONE, 200000, "RECONFIG_DONE of the power-up");
  sim.move_bucket(33, 1);
  sim.wait_irq(IDL_IRQ_RECONFIG_DONE, 200000, "RECONFIG_DONE of the move back");
  sim.check_home_table("at the end");
  sim.check_final_image(3);
}

// DR-16: atomics to clean lines, half of them with an uncorrectable word that they do not touch, while a
// clean-and-invalidate walk passes their sets. The atomics follow the walker's set order at its slot rate,
// from a start offset swept over rounds so that some of them meet their set's slot during their ECC lock.
// A slot that passed on such a lock would write back the bad word (refused by the memory model as poison)
// or invalidate a line that the atomic then updates (lost at the readback of the final image).
IDL_TEST(atomic_ecc_lock_walk, 506, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 6);
  const int sets = sim.opt.sets;
  const int groups = sets >= 4 ? sets / 4 : 1;
  const std::vector<uint64_t> lines = spread_in_slice(sim, kSlice, sets, kWalkLines);
  WalkSpec walk;
  walk.op = IDL_WALK_OP_CLEAN_INV;
  walk.filter = IDL_WALK_FILTER_ALL;
  walk.slice = kSlice;
  walk.steal = 1;

  // walker order of the normal-set slots: each group's four members, then its reserve row
  std::vector<int> order;
  for (int g = 0; g < groups; g++) {
    for (int m = 0; m < 4 && m * groups + g < sets; m++) order.push_back(m * groups + g);
  }

  // the slot rate of an undisturbed walk over clean lines
  make_clean(sim, lines);
  uint64_t t0 = sim.now;
  sim.start_walk(walk);
  sim.wait_walk_done(kSlice, kWalkLimit);
  const double slot_cycles = static_cast<double>(sim.now - t0) / static_cast<double>(sets + groups);

  const int offsets[] = {-24, -16, -12, -10, -8, -6, -4, -2, 0, 2, 4, 8, 16};
  size_t written_total = 0, kept_total = 0;
  int round = 0;
  for (int offset : offsets) {
    // every line clean in way 0 of its set, the odd sets with word 5 uncorrectable
    make_clean(sim, lines);
    for (int set = 1; set < sets; set += 2) inject_error(kSlice, set, 0, 5, 9, 50);

    std::vector<TxnP> atomics;
    t0 = sim.now;
    sim.start_walk(walk);
    const uint64_t walk_start = sim.now;
    for (size_t i = 0; i < order.size(); i++) {
      const int slot = static_cast<int>(i) + static_cast<int>(i) / 4;  // a reserve slot after each group
      const int64_t due = static_cast<int64_t>(walk_start) + offset + static_cast<int64_t>(slot * slot_cycles);
      while (static_cast<int64_t>(sim.now) < due) sim.step();
      const int set = order[i];
      atomics.push_back(atomic_load_add(sim, static_cast<int>(i % kPorts), 16 + set % 16, lines[static_cast<size_t>(set)]));
      sim.submit(atomics.back());
    }
    sim.wait_walk_done(kSlice, kWalkLimit);
    sim.wait_until([&] { return std::all_of(atomics.begin(), atomics.end(), [](const TxnP& x) { return x->done; }); },
                   40000, "atomics of the round");
    quiesce(sim);

    // a line written by the walk was updated by its atomic before its slot; the others keep the update
    const std::map<uint64_t, int> written = memory_writes_since(sim, t0);
    size_t by_walk = 0;
    for (uint64_t line : lines) {
      auto it = written.find(line);
      if (it != written.end() && it->second > 1) fail("round %d: line %#llx written %d times", round, (unsigned long long)line, it->second);
      by_walk += it != written.end();
    }
    printf("round %d, offset %d: %zu of %zu atomics ahead of their slot\n", round, offset, by_walk, lines.size());
    written_total += by_walk;
    kept_total += lines.size() - by_walk;

    // empty the slice for the next round; memory then holds every atomic's result
    const uint64_t flush = sim.now;
    sim.start_walk(walk);
    sim.wait_walk_done(kSlice, kWalkLimit);
    quiesce(sim);
    if (sim.check_memory_latest(lines, flush, "after the round") != lines.size()) fail("round %d: harness: lines written meanwhile", round);
    round++;
  }
  if (written_total == 0 || kept_total == 0) {
    fail("harness: the sweep never crossed the walker (%zu atomics ahead of their slot, %zu behind)", written_total, kept_total);
  }
  sim.check_final_image(4);
}

}  // namespace idl
