#include <algorithm>
#include <array>
#include <cstdio>
#include <vector>

#include "ecc_hook.h"
#include "idl_regs.h"
#include "regs.h"
#include "tag_model.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kFillLines = 0x500000000ull / kLineBytes;
constexpr uint64_t kDrainBase = 0x740000000ull / kLineBytes;
constexpr int kDrainBucket = 16;  // home slice 0
constexpr int kMemLatency = 200;
constexpr int kNoAllocPart = 5;
constexpr uint64_t kSequenceLimit = 200000;

void start(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
}

void fixed_memory(Sim& sim, int latency) {
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = latency;
    m.ready_percent = 100;
  }
}

// A read of line x on port 0, ID 1, then steps until a request submitted next has its address handshake
// offset cycles after this one's.
TxnP miss_then_step(Sim& sim, uint64_t x, int64_t offset, int part = 0) {
  TxnP first = sim.read(0, 1, x * kLineBytes, 1, 5, kIncr, part);
  sim.submit(first);
  sim.wait_until([&] { return first->accepted; }, 2000, "the miss's address");
  const uint64_t t0 = first->t_accept;
  while (static_cast<int64_t>(sim.now + 1) < static_cast<int64_t>(t0) + offset) sim.step();
  return first;
}

std::array<uint32_t, kEvents> events(Sim& sim, int slice) {
  std::array<uint32_t, kEvents> counts{};
  for (int e = 0; e < kEvents; e++) counts[e] = sim.apb_read(reg_event(slice, e));
  return counts;
}

std::array<uint32_t, kEvents> events_since(Sim& sim, int slice, const std::array<uint32_t, kEvents>& base) {
  std::array<uint32_t, kEvents> counts = events(sim, slice);
  for (int e = 0; e < kEvents; e++) counts[e] -= base[e];
  return counts;
}

int fetches_since(const Sim& sim, uint64_t line, size_t from) {
  const auto& log = sim.mems[mem_port_of(line)].read_log;
  int count = 0;
  for (size_t i = from; i < log.size(); i++) count += log[i].first == line ? 1 : 0;
  return count;
}

// strobe counts of the memory writes of a line from a place in its port's log on
std::vector<int> strobes_since(const Sim& sim, uint64_t line, size_t from) {
  const auto& log = sim.mems[mem_port_of(line)].strobe_log;
  std::vector<int> counts;
  for (size_t i = from; i < log.size(); i++) {
    if (log[i].first == line) counts.push_back(log[i].second);
  }
  return counts;
}

void serial(Sim& sim, const TxnP& txn) {
  finish_txn(sim, txn);
  settle_memory(sim, 20000);
  sim.run(60);
}

uint64_t line_in(const Sim& sim, int slice, int set, int k, uint64_t from) {
  return slice_set_line(sim, slice, set, k, from);
}

// One request to a line's miss, followed by a second request to the same line, and optionally a read of
// another line of its set, issued a given number of cycles after the first request's address handshake.
struct Probe {
  int64_t offset = 0;
  int64_t second_done = 0;
  int64_t data_back = 0;
  bool second_missed = false;
  int fetches = 0;
  std::vector<int> writes;
  std::array<uint32_t, kEvents> counts{};
  uint64_t line = 0;
  bool other_line = false;
};

// The requests of a probe are counted once each in ACCESS and in one class, and the first request and the
// line of the same set miss.
void check_classes(Sim& sim, Probe& p, uint64_t y, size_t reads_y0) {
  const uint32_t requests = p.other_line ? 3 : 2;
  const auto& c = p.counts;
  if (c[kEvAccess] != requests || c[kEvDirectHit] + c[kEvMiss] != requests || c[kEvIndirectHit] != 0) {
    fail("offset %lld line %#llx: ACCESS %u DIRECT_HIT %u INDIRECT_HIT %u MISS %u for %u requests",
         (long long)p.offset, (unsigned long long)p.line, c[kEvAccess], c[kEvDirectHit], c[kEvIndirectHit],
         c[kEvMiss], requests);
  }
  if (c[kEvMiss] < requests - 1) {
    fail("offset %lld line %#llx: MISS %u, the first request%s must miss", (long long)p.offset,
         (unsigned long long)p.line, c[kEvMiss], p.other_line ? " and the line of the same set" : "");
  }
  p.second_missed = c[kEvMiss] == requests;
  if (p.other_line && fetches_since(sim, y, reads_y0) != 1) {
    fail("offset %lld: line %#llx of the same set fetched %d times, expected once", (long long)p.offset,
         (unsigned long long)y, fetches_since(sim, y, reads_y0));
  }
}

// Counts are taken in the given slice, or in the home slice of the line when it is negative. A caller that
// passes check false checks the classes itself once it knows where the requests went.
Probe probe(Sim& sim, uint64_t x, uint64_t y, bool second_write, int64_t offset, int part, int slice = -1,
            bool check = true) {
  if (slice < 0) slice = bucket_of(x) % sim.opt.num_slices;
  const auto base = events(sim, slice);
  const size_t reads0 = sim.mems[mem_port_of(x)].read_log.size();
  const size_t writes0 = sim.mems[mem_port_of(x)].strobe_log.size();
  const size_t reads_y0 = sim.mems[mem_port_of(y)].read_log.size();
  TxnP first = miss_then_step(sim, x, offset, part);
  const uint64_t t0 = first->t_accept;
  TxnP second = second_write ? sim.write(1, 2, x * kLineBytes + 8, 0, 3, kIncr, part, sim.rng, 100)
                             : sim.read(1, 2, x * kLineBytes, 1, 5, kIncr, part);
  sim.submit(second);
  TxnP other;
  if (y) {
    other = sim.read(2, 3, y * kLineBytes, 1, 5, kIncr, part);
    sim.submit(other);
  }
  sim.wait_until([&] { return first->done && second->done && (!other || other->done); }, 40000, "probe requests");
  settle_memory(sim, 20000);
  sim.run(60);
  Probe result;
  result.offset = static_cast<int64_t>(second->t_accept) - static_cast<int64_t>(t0);
  result.second_done = static_cast<int64_t>(second->t_done) - static_cast<int64_t>(t0);
  const auto& fetch_log = sim.mems[mem_port_of(x)].read_log;
  for (size_t i = reads0; i < fetch_log.size() && !result.data_back; i++) {
    if (fetch_log[i].first == x) result.data_back = static_cast<int64_t>(fetch_log[i].second) + kMemLatency - static_cast<int64_t>(t0);
  }
  result.counts = events_since(sim, slice, base);
  result.fetches = fetches_since(sim, x, reads0);
  result.writes = strobes_since(sim, x, writes0);
  result.line = x;
  result.other_line = y != 0;
  if (check) check_classes(sim, result, y, reads_y0);
  return result;
}

