#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "ecc_hook.h"
#include "idl_regs.h"
#include "regs.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kReplayLines = 0x900000000ull / kLineBytes;  // lines with an uncorrectable word
constexpr uint64_t kQuietLines = 0x940000000ull / kLineBytes;   // dirty lines left alone during a walk
constexpr uint64_t kBusyLines = 0x980000000ull / kLineBytes;    // background traffic

// Limits the specification leaves open, chosen for the reduced build.
constexpr uint64_t kSequenceLimit = 200000;  // cycles for one power-down, power-up or move
constexpr uint64_t kStopLimit = 20000;       // cycles from RECONFIG_DONE of a power-down to Q_STOPPED
constexpr uint32_t kLongPeriod = 0xFFFFFFFFu;
constexpr int kSlowSteal = 15;

uint32_t event(Sim& sim, int slice, int e) { return sim.apb_read(reg_event(slice, e)); }

// One DR-1 case on a clean line X alone in way 0 of an empty set, with word 5 uncorrectable. W1 writes word 0,
// its ECC result sends it back to run as a miss, and the younger request must still come after it.
struct ReplayCase {
  int slice;
  int set;
  int delay;
  bool after_b;  // the younger request is a read issued once W1's B arrived, else a same-ID write
};

void replay_case(Sim& sim, const ReplayCase& c, uint64_t* b_latency) {
  const uint64_t x = slice_set_line(sim, c.slice, c.set, 0, kReplayLines);
  finish_txn(sim, sim.read(0, 0, x * kLineBytes, 1, 5));
  sim.run(100);
  inject_error(c.slice, c.set, 0, 5, 9, 50);
  const uint32_t uncorr0 = event(sim, c.slice, IDL_EVENT_ECC_UNCORR);

  TxnP w1 = sim.write(0, 1, x * kLineBytes, 0, 3, kIncr, 0, sim.rng, 100);
  sim.submit(w1);
  TxnP younger;
  if (c.after_b) {
    sim.wait_until([&] { return w1->b_rx; }, 40000, "B of the partial write");
    *b_latency = std::max(*b_latency, w1->t_done - w1->t_accept);
    sim.run(static_cast<uint64_t>(c.delay));
    younger = sim.read(1 + c.delay % 7, 3, x * kLineBytes, 1, 5);
  } else {
    sim.run(static_cast<uint64_t>(c.delay));
    // bytes 2 and 3 of word 0, which W1 also writes
    younger = sim.write(0, 1, x * kLineBytes + 2, 0, 1, kIncr, 0, sim.rng, 100);
  }
  sim.submit(younger);
  sim.wait_until([&] { return w1->done && younger->done; }, 40000, "both requests");
  if (c.after_b && younger->t_accept <= w1->t_done) fail("harness: the read's address preceded the B of the write");

  // the later read is ordered after both, so the model holds it to W1 and the younger write
  finish_txn(sim, sim.read(2, 4, x * kLineBytes, 1, 5));
  const uint32_t uncorr = event(sim, c.slice, IDL_EVENT_ECC_UNCORR) - uncorr0;
  if (uncorr != 1) {
    fail("slice %d set %d delay %d: ECC_UNCORR counted %u reads with an uncorrectable word, expected W1's one", c.slice,
         c.set, c.delay, uncorr);
  }
}

void begin_sequences(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, kLongPeriod);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
  sim.apb_write(IDL_REG_WALK_STATUS, 0xffffffff);
}

// lines of one slice under the reset table, one per set and then further rounds
std::vector<uint64_t> slice_lines(const Sim& sim, int slice, int count, uint64_t from) {
  std::vector<uint64_t> lines;
  for (int k = 0; k < count; k++) lines.push_back(slice_set_line(sim, slice, k % sim.opt.sets, k / sim.opt.sets, from));
  return lines;
}

