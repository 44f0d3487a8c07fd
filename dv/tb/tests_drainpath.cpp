#include <algorithm>
#include <cstdio>
#include <vector>

#include "idl_regs.h"
#include "regs.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kFillBase = 0x700000000ull / kLineBytes;    // lines that fill a slice dirty
constexpr uint64_t kStreamBase = 0x740000000ull / kLineBytes;  // miss streams, never read twice
constexpr uint64_t kLineBase = 0x780000000ull / kLineBytes;    // lines of the directed cases

constexpr int kReservePerSet = 4;  // 16 reserve entries per fellow group of four sets
constexpr uint64_t kSequenceLimit = 200000;
constexpr uint64_t kStallCycles = 2500;

void begin(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
}

// Target 3 of the requirements drains a fully dirty slice of 16,384 lines within 30,000 cycles. A reduced
// build has 16 lines per set as well, so the budget is scaled by sets per slice, with a fixed allowance for
// the walk's end, the fence and the Q-channel handshake, as perf_drain_under_traffic scales it.
uint64_t drain_budget(const Sim& sim) { return 30000ull * static_cast<uint64_t>(sim.opt.sets) / 1024 + 2000; }


// Reads, and a share of whole-line writes, of lines never touched before, in four-line bursts whose lines all
// live outside one slice, so that every access misses. Each port keeps its 64 transactions outstanding.
struct MissStream {
  MissStream(uint64_t seed, int skip) : rng(seed), skip_slice(skip) {}

  void tick(Sim& sim) {
    if (!enabled) return;
    for (int port = 0; port < kPorts; port++) {
      while (static_cast<int>(sim.masters[port].outstanding()) < 64) {
        const uint64_t start = next_start(sim);
        const int id = rng.range(0, 15);
        if (rng.percent(write_percent)) {
          sim.submit(sim.write(port, id, start * kLineBytes, 7, 5, kIncr, 0, rng, 100));
        } else {
          sim.submit(sim.read(port, id, start * kLineBytes, 7, 5));
        }
        lines += 4;
      }
    }
  }

  uint64_t next_start(const Sim& sim) {
    for (;;) {
      const uint64_t start = cursor;
      cursor += 4;
      bool outside = true;
      for (uint64_t line = start; line < start + 4; line++) outside &= home_slice_of(sim, line) != skip_slice;
      if (outside) return start;
    }
  }

  Rng rng;
  int skip_slice;
  uint64_t cursor = kStreamBase;
  bool enabled = true;
  int write_percent = 10;
  uint64_t lines = 0;
};

}  // namespace

