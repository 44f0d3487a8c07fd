#include <algorithm>
#include <cstdio>
#include <vector>

#include "ecc_hook.h"
#include "idl_regs.h"
#include "regs.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kCornerLines = 0x740000000ull / kLineBytes;  // lines under test
constexpr uint64_t kPusherLines = 0x760000000ull / kLineBytes;  // lines that push them out of a set
constexpr uint64_t kSequenceLimit = 200000;
constexpr uint64_t kStopLimit = 20000;
constexpr uint64_t kStallCycles = 2500;
constexpr uint64_t kStallLimit = 8000;

void begin(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
}

void wait_done(Sim& sim, const char* what) {
  const uint32_t irq = sim.wait_irq(IDL_IRQ_RECONFIG_DONE, kSequenceLimit, what);
  if (irq & (IDL_IRQ_CMD_REFUSED | IDL_IRQ_MOVE_REJECTED)) fail("%s: refused or rejected (IRQ_STATUS %#x)", what, irq);
}

bool all_accepted(const std::vector<TxnP>& txns) {
  return std::all_of(txns.begin(), txns.end(), [](const TxnP& x) { return x->accepted; });
}

// count lines of one bucket at or after from, each in a set of its own
std::vector<uint64_t> bucket_lines_apart(const Sim& sim, int bucket, int count, uint64_t from) {
  std::vector<uint64_t> lines;
  std::vector<bool> used(sim.opt.sets, false);
  for (uint64_t line = from; static_cast<int>(lines.size()) < count; line++) {
    if (bucket_of(line) != bucket || used[set_of(sim, line)]) continue;
    used[set_of(sim, line)] = true;
    lines.push_back(line);
  }
  return lines;
}

// lines of one bucket in one set
std::vector<uint64_t> bucket_set_lines(const Sim& sim, int bucket, int set, int count, uint64_t from) {
  std::vector<uint64_t> lines;
  for (uint64_t line = from; static_cast<int>(lines.size()) < count; line++) {
    if (bucket_of(line) == bucket && set_of(sim, line) == set) lines.push_back(line);
  }
  return lines;
}

// memory's copy of a line against the model's settled value
void check_line(Sim& sim, uint64_t line, const char* what) {
  for (int b = 0; b < kLineBytes; b++) {
    const uint64_t addr = line * kLineBytes + b;
    uint8_t want;
    if (!sim.model.settled_value(addr, &want)) fail("%s: model value of byte %#llx is ambiguous", what, (unsigned long long)addr);
    if (sim.mem_byte(addr) != want) {
      fail("%s: memory byte %d of line %#llx is %02x, expected %02x", what, b, (unsigned long long)line, sim.mem_byte(addr), want);
    }
  }
}

// the first write of the line that memory applied at or after t, and no fetch of it between t and then
uint64_t check_no_fetch_before_write(const Sim& sim, uint64_t line, uint64_t t, const char* what) {
  const MemModel& mem = sim.mems[mem_port_of(line)];
  uint64_t written = kNever;
  for (size_t i = 0; i < mem.write_log.size(); i++) {
    if (mem.write_log[i] == line && mem.write_time[i] >= t) {
      written = mem.write_time[i];
      break;
    }
  }
  if (written == kNever) fail("%s: dirty line %#llx never written to memory", what, (unsigned long long)line);
  for (const auto& [read_line, time] : mem.read_log) {
    if (read_line == line && time >= t && time < written) {
      fail("%s: fetch of line %#llx at cycle %llu before its write-back was applied at cycle %llu", what,
           (unsigned long long)line, (unsigned long long)time, (unsigned long long)written);
    }
  }
  return written;
}

}  // namespace