// whole-line writes and 8-byte writes in turn, waited for one by one so that background traffic may run
void write_lines(Sim& sim, const std::vector<uint64_t>& lines) {
  std::vector<TxnP> writes;
  for (size_t i = 0; i < lines.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    if (i % 2) {
      writes.push_back(sim.write(port, 1, lines[i] * kLineBytes + 8 * (i % 8), 0, 3, kIncr, 0, sim.rng, 100));
    } else {
      writes.push_back(sim.write(port, 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
    }
    sim.submit(writes.back());
  }
  sim.wait_until([&] { return std::all_of(writes.begin(), writes.end(), [](const TxnP& x) { return x->done; }); }, 100000,
                 "writes of the walked lines");
  sim.run(500);
}

// A firmware walk of one slice meets a sequence whose own walk needs that slice. The buckets named by
// watched must not be HELD or flipped while the firmware walk runs, WALK_DONE must come first and
// RECONFIG_DONE after it, and the sequence's own walk sets neither WALK_DONE nor a WALK_STATUS bit.
struct RaceResult {
  uint64_t walk_done = kNever;
  uint64_t reconfig_done = kNever;
  int draining_seen = 0;  // bucket reads that found a watched bucket DRAINING while the firmware walk ran
};

RaceResult watch_race(Sim& sim, int walk_slice, const std::vector<int>& watched, int old_slice,
                      const std::vector<uint64_t>& quiet, uint64_t walk_start, const char* what) {
  RaceResult result;
  const uint32_t done_bit = 1u << walk_slice;
  const uint64_t start = sim.now;
  size_t next = 0;
  while (result.reconfig_done == kNever) {
    if (sim.now - start > kSequenceLimit) {
      fail("%s: no RECONFIG_DONE within %llu cycles (SEQ_STATUS %#x, WALK_STATUS %#x)", what,
           (unsigned long long)kSequenceLimit, sim.apb_read(IDL_REG_SEQ_STATUS), sim.apb_read(IDL_REG_WALK_STATUS));
    }
    if (result.walk_done == kNever) {
      // a bucket read between two reads of WALK_STATUS that both find the walk running
      const uint32_t before = sim.apb_read(IDL_REG_WALK_STATUS);
      const int bucket = watched[next++ % watched.size()];
      const BucketEntry entry = sim.read_bucket(bucket);
      const uint32_t after = sim.apb_read(IDL_REG_WALK_STATUS);
      if (after & (done_bit << IDL_WALK_STATUS_REFUSED_SHIFT)) fail("%s: the firmware walk was refused", what);
      if (!(before & done_bit) && !(after & done_bit)) {
        if (entry.slice != old_slice || entry.state == IDL_BUCKET_STATE_HELD) {
          fail("%s: bucket %d in slice %d state %d while the firmware walk of slice %d runs", what, bucket, entry.slice,
               entry.state, walk_slice);
        }
        result.draining_seen += entry.state == IDL_BUCKET_STATE_DRAINING;
      }
      if (after & done_bit) {
        result.walk_done = sim.now;
        const uint32_t irq = sim.apb_read(IDL_REG_IRQ_STATUS);
        if (!(irq & IDL_IRQ_WALK_DONE)) fail("%s: WALK_STATUS shows the walk done, IRQ_STATUS %#x lacks WALK_DONE", what, irq);
        const size_t checked = sim.check_memory_latest(quiet, walk_start, what);
        if (checked != quiet.size()) fail("%s: harness: %zu of %zu quiet lines were written", what, quiet.size() - checked, quiet.size());
        sim.apb_write(IDL_REG_WALK_STATUS, done_bit);
        sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_WALK_DONE);
      }
    }
    const uint32_t irq = sim.apb_read(IDL_REG_IRQ_STATUS);
    if (irq & (IDL_IRQ_CMD_REFUSED | IDL_IRQ_MOVE_REJECTED)) fail("%s: refused or rejected (IRQ_STATUS %#x)", what, irq);
    if (irq & IDL_IRQ_RECONFIG_DONE) {
      const uint32_t walk = sim.apb_read(IDL_REG_WALK_STATUS);
      if (result.walk_done == kNever && !(walk & done_bit)) {
        fail("%s: RECONFIG_DONE while the firmware walk of slice %d still runs (WALK_STATUS %#x)", what, walk_slice, walk);
      }
      if (result.walk_done == kNever) fail("%s: WALK_DONE and RECONFIG_DONE seen in one poll, their order is unknown", what);
      result.reconfig_done = sim.now;
      sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_RECONFIG_DONE);
    }
    sim.run(4);
  }
  sim.run(64);
  const uint32_t walk_status = sim.apb_read(IDL_REG_WALK_STATUS);
  if (walk_status) fail("%s: WALK_STATUS %#x after the sequence, whose own walks set no bit", what, walk_status);
  const uint32_t irq = sim.apb_read(IDL_REG_IRQ_STATUS);
  if (irq & IDL_IRQ_WALK_DONE) fail("%s: WALK_DONE set again after the firmware walk (IRQ_STATUS %#x)", what, irq);
  if (result.draining_seen == 0) fail("%s: harness: no watched bucket was seen DRAINING while the firmware walk ran", what);
  printf("%s: WALK_DONE %llu cycles and RECONFIG_DONE %llu cycles after the walk start, %d DRAINING reads\n", what,
         (unsigned long long)(result.walk_done - walk_start), (unsigned long long)(result.reconfig_done - walk_start),
         result.draining_seen);
  return result;
}