// Empties the slice with a clean-and-invalidate walk, then writes whole lines until every normal way and the
// reserve entries of every set hold a dirty line. Reading them all back without a miss or a write-back shows
// that the slice holds every one.
std::vector<uint64_t> fill_slice_dirty(Sim& sim, int slice, uint64_t base) {
  WalkSpec empty;
  empty.op = IDL_WALK_OP_CLEAN_INV;
  empty.filter = IDL_WALK_FILTER_ALL;
  empty.slice = slice;
  sim.start_walk(empty);
  sim.wait_walk_done(slice, kSequenceLimit);
  std::vector<uint64_t> fill;
  for (int k = 0; k < kWays + kReservePerSet; k++) {
    for (int set = 0; set < sim.opt.sets; set++) fill.push_back(slice_set_line(sim, slice, set, k, base));
  }
  for (size_t i = 0; i < fill.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    while (sim.masters[port].outstanding() >= 32) sim.step();
    sim.submit(sim.write(port, static_cast<int>(i % 16), fill[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  }
  quiesce(sim);
  const uint32_t misses = sim.apb_read(reg_event(slice, IDL_EVENT_MISS));
  const uint32_t writebacks = sim.apb_read(reg_event(slice, IDL_EVENT_WRITEBACK));
  for (size_t i = 0; i < fill.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    while (sim.masters[port].outstanding() >= 32) sim.step();
    sim.submit(sim.read(port, static_cast<int>(i % 16), fill[i] * kLineBytes, 1, 5));
  }
  quiesce(sim);
  const uint32_t new_misses = sim.apb_read(reg_event(slice, IDL_EVENT_MISS)) - misses;
  const uint32_t new_writebacks = sim.apb_read(reg_event(slice, IDL_EVENT_WRITEBACK)) - writebacks;
  if (new_misses || new_writebacks) {
    fail("slice %d is not full of dirty lines: reading its %zu lines back missed %u times and wrote back %u", slice,
         fill.size(), new_misses, new_writebacks);
  }
  return fill;
}

// DP-1: a fully dirty slice drains and powers down while every other slice misses at its full rate, with
// every memory request answered at the 300-cycle maximum latency. The eight ports keep 64 four-line reads
// (and some writes) of new lines outstanding each, 2,048 lines, more than the 15 other slices' 720 miss
// entries, so each of them misses as fast as its entries allow. The drain is held to the target 3 budget,
// and memory must hold every dirty line's data.
IDL_TEST(drain_full_miss_background, 431, false) {
  constexpr int kSlice = 9;
  begin(sim);
  for (auto& m : sim.mems) m.min_latency = m.max_latency = 300;
  const std::vector<uint64_t> fill = fill_slice_dirty(sim, kSlice, kFillBase);

  MissStream stream(sim.opt.seed, kSlice);
  sim.per_cycle = [&] { stream.tick(sim); };
  sim.run(1500);
  uint64_t reads0 = 0;
  for (const auto& m : sim.mems) reads0 += m.reads_done;

  const uint64_t budget = drain_budget(sim);
  const uint64_t start = sim.now;
  sim.power_down(kSlice);
  sim.wait_until([&] { return sim.qch[kSlice].state() == QChannelModel::kStopped; }, 8 * budget,
                 "Q_STOPPED of the dirty slice");
  const uint64_t drain = sim.qch[kSlice].stopped_at - start;
  uint64_t fetched = 0;
  for (const auto& m : sim.mems) fetched += m.reads_done;
  fetched -= reads0;
  sim.wait_reconfig_done(kSequenceLimit);
  stream.enabled = false;
  quiesce(sim);
  sim.per_cycle = nullptr;

  printf("drain of %zu dirty lines under full miss traffic: %llu cycles to Q_STOPPED (budget %llu); %llu lines "
         "fetched meanwhile, %.2f a cycle\n",
         fill.size(), (unsigned long long)drain, (unsigned long long)budget, (unsigned long long)fetched,
         static_cast<double>(fetched) / static_cast<double>(drain));
  const size_t checked = sim.check_memory_latest(fill, start, "memory after the drain");
  if (checked != fill.size()) fail("%zu of %zu filled lines were written during the drain", fill.size() - checked, fill.size());
  sim.power_up(kSlice);
  sim.wait_reconfig_done(kSequenceLimit);
  for (auto& m : sim.mems) {
    m.min_latency = 150;
    m.max_latency = 300;
  }
  sim.check_final_image(0, false);
  if (drain > budget) fail("drain took %llu cycles, budget %llu", (unsigned long long)drain, (unsigned long long)budget);
}

namespace {

// AtomicStore ADD of 8 little-endian bytes, with the sum from the model's settled value
TxnP atomic_store_add(Sim& sim, int port, int id, uint64_t addr, std::vector<std::pair<uint64_t, uint8_t>>* bytes) {
  TxnP x = sim.write(port, id, addr, 0, 3, kIncr, 0, sim.rng, 0);
  x->atop = 0x10;
  const int lane = static_cast<int>(addr % kBusBytes);
  uint64_t original = 0, operand = 0;
  for (int i = 0; i < 8; i++) {
    x->wstrb[0] |= 1u << (lane + i);
    uint8_t value;
    if (!sim.model.settled_value(addr + i, &value)) fail("atomic: model value of byte %#llx is ambiguous", (unsigned long long)(addr + i));
    original |= static_cast<uint64_t>(value) << (8 * i);
    operand |= static_cast<uint64_t>(x->wdata[0][lane + i]) << (8 * i);
  }
  const uint64_t sum = original + operand;
  bytes->clear();
  for (int i = 0; i < 8; i++) bytes->push_back({addr + i, static_cast<uint8_t>(sum >> (8 * i))});
  return x;
}

// DP-2 on a draining bucket with the memory write channel stalled. W1 writes bytes 0 to 15 of uncached line X
// and misses, so its write-through waits. Then, after W1's B, either an AtomicStore ADD of bytes 0 to 7 or a
// whole-line read of X misses, and its fetch waits behind W1's write-through. W3, on W1's port and ID, then
// writes bytes 8 to 15. A read after W3's B must see it. Once the stall ends, memory must hold W1's bytes with
// the atomic's sum over bytes 0 to 7 and W3's bytes 8 to 15, whichever order the slice gave the atomic and W3,
// because their bytes do not overlap.
void dp2_case(Sim& sim, bool atomic) {
  begin(sim);
  constexpr int kBucket = 37;  // home slice 5 of 16
  const int target = scaled_slice(sim, 12);
  const int home = kBucket % sim.opt.num_slices;
  const uint64_t line = bucket_lines(kBucket, 1, kLineBase).front();
  const uint64_t base = line * kLineBytes;
  for (auto& m : sim.mems) m.ready_percent = 100;

  // The bucket stays DRAINING through the case: the move's walk waits for a slow firmware walk of the slice
  // and then runs at one slot in 15 cycles.
  hold_draining(sim, kBucket, target);

  TxnP w1 = sim.write(0, 1, base, 0, 4, kIncr, 0, sim.rng, 100);
  sim.submit(w1);
  sim.wait_until([&] { return w1->done; }, 2000, "B of W1 (its ordering point passes without memory)");

  TxnP middle;
  if (atomic) {
    std::vector<std::pair<uint64_t, uint8_t>> bytes;
    middle = atomic_store_add(sim, 1, 2, base, &bytes);
    middle->atomic_written = bytes;
    middle->atomic_model = true;
  } else {
    middle = sim.read(1, 2, base, 1, 5);
  }
  sim.submit(middle);
  sim.wait_until([&] { return middle->accepted; }, 2000, atomic ? "atomic address" : "read address");
  sim.run(40);
  if (sim.read_bucket(kBucket).state != IDL_BUCKET_STATE_DRAINING) fail("harness: bucket %d left DRAINING before W3", kBucket);
  if (middle->done) fail("the %s of X completed while W1's write-through could not reach memory", atomic ? "atomic" : "read");

  TxnP w3 = sim.write(0, 1, base + 8, 0, 3, kIncr, 0, sim.rng, 100);
  sim.submit(w3);
  TxnP after;
  sim.per_cycle = [&] {
    if (w3->done && !after) {
      after = sim.read(2, 3, base, 1, 5);
      sim.submit(after);
    }
  };
  sim.run(kStallCycles);
  const bool w3_b_in_stall = w3->done;
  stall_writes(sim, false);
  sim.wait_until([&] { return after && all_done({middle, after}); }, 20000, "the middle request and the read after W3");
  sim.per_cycle = nullptr;
  sim.wait_reconfig_done(kSequenceLimit);
  sim.wait_walk_done(home, kSequenceLimit);
  quiesce(sim);
  printf("W3's B %s the write stall\n", w3_b_in_stall ? "during" : "after");

  // the expected line, from the requests' own data
  std::vector<uint8_t> want(kLineBytes);
  for (int b = 0; b < kLineBytes; b++) want[b] = sim.model.base_value(base + b);
  for (int b = 0; b < 16; b++) want[b] = w1->wdata[0][b];
  if (atomic) {
    uint64_t original = 0, operand = 0;
    for (int b = 0; b < 8; b++) {
      original |= static_cast<uint64_t>(want[b]) << (8 * b);
      operand |= static_cast<uint64_t>(middle->wdata[0][b]) << (8 * b);
    }
    for (int b = 0; b < 8; b++) want[b] = static_cast<uint8_t>((original + operand) >> (8 * b));
  }
  for (int b = 8; b < 16; b++) want[b] = w3->wdata[0][b];
  for (int b = 0; b < kLineBytes; b++) {
    if (sim.mem_byte(base + b) != want[b]) {
      fail("memory byte %d of line X is %02x, expected %02x (W1 bytes 0-15, %s, W3 bytes 8-15)", b,
           sim.mem_byte(base + b), want[b], atomic ? "atomic sum bytes 0-7" : "no atomic");
    }
  }
  const size_t checked = sim.check_memory_latest({line}, sim.now, "line X after the drain");
  if (checked != 1) fail("harness: line X not checked");
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  sim.move_bucket(kBucket, home);
  sim.wait_reconfig_done(kSequenceLimit);
  sim.check_final_image(4);
}

}  // namespace

IDL_TEST(dp2_write_atomic_write, 432, any) { dp2_case(sim, true); }

IDL_TEST(dp2_write_read_write, 433, any) { dp2_case(sim, false); }

// Port 0 holds rready low with 64 reads of one slice's lines outstanding, half of them misses, while the
// other ports keep reading lines of the same slice, some of them the lines port 0 waits for. Responses of
// different ports do not wait for each other, so every read of the other ports completes within the
// completion bound, which the harness checks at each completion; port 0's reads complete once it reads again.
IDL_TEST(rsp_port_stall_reads, 434, any) {
  const int kSlice = scaled_slice(sim, 7);
  constexpr uint64_t kLoadCycles = 6000;
  begin(sim);
  std::vector<uint64_t> cached, cold;
  for (int set = 0; set < sim.opt.sets; set++) {
    for (int k = 0; k < 4; k++) cached.push_back(slice_set_line(sim, kSlice, set, k, kLineBase));
  }
  for (int i = 0; i < 4096; i++) cold.push_back(slice_set_line(sim, kSlice, i % sim.opt.sets, 8 + i / sim.opt.sets, kLineBase));
  for (size_t i = 0; i < cached.size(); i++) {
    const int port = 1 + static_cast<int>(i % 7);
    while (sim.masters[port].outstanding() >= 32) sim.step();
    sim.submit(sim.read(port, static_cast<int>(i % 16), cached[i] * kLineBytes, 1, 5));
  }
  quiesce(sim);

  sim.masters[0].rready_percent = 0;
  std::vector<TxnP> stalled;
  for (int i = 0; i < 64; i++) {
    const uint64_t line = i % 2 ? cold[i] : cached[7 * i % cached.size()];
    stalled.push_back(sim.read(0, i % 16, line * kLineBytes, 1, 5));
    sim.submit(stalled.back());
  }
  sim.wait_until([&] { return std::all_of(stalled.begin(), stalled.end(), [](const TxnP& x) { return x->accepted; }); },
                 5000, "port 0's read addresses");

  Rng rng(sim.opt.seed + 5);
  size_t next_cold = 64;
  uint64_t completed = 0, worst = 0, worst_bound = 0;
  sim.keep_finished = true;
  sim.finished.clear();
  sim.per_cycle = [&] {
    for (int port = 1; port < kPorts; port++) {
      if (sim.masters[port].outstanding() >= 16) continue;
      uint64_t line;
      if (rng.percent(20)) {
        line = cold[next_cold++ % cold.size()];
      } else if (rng.percent(25)) {
        line = stalled[static_cast<size_t>(rng.range(0, 63))]->addr / kLineBytes;
      } else {
        line = cached[static_cast<size_t>(rng.range(0, static_cast<int>(cached.size()) - 1))];
      }
      sim.submit(sim.read(port, rng.range(0, 15), line * kLineBytes, 1, 5));
    }
    for (const TxnP& x : sim.finished) {
      if (x->port == 0) continue;
      completed++;
      const uint64_t waited = x->t_done - x->t_accept;
      if (waited > worst) {
        worst = waited;
        worst_bound = x->bound;
      }
    }
    sim.finished.clear();
  };
  sim.run(kLoadCycles);
  sim.per_cycle = nullptr;
  sim.keep_finished = false;
  printf("rsp_port_stall_reads: %llu reads of ports 1 to 7 completed in %llu cycles with port 0 stalled, longest "
         "%llu cycles (its bound %llu)\n",
         (unsigned long long)completed, (unsigned long long)kLoadCycles, (unsigned long long)worst,
         (unsigned long long)worst_bound);
  if (completed < kLoadCycles / 10) fail("ports 1 to 7 completed only %llu reads in %llu cycles", (unsigned long long)completed, (unsigned long long)kLoadCycles);
  if (worst > worst_bound) fail("a read of another port took %llu cycles, bound %llu", (unsigned long long)worst, (unsigned long long)worst_bound);
  sim.masters[0].rready_percent = 100;
  quiesce(sim);
  if (!all_done(stalled)) fail("port 0's reads did not complete after its R channel resumed");
}

// A stream of misses to new lines of one set, reads and partial writes that install, keeps a miss entry of
// the set busy while a clean walk of the slice runs. A walker slot of a set replays while a line of the set is
// locked, so the stream could hold the walk back for ever. The specification states no bound for a walk, so
// the walk is held to the drain budget of target 3 of the requirements (scaled to the build), the only
// completion figure given for a power-down, whose walk this is.
IDL_TEST(walk_busy_set_bound, 435, false) {
  const int kSlice = scaled_slice(sim, 4);
  constexpr int kSet = 21;
  begin(sim);
  // dirty lines in every set, so the walk has write-backs to make
  std::vector<uint64_t> dirty;
  for (int set = 0; set < sim.opt.sets; set++) {
    for (int k = 0; k < 4; k++) dirty.push_back(slice_set_line(sim, kSlice, set, k, kFillBase));
  }
  for (size_t i = 0; i < dirty.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    while (sim.masters[port].outstanding() >= 32) sim.step();
    sim.submit(sim.write(port, 1, dirty[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  }
  quiesce(sim);

  Rng rng(sim.opt.seed + 9);
  uint64_t cursor = slice_set_line(sim, kSlice, kSet, 0, kStreamBase);
  bool streaming = true;
  uint64_t stream_count = 0;
  sim.per_cycle = [&] {
    if (!streaming) return;
    for (int port = 1; port <= 4; port++) {
      if (sim.masters[port].outstanding() >= 8) continue;
      uint64_t line = cursor;
      do {
        cursor += static_cast<uint64_t>(sim.opt.sets);
      } while (home_slice_of(sim, cursor) != kSlice);
      if (rng.percent(50)) {
        sim.submit(sim.read(port, rng.range(0, 7), line * kLineBytes, 1, 5));
      } else {
        sim.submit(sim.write(port, rng.range(0, 7), line * kLineBytes + 8 * rng.range(0, 7), 0, 3, kIncr, 0, rng, 100));
      }
      stream_count++;
    }
  };
  sim.run(600);
  const uint32_t misses0 = sim.apb_read(reg_event(kSlice, IDL_EVENT_MISS));

  const uint64_t budget = drain_budget(sim);
  WalkSpec walk;
  walk.op = IDL_WALK_OP_CLEAN;
  walk.filter = IDL_WALK_FILTER_ALL;
  walk.slice = kSlice;
  walk.steal = 1;
  sim.apb_write(IDL_REG_WALK_STATUS, 0xffffffff);
  sim.start_walk(walk);
  const uint64_t start = sim.now;
  uint64_t end = kNever;
  while (sim.now - start < 8 * budget) {
    if (sim.apb_read(IDL_REG_WALK_STATUS) & (1u << kSlice)) {
      end = sim.now;
      break;
    }
    sim.run(4);
  }
  const uint32_t misses = sim.apb_read(reg_event(kSlice, IDL_EVENT_MISS)) - misses0;
  streaming = false;
  quiesce(sim);
  sim.per_cycle = nullptr;
  if (end == kNever) fail("the clean walk did not end within %llu cycles of a busy set (budget %llu)", (unsigned long long)(8 * budget), (unsigned long long)budget);
  sim.wait_walk_done(kSlice, 1000);
  printf("walk_busy_set_bound: clean walk of slice %d ended %llu cycles after its start (budget %llu) while set %d "
         "took %llu stream requests and the slice counted %u misses\n",
         kSlice, (unsigned long long)(end - start), (unsigned long long)budget, kSet, (unsigned long long)stream_count, misses);
  const size_t checked = sim.check_memory_latest(dirty, start, "memory after the clean walk");
  if (checked != dirty.size()) fail("harness: %zu of %zu dirty lines checked", checked, dirty.size());
  sim.check_final_image(5);
  if (end - start > budget) fail("the walk took %llu cycles, budget %llu", (unsigned long long)(end - start), (unsigned long long)budget);
}

}  // namespace idl
