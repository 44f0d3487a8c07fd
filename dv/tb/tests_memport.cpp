#include <algorithm>
#include <cstdio>
#include <vector>

#include "idl_regs.h"
#include "regs.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kFillBase = 0x7a0000000ull / kLineBytes;    // lines that fill a slice dirty
constexpr uint64_t kStreamBase = 0x7c0000000ull / kLineBytes;  // miss streams, never touched twice
constexpr uint64_t kCaseBase = 0x7e0000000ull / kLineBytes;    // lines of the directed cases

constexpr int kReservePerSet = 4;
constexpr int kMissEntries = 48;
constexpr uint64_t kSequenceLimit = 200000;
constexpr uint64_t kStallCycles = 2500;

void begin(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
}

// The completion bound does not hold while a memory write channel is stalled, and counts again from its end.
uint32_t lane_mask(int first, int last) {
  uint32_t mask = 0;
  for (int lane = first; lane <= last; lane++) mask |= 1u << lane;
  return mask;
}

// AtomicStore ADD of bytes 0 to 7 of a line, registered in the model with the sum over its settled value
TxnP store_add(Sim& sim, int port, int id, uint64_t base) {
  TxnP x = sim.write(port, id, base, 0, 3, kIncr, 0, sim.rng, 0);
  x->atop = 0x10;
  x->wstrb[0] = lane_mask(0, 7);
  uint64_t original = 0, operand = 0;
  for (int i = 0; i < 8; i++) {
    uint8_t value;
    if (!sim.model.settled_value(base + i, &value)) fail("atomic: model value of byte %d is ambiguous", i);
    original |= static_cast<uint64_t>(value) << (8 * i);
    operand |= static_cast<uint64_t>(x->wdata[0][i]) << (8 * i);
  }
  const uint64_t sum = original + operand;
  for (int i = 0; i < 8; i++) x->atomic_written.push_back({base + i, static_cast<uint8_t>(sum >> (8 * i))});
  x->atomic_model = true;
  return x;
}

// DP-2 with the later write ordered behind the middle request and overlapping it. The bucket of line X is
// DRAINING and the memory write channel is stalled. W1 writes bytes 0 to 15 of uncached X and misses, so its
// write-through waits. After W1's B an AtomicStore ADD of bytes 0 to 7 (or a read of the line) misses, and
// its fetch must wait for W1's write-through to be answered. W3 then writes bytes 4 to 11 on the atomic's port
// and ID, so it is ordered after the atomic and overwrites half of its sum. A write-through of W3 that joined
// W1's, or went to memory ahead of the fetch, leaves the atomic adding to W3's bytes. Read data is checked
// against the reference model as it arrives; memory must end with W1, then the sum, then W3.
void ordered_case(Sim& sim, bool atomic) {
  begin(sim);
  constexpr int kBucket = 37;
  const int home = kBucket % sim.opt.num_slices;
  const int target = (home + 1) % sim.opt.num_slices;
  const uint64_t line = bucket_lines(kBucket, 1, kCaseBase).front();
  const uint64_t base = line * kLineBytes;
  for (auto& m : sim.mems) m.ready_percent = 100;

  // a slow firmware walk of the home slice holds the move's walk back, so the bucket stays DRAINING
  hold_draining(sim, kBucket, target);

  TxnP w1 = sim.write(0, 1, base, 0, 4, kIncr, 0, sim.rng, 100);
  w1->wstrb[0] = lane_mask(0, 15);
  sim.submit(w1);
  sim.wait_until([&] { return w1->done; }, 2000, "B of W1");

  TxnP middle = atomic ? store_add(sim, 1, 2, base) : sim.read(1, 2, base, 1, 5);
  sim.submit(middle);
  sim.wait_until([&] { return middle->accepted; }, 2000, atomic ? "atomic address" : "read address");
  sim.run(40);
  if (sim.read_bucket(kBucket).state != IDL_BUCKET_STATE_DRAINING) fail("harness: bucket %d left DRAINING before W3", kBucket);
  if (middle->done) fail("the %s of X completed while W1's write-through could not reach memory", atomic ? "atomic" : "read");

  TxnP w3 = sim.write(1, 2, base, 0, 4, kIncr, 0, sim.rng, 100);
  w3->wstrb[0] = lane_mask(4, 11);
  sim.submit(w3);
  TxnP after;
  sim.per_cycle = [&] {
    if (w3->done && !after) {
      after = sim.read(2, 3, base, 1, 5);
      sim.submit(after);
    }
  };
  sim.run(kStallCycles);
  const bool w3_in_stall = w3->done;
  stall_writes(sim, false);
  sim.wait_until([&] { return after && middle->done && after->done; }, 20000, "the middle request and the read after W3");
  sim.per_cycle = nullptr;
  sim.wait_reconfig_done(kSequenceLimit);
  sim.wait_walk_done(home, kSequenceLimit);
  quiesce(sim);

  // the line from the requests' own data
  std::vector<uint8_t> want(kLineBytes);
  for (int b = 0; b < kLineBytes; b++) want[b] = sim.model.base_value(base + b);
  for (int b = 0; b < 16; b++) want[b] = w1->wdata[0][b];
  if (!atomic) {
    for (int b = 0; b < kLineBytes; b++) {
      const uint8_t got = middle->rdata[b / kBusBytes][b % kBusBytes];
      if (b < 16 && (b < 4 || b > 11) && got != want[b]) fail("the read of X returned %02x in byte %d, W1 wrote %02x", got, b, want[b]);
    }
  }
  if (atomic) {
    uint64_t original = 0, operand = 0;
    for (int b = 0; b < 8; b++) {
      original |= static_cast<uint64_t>(want[b]) << (8 * b);
      operand |= static_cast<uint64_t>(middle->wdata[0][b]) << (8 * b);
    }
    for (int b = 0; b < 8; b++) want[b] = static_cast<uint8_t>((original + operand) >> (8 * b));
  }
  for (int b = 4; b < 12; b++) want[b] = w3->wdata[0][b];
  for (int b = 0; b < kLineBytes; b++) {
    if (sim.mem_byte(base + b) != want[b]) {
      fail("memory byte %d of X is %02x, expected %02x (W1 bytes 0-15, %s, then W3 bytes 4-11)", b, sim.mem_byte(base + b),
           want[b], atomic ? "the atomic's sum in bytes 0-7" : "no atomic");
    }
  }
  if (sim.check_memory_latest({line}, sim.now, "line X after the drain") != 1) fail("harness: line X not checked against the model");
  printf("%s: W3's B %s the write stall; memory holds W1, %sW3\n", atomic ? "atomic" : "read", w3_in_stall ? "during" : "after",
         atomic ? "the sum, " : "");
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  sim.move_bucket(kBucket, home);
  sim.wait_reconfig_done(kSequenceLimit);
  sim.check_final_image(4);
}

}  // namespace