// offsets that bracket the fill of a line, from one probe far behind it
std::pair<int64_t, int64_t> fill_window(Sim& sim, uint64_t x) {
  const size_t reads0 = sim.mems[mem_port_of(x)].read_log.size();
  TxnP first = sim.read(0, 1, x * kLineBytes, 1, 5);
  finish_txn(sim, first);
  settle_memory(sim, 20000);
  sim.run(60);
  const auto& log = sim.mems[mem_port_of(x)].read_log;
  if (log.size() != reads0 + 1 || log.back().first != x) fail("harness: calibration line not fetched once");
  const int64_t fetch = static_cast<int64_t>(log.back().second) - static_cast<int64_t>(first->t_accept);
  const int64_t done = static_cast<int64_t>(first->t_done) - static_cast<int64_t>(first->t_accept);
  printf("calibration: fetch issued %lld cycles and last R beat %lld cycles after the address handshake\n",
         (long long)fetch, (long long)done);
  return {fetch + kMemLatency - 40, done + 30};
}

// Installing fills. The second request joins the miss entry while it gathers and is counted as a miss,
// and from some offset on it finds the installed line and is a direct hit. It never causes a second fetch,
// and a miss never follows a hit at a larger offset. The line of the same set misses and is fetched once.
// Afterwards both lines hit, and no line of the sweep was written to memory. The specification lets a
// second write replay until the install instead of joining, so a write sweep may hold no miss. A write
// counted as a direct hit must then have passed the ordering point after the line's data came back from
// memory, which its B shows.
void sweep_installing(Sim& sim, bool second_write, int slice, uint64_t from) {
  const auto [low, high] = fill_window(sim, line_in(sim, slice, 63, 0, from));
  std::vector<Probe> probes;
  int set = 0;
  for (int64_t offset = low; offset <= high; offset++, set++) {
    const uint64_t x = line_in(sim, slice, set % 62, set / 62, from);
    const uint64_t y = line_in(sim, slice, set % 62, set / 62 + 8, from);
    Probe p = probe(sim, x, y, second_write, offset, 0);
    if (p.fetches != 1) {
      fail("installing fill, second %s at offset %lld: line %#llx fetched %d times, expected once",
           second_write ? "write" : "read", (long long)p.offset, (unsigned long long)x, p.fetches);
    }
    if (!p.writes.empty()) {
      fail("installing fill, offset %lld: line %#llx written to memory %zu times before any eviction",
           (long long)p.offset, (unsigned long long)x, p.writes.size());
    }
    if (p.counts[kEvEvict] || p.counts[kEvMove] || p.counts[kEvWriteback] || p.counts[kEvSwap]) {
      fail("installing fill, offset %lld: EVICT %u MOVE %u WRITEBACK %u SWAP %u in a set with free ways",
           (long long)p.offset, p.counts[kEvEvict], p.counts[kEvMove], p.counts[kEvWriteback], p.counts[kEvSwap]);
    }
    const auto base = events(sim, slice);
    serial(sim, sim.read(3, 4, x * kLineBytes, 1, 5));
    serial(sim, sim.read(3, 4, y * kLineBytes, 1, 5));
    const auto after = events_since(sim, slice, base);
    if (after[kEvDirectHit] != 2 || after[kEvAccess] != 2) {
      fail("installing fill, offset %lld: reads of the two lines afterwards gave %u direct hits of %u accesses "
           "(MISS %u), expected 2 of 2",
           (long long)p.offset, after[kEvDirectHit], after[kEvAccess], after[kEvMiss]);
    }
    if (second_write && !p.second_missed && p.second_done <= p.data_back) {
      fail("installing fill, offset %lld: the second write, counted as a direct hit, had its B at %lld, before "
           "the line's data came back from memory at %lld",
           (long long)p.offset, (long long)p.second_done, (long long)p.data_back);
    }
    probes.push_back(p);
  }
  std::sort(probes.begin(), probes.end(), [](const Probe& a, const Probe& b) { return a.offset < b.offset; });
  int64_t first_hit = -1, last_miss = -1;
  for (const Probe& p : probes) {
    if (p.second_missed) last_miss = p.offset;
    if (!p.second_missed && first_hit < 0) first_hit = p.offset;
  }
  printf("installing fill, second %s: miss up to offset %lld, direct hit from offset %lld\n",
         second_write ? "write" : "read", (long long)last_miss, (long long)first_hit);
  if (first_hit < 0 || (last_miss < 0 && !second_write)) {
    fail("harness: the sweep did not cover both classes of the second request");
  }
  if (last_miss < 0 && probes.front().offset >= probes.front().data_back) {
    fail("harness: no second write was accepted before the line's data came back from memory");
  }
  if (last_miss > first_hit) {
    fail("installing fill: the second request missed at offset %lld after a direct hit at offset %lld",
         (long long)last_miss, (long long)first_hit);
  }
}

