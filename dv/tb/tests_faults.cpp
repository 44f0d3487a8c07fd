#include <algorithm>
#include <array>
#include <cstdio>
#include <string>
#include <vector>

#include "idl_regs.h"
#include "regs.h"
#include "tests.h"
#include "verilated.h"

namespace idl {

namespace {

constexpr uint64_t kRoundLines = 0xA00000000ull / kLineBytes;  // hot lines of the refused-write rounds
constexpr uint64_t kLockLines = 0xA80000000ull / kLineBytes;   // lines of the moving bucket
constexpr uint64_t kRegTrafficLines = 0xB00000000ull / kLineBytes;
constexpr uint64_t kMoveLimit = 200000;

void begin_faults(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
}

void fast_memory(Sim& sim, int min_latency, int max_latency) {
  for (auto& m : sim.mems) {
    m.min_latency = min_latency;
    m.max_latency = max_latency;
    m.ready_percent = 100;
  }
}

// Runs one case and, when it fails, records the failure, resets the block and lets the next case run, so
// that a test tells how many of its cases fail. The caller fails the test at the end if any did.
template <typename Body, typename Setup>
bool run_case(Sim& sim, std::vector<std::string>& failures, const std::string& label, Body body, Setup setup) {
  try {
    body();
    return true;
  } catch (const TestFailure& e) {
    sim.per_cycle = nullptr;
    failures.push_back(label + ": " + e.what());
    printf("case failed at cycle %llu, %s: %s\n", (unsigned long long)sim.now, label.c_str(), e.what());
    Verilated::threadContextp()->gotError(false);
    sim.global_reset(8);
    sim.wait_tags_ready();
    setup();
    return false;
  }
}

void fail_cases(const std::vector<std::string>& failures, int cases, const char* what) {
  if (failures.empty()) return;
  fail("%zu of %d %s failed; the first: %s", failures.size(), cases, what, failures.front().c_str());
}

void print_open(const std::vector<TxnP>& txns, uint64_t now) {
  int shown = 0;
  for (const TxnP& x : txns) {
    if (x->done || shown++ >= 24) continue;
    printf("  open: port %d %s id %d addr %#llx len %d size %d user %d, %s\n", x->port, x->write ? "write" : "read",
           x->id, (unsigned long long)x->addr, x->len, x->size, x->user,
           x->accepted ? ("accepted " + std::to_string(now - x->t_accept) + " cycles ago").c_str() : "not accepted");
  }
}

// three even lines of the bucket and the odd line after each, which is in the bucket XOR 1
std::vector<uint64_t> line_pairs(int bucket, uint64_t from) {
  std::vector<uint64_t> lines;
  for (uint64_t line = from & ~1ull; lines.size() < 6; line += 2) {
    if (bucket_of(line) != bucket) continue;
    lines.push_back(line);
    lines.push_back(line + 1);
  }
  return lines;
}

// One request of a refused-write round: 60% writes, whole lines, halves, words and a few two-line bursts from
// an even line, in partition 0 (every way) or 1 and 2 (empty masks).
TxnP round_request(Sim& sim, Rng& r, int port, const std::vector<uint64_t>& lines) {
  const uint64_t line = lines[r.range(0, static_cast<int>(lines.size()) - 1)];
  const int user = r.range(0, 2);
  const int id = r.range(0, 7);
  const bool write = r.percent(60);
  const int shape = r.range(0, 99);
  int len = 1, size = 5;
  uint64_t addr = line * kLineBytes;
  if (shape < 10) {
    len = 3;
    addr = (line & ~1ull) * kLineBytes;
  } else if (shape < 45) {
    // whole line
  } else if (shape < 70) {
    len = 0;
    addr += 32 * r.range(0, 1);
  } else {
    len = 0;
    size = 3;
    addr += 8 * r.range(0, 7);
  }
  if (write) return sim.write(port, id, addr, len, size, kIncr, user, r, r.percent(75) ? 100 : 60);
  return sim.read(port, id, addr, len, size, kIncr, user);
}

// a four-byte AtomicLoad or AtomicStore ADD, registered in the model at its acceptance
TxnP atomic_add4(Sim& sim, Rng& r, int port, int id, uint64_t addr, bool load) {
  TxnP x = sim.write(port, id, addr, 0, 2, kIncr, 0, r, 0);
  x->atop = load ? 0x20 : 0x10;
  x->atomic_returns = load;
  const int lane = static_cast<int>(addr % kBusBytes);
  uint32_t original = 0, operand = 0;
  for (int i = 0; i < 4; i++) {
    uint8_t byte;
    if (!sim.model.settled_value(addr + i, &byte)) fail("harness: atomic on an ambiguous model value at %#llx", (unsigned long long)(addr + i));
    x->wstrb[0] |= 1u << (lane + i);
    if (load) x->atomic_expect.push_back(byte);
    original |= static_cast<uint32_t>(byte) << (8 * i);
    operand |= static_cast<uint32_t>(x->wdata[0][lane + i]) << (8 * i);
  }
  const uint32_t sum = original + operand;
  for (int i = 0; i < 4; i++) x->atomic_written.push_back({addr + i, static_cast<uint8_t>(sum >> (8 * i))});
  x->atomic_model = true;
  return x;
}

// Single-line requests from every port to the lines of one bucket. With atomics, port p owns bytes 32 + 4p
// to 35 + 4p of each line for its AtomicLoad and AtomicStore ADDs, one at a time per line, partial writes
// keep to the low half, and a whole-line write is sent only while no atomic of its line is open, so that
// every atomic's original value is settled in the model when it is made.
struct LockTraffic {
  LockTraffic(uint64_t seed, const std::vector<uint64_t>& pool, bool with_atomics)
      : rng(seed), lines(pool), atomics(with_atomics) {}