// DR-2 with atomics. Dirty X is pushed out of its set into a stalled memory write channel, so its write-back
// waits in the write-back buffer, then an AtomicLoad ADD (and, for a second line, an AtomicStore ADD) of X
// misses. Its fetch must wait for the write-back: the atomic returns the dirty data, and memory ends with
// the sum over it.
IDL_TEST(dr2_atomic_behind_writeback, 611, any) {
  begin(sim);
  const int slice = scaled_slice(sim, 6);
  const int sets[] = {9, 10};
  for (int round = 0; round < 2; round++) {
    const bool returns = round == 0;
    const char* what = returns ? "AtomicLoad behind a held write-back" : "AtomicStore behind a held write-back";
    const int set = sets[round];
    const uint64_t x = slice_set_line(sim, slice, set, 0, kCornerLines);
    finish_txn(sim, sim.write(0, 1, x * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
    quiesce(sim);

    stall_writes(sim, true);
    const uint64_t t0 = sim.now;
    std::vector<TxnP> pushers;
    for (int i = 0; i < 60; i++) {
      pushers.push_back(sim.read(1 + i % 7, i % 8, slice_set_line(sim, slice, set, i, kPusherLines) * kLineBytes, 0, 5));
      sim.submit(pushers.back());
    }
    // the reads may wait behind the stalled write channel
    const uint64_t give_up = sim.now + 20000;
    while (!all_done(pushers) && sim.now < give_up) sim.step();
    if (memory_writes_of(sim, x) != 0) fail("%s: line written to memory during the stall", what);

    TxnP atomic = atomic_add8(sim, sim.rng, 0, 2, x * kLineBytes + 8 * (round + 1), returns);
    sim.submit(atomic);
    sim.wait_until([&] { return atomic->accepted; }, 2000, "atomic address");
    TxnP behind = sim.read(0, 3, x * kLineBytes, 1, 5);
    sim.submit(behind);
    sim.run(kStallCycles);
    stall_writes(sim, false);
    sim.wait_until([&] { return atomic->done && behind->done; }, 20000, "the atomic and the read behind it");
    quiesce(sim);
    check_no_fetch_before_write(sim, x, t0, what);

    // out again, and memory's copy holds the sum
    for (int i = 60; i < 120; i++) sim.submit(sim.read(1 + i % 7, i % 8, slice_set_line(sim, slice, set, i, kPusherLines) * kLineBytes, 0, 5));
    quiesce(sim, 1000);
    if (memory_writes_of(sim, x) < 2) fail("%s: the atomic's result never reached memory", what);
    if (sim.check_memory_latest({x}, sim.now, what) != 1) fail("harness: line %#llx not checked", (unsigned long long)x);
    check_line(sim, x, what);
  }
  sim.check_image_by_readback(0);
}

// DR-7 under a drain. Clean line X of a DRAINING bucket holds an uncorrectable word. A partial write to
// another word invalidates X and is written through with its own bytes only, a partial write that covers the
// bad word does the same, and an AtomicLoad ADD works on memory's good copy. Memory never receives the bad
// word or poison, a later read of X gets memory's data with the write and no SLVERR, and the merge read is
// counted in ECC_UNCORR.
IDL_TEST(dr7_drain_write_clean_uncorrectable, 612, any) {
  begin(sim);
  constexpr int kBucket = 22;
  const int home = kBucket % sim.opt.num_slices;
  const int target = (home + 1) % sim.opt.num_slices;
  constexpr int kBadWord = 5;
  struct Case {
    int word;  // written or added word
    int bad_word;
    bool atomic;
    const char* what;
  };
  const Case cases[] = {
      {0, kBadWord, false, "partial write beside the bad word"},
      {kBadWord, kBadWord, false, "partial write over the bad word"},
      {1, kBadWord, true, "AtomicLoad beside the bad word"},
  };
  constexpr int kCases = 3;
  const std::vector<uint64_t> lines = bucket_lines_apart(sim, kBucket, kCases, kCornerLines);
  // each line alone in its set sits in way 0
  for (uint64_t line : lines) finish_txn(sim, sim.read(1, 1, line * kLineBytes, 1, 5));
  quiesce(sim);
  for (int c = 0; c < kCases; c++) inject_error(home, set_of(sim, lines[c]), 0, cases[c].bad_word, 9, 50);
  sim.apb_write(IDL_REG_ERR_INFO, IDL_ERR_INFO_VALID);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);

  // all three at once, while the firmware walk still holds the move's walks back
  hold_draining(sim, kBucket, target);
  stall_writes(sim, false);
  const uint32_t uncorr0 = sim.apb_read(reg_event(home, IDL_EVENT_ECC_UNCORR));
  std::vector<TxnP> requests;
  for (int c = 0; c < kCases; c++) {
    const uint64_t addr = lines[c] * kLineBytes + 8 * cases[c].word;
    requests.push_back(cases[c].atomic ? atomic_add8(sim, sim.rng, 2 + c, 4, addr, true) : sim.write(2 + c, 4, addr, 0, 3, kIncr, 0, sim.rng, 100));
    sim.submit(requests.back());
  }
  sim.wait_until([&] { return all_done(requests); }, 20000, "the requests to the bad lines");
  if (sim.read_bucket(kBucket).state != IDL_BUCKET_STATE_DRAINING) fail("harness: bucket %d left DRAINING before the requests completed", kBucket);
  quiesce(sim);
  for (int c = 0; c < kCases; c++) {
    const uint64_t line = lines[c];
    const char* what = cases[c].what;
    if (memory_writes_of(sim, line) == 0) fail("%s: nothing written through to memory", what);
    if (sim.mems[mem_port_of(line)].poisoned(line)) fail("%s: memory's copy written with AWUSER poison", what);
    if (sim.check_memory_latest({line}, sim.now, what) != 1) fail("harness: line %#llx not checked", (unsigned long long)line);
    check_line(sim, line, what);
    printf("%s: %zu writes of the line in memory\n", what, memory_writes_of(sim, line));
  }
  // an atomic that hits a clean line of a draining bucket need not read the array
  const uint32_t uncorr = sim.apb_read(reg_event(home, IDL_EVENT_ECC_UNCORR)) - uncorr0;
  printf("ECC_UNCORR counted %u\n", uncorr);
  if (uncorr < 2 || uncorr > 3) fail("ECC_UNCORR counted %u for two partial writes and an atomic on bad lines", uncorr);
  // memory's good copy comes back without error
  for (int c = 0; c < kCases; c++) finish_txn(sim, sim.read(5, 5, lines[c] * kLineBytes, 1, 5));
  if (!(sim.apb_read(IDL_REG_IRQ_STATUS) & IDL_IRQ_ECC_UNCORR)) fail("IRQ_STATUS without ECC_UNCORR");
  wait_done(sim, "move of the draining bucket");
  sim.wait_walk_done(home, kSequenceLimit);
  quiesce(sim);
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  sim.move_bucket(kBucket, home);
  wait_done(sim, "move back");
  sim.check_final_image(3);
}

// DR-5 on a return. A slice is powered down, so its first home bucket lives in the lowest slice, where 12
// lines of it fill one set dirty. The slice is powered up with the memory write channel stalled and slow
// walks, and while the bucket drains out of its host, 48 fills of other buckets push its dirty lines out of
// the set into the held write-back buffer. Reads of those lines follow the flip at once: none may fetch its
// line before the write-back, and each returns the dirty data.
IDL_TEST(dr5_return_evictions, 613, any) {
  begin(sim);
  const int slice = scaled_slice(sim, 4);
  const int bucket = slice;  // first home bucket to return
  const int set = 21;
  sim.power_down(slice);
  wait_done(sim, "power-down");
  sim.wait_until([&] { return sim.qch[slice].state() == QChannelModel::kStopped; }, kStopLimit, "Q_STOPPED");
  const int host = sim.read_bucket(bucket).slice;
  if (host == slice) fail("bucket %d still in slice %d after its power-down", bucket, slice);

  const std::vector<uint64_t> lines = bucket_set_lines(sim, bucket, set, 12, kCornerLines + 0x100000);
  for (size_t i = 0; i < lines.size(); i++) sim.submit(sim.write(static_cast<int>(i % kPorts), 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);

  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  stall_writes(sim, true);
  const uint64_t t0 = sim.now;
  sim.power_up(slice);
  sim.wait_until([&] { return sim.read_bucket(bucket).state == IDL_BUCKET_STATE_DRAINING; }, 20000, "first returning bucket DRAINING");
  for (int i = 0; i < 48; i++) {
    const uint64_t other = slice_set_line(sim, host, set, i, kPusherLines + 0x100000);
    sim.submit(sim.read(1 + i % 7, 8 + i % 8, other * kLineBytes, 1, 5));
  }
  uint64_t flip = kNever;
  size_t issued = 0;
  while (issued < lines.size()) {
    if (flip == kNever && sim.read_bucket(bucket).slice == slice) flip = sim.now;
    if (flip != kNever) sim.submit(sim.read(0, 2, lines[issued++] * kLineBytes, 1, 5));
    if (sim.mems[0].stall_writes && sim.now - t0 > kStallLimit) stall_writes(sim, false);
    if (sim.now - t0 > kSequenceLimit) fail("bucket %d never flipped back to slice %d", bucket, slice);
  }
  const bool flip_in_stall = sim.mems[0].stall_writes;
  sim.run(300);
  stall_writes(sim, false);
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  printf("flip %llu cycles after the power-up command, %s the write stall\n", (unsigned long long)(flip - t0),
         flip_in_stall ? "during" : "after");
  wait_done(sim, "power-up");
  quiesce(sim);
  for (uint64_t line : lines) check_no_fetch_before_write(sim, line, t0, "return under evictions");
  if (sim.check_memory_latest(lines, t0, "memory after the return") != lines.size()) fail("harness: lines written during the return");
  sim.check_home_table("after the power-up");
  sim.check_final_image(2);
}

// Global reset alone: with the block idle, reset for 16 cycles and then for 2, and a read and a write on
// every port offered in the first cycle after it. Every address is taken in that cycle and served once the
// tags are initialized.
IDL_TEST(reset_idle_first_cycle, 614, any) {
  begin(sim);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 16; i++) lines.push_back(kCornerLines + 0x200000 + 37 * i);
  for (size_t i = 0; i < lines.size(); i++) sim.submit(sim.write(static_cast<int>(i % kPorts), 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);
  const int lengths[] = {16, 2};
  for (int length : lengths) {
    sim.global_reset(length);
    std::vector<TxnP> first;
    for (int p = 0; p < kPorts; p++) {
      first.push_back(sim.read(p, 0, lines[p] * kLineBytes, 1, 5));
      first.push_back(sim.write(p, 0, lines[p + 8] * kLineBytes + 8 * p, 0, 3, kIncr, 0, sim.rng, 100));
    }
    for (const TxnP& x : first) sim.submit(x);
    sim.step();
    if (!all_accepted(first)) fail("reset of %d cycles: an address offered in the first cycle after it was not taken", length);
    sim.wait_tags_ready();
    sim.drain();
    for (int s = 0; s < sim.opt.num_slices; s++) {
      if (sim.qch[s].state() != QChannelModel::kRun) fail("slice %d Q-channel in %s after reset", s, QChannelModel::state_name(sim.qch[s].state()));
    }
    sim.check_home_table("after an idle reset");
  }
  sim.check_image_by_readback(1);
}

// The slice reset alone: a power-down and power-up of one slice with no other traffic, with reads and writes
// of its home buckets' lines offered on every port in each of the 16 cycles after qacceptn rises, which
// covers the first cycle after the slice leaves reset, and on the first two buckets to come back as soon as
// they are seen back. Every home bucket returns and keeps its data.
IDL_TEST(slice_power_cycle_alone, 615, any) {
  begin(sim);
  const int slice = scaled_slice(sim, 8);
  std::vector<uint64_t> markers;
  for (int b = slice; b < 256; b += sim.opt.num_slices) markers.push_back(bucket_lines(b, 1, kCornerLines + 0x300000).front());
  for (size_t i = 0; i < markers.size(); i++) sim.submit(sim.write(static_cast<int>(i % kPorts), 1, markers[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);

  sim.power_down(slice);
  wait_done(sim, "power-down");
  sim.wait_until([&] { return sim.qch[slice].state() == QChannelModel::kStopped; }, kStopLimit, "Q_STOPPED");
  if ((sim.powered() >> slice) & 1) fail("slice %d shown powered in Q_STOPPED", slice);
  sim.run(200);

  sim.power_up(slice);
  sim.wait_until([&] { return sim.qch[slice].state() == QChannelModel::kRun; }, kStopLimit, "qacceptn high");
  std::vector<TxnP> around;
  for (int cycle = 0; cycle < 16; cycle++) {
    const uint64_t read_line = markers[(2 * cycle) % markers.size()];
    const uint64_t write_line = markers[(2 * cycle + 1) % markers.size()];
    around.push_back(sim.read(cycle % kPorts, 2, read_line * kLineBytes, 1, 5));
    around.push_back(sim.write((cycle + 4) % kPorts, 3, write_line * kLineBytes + 4 * (cycle % 16), 0, 2, kIncr, 0, sim.rng, 100));
    sim.submit(around[around.size() - 2]);
    sim.submit(around.back());
    sim.step();
  }
  sim.wait_until([&] { return all_accepted(around); }, 200, "addresses offered as the slice left reset");

  // the first two buckets to return, read and written as soon as a table poll shows them back
  for (int b = slice; b < slice + 2 * sim.opt.num_slices; b += sim.opt.num_slices) {
    sim.wait_until([&] { return sim.read_bucket(b).slice == slice; }, kSequenceLimit, "a home bucket back");
    const uint64_t line = markers[b / sim.opt.num_slices];
    sim.submit(sim.read(6, 6, line * kLineBytes, 1, 5));
    sim.submit(sim.write(7, 7, line * kLineBytes + 8, 0, 3, kIncr, 0, sim.rng, 100));
  }
  wait_done(sim, "power-up");
  sim.drain();
  if (!((sim.powered() >> slice) & 1)) fail("slice %d not shown powered after its power-up", slice);
  if (!((sim.in_service() >> slice) & 1)) fail("slice %d not in service after its power-up", slice);
  sim.check_home_table("after the power cycle");
  sim.check_final_image(4);
}

// DR-13: a slice full of dirty lines powers down while eight ports send half writes, most of them partial, to
// its filled lines, to uncached lines of its buckets and to other slices. Draining write hits and misses are
// written through, and read misses that writes join complete from their fill buffers, all needing
// write-back entries while the walk's slots collect theirs. Every transaction is held to the completion bound,
// and memory holds every filled line not written since the drain began.
IDL_TEST(dr13_wbb_turns, 616, any) {
  begin(sim);
  const int slice = scaled_slice(sim, 9);
  const std::vector<uint64_t> fill = fill_slice_dirty(sim, slice, kCornerLines + 0x400000);
  Traffic traffic(sim.opt.seed);
  for (size_t i = 0; i < fill.size(); i += 4) traffic.lines.push_back(fill[i]);
  for (int k = 0; k < 128; k++) traffic.lines.push_back(slice_set_line(sim, slice, k % sim.opt.sets, k / sim.opt.sets, kCornerLines + 0x500000));
  for (int k = 0; k < 256; k++) {
    const uint64_t line = kCornerLines + 0x600000 + 3 * static_cast<uint64_t>(k);
    if (home_slice_of(sim, line) != slice) traffic.lines.push_back(line);
  }
  traffic.write_percent = 50;
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(500);

  const uint64_t start = sim.now;
  sim.power_down(slice);
  wait_done(sim, "power-down of the dirty slice");
  sim.wait_until([&] { return sim.qch[slice].state() == QChannelModel::kStopped; }, kStopLimit, "Q_STOPPED");
  printf("drain of %zu dirty lines under half writes: %llu cycles to Q_STOPPED\n", fill.size(),
         (unsigned long long)(sim.qch[slice].stopped_at - start));
  traffic.enabled = false;
  quiesce(sim);
  sim.per_cycle = nullptr;
  const size_t checked = sim.check_memory_latest(fill, start, "memory after the drain");
  printf("%zu of %zu filled lines not written during the drain checked in memory\n", checked, fill.size());
  if (checked < fill.size() / 2) fail("harness: only %zu filled lines left to check", checked);
  sim.power_up(slice);
  wait_done(sim, "power-up");
  sim.check_home_table("after the power-up");
  sim.check_final_image(5);
}

// DR-12 at the top. Eight ports keep 16 reads and writes each on 24 lines of one bucket, so that its slice
// retires several of them in one cycle while the crossbar routes more, and the bucket moves three times in
// succession under that load, each move started once the previous one ends, so that requests leave its hold
// queue into the new slice before the next drain. A counter that dropped an update would hang a move or flip
// it with a request still in the old slice, which the model's read checks and the final image would show.
IDL_TEST(dr12_counts_under_moves, 617, any) {
  begin(sim);
  constexpr int kBucket = 45;
  const int home = kBucket % sim.opt.num_slices;
  Traffic traffic(sim.opt.seed);
  traffic.lines = bucket_lines(kBucket, 24, kCornerLines + 0x700000);
  traffic.write_percent = 40;
  traffic.max_outstanding = 16;
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(1500);

  int held_seen = 0;
  const int route[] = {(home + 1) % sim.opt.num_slices, (home + 2) % sim.opt.num_slices, home};
  for (int target : route) {
    sim.move_bucket(kBucket, target);
    const uint64_t start = sim.now;
    for (;;) {
      const BucketEntry entry = sim.read_bucket(kBucket);
      if (entry.state == IDL_BUCKET_STATE_HELD) held_seen++;
      if (entry.slice == target && entry.state == IDL_BUCKET_STATE_NORMAL) break;
      if (sim.now - start > kSequenceLimit) fail("move of bucket %d to slice %d did not finish", kBucket, target);
    }
    printf("move to slice %d: command at cycle %llu, NORMAL there at cycle %llu\n", target, (unsigned long long)start,
           (unsigned long long)sim.now);
    wait_done(sim, "move under load");
  }
  printf("table polls that saw the bucket HELD: %d, transactions issued: %llu\n", held_seen, (unsigned long long)traffic.issued);
  if (!held_seen) fail("bucket %d never seen HELD under its load", kBucket);
  traffic.enabled = false;
  quiesce(sim);
  sim.per_cycle = nullptr;
  sim.check_home_table("after the moves");
  sim.check_final_image(6);
}

// DP-3 on a bucket-mask walk. Four sets of one fellow group hold 14 dirty lines each of one bucket, two of
// them in the group's reserve row, and the bucket moves with slow walks while seven ports send misses of other
// buckets into the same four sets, whose victims move into the row or leave it around the walk. Memory must
// hold every line after the move. The lines are then written at the new slice and the bucket moves back, and
// every read of them must miss in the old slice, which a line left behind there would answer.
IDL_TEST(dp3_mask_walk_reserve_moves, 618, any) {
  begin(sim);
  constexpr int kBucket = 26;
  constexpr int kGroup = 7;
  const int home = kBucket % sim.opt.num_slices;
  const int target = (home + 1) % sim.opt.num_slices;
  const int stride = sim.opt.sets / 4;
  std::vector<uint64_t> lines, flood;
  for (int k = 0; k < 4; k++) {
    const int set = kGroup + k * stride;
    const std::vector<uint64_t> own = bucket_set_lines(sim, kBucket, set, 14, kCornerLines + 0x800000);
    lines.insert(lines.end(), own.begin(), own.end());
    for (int i = 0; static_cast<int>(flood.size()) < 40 * (k + 1); i++) {
      const uint64_t other = slice_set_line(sim, home, set, i, kPusherLines + 0x800000);
      if (bucket_of(other) != kBucket) flood.push_back(other);
    }
  }
  for (size_t i = 0; i < lines.size(); i++) sim.submit(sim.write(static_cast<int>(i % kPorts), 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);

  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  const uint32_t moves0 = sim.apb_read(reg_event(home, IDL_EVENT_MOVE));
  const uint64_t t0 = sim.now;
  sim.move_bucket(kBucket, target);
  size_t next = 0;
  sim.per_cycle = [&] {
    for (int p = 1; p < kPorts; p++) {
      if (sim.masters[p].outstanding() >= 8 || next >= flood.size()) continue;
      sim.submit(sim.read(p, static_cast<int>(next % 8), flood[next] * kLineBytes, 1, 5));
      next++;
    }
  };
  wait_done(sim, "move over the group");
  sim.per_cycle = nullptr;
  quiesce(sim);
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  const uint32_t moves = sim.apb_read(reg_event(home, IDL_EVENT_MOVE)) - moves0;
  printf("%u victims moved into reserve storage of slice %d during the move, %zu of %zu misses sent\n", moves, home, next, flood.size());
  if (moves == 0) fail("harness: no victim moved into the reserve row during the move");
  if (sim.check_memory_latest(lines, t0, "memory after the move") != lines.size()) fail("harness: lines written during the move");

  for (size_t i = 0; i < lines.size(); i++) sim.submit(sim.write(static_cast<int>(i % kPorts), 2, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);
  sim.move_bucket(kBucket, home);
  wait_done(sim, "move back");
  const uint32_t misses0 = sim.apb_read(reg_event(home, IDL_EVENT_MISS));
  for (size_t i = 0; i < lines.size(); i++) finish_txn(sim, sim.read(static_cast<int>(i % kPorts), 3, lines[i] * kLineBytes, 1, 5));
  quiesce(sim);
  const uint32_t misses = sim.apb_read(reg_event(home, IDL_EVENT_MISS)) - misses0;
  if (misses != lines.size()) fail("%u of %zu reads after the return missed in slice %d", misses, lines.size(), home);
  sim.check_final_image(7);
}

}  // namespace idl