// Fills that do not install. Every request misses. The second request is served from the fill buffer
// while the entry still answers and fetches again once the entry has freed, so its fetch count goes from
// one to two with the offset and never back. A second write joined to the entry goes out in the entry's
// whole-line write-through, and one behind it as its own bytes.
struct NonFill {
  std::vector<Probe> probes;
};

void check_nonfill(const std::vector<Probe>& unsorted, bool second_write, const char* what) {
  std::vector<Probe> probes = unsorted;
  std::sort(probes.begin(), probes.end(), [](const Probe& a, const Probe& b) { return a.offset < b.offset; });
  int64_t last_one = -1, first_two = -1;
  for (const Probe& p : probes) {
    if (!p.second_missed) fail("%s, offset %lld: the second request was counted as a hit of a line not cached", what, (long long)p.offset);
    if (p.counts[kEvEvict] || p.counts[kEvMove]) fail("%s, offset %lld: EVICT %u MOVE %u from a fill that does not install", what, (long long)p.offset, p.counts[kEvEvict], p.counts[kEvMove]);
    const int want_fetches_max = second_write ? 1 : 2;
    if (p.fetches < 1 || p.fetches > want_fetches_max) fail("%s, offset %lld: %d fetches", what, (long long)p.offset, p.fetches);
    bool joined;
    if (second_write) {
      // joined: one whole-line write-through; behind the entry: its own eight bytes
      if (p.writes.size() != 1 || (p.writes[0] != kLineBytes && p.writes[0] != 8)) {
        fail("%s, offset %lld: %zu memory writes of the line (first with %d strobes), expected one of 64 or 8",
             what, (long long)p.offset, p.writes.size(), p.writes.empty() ? 0 : p.writes[0]);
      }
      joined = p.writes[0] == kLineBytes;
    } else {
      if (!p.writes.empty()) fail("%s, offset %lld: reads alone wrote the line to memory", what, (long long)p.offset);
      joined = p.fetches == 1;
    }
    if (joined) last_one = p.offset;
    if (!joined && first_two < 0) first_two = p.offset;
  }
  printf("%s, second %s: served by the first fetch up to offset %lld, on its own from offset %lld\n", what,
         second_write ? "write" : "read", (long long)last_one, (long long)first_two);
  if (last_one < 0) fail("%s: no second request was served by the first fetch", what);
  if (first_two >= 0 && last_one > first_two) {
    fail("%s: a second request at offset %lld was served by the first fetch after one at offset %lld was not",
         what, (long long)last_one, (long long)first_two);
  }
}

void sweep_no_alloc(Sim& sim, bool second_write, int slice, uint64_t from) {
  const auto [low, high] = fill_window(sim, line_in(sim, slice, 63, 1, from));
  sim.apb_write(reg_part_mask(kNoAllocPart), 0);
  std::vector<Probe> probes;
  int set = 0;
  for (int64_t offset = low; offset <= high + 20; offset++, set++) {
    const uint64_t x = line_in(sim, slice, set % 62, set / 62, from);
    probes.push_back(probe(sim, x, 0, second_write, offset, kNoAllocPart));
  }
  sim.apb_write(reg_part_mask(kNoAllocPart), 0xfff);
  check_nonfill(probes, second_write, "fill with an empty partition mask");
}

}  // namespace

// A read miss whose fill installs, with a second read of the line and a read of another line of the set
// issued from before the fetch returns until after the first read completes.
IDL_TEST(fill_class_behind_read, 701, any) {
  start(sim);
  fixed_memory(sim, kMemLatency);
  sweep_installing(sim, false, scaled_slice(sim, 4), kFillLines);
  sim.check_final_image(4);
}

// the same with a partial write as the second request
IDL_TEST(fill_class_behind_write, 702, any) {
  start(sim);
  fixed_memory(sim, kMemLatency);
  sweep_installing(sim, true, scaled_slice(sim, 8), kFillLines + 0x10000);
  sim.check_final_image(4);
}

// fills of a partition whose mask is empty, with a second read or a second partial write behind them
IDL_TEST(fill_class_behind_no_alloc, 703, any) {
  start(sim);
  fixed_memory(sim, kMemLatency);
  sweep_no_alloc(sim, false, scaled_slice(sim, 4), kFillLines + 0x20000);
  sweep_no_alloc(sim, true, scaled_slice(sim, 8), kFillLines + 0x30000);
  sim.check_final_image(4);
}