WalkSpec whole_slice_walk(int slice, int op) {
  WalkSpec walk;
  walk.op = op;
  walk.filter = IDL_WALK_FILTER_ALL;
  walk.slice = slice;
  walk.steal = kSlowSteal;
  return walk;
}

std::vector<int> home_buckets(const Sim& sim, int slice) {
  std::vector<int> buckets;
  for (int b = slice; b < 256; b += sim.opt.num_slices) buckets.push_back(b);
  return buckets;
}

void expect_table(Sim& sim, const std::vector<int>& buckets, int slice, const char* what) {
  for (int b : buckets) {
    const BucketEntry entry = sim.read_bucket(b);
    if (entry.slice != slice || entry.state != IDL_BUCKET_STATE_NORMAL) {
      fail("%s: bucket %d in slice %d state %d, expected NORMAL in slice %d", what, b, entry.slice, entry.state, slice);
    }
  }
}

}  // namespace

// DR-1, the replay-table entry kept until stage 4: a younger request to X meets W1 while W1 holds its ECC lock
// or re-enters the replay table from its ECC result. Younger reads follow W1's B by 0 to 15 cycles and younger
// same-ID writes follow W1's address by 0 to 27 cycles, one case per line, so that one of them leaves the
// table in the cycle W1's result puts W1 back. Each must come after W1 in the line's order.
IDL_TEST(dr1_replay_reentry_ecc, 601, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  std::vector<ReplayCase> cases;
  for (int d = 0; d < 16; d++) cases.push_back({0, 0, d, true});
  for (int d = 0; d < 28; d++) cases.push_back({0, 0, d, false});
  uint64_t b_latency = 0;
  for (size_t i = 0; i < cases.size(); i++) {
    cases[i].slice = static_cast<int>(i % static_cast<size_t>(sim.opt.num_slices));
    cases[i].set = 8 + static_cast<int>(i / static_cast<size_t>(sim.opt.num_slices));
    if (cases[i].set >= sim.opt.sets) fail("harness: too few sets for %zu cases", cases.size());
    replay_case(sim, cases[i], &b_latency);
    if (i % 8 == 7) printf("%zu cases done at cycle %llu\n", i + 1, (unsigned long long)sim.now);
  }
  printf("%zu cases, the partial write's B came at most %llu cycles after its address\n", cases.size(),
         (unsigned long long)b_latency);
  sim.check_final_image(5);
}