  void tick(Sim& sim) {
    for (auto& open : open_atomic) {
      for (TxnP& x : open) {
        if (x && x->done) x = nullptr;
      }
    }
    for (TxnP& x : open_full) {
      if (x && x->done) x = nullptr;
    }
    if (!enabled) return;
    for (int p = 0; p < kPorts; p++) {
      if (static_cast<int>(sim.masters[p].outstanding()) >= kPortDepth) continue;
      const int index = rng.range(0, static_cast<int>(lines.size()) - 1);
      const uint64_t base = lines[index] * kLineBytes;
      int kind = rng.range(0, 99);
      // without atomics: 70% partial writes, 20% reads, 10% whole-line writes
      if (!atomics && kind < 70) kind = 50 + kind * 20 / 70;
      bool atomic_busy = open_full[index] != nullptr;
      for (int q = 0; q < kPorts; q++) atomic_busy |= open_atomic[q][index] != nullptr;
      if (kind < 50 && (open_atomic[p][index] || open_full[index])) kind = 60;
      if (kind >= 90 && atomic_busy) kind = 60;
      TxnP x;
      if (kind < 50) {
        x = atomic_add4(sim, rng, p, 16 + index, base + 32 + 4 * p, rng.percent(60));
        open_atomic[p][index] = x;
        atomics_sent++;
      } else if (kind < 70) {
        // partial: a word, a half or a strobed half, in the low half while atomics run
        const int span = atomics ? 4 : 8;
        const int shape = rng.range(0, 2);
        if (shape == 0) {
          x = sim.write(p, rng.range(0, 7), base + 8 * rng.range(0, span - 1), 0, 3, kIncr, 0, rng, 100);
        } else {
          const uint64_t half = atomics ? 0 : 32 * rng.range(0, 1);
          x = sim.write(p, rng.range(0, 7), base + half, 0, 5, kIncr, 0, rng, shape == 1 ? 100 : 60);
        }
        partials_sent++;
      } else if (kind < 90) {
        const int len = rng.range(0, 1);
        x = sim.read(p, rng.range(0, 7), base + (len ? 0 : 32 * rng.range(0, 1)), len, 5);
      } else {
        x = sim.write(p, rng.range(0, 7), base, 1, 5, kIncr, 0, rng, 100);
        if (atomics) open_full[index] = x;
      }
      sim.submit(x);
    }
  }