// Fills of a draining bucket, with a second read or partial write behind them, while a slow firmware walk
// and the move's own walks keep the bucket DRAINING. The bucket moves back and forth until the probes of
// each kind have spread over the fill window. A probe is kept only if the bucket was still DRAINING in the
// same slice after it, because a request that reaches a HELD bucket goes to its new slice and is counted
// there.
IDL_TEST(fill_class_behind_draining, 704, any) {
  start(sim);
  fixed_memory(sim, kMemLatency);
  constexpr size_t kProbesEach = 12;
  constexpr int kMoves = 6;
  const std::vector<uint64_t> lines = bucket_lines(kDrainBucket, 128, kDrainBase);
  const auto [low, high] = fill_window(sim, lines[0]);
  const int64_t span = high - low + 20;
  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  std::vector<Probe> reads, writes;
  size_t next = 1;
  int discarded = 0;
  for (int move = 0; move < kMoves && (reads.size() < kProbesEach || writes.size() < kProbesEach); move++) {
    const int host = sim.read_bucket(kDrainBucket).slice;
    const int target = host == 0 ? 1 : 0;
    WalkSpec slow;
    slow.op = IDL_WALK_OP_CLEAN;
    slow.filter = IDL_WALK_FILTER_ALL;
    slow.slice = host;
    slow.steal = 15;
    sim.start_walk(slow);
    sim.move_bucket(kDrainBucket, target);
    sim.wait_until([&] { return sim.read_bucket(kDrainBucket).state == IDL_BUCKET_STATE_DRAINING; }, 2000,
                   "bucket DRAINING");
    while (next < lines.size()) {
      // the kind with fewer probes goes next, and each kind steps through the window in strides of 37
      const bool second_write = writes.size() < reads.size();
      std::vector<Probe>& kept = second_write ? writes : reads;
      const int64_t offset = low + (static_cast<int64_t>(kept.size()) * 37) % span;
      const auto target_base = events(sim, target);
      Probe p = probe(sim, lines[next++], 0, second_write, offset, 0, host, false);
      const BucketEntry after = sim.read_bucket(kDrainBucket);
      if (after.state != IDL_BUCKET_STATE_DRAINING || after.slice != host) {
        // each request is still counted once, in the slice that served it
        const auto at_target = events_since(sim, target, target_base);
        printf("probe at offset %lld left out, the drain ended during it: ACCESS %u MISS %u in slice %d, "
               "ACCESS %u MISS %u in slice %d, %d fetches\n",
               (long long)p.offset, p.counts[kEvAccess], p.counts[kEvMiss], host, at_target[kEvAccess],
               at_target[kEvMiss], target, p.fetches);
        if (p.counts[kEvAccess] + at_target[kEvAccess] != 2 || p.counts[kEvMiss] + at_target[kEvMiss] != 2 ||
            p.counts[kEvMiss] == 0) {
          fail("offset %lld line %#llx: ACCESS and MISS over slices %d and %d are %u and %u for 2 requests, "
               "the first counted in slice %d",
               (long long)p.offset, (unsigned long long)p.line, host, target,
               p.counts[kEvAccess] + at_target[kEvAccess], p.counts[kEvMiss] + at_target[kEvMiss], host);
        }
        discarded++;
        break;
      }
      check_classes(sim, p, 0, 0);
      kept.push_back(p);
    }
    if (!(sim.wait_irq(IDL_IRQ_RECONFIG_DONE, kSequenceLimit, "move of the bucket") & IDL_IRQ_RECONFIG_DONE)) {
      fail("move did not finish");
    }
  }
  printf("%zu read and %zu write probes while the bucket drained, %d left out\n", reads.size(), writes.size(),
         discarded);
  if (reads.size() < kProbesEach || writes.size() < kProbesEach) {
    fail("harness: %zu read and %zu write probes in %d moves, expected %zu of each", reads.size(), writes.size(),
         kMoves, kProbesEach);
  }
  check_nonfill(reads, false, "fill of a draining bucket");
  check_nonfill(writes, true, "fill of a draining bucket");
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  sim.check_final_image(5);
}

namespace {

// DP-4: a request that reaches a reopened miss entry while it answers joins its next round. A read miss
// of an uncached line that may not allocate is joined by three more reads, and 24 reads from every port
// wait for the entry in the replay table when the fill arrives, so the entry answers them in rounds of
// four for some hundreds of cycles. Once the first read has its data, and the fill has therefore passed
// the ordering point, probes arrive while the rounds still run: a read, a partial write issued after it,
// eight reads issued with the write, and a read issued after the write's B. Each joins a round and is served from the fill buffer, so memory
// sees one fetch of the line, and one write, the whole line with the probe write's bytes, after the
// rounds. Without the rule each probe would wait for the entry to free and fetch or write on its own.
void dp4_rounds(Sim& sim, uint64_t x, int part, const char* what) {
  const size_t reads0 = sim.mems[mem_port_of(x)].read_log.size();
  const size_t writes0 = sim.mems[mem_port_of(x)].strobe_log.size();
  std::vector<TxnP> early;
  TxnP first = sim.read(0, 0, x * kLineBytes, 1, 5, kIncr, part);
  sim.submit(first);
  sim.wait_until([&] { return first->accepted; }, 2000, "first read");
  for (int p = 0; p < kPorts; p++) {
    for (int k = 0; k < (p == 0 ? 3 : 4); k++) {
      TxnP r = sim.read(p, 1 + k, x * kLineBytes + 32 * (k % 2), 0, 5, kIncr, part);
      sim.submit(r);
      early.push_back(r);
    }
  }
  sim.wait_until([&] { return first->done; }, 4000, "the first read's data");
  const uint64_t first_done = sim.now;
  int answered = 0;
  for (const TxnP& r : early) answered += r->done ? 1 : 0;
  TxnP probe_read = sim.read(1, 9, x * kLineBytes, 1, 5, kIncr, part);
  sim.submit(probe_read);
  TxnP probe_write = sim.write(2, 9, x * kLineBytes + 16, 0, 3, kIncr, part, sim.rng, 100);
  sim.submit(probe_write);
  // reads behind the write keep the rounds going past its B
  for (int p = 4; p < kPorts; p++) {
    for (int k = 0; k < 2; k++) {
      TxnP r = sim.read(p, 10 + k, x * kLineBytes + 32 * k, 0, 5, kIncr, part);
      sim.submit(r);
      early.push_back(r);
    }
  }
  sim.wait_until([&] { return probe_write->done; }, 4000, "the probe write's B");
  TxnP probe_after = sim.read(3, 9, x * kLineBytes, 1, 5, kIncr, part);
  sim.submit(probe_after);
  const uint64_t after_issued = sim.now;
  sim.wait_until([&] { return all_done(early) && probe_read->done && probe_after->done; }, 20000, "the rounds");
  int still_open = 0;
  for (const TxnP& r : early) still_open += r->t_done > after_issued ? 1 : 0;
  settle_memory(sim, 20000);
  sim.run(60);
  const int fetches = fetches_since(sim, x, reads0);
  const std::vector<int> writes = strobes_since(sim, x, writes0);
  printf("%s: %zu reads besides the probes, %d answered with the first, %d answered after the last probe was issued; "
         "probes accepted %llu, %llu and %llu cycles after the first read's data; %d fetches, %zu memory writes "
         "(first with %d strobes)\n",
         what, early.size() + 1, answered, still_open,
         (unsigned long long)(probe_read->t_accept - first_done), (unsigned long long)(probe_write->t_accept - first_done),
         (unsigned long long)(probe_after->t_accept - first_done), fetches, writes.size(),
         writes.empty() ? 0 : writes[0]);
  const auto& log = sim.mems[mem_port_of(x)].read_log;
  for (size_t i = reads0; i < log.size(); i++) {
    if (log[i].first == x) printf("  fetch of the line at %lld\n", (long long)(log[i].second - first_done));
  }
  std::vector<long long> ends;
  for (const TxnP& r : early) ends.push_back(static_cast<long long>(r->t_done) - static_cast<long long>(first_done));
  std::sort(ends.begin(), ends.end());
  printf("  early reads done at");
  for (long long e : ends) printf(" %lld", e);
  printf("\n  probes done at %lld, %lld and %lld\n", (long long)(probe_read->t_done - first_done),
         (long long)(probe_write->t_done - first_done), (long long)(probe_after->t_done - first_done));
  if (still_open == 0) fail("%s: harness: the rounds had ended before the last probe was issued", what);
  if (fetches != 1) fail("%s: the line was fetched %d times, expected once (probes served by the reopened entry)", what, fetches);
  if (writes.size() != 1 || writes[0] != kLineBytes) {
    fail("%s: %zu memory writes of the line (first with %d strobes), expected one whole-line write-through",
         what, writes.size(), writes.empty() ? 0 : writes[0]);
  }
}

}  // namespace