// DR-17: firmware walks started just before a power-down of the slice they walk, a return of buckets to a
// powered-up slice out of the host they walk, and a firmware move out of the slice they walk. Every
// firmware walk finishes with WALK_DONE and memory holding its lines, and the sequence's walk, and with it
// every hold and flip, waits for it.
IDL_TEST(fw_walk_races_power_down, 602, any) {
  begin_sequences(sim);
  const int kDown = scaled_slice(sim, 5), kMoveFrom = scaled_slice(sim, 9), kMoveTo = scaled_slice(sim, 3);
  const int kMoved = kMoveFrom + 16;
  Traffic traffic(sim.opt.seed);
  for (uint64_t line = kBusyLines; traffic.lines.size() < 256; line += 5) traffic.lines.push_back(line);
  traffic.max_outstanding = 4;
  traffic.ids = 4;
  sim.per_cycle = [&] { traffic.tick(sim); };

  // power-down of slice 5 while a firmware clean walk of slice 5 runs
  const std::vector<uint64_t> down_lines = slice_lines(sim, kDown, 2 * sim.opt.sets, kQuietLines);
  write_lines(sim, down_lines);
  uint64_t walk_start = sim.now;
  sim.start_walk(whole_slice_walk(kDown, IDL_WALK_OP_CLEAN));
  sim.power_down(kDown);
  watch_race(sim, kDown, home_buckets(sim, kDown), kDown, down_lines, walk_start, "power-down during a walk");
  sim.wait_until([&] { return sim.qch[kDown].state() == QChannelModel::kStopped; }, kStopLimit, "Q_STOPPED");
  for (int b : home_buckets(sim, kDown)) {
    const BucketEntry entry = sim.read_bucket(b);
    if (entry.slice == kDown || entry.state != IDL_BUCKET_STATE_NORMAL) {
      fail("after the power-down: bucket %d in slice %d state %d", b, entry.slice, entry.state);
    }
  }

  // return of slice 5's buckets while a firmware clean and invalidate walk runs on the host of the first of
  // them; a period end during the power-down may have spread them over several hosts
  const int host = sim.read_bucket(kDown).slice;
  std::vector<int> hosted;
  std::vector<uint64_t> host_lines = slice_lines(sim, host, sim.opt.sets, kQuietLines + 0x100000);
  for (int b : home_buckets(sim, kDown)) {
    if (sim.read_bucket(b).slice != host) continue;
    hosted.push_back(b);
    const std::vector<uint64_t> lines = bucket_lines(b, 4, kQuietLines + 0x200000);
    host_lines.insert(host_lines.end(), lines.begin(), lines.end());
  }
  write_lines(sim, host_lines);
  walk_start = sim.now;
  sim.start_walk(whole_slice_walk(host, IDL_WALK_OP_CLEAN_INV));
  sim.power_up(kDown);
  watch_race(sim, host, hosted, host, host_lines, walk_start, "return during a walk of the host");
  expect_table(sim, home_buckets(sim, kDown), kDown, "after the power-up");
  if (!((sim.in_service() >> kDown) & 1)) fail("slice %d not in service after its power-up", kDown);

  // firmware move of bucket 25 out of slice 9 while a firmware clean walk of slice 9 runs
  std::vector<uint64_t> move_lines = slice_lines(sim, kMoveFrom, sim.opt.sets, kQuietLines + 0x300000);
  const std::vector<uint64_t> moved = bucket_lines(kMoved, 16, kQuietLines + 0x400000);
  move_lines.insert(move_lines.end(), moved.begin(), moved.end());
  write_lines(sim, move_lines);
  walk_start = sim.now;
  sim.start_walk(whole_slice_walk(kMoveFrom, IDL_WALK_OP_CLEAN));
  sim.move_bucket(kMoved, kMoveTo);
  watch_race(sim, kMoveFrom, {kMoved}, kMoveFrom, move_lines, walk_start, "move during a walk");
  expect_table(sim, {kMoved}, kMoveTo, "after the move");

  sim.move_bucket(kMoved, kMoveFrom);
  sim.wait_reconfig_done(kSequenceLimit);
  traffic.enabled = false;
  quiesce(sim);
  sim.per_cycle = nullptr;
  sim.check_home_table("at the end");
  sim.check_final_image(6);
}

}  // namespace idl