  static constexpr int kPortDepth = 8;
  Rng rng;
  std::vector<uint64_t> lines;
  bool atomics;
  bool enabled = true;
  std::array<std::array<TxnP, 6>, kPorts> open_atomic{};
  std::array<TxnP, 6> open_full{};
  uint64_t atomics_sent = 0, partials_sent = 0;
};

// Bucket b moves between its home slice and the next one, each move started a few tens of cycles after the
// last one finished, while the traffic runs for the given cycles. Returns the moves made.
int move_back_and_forth(Sim& sim, Rng& r, int bucket, uint64_t cycles, int gap_min, int gap_max, const char* what) {
  const int home = bucket % sim.opt.num_slices;
  const int away = (home + 1) % sim.opt.num_slices;
  const uint64_t end = sim.now + cycles;
  int moves = 0;
  while (sim.now < end) {
    const int target = moves % 2 ? home : away;
    sim.move_bucket(bucket, target);
    const uint32_t status = sim.wait_irq(IDL_IRQ_RECONFIG_DONE | IDL_IRQ_MOVE_REJECTED, kMoveLimit, what);
    if (status & IDL_IRQ_MOVE_REJECTED) fail("%s: move %d of bucket %d to slice %d rejected", what, moves, bucket, target);
    const BucketEntry entry = sim.read_bucket(bucket);
    if (entry.slice != target) fail("%s: bucket %d in slice %d after its move to slice %d", what, bucket, entry.slice, target);
    moves++;
    sim.run(static_cast<uint64_t>(r.range(gap_min, gap_max)));
  }
  if (moves % 2) {
    sim.move_bucket(bucket, home);
    const uint32_t status = sim.wait_irq(IDL_IRQ_RECONFIG_DONE | IDL_IRQ_MOVE_REJECTED, kMoveLimit, what);
    if (status & IDL_IRQ_MOVE_REJECTED) fail("%s: move of bucket %d home rejected", what, bucket);
    moves++;
  }
  return moves;
}

void lock_phase(Sim& sim, bool atomics, const std::vector<uint32_t>& seeds, uint64_t cycles, int gap_min, int gap_max,
                uint64_t from,
                std::vector<std::string>& failures) {
  const char* what = atomics ? "moves under atomics and partial writes" : "moves under partial writes";
  auto setup = [&] {
    sim.apb_write(IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu);
    sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
  };
  for (size_t k = 0; k < seeds.size(); k++) {
    const std::string label = std::string(what) + ", seed " + std::to_string(seeds[k]);
    run_case(sim, failures, label, [&] {
      const int bucket = static_cast<int>((seeds[k] * 29 + 7) % 256);
      const std::vector<uint64_t> lines = bucket_lines(bucket, 6, from + 0x100000 * k);
      // every line written whole first, so that every byte is known to the model and the lines start dirty
      std::vector<TxnP> first;
      for (size_t i = 0; i < lines.size(); i++) {
        first.push_back(sim.write(static_cast<int>(i % kPorts), 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
        sim.submit(first.back());
      }
      sim.wait_until([&] { return all_done(first); }, 20000, "first writes of the moving bucket");
      LockTraffic traffic(seeds[k], lines, atomics);
      sim.per_cycle = [&] { traffic.tick(sim); };
      Rng r(seeds[k] + 1);
      const uint64_t start = sim.now;
      const int moves = move_back_and_forth(sim, r, bucket, cycles, gap_min, gap_max, what);
      traffic.enabled = false;
      sim.drain(40000);
      sim.per_cycle = nullptr;
      printf("%s: seed %u bucket %d, %d moves in %llu cycles, %llu atomics, %llu partial writes\n", what, seeds[k], bucket,
             moves, (unsigned long long)(sim.now - start), (unsigned long long)traffic.atomics_sent,
             (unsigned long long)traffic.partials_sent);
      if (moves < 2 || traffic.partials_sent < 100 || (atomics && traffic.atomics_sent < 100)) {
        fail("harness: seed %u made only %d moves, %llu partial writes and %llu atomics", seeds[k], moves,
             (unsigned long long)traffic.partials_sent, (unsigned long long)traffic.atomics_sent);
      }
      sim.check_home_table(what);
    }, setup);
  }
}

void expect_reg(Sim& sim, uint32_t addr, uint32_t want, const char* what) {
  const uint32_t got = sim.apb_read(addr);
  if (got != want) fail("%s: register %#x reads %#x, expected %#x", what, addr, got, want);
}

}  // namespace

// A fill that does not install reopens its miss entry for the requests of its line that wait to replay, in
// rounds, and a request that cannot join a round closes it and leads the next one. Partitions 1 and 2 have
// empty masks, and the eight ports send reads and writes in partitions 0 to 2 to three pairs of lines of two
// buckets, round after round on fresh lines, with memory answering in 2 to 40 cycles. Every transaction
// must complete within the bound and every read must match the model.
IDL_TEST(reopened_round_refused_write, 801, any) {
  constexpr int kSeeds = 8;
  constexpr int kRounds = 12;
  constexpr int kRequests = 300;
  constexpr int kPortDepth = 16;
  auto setup = [&] {
    fast_memory(sim, 2, 40);
    sim.apb_write(IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu);
    sim.apb_write(reg_part_mask(1), 0);
    sim.apb_write(reg_part_mask(2), 0);
  };
  begin_faults(sim);
  setup();
  std::vector<std::string> failures;
  uint64_t issued = 0;
  for (int seed = 0; seed < kSeeds; seed++) {
    Rng r(0x5eed0000u + static_cast<uint64_t>(seed));
    for (int round = 0; round < kRounds; round++) {
      const int bucket = r.range(0, 127) * 2;
      const std::vector<uint64_t> lines = line_pairs(bucket, kRoundLines + 0x40000ull * (seed * kRounds + round));
      std::vector<TxnP> txns;
      char label[64];
      snprintf(label, sizeof label, "seed %d round %d (buckets %d and %d)", seed, round, bucket, bucket ^ 1);
      run_case(sim, failures, label, [&] {
        sim.per_cycle = [&] {
          for (int p = 0; p < kPorts && static_cast<int>(txns.size()) < kRequests; p++) {
            if (static_cast<int>(sim.masters[p].outstanding()) >= kPortDepth) continue;
            txns.push_back(round_request(sim, r, p, lines));
            sim.submit(txns.back());
          }
        };
        try {
          sim.wait_until([&] { return static_cast<int>(txns.size()) == kRequests; }, 40000, "requests of a round");
          sim.per_cycle = nullptr;
          sim.drain(40000);
        } catch (const TestFailure&) {
          print_open(txns, sim.now);
          throw;
        }
      }, setup);
      issued += txns.size();
    }
  }
  printf("%d seeds of %d rounds, %llu transactions, %zu rounds failed\n", kSeeds, kRounds, (unsigned long long)issued,
         failures.size());
  fail_cases(failures, kSeeds * kRounds, "rounds");
  sim.apb_write(reg_part_mask(1), 0xfff);
  sim.apb_write(reg_part_mask(2), 0xfff);
  sim.check_final_image(0);
}

// A partial write to a dirty line of a draining bucket is written through and leaves the line clean without
// a lock, and a later atomic or partial write to the clean line takes the ECC lock. One bucket moves back
// and forth between two slices, a few tens of cycles between moves, while every port sends single-line
// requests to six of its lines: half atomics and the rest partial and whole writes and reads, then, in a
// second phase, partial writes without atomics. The bucket map's counter and flip assertions must hold,
// every transaction must complete within the bound, and reads, atomics and the final image must match the
// model.
IDL_TEST(merge_report_foreign_lock, 802, any) {
  begin_faults(sim);
  fast_memory(sim, 20, 120);
  const std::vector<uint32_t> seeds = {11, 12, 13, 14, 15, 16, 17, 18};
  std::vector<std::string> with_atomics, without_atomics;
  lock_phase(sim, true, seeds, 3000, 10, 60, kLockLines, with_atomics);
  lock_phase(sim, false, seeds, 3000, 10, 60, kLockLines + 0x1000000, without_atomics);
  printf("%zu of %zu seeds failed with atomics, %zu without\n", with_atomics.size(), seeds.size(), without_atomics.size());
  fail_cases(with_atomics, static_cast<int>(seeds.size()), "seeds with atomics");
  fail_cases(without_atomics, static_cast<int>(seeds.size()), "seeds of partial writes alone");
  sim.check_final_image(1);
}

// A build with fewer slices keeps the register map, and the fields of the slices it leaves out read zero:
// RSV_ENABLE after reset and after writes of all ones and zero, the powered, initialized, in-service and
// walk-running bits, and the event and usage counters of absent slices after traffic.
IDL_TEST(absent_slice_fields, 803, any) {
  begin_faults(sim);
  const uint32_t present = static_cast<uint32_t>((1ull << sim.opt.num_slices) - 1);
  expect_reg(sim, kRegRsvEnable, present & IDL_RSV_ENABLE_RESET, "RSV_ENABLE after reset");
  sim.apb_write(kRegRsvEnable, 0xFFFFFFFFu);
  expect_reg(sim, kRegRsvEnable, present, "RSV_ENABLE after writing all ones");
  sim.apb_write(kRegRsvEnable, 0);
  expect_reg(sim, kRegRsvEnable, 0, "RSV_ENABLE after writing zero");
  sim.apb_write(kRegRsvEnable, 0xFFFFFFFFu, 0x2);
  expect_reg(sim, kRegRsvEnable, present & 0xFF00u, "RSV_ENABLE after writing ones to byte 1 alone");
  sim.apb_write(kRegRsvEnable, 0xFFFFFFFFu);
  expect_reg(sim, kRegRsvEnable, present, "RSV_ENABLE after writing all ones again");
  expect_reg(sim, IDL_REG_SLICE_STATUS, present << IDL_SLICE_STATUS_TAGS_READY_SHIFT | present << IDL_SLICE_STATUS_POWERED_SHIFT,
             "SLICE_STATUS");
  expect_reg(sim, IDL_REG_SLICE_SERVICE, present, "SLICE_SERVICE with no walk");

  // traffic on lines of every slice, with a slow walk of the last slice running meanwhile
  Traffic traffic(sim.opt.seed);
  for (int s = 0; s < sim.opt.num_slices; s++) {
    for (int k = 0; k < 8; k++) traffic.lines.push_back(slice_set_line(sim, s, (5 * k + s) % sim.opt.sets, k, kRegTrafficLines));
  }
  sim.per_cycle = [&] { traffic.tick(sim); };
  WalkSpec walk;
  walk.op = IDL_WALK_OP_CLEAN;
  walk.filter = IDL_WALK_FILTER_ALL;
  walk.slice = sim.opt.num_slices - 1;
  walk.steal = 15;
  sim.apb_write(IDL_REG_WALK_STATUS, 0xffffffff);
  sim.start_walk(walk);
  sim.run(8);
  expect_reg(sim, IDL_REG_SLICE_SERVICE, present | 1u << (IDL_SLICE_SERVICE_WALK_BUSY_SHIFT + walk.slice),
             "SLICE_SERVICE with a walk of the last slice");
  sim.wait_walk_done(walk.slice, kMoveLimit);
  sim.run(2000);
  traffic.enabled = false;
  sim.drain();
  sim.per_cycle = nullptr;
  expect_reg(sim, IDL_REG_WALK_STATUS, 0, "WALK_STATUS after the walk was collected");
  expect_reg(sim, kRegRsvEnable, present, "RSV_ENABLE after traffic");
  expect_reg(sim, IDL_REG_SLICE_SERVICE, present, "SLICE_SERVICE after the walk");
  uint32_t accesses = 0;
  for (int s = 0; s < static_cast<int>(IDL_NUM_SLICES); s++) {
    for (int e = 0; e < static_cast<int>(IDL_NUM_EVENTS); e++) {
      const uint32_t count = sim.apb_read(reg_event(s, e));
      if (s >= sim.opt.num_slices && count) fail("EVENT[%d][%d] of an absent slice reads %u", s, e, count);
      if (e == IDL_EVENT_ACCESS) accesses += count;
    }
    if (s >= sim.opt.num_slices) {
      expect_reg(sim, IDL_REG_USAGE_CUR(s), 0, "USAGE_CUR of an absent slice");
      expect_reg(sim, IDL_REG_USAGE_LAST(s), 0, "USAGE_LAST of an absent slice");
    }
  }
  if (accesses < 1000) fail("harness: only %u accesses counted by the present slices", accesses);
  const std::vector<BucketEntry> table = sim.read_bucket_table();
  for (int b = 0; b < static_cast<int>(IDL_NUM_BUCKETS); b++) {
    if (table[b].slice >= sim.opt.num_slices) fail("bucket %d maps to absent slice %d", b, table[b].slice);
  }
  sim.check_final_image(2);
}

}  // namespace idl