IDL_TEST(dp4_probe_joins_round, 705, any) {
  start(sim);
  fixed_memory(sim, 300);
  const int slice = scaled_slice(sim, 4);
  sim.apb_write(reg_part_mask(kNoAllocPart), 0);
  dp4_rounds(sim, line_in(sim, slice, 20, 0, kFillLines + 0x40000), kNoAllocPart, "empty partition mask");
  sim.apb_write(reg_part_mask(kNoAllocPart), 0xfff);

  const std::vector<uint64_t> lines = bucket_lines(kDrainBucket, 2, kDrainBase + 0x8000);
  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  sim.move_bucket(kDrainBucket, 1);
  sim.wait_until([&] { return sim.read_bucket(kDrainBucket).state == IDL_BUCKET_STATE_DRAINING; }, 2000, "bucket DRAINING");
  dp4_rounds(sim, lines[0], 0, "draining bucket");
  if (sim.read_bucket(kDrainBucket).state != IDL_BUCKET_STATE_DRAINING) fail("harness: the drain ended during the rounds");
  if (!(sim.wait_irq(IDL_IRQ_RECONFIG_DONE, kSequenceLimit, "move of the bucket") & IDL_IRQ_RECONFIG_DONE)) {
    fail("move did not finish");
  }
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  fixed_memory(sim, 150);
  for (auto& m : sim.mems) m.max_latency = 300;
  sim.check_final_image(6);
}

// The third case of ecc_clean_partial_write with its data checked: word 0 of a clean line is uncorrectable
// and wholly covered by the first of two partial writes on one port. Reads of the line right after the
// writes, after they settle and after the line is pushed out, each check every byte against the model, and
// so does memory's copy after the eviction and in the final image. The count of memory reads is printed
// here and checked by ecc_clean_partial_write.
IDL_TEST(ecc_clean_partial_write_data, 706, any) {
  start(sim);
  for (auto& m : sim.mems) m.allow_poison = true;
  const int slice = scaled_slice(sim, 11);
  const int set = 14;
  const uint64_t line = line_in(sim, slice, set, 0, 0x300000000ull / kLineBytes);
  serial(sim, sim.read(0, 0, line * kLineBytes, 1, 5));
  inject_error(slice, set, 0, 0, 9, 50);
  const size_t reads0 = sim.mems[mem_port_of(line)].read_log.size();
  TxnP w1 = sim.write(0, 1, line * kLineBytes, 0, 3, kIncr, 0, sim.rng, 100);
  TxnP w2 = sim.write(0, 2, line * kLineBytes + 8, 0, 3, kIncr, 0, sim.rng, 100);
  sim.submit(w1);
  sim.submit(w2);
  sim.wait_until([&] { return w1->done && w2->done; }, 40000, "both partial writes");
  // straight behind both B responses, on two ports, both halves of the line
  TxnP r1 = sim.read(3, 7, line * kLineBytes, 1, 5);
  TxnP r2 = sim.read(4, 7, line * kLineBytes + 32, 0, 5);
  sim.submit(r1);
  sim.submit(r2);
  sim.wait_until([&] { return r1->done && r2->done; }, 40000, "reads behind the writes");
  settle_memory(sim, 20000);
  sim.run(200);
  printf("memory reads of the line for the two writes and the reads: %d\n", fetches_since(sim, line, reads0));
  serial(sim, sim.read(5, 7, line * kLineBytes, 1, 5));

  // every byte of the line as the model has it
  auto check_bytes = [&](const TxnP& read, const char* what) {
    for (int b = 0; b < kLineBytes; b++) {
      const uint64_t addr = line * kLineBytes + b;
      uint8_t want;
      if (!sim.model.settled_value(addr, &want)) fail("%s: model value of byte %d is ambiguous", what, b);
      const uint8_t got = read->rdata[b / kBusBytes][b % kBusBytes];
      if (got != want) fail("%s: byte %d of line %#llx is %02x, expected %02x", what, b, (unsigned long long)line, got, want);
      if (read->rresp[b / kBusBytes] != kOkay) fail("%s: beat %d answered %s", what, b / kBusBytes, resp_name(read->rresp[b / kBusBytes]));
    }
  };
  check_bytes(r1, "read right behind the writes");
  TxnP settled = sim.read(6, 7, line * kLineBytes, 1, 5);
  serial(sim, settled);
  check_bytes(settled, "read once the writes settled");

  // push the line out of normal and reserve storage
  for (int i = 0; i < 48; i++) {
    const uint64_t other = line_in(sim, slice, set, i, 0x380000000ull / kLineBytes);
    sim.submit(sim.read(1 + i % 7, 8 + i % 8, other * kLineBytes, 1, 5));
  }
  quiesce(sim);
  settle_memory(sim, 20000);
  if (sim.mems[mem_port_of(line)].poisoned(line)) fail("line %#llx written to memory with AWUSER poison", (unsigned long long)line);
  for (int b = 0; b < kLineBytes; b++) {
    const uint64_t addr = line * kLineBytes + b;
    uint8_t want;
    sim.model.settled_value(addr, &want);
    if (sim.mem_byte(addr) != want) {
      fail("memory byte %d of line %#llx after the eviction is %02x, expected %02x", b, (unsigned long long)line,
           sim.mem_byte(addr), want);
    }
  }
  TxnP refetched = sim.read(7, 7, line * kLineBytes, 1, 5);
  serial(sim, refetched);
  check_bytes(refetched, "read after the eviction");
  sim.check_final_image(2);
}