IDL_TEST(dp2_ordered_atomic_overlap, 441, any) { ordered_case(sim, true); }

IDL_TEST(dp2_ordered_read_overlap, 442, any) { ordered_case(sim, false); }

namespace {

// Whole-line reads and writes of lines never touched, in four-line bursts outside one slice, so every
// access misses; each port keeps 64 transactions outstanding. Half are writes, which install dirty lines,
// so the other slices' evictions load the memory write channels as well.
struct FullMissLoad {
  FullMissLoad(uint64_t seed, int skip) : rng(seed), skip_slice(skip) {}

  void tick(Sim& sim) {
    if (!enabled) return;
    for (int port = 0; port < kPorts; port++) {
      while (static_cast<int>(sim.masters[port].outstanding()) < 64) {
        uint64_t start;
        do {
          start = cursor;
          cursor += 4;
        } while (!outside(sim, start));
        const int id = rng.range(0, 15);
        if (rng.percent(write_percent)) {
          sim.submit(sim.write(port, id, start * kLineBytes, 7, 5, kIncr, 0, rng, 100));
        } else {
          sim.submit(sim.read(port, id, start * kLineBytes, 7, 5));
        }
      }
    }
  }

  bool outside(const Sim& sim, uint64_t start) const {
    for (uint64_t line = start; line < start + 4; line++) {
      if (home_slice_of(sim, line) == skip_slice) return false;
    }
    return true;
  }

  Rng rng;
  int skip_slice;
  uint64_t cursor = kStreamBase;
  bool enabled = true;
  int write_percent = 50;
};

}  // namespace