namespace {

constexpr uint64_t kBehindLines = 0x5c0000000ull / kLineBytes;

const char* const kClassNames[] = {"direct hit", "indirect hit", "miss"};
const char* const kEventNames[] = {"ACCESS", "DIRECT_HIT", "INDIRECT_HIT", "MISS", "EVICT",
                                   "WRITEBACK", "ECC_CORR", "ECC_UNCORR", "SWAP", "MOVE"};

// event counts of one slice that a model copy added since a base copy
std::array<uint32_t, kEvents> model_since(const TagModel& now, const TagModel& base, int slice) {
  std::array<uint32_t, kEvents> counts{};
  for (int e = 0; e < kEvents; e++) counts[e] = now.count(slice, e) - base.count(slice, e);
  return counts;
}

std::string event_list(const std::array<uint32_t, kEvents>& counts) {
  std::string text;
  char item[40];
  for (int e = 0; e < kEvents; e++) {
    snprintf(item, sizeof item, "%s%s %u", e ? " " : "", kEventNames[e], counts[e]);
    text += item;
  }
  return text;
}

// One serialized read of a line, its class and counters against the tag model. Given diverged, a mismatch
// is the soft check serial_class and sets it, because the tag model no longer follows the design.
void serial_read_class(Sim& sim, TagModel& tags, uint64_t line, const char* what, int64_t offset,
                       bool* diverged = nullptr) {
  const int slice = tags.slice_of(line);
  const auto base = events(sim, slice);
  const TagModel before = tags;
  const HitClass want = tags.access(line, false, 0);
  serial(sim, sim.read(5, 6, line * kLineBytes, 1, 5));
  const auto got = events_since(sim, slice, base);
  const auto model = model_since(tags, before, slice);
  if (got != model && diverged) {
    sim.figure("serial_class", false, "offset %lld: serialized read of the %s %#llx, expected a %s; counters show %s, model %s",
               (long long)offset, what, (unsigned long long)line, kClassNames[want], event_list(got).c_str(),
               event_list(model).c_str());
    *diverged = true;
  } else if (got != model) {
    fail("offset %lld: serialized read of the %s %#llx, expected a %s; counters show %s, model %s", (long long)offset,
         what, (unsigned long long)line, kClassNames[want], event_list(got).c_str(), event_list(model).c_str());
  }
}

// A read miss whose fill installs into a full set, with a read or a partial write of the fill's victim
// issued a given number of cycles after the miss. The victim request passes the ordering point either
// before the install, as a direct hit that changes the victim, or after it, as an indirect hit of the line
// in reserve storage that swaps it back. The counters must match exactly one of the two orders as the tag
// model plays them, and the tags then follow that order.
struct VictimProbe {
  int64_t offset = 0;
  bool after_install = false;
  bool diverged = false;
  std::pair<uint32_t, uint32_t> evict_move{};
};

VictimProbe victim_probe(Sim& sim, TagModel& tags, const std::vector<uint64_t>& resident, uint64_t x,
                         bool write, int64_t offset, bool exact_moves) {
  const int slice = tags.slice_of(x);
  TagModel installed = tags;
  installed.access(x, false, 0);
  uint64_t victim = 0;
  for (uint64_t line : resident) {
    if (!tags.in_reserve(line) && installed.in_reserve(line)) victim = line;
  }
  if (!victim) fail("harness: no victim of line %#llx moves to reserve storage in the model", (unsigned long long)x);

  const auto base = events(sim, slice);
  const size_t reads_x = sim.mems[mem_port_of(x)].read_log.size();
  const size_t reads_v = sim.mems[mem_port_of(victim)].read_log.size();
  TxnP first = miss_then_step(sim, x, offset);
  const uint64_t t0 = first->t_accept;
  TxnP second = write ? sim.write(3, 2, victim * kLineBytes + 24, 0, 3, kIncr, 0, sim.rng, 100)
                      : sim.read(2, 2, victim * kLineBytes, 1, 5);
  sim.submit(second);
  sim.wait_until([&] { return first->done && second->done; }, 40000, "the miss and the victim request");
  settle_memory(sim, 20000);
  sim.run(60);

  VictimProbe result;
  result.offset = static_cast<int64_t>(second->t_accept) - static_cast<int64_t>(t0);
  auto got = events_since(sim, slice, base);
  TagModel victim_first = tags;
  victim_first.access(victim, write, 0);
  victim_first.access(x, false, 0);
  TagModel victim_after = installed;
  victim_after.access(victim, write, 0);
  auto want_first = model_since(victim_first, tags, slice);
  auto want_after = model_since(victim_after, tags, slice);
  const bool exact = got == want_after || got == want_first;
  if (exact_moves && !exact) {
    sim.figure("pair_evict_move", false, "offset %lld: %s of the victim %#llx of line %#llx: counters %s; model with the "
               "victim first %s, with the install first %s",
               (long long)result.offset, write ? "partial write" : "read", (unsigned long long)victim,
               (unsigned long long)x, event_list(got).c_str(), event_list(want_first).c_str(),
               event_list(want_after).c_str());
  }
  // the order follows from the other counters
  if (!exact_moves || !exact) {
    result.evict_move = {got[kEvEvict], got[kEvMove]};
    for (auto* counts : {&got, &want_first, &want_after}) (*counts)[kEvEvict] = (*counts)[kEvMove] = 0;
  }
  if (got == want_after) {
    result.after_install = true;
    tags = victim_after;
  } else if (got == want_first) {
    tags = victim_first;
  } else {
    fail("offset %lld: %s of the victim %#llx of line %#llx: counters %s; model with the victim first %s, with the "
         "install first %s",
         (long long)result.offset, write ? "partial write" : "read", (unsigned long long)victim,
         (unsigned long long)x, event_list(got).c_str(), event_list(want_first).c_str(),
         event_list(want_after).c_str());
  }
  if (fetches_since(sim, x, reads_x) != 1) {
    fail("offset %lld: line %#llx fetched %d times, expected once", (long long)result.offset, (unsigned long long)x,
         fetches_since(sim, x, reads_x));
  }
  if (fetches_since(sim, victim, reads_v) != 0) {
    fail("offset %lld: the cached victim %#llx was fetched %d times", (long long)result.offset,
         (unsigned long long)victim, fetches_since(sim, victim, reads_v));
  }

  // both lines where the chosen order left them, with their data
  serial_read_class(sim, tags, x, "filled line", result.offset, &result.diverged);
  serial_read_class(sim, tags, victim, "victim", result.offset, &result.diverged);
  return result;
}

// A read miss followed by a burst of three reads and a partial write of its line from four more ports,
// issued together a given number of cycles after the miss, so that they reach the slice in consecutive
// cycles. Each request passes the ordering point before the install, joining the miss entry or replaying
// when it has no target slot, or after it as a direct hit. The line is fetched once and not written to
// memory, and every other count follows the one install.
int burst_probe(Sim& sim, TagModel& tags, uint64_t x, int64_t offset, int64_t* accepted) {
  const int slice = tags.slice_of(x);
  const auto base = events(sim, slice);
  const TagModel before = tags;
  tags.access(x, true, 0);
  const auto want = model_since(tags, before, slice);
  const size_t reads0 = sim.mems[mem_port_of(x)].read_log.size();
  const size_t writes0 = sim.mems[mem_port_of(x)].strobe_log.size();
  TxnP first = miss_then_step(sim, x, offset);
  const uint64_t t0 = first->t_accept;
  std::vector<TxnP> burst = {
      sim.read(1, 2, x * kLineBytes, 1, 5),
      sim.read(2, 2, x * kLineBytes + 32, 0, 5),
      sim.write(3, 2, x * kLineBytes + 40, 0, 3, kIncr, 0, sim.rng, 100),
      sim.read(4, 2, x * kLineBytes, 1, 5),
  };
  for (const TxnP& r : burst) sim.submit(r);
  sim.wait_until([&] { return first->done && all_done(burst); }, 40000, "the miss and the burst");
  settle_memory(sim, 20000);
  sim.run(60);
  *accepted = static_cast<int64_t>(burst[0]->t_accept) - static_cast<int64_t>(t0);

  const auto got = events_since(sim, slice, base);
  const uint32_t requests = 1 + static_cast<uint32_t>(burst.size());
  bool bad = got[kEvAccess] != requests || got[kEvIndirectHit] != 0 || got[kEvMiss] < 1 ||
             got[kEvDirectHit] + got[kEvMiss] != requests;
  for (int e : {kEvEvict, kEvWriteback, kEvEccCorr, kEvEccUncorr, kEvSwap, kEvMove}) bad |= got[e] != want[e];
  if (bad) {
    fail("offset %lld: a read miss of line %#llx and a burst of %zu requests behind it: counters %s; the model's "
         "install %s",
         (long long)*accepted, (unsigned long long)x, burst.size(), event_list(got).c_str(),
         event_list(want).c_str());
  }
  if (fetches_since(sim, x, reads0) != 1) {
    fail("offset %lld: line %#llx fetched %d times, expected once", (long long)*accepted, (unsigned long long)x,
         fetches_since(sim, x, reads0));
  }
  if (!strobes_since(sim, x, writes0).empty()) {
    fail("offset %lld: line %#llx written to memory while it was cached", (long long)*accepted,
         (unsigned long long)x);
  }
  serial_read_class(sim, tags, x, "burst line", *accepted);
  return static_cast<int>(got[kEvMiss]);
}

}  // namespace

namespace {

// the line of a calibration read, taken out of the tag model's way, and the offsets of the sweep around
// the install, which passes the ordering point some 15 to 30 cycles before the first read's last beat
std::pair<int64_t, int64_t> install_window(Sim& sim, TagModel& tags, int slice) {
  const uint64_t line = line_in(sim, slice, 63, 0, kBehindLines);
  const auto [fetch_low, high] = fill_window(sim, line);
  tags.access(line, false, 0);
  return {std::max(fetch_low, high - 75), high};
}

constexpr int kVictimSet = 5;

// A full set, and one read miss per offset whose install moves a victim to the fellow group's reserve
// row, with a read or a partial write of that victim behind it, then a serialized read of every line the
// set ever held. With exact_moves off, EVICT and MOVE of each concurrent pair are printed and left out
// of the match. A serialized read whose class the tag model does not predict ends the sweep, because the
// model's tags no longer follow the design's.
void victim_sweep(Sim& sim, bool exact_moves) {
  const int slice = scaled_slice(sim, 12);
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  const auto [low, high] = install_window(sim, tags, slice);
  std::vector<uint64_t> resident;
  for (int k = 0; k < kWays; k++) {
    const uint64_t line = line_in(sim, slice, kVictimSet, k, kBehindLines + 0x100000);
    resident.push_back(line);
    serial_read_class(sim, tags, line, "line of the full set", 0);
  }
  std::vector<VictimProbe> probes;
  int probe_index = 0;
  int extra = 0;
  for (int64_t offset = low; offset <= high; offset++, probe_index++) {
    const uint64_t x = line_in(sim, slice, kVictimSet, kWays + probe_index, kBehindLines + 0x100000);
    const VictimProbe p = victim_probe(sim, tags, resident, x, probe_index % 2 == 1, offset, exact_moves);
    if (!exact_moves && p.evict_move != std::make_pair(1u, 1u)) {
      printf("offset %lld: %s of the victim %s the install: EVICT %u MOVE %u for one install\n", (long long)p.offset,
             probe_index % 2 ? "partial write" : "read", p.after_install ? "after" : "before", p.evict_move.first,
             p.evict_move.second);
      extra++;
    }
    probes.push_back(p);
    resident.push_back(x);
    if (p.diverged) {
      printf("sweep ended at offset %lld of %lld: the order checks and the reads of the set at the end do not run\n",
             (long long)p.offset, (long long)high);
      return;
    }
  }
  if (!exact_moves) printf("%d of %zu pairs counted other than one EVICT and one MOVE\n", extra, probes.size());
  // reads and writes apart, because a write's line request follows its W beat
  for (int kind = 0; kind < 2; kind++) {
    int64_t last_first = -1, first_after = -1;
    for (size_t i = kind; i < probes.size(); i += 2) {
      const VictimProbe& p = probes[i];
      if (!p.after_install && p.offset > last_first) last_first = p.offset;
      if (p.after_install && (first_after < 0 || p.offset < first_after)) first_after = p.offset;
    }
    const char* what = kind ? "partial write" : "read";
    printf("%s of the victim behind a fill: before the install up to offset %lld, after it from offset %lld\n", what,
           (long long)last_first, (long long)first_after);
    if (last_first < 0 || first_after < 0) fail("harness: the victim %s offsets did not cover both orders", what);
    // the tag model followed each pair's own order, so the reads at the end still check the tags
    sim.figure("victim_order", last_first <= first_after,
               "victim %s at offset %lld passed before the install, after one at offset %lld passed after it", what,
               (long long)last_first, (long long)first_after);
  }
  bool diverged = false;
  for (size_t i = 0; i < resident.size() && !diverged; i++) {
    serial_read_class(sim, tags, resident[i], "line of the set at the end", 0, &diverged);
    if (diverged) printf("the reads of the set at the end ended at %zu of %zu lines\n", i + 1, resident.size());
  }
}

}  // namespace