// DP-1: a fully dirty slice powers down while the other 15 slices miss at the rate their miss entries allow,
// with every memory request answered at the 300-cycle maximum, and half the misses whole-line writes whose
// dirty victims compete with the drain for the write channels. The fill is checked first: every normal way
// and reserve entry of the slice holds a dirty line. The load is checked to keep the other slices' miss
// entries busy, the drain is held to the target 3 budget scaled as perf_drain_under_traffic scales it, and
// memory must hold every dirty line's latest data.
IDL_TEST(dp1_drain_full_miss_max_latency, 443, false) {
  constexpr int kSlice = 6;
  begin(sim);
  for (auto& m : sim.mems) m.min_latency = m.max_latency = 300;

  // fill the slice with dirty lines, then read them all back without a miss or a write-back
  const std::vector<uint64_t> fill = fill_slice_dirty(sim, kSlice, kFillBase);

  FullMissLoad load(sim.opt.seed, kSlice);
  sim.per_cycle = [&] { load.tick(sim); };
  sim.run(2000);

  const uint64_t budget = 30000ull * static_cast<uint64_t>(sim.opt.sets) / 1024 + 2000;
  uint64_t reads0 = 0, writes0 = 0, samples = 0, fetch_sum = 0;
  for (const auto& m : sim.mems) {
    reads0 += m.reads_done;
    writes0 += m.writes_done;
  }
  const uint64_t start = sim.now;
  sim.power_down(kSlice);
  while (sim.qch[kSlice].state() != QChannelModel::kStopped) {
    if (sim.now - start > 8 * budget) fail("slice %d not in Q_STOPPED %llu cycles after the power-down", kSlice, (unsigned long long)(8 * budget));
    sim.step();
    uint64_t outstanding = 0;
    for (const auto& m : sim.mems) outstanding += m.read_log.size() - m.reads_done;
    fetch_sum += outstanding;
    samples++;
  }
  const uint64_t drain = sim.qch[kSlice].stopped_at - start;
  uint64_t fetched = 0, written = 0;
  for (const auto& m : sim.mems) {
    fetched += m.reads_done;
    written += m.writes_done;
  }
  fetched -= reads0;
  written -= writes0;
  sim.wait_reconfig_done(kSequenceLimit);
  load.enabled = false;
  quiesce(sim);
  sim.per_cycle = nullptr;

  const double fetches_in_flight = static_cast<double>(fetch_sum) / static_cast<double>(samples);
  const int entries = (sim.opt.num_slices - 1) * kMissEntries;
  printf("dp1: %zu dirty lines drained in %llu cycles (budget %llu) at 300-cycle memory latency; %llu lines fetched and "
         "%llu written meanwhile; %.0f fetches in flight on average against %d miss entries of the other slices\n",
         fill.size(), (unsigned long long)drain, (unsigned long long)budget, (unsigned long long)fetched,
         (unsigned long long)written, fetches_in_flight, entries);
  const size_t checked = sim.check_memory_latest(fill, start, "memory after the drain");
  if (checked != fill.size()) fail("%zu of %zu filled lines were written again during the drain", fill.size() - checked, fill.size());
  sim.power_up(kSlice);
  sim.wait_reconfig_done(kSequenceLimit);
  for (auto& m : sim.mems) {
    m.min_latency = 150;
    m.max_latency = 300;
  }
  sim.check_final_image(0, false);
  // the load is what the case names only if the other slices keep most of their miss entries fetching
  if (fetches_in_flight < 0.5 * entries) fail("the load kept %.0f fetches in flight, under half of the other slices' %d miss entries", fetches_in_flight, entries);
  if (drain > budget) fail("drain took %llu cycles, budget %llu", (unsigned long long)drain, (unsigned long long)budget);
}

// Every write that the block sends to memory carries the AWID of its line: dirty lines evicted from one set,
// write-throughs of a draining bucket and the write-backs of a clean walk.
IDL_TEST(memport_awid_of_line, 444, any) {
  begin(sim);
  for (auto& m : sim.mems) m.check_awid = true;
  const int slice = scaled_slice(sim, 5);
  std::vector<TxnP> writes;
  for (int k = 0; k < 2 * (kWays + kReservePerSet); k++) {
    const uint64_t line = slice_set_line(sim, slice, 3, k, kCaseBase);
    writes.push_back(sim.write(k % kPorts, k % 4, line * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
    sim.submit(writes.back());
  }
  quiesce(sim);

  constexpr int kBucket = 21;
  const int home = kBucket % sim.opt.num_slices;
  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  sim.move_bucket(kBucket, (home + 1) % sim.opt.num_slices);
  sim.wait_until([&] { return sim.read_bucket(kBucket).state == IDL_BUCKET_STATE_DRAINING; }, 2000, "bucket DRAINING");
  for (uint64_t line : bucket_lines(kBucket, 8, kCaseBase + 0x10000)) {
    TxnP partial = sim.write(1, 5, line * kLineBytes + 8, 0, 3, kIncr, 0, sim.rng, 100);
    sim.submit(partial);
  }
  sim.wait_reconfig_done(kSequenceLimit);
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  quiesce(sim);
  size_t total = 0;
  for (const auto& m : sim.mems) total += m.writes_done;
  printf("memport_awid_of_line: %zu memory writes, each on its line's AWID\n", total);
  if (total == 0) fail("harness: no write reached memory");
  sim.check_final_image(2);
}

namespace {

constexpr uint64_t kAwidLines = 0xa00000000ull / kLineBytes;

}  // namespace

// Every write the memory ports send carries the AWID of its line. Dirty lines of a few sets are pushed out
// by writes to more lines of their sets than the normal ways and the reserve entries of their groups hold
// (12 and 16), from every port, and read back at the end.
IDL_TEST(memport_awid_evictions, 436, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  for (auto& m : sim.mems) {
    m.check_awid = true;
    m.min_latency = 150;
  }
  const int slice = scaled_slice(sim, 5);
  std::vector<TxnP> writes;
  for (int round = 0; round < 3; round++) {
    for (int set = 0; set < 4; set++) {
      for (int k = 0; k < 40; k++) {
        const uint64_t line = slice_set_line(sim, slice, set, k, kAwidLines);
        const int port = (set + k) % kPorts;
        writes.push_back(sim.write(port, k % 8, line * kLineBytes + 8 * round, 0, 3, kIncr, 0, sim.rng, 100));
        sim.submit(writes.back());
      }
      sim.run(50);
    }
  }
  sim.drain();
  sim.wait_until([&] { for (auto& m : sim.mems) if (!m.idle()) return false; return true; }, 20000, "memory idle");
  size_t written = 0;
  for (const auto& m : sim.mems) written += m.write_log.size();
  if (written < 100) fail("only %zu lines were written to memory", written);
  sim.check_image_by_readback(0);
}

}  // namespace idl