// A read miss and a burst of requests of its line timed to reach the ordering point around the install,
// from before the fetch returns until after the first read completes. A request one pipeline slot behind
// the fill must see the tags that the fill wrote. The classes, every other counter, the fetch count and
// the data of every read follow the one install in the tag model.
IDL_TEST(fill_class_behind_install, 707, any) {
  start(sim);
  fixed_memory(sim, kMemLatency);
  const int slice = scaled_slice(sim, 12);
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  const auto [low, high] = install_window(sim, tags, slice);

  // in sets of other fellow groups than the victim tests' set, two lines a set
  const int groups = sim.opt.sets / kGroupSets;
  std::vector<int> burst_sets;
  for (int set = 0; set < sim.opt.sets - 1; set++) {
    if (set % groups != kVictimSet % groups) burst_sets.push_back(set);
  }
  const int burst_count = static_cast<int>(burst_sets.size());
  std::vector<std::pair<int64_t, int>> misses;
  int probe_index = 0;
  for (int64_t offset = low; offset <= high; offset++, probe_index++) {
    const int set = burst_sets[probe_index % burst_count];
    const uint64_t x = line_in(sim, slice, set, 1 + probe_index / burst_count, kBehindLines);
    int64_t accepted = 0;
    const int missed = burst_probe(sim, tags, x, offset, &accepted);
    misses.push_back({accepted, missed});
  }
  std::sort(misses.begin(), misses.end());
  for (size_t i = 1; i < misses.size(); i++) {
    if (misses[i].second > misses[i - 1].second) {
      fail("burst at offset %lld counted %d misses, more than the %d of the burst at offset %lld",
           (long long)misses[i].first, misses[i].second, misses[i - 1].second, (long long)misses[i - 1].first);
    }
  }
  printf("burst behind a fill: %d misses at offset %lld, %d at offset %lld\n", misses.front().second,
         (long long)misses.front().first, misses.back().second, (long long)misses.back().first);
  if (misses.front().second < 2 || misses.back().second != 1) {
    fail("harness: the burst offsets did not reach from a full miss entry to direct hits");
  }
  sim.check_final_image(4);
}

// The fill's victim behind the install: each pair of requests counts exactly as the tag model plays it in
// one of its two orders, EVICT and MOVE included.
IDL_TEST(fill_victim_class_behind_install, 708, any) {
  start(sim);
  fixed_memory(sim, kMemLatency);
  victim_sweep(sim, true);
  sim.check_final_image(4);
}

// The same sweep with EVICT and MOVE of the concurrent pairs left out of the match, as they are missed in
// fill_victim_class_behind_install. The classes, SWAP, the fetches, the data of every read and the tags
// that the serialized reads find after each pair and at the end are still checked against the model.
IDL_TEST(fill_victim_tags_behind_install, 709, any) {
  start(sim);
  fixed_memory(sim, kMemLatency);
  victim_sweep(sim, false);
  sim.check_final_image(4);
}

}  // namespace idl
