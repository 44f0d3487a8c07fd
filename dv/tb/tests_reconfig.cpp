#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "ecc_hook.h"
#include "idl_regs.h"
#include "regs.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kMoveLines = 0x600000000ull / kLineBytes;     // lines of moved buckets
constexpr uint64_t kPoolLines = 0x640000000ull / kLineBytes;     // background traffic
constexpr uint64_t kFloodLines = 0x680000000ull / kLineBytes;    // misses that back up a slice's input
constexpr uint64_t kFillLines = 0x6c0000000ull / kLineBytes;     // lines that fill a slice dirty

// Limits the specification leaves open, chosen for the reduced build (64 sets per slice).
constexpr uint64_t kSequenceLimit = 200000;  // cycles for one power-down, power-up or move
constexpr uint64_t kStopLimit = 20000;       // cycles from RECONFIG_DONE of a power-down to Q_STOPPED
constexpr uint64_t kRejectLimit = 400;       // cycles from a rejected CMD write to MOVE_REJECTED
constexpr uint64_t kStallCycles = 2500;      // cycles a memory write stall holds a handoff
// The usage period is set beyond any test. The write restarts the period, so every USAGE_LAST stays zero and
// the flip target of a power-down is the lowest-numbered slice in service.
constexpr uint32_t kLongPeriod = 0xFFFFFFFFu;

void begin(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, kLongPeriod);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);
}

void expect(uint64_t got, uint64_t want, const std::string& what) {
  if (got != want) fail("%s is %#llx, expected %#llx", what.c_str(), (unsigned long long)got, (unsigned long long)want);
}

// lines whose home slice is in the mask
std::vector<uint64_t> slice_pool(const Sim& sim, uint32_t slices, int count, uint64_t from) {
  std::vector<uint64_t> lines;
  for (uint64_t line = from; static_cast<int>(lines.size()) < count; line += 3) {
    if ((slices >> home_slice_of(sim, line)) & 1) lines.push_back(line);
  }
  return lines;
}

uint32_t all_slices(const Sim& sim) { return static_cast<uint32_t>((1ull << sim.opt.num_slices) - 1); }

// flip target of a power-down while every USAGE_LAST is zero
int lowest_in_service(uint32_t service, int except) {
  for (int s = 0; s < 16; s++) {
    if (((service >> s) & 1) && s != except) return s;
  }
  return -1;
}

struct SeqWatch {
  std::vector<uint32_t> statuses;
  uint32_t irq = 0;
};

// wait for RECONFIG_DONE while logging every SEQ_STATUS seen; fails on CMD_REFUSED or MOVE_REJECTED
SeqWatch wait_sequence(Sim& sim, uint64_t limit, const char* what) {
  SeqWatch watch;
  const uint64_t start = sim.now;
  for (;;) {
    const uint32_t seq = sim.apb_read(IDL_REG_SEQ_STATUS);
    if (watch.statuses.empty() || watch.statuses.back() != seq) {
      watch.statuses.push_back(seq);
      if (sim.opt.progress) printf("cycle %llu: SEQ_STATUS %#x\n", (unsigned long long)sim.now, seq);
    }
    const uint32_t irq = sim.apb_read(IDL_REG_IRQ_STATUS);
    if (irq & (IDL_IRQ_CMD_REFUSED | IDL_IRQ_MOVE_REJECTED)) fail("%s: refused or rejected (IRQ_STATUS %#x)", what, irq);
    if (irq & IDL_IRQ_RECONFIG_DONE) {
      sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_RECONFIG_DONE);
      watch.irq = irq;
      return watch;
    }
    if (sim.now - start > limit) {
      fail("%s: no RECONFIG_DONE within %llu cycles (SEQ_STATUS %#x, SLICE_SERVICE %#x)", what,
           (unsigned long long)limit, seq, sim.apb_read(IDL_REG_SLICE_SERVICE));
    }
    sim.run(8);
  }
}

uint32_t seq_kind(uint32_t status) { return (status & IDL_SEQ_STATUS_KIND_MASK) >> IDL_SEQ_STATUS_KIND_SHIFT; }
int seq_slice(uint32_t status) { return static_cast<int>((status & IDL_SEQ_STATUS_SLICE_MASK) >> IDL_SEQ_STATUS_SLICE_SHIFT); }
int seq_bucket(uint32_t status) { return static_cast<int>((status & IDL_SEQ_STATUS_BUCKET_MASK) >> IDL_SEQ_STATUS_BUCKET_SHIFT); }

// the first busy status of a sequence names its kind, and every busy status of a power sequence its slice
// (a power-down that ends in a deny goes on as a return)
void check_seq_log(const SeqWatch& watch, uint32_t kind, int slice, const char* what) {
  bool busy_seen = false;
  for (uint32_t status : watch.statuses) {
    if (!(status & IDL_SEQ_STATUS_BUSY)) continue;
    if (!busy_seen && seq_kind(status) != kind) {
      fail("%s: SEQ_STATUS %#x shows kind %u, expected %u", what, status, seq_kind(status), kind);
    }
    busy_seen = true;
    if (kind != IDL_SEQ_KIND_MOVE && seq_slice(status) != slice) {
      fail("%s: SEQ_STATUS %#x names slice %d, expected %d", what, status, seq_slice(status), slice);
    }
  }
  if (!busy_seen) fail("%s: SEQ_STATUS never showed BUSY", what);
}

// home buckets come back in increasing bucket number
void check_return_order(const SeqWatch& watch, int slice, int slices, const char* what) {
  int last = -1;
  for (uint32_t status : watch.statuses) {
    if (!(status & IDL_SEQ_STATUS_BUSY) || seq_kind(status) != IDL_SEQ_KIND_POWER_UP) continue;
    const int bucket = seq_bucket(status);
    // tag initialization may show any bucket field
    if (bucket % slices != slice) continue;
    if (bucket < last) fail("%s: bucket %d returned after bucket %d (SEQ_STATUS %#x)", what, bucket, last, status);
    last = bucket;
  }
}

// after a power-down of s with every USAGE_LAST zero, or with the flip target given; a period end during the
// sequence can leave the buckets in either of two targets
void check_after_power_down(Sim& sim, int slice, uint32_t service_before, const char* what, int target = -1,
                            int other_target = -1) {
  if (target < 0) target = lowest_in_service(service_before, slice);
  if (other_target < 0) other_target = target;
  sim.wait_until([&] { return sim.qch[slice].state() == QChannelModel::kStopped; }, kStopLimit, "Q_STOPPED");
  const uint32_t seq = sim.apb_read(IDL_REG_SEQ_STATUS);
  if (seq & (IDL_SEQ_STATUS_BUSY | IDL_SEQ_STATUS_DENIED)) fail("%s: SEQ_STATUS %#x after an accepted power-down", what, seq);
  const std::vector<BucketEntry> table = sim.read_bucket_table();
  for (int b = 0; b < 256; b++) {
    if (table[b].state != IDL_BUCKET_STATE_NORMAL) fail("%s: bucket %d in state %d after the power-down", what, b, table[b].state);
    if (table[b].slice == slice) fail("%s: bucket %d still maps to powered-down slice %d", what, b, slice);
    if (b % sim.opt.num_slices == slice && table[b].slice != target && table[b].slice != other_target) {
      fail("%s: bucket %d flipped to slice %d, expected the least used slice %d", what, b, table[b].slice, target);
    }
  }
  const uint32_t service = sim.in_service();
  expect(service, service_before & ~(1u << slice), std::string(what) + ": SLICE_SERVICE");
  // field list of SLICE_STATUS: [15:0] slice powered
  const uint32_t powered = sim.powered();
  if ((powered >> slice) & 1) fail("%s: SLICE_STATUS %#x shows slice %d powered in Q_STOPPED", what, powered, slice);
}

void check_after_power_up(Sim& sim, int slice, const char* what) {
  sim.wait_until([&] { return sim.qch[slice].state() == QChannelModel::kRun; }, kStopLimit, "Q_RUN");
  const std::vector<BucketEntry> table = sim.read_bucket_table();
  for (int b = slice; b < 256; b += sim.opt.num_slices) {
    if (table[b].slice != slice || table[b].state != IDL_BUCKET_STATE_NORMAL) {
      fail("%s: home bucket %d in slice %d state %d after the power-up", what, b, table[b].slice, table[b].state);
    }
  }
  if (!((sim.in_service() >> slice) & 1)) fail("%s: slice %d not in service after its power-up", what, slice);
  const uint32_t powered = sim.powered();
  if (!((powered >> slice) & 1)) fail("%s: SLICE_STATUS %#x shows slice %d unpowered after power-up", what, powered, slice);
}

void power_down_and_check(Sim& sim, int slice, const char* what) {
  const uint32_t service = sim.in_service();
  sim.power_down(slice);
  const SeqWatch watch = wait_sequence(sim, kSequenceLimit, what);
  check_seq_log(watch, IDL_SEQ_KIND_POWER_DOWN, slice, what);
  check_after_power_down(sim, slice, service, what);
}

// A power-up returns the slice's home buckets one at a time, each after a cleaning and an invalidating walk
// of its host slice, and the specification bounds a walk of SETS sets at 1.25 x SETS x 8 + 16 cycles before
// its write-backs and replays (STEAL of 8 or less). The full-size build needs more than kSequenceLimit.
uint64_t power_up_limit(const Sim& sim) {
  const uint64_t walk = 5ull * static_cast<uint64_t>(sim.opt.sets) * 8 / 4 + 16;
  const uint64_t home = 256 / static_cast<uint64_t>(sim.opt.num_slices);
  return std::max(kSequenceLimit, 2 * home * walk + kSequenceLimit / 2);
}

void power_up_and_check(Sim& sim, int slice, const char* what) {
  sim.power_up(slice);
  const SeqWatch watch = wait_sequence(sim, power_up_limit(sim), what);
  check_seq_log(watch, IDL_SEQ_KIND_POWER_UP, slice, what);
  check_return_order(watch, slice, sim.opt.num_slices, what);
  check_after_power_up(sim, slice, what);
}

void move_and_check(Sim& sim, int bucket, int target, const char* what) {
  sim.move_bucket(bucket, target);
  const SeqWatch watch = wait_sequence(sim, kSequenceLimit, what);
  check_seq_log(watch, IDL_SEQ_KIND_MOVE, target, what);
  const BucketEntry entry = sim.read_bucket(bucket);
  if (entry.slice != target || entry.state != IDL_BUCKET_STATE_NORMAL) {
    fail("%s: bucket %d in slice %d state %d after its move to slice %d", what, bucket, entry.slice, entry.state, target);
  }
}

// a rejected move: MOVE_REJECTED within the limit, no RECONFIG_DONE, the bucket table unchanged
void expect_rejected_move(Sim& sim, int bucket, int target, const char* what) {
  const BucketEntry before = sim.read_bucket(bucket);
  sim.move_bucket(bucket, target);
  const uint64_t start = sim.now;
  uint32_t irq = 0;
  while (!((irq = sim.apb_read(IDL_REG_IRQ_STATUS)) & IDL_IRQ_MOVE_REJECTED)) {
    if (sim.now - start > kRejectLimit) fail("%s: move of bucket %d to slice %d not rejected (IRQ_STATUS %#x)", what, bucket, target, irq);
  }
  sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_MOVE_REJECTED);
  const BucketEntry entry = sim.read_bucket(bucket);
  if (entry.slice != before.slice) fail("%s: rejected move changed bucket %d from slice %d to %d", what, bucket, before.slice, entry.slice);
}

void quiet_traffic(Sim& sim, Traffic& traffic) {
  traffic.enabled = false;
  quiesce(sim);
}

// Stalls the memory write channel. The completion bound assumes ready at least one cycle in two, so it is off
// during the stall and counts from its end for the transactions already accepted.
}  // namespace

// Power-down of one slice under random traffic from eight ports, then its power-up and the return of its
// buckets, with the sequence status, bucket table, service and power state checked at each end.
IDL_TEST(power_down_up, 401, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 5);
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, 1u << kSlice, 192, kPoolLines);
  const std::vector<uint64_t> others = slice_pool(sim, all_slices(sim), 384, kPoolLines + 0x10000);
  traffic.lines.insert(traffic.lines.end(), others.begin(), others.end());
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(3000);

  power_down_and_check(sim, kSlice, "power-down");
  sim.run(3000);
  power_up_and_check(sim, kSlice, "power-up");
  sim.check_home_table("after power-up");
  expect(sim.in_service(), all_slices(sim), "SLICE_SERVICE at the end");
  sim.run(1000);
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(0);
}

// DR-14: a power-up while eight ports keep writing one line of the first bucket to return. Requests that
// reach the lookup after the flip wait there until the bucket is NORMAL, so the hold queue empties and every
// return finishes while the traffic runs.
IDL_TEST(hold_busy_bucket_return, 426, any) {
  begin(sim);
  constexpr int kSlice = 3;
  power_down_and_check(sim, kSlice, "power-down");
  Traffic traffic(sim.opt.seed);
  traffic.lines = bucket_lines(kSlice, 1, kMoveLines);
  traffic.write_percent = 100;
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(500);
  const uint64_t issued = traffic.issued;
  power_up_and_check(sim, kSlice, "power-up under writes to its first bucket");
  // the traffic ran through the whole power-up: every port refilled its slots and still has writes open
  if (traffic.issued - issued < 8ull * traffic.max_outstanding) {
    fail("only %llu writes were issued during the power-up", (unsigned long long)(traffic.issued - issued));
  }
  for (int p = 0; p < 8; p++) {
    if (sim.masters[p].outstanding() == 0) fail("port %d had no write open at the end of the power-up", p);
  }
  sim.check_home_table("after power-up");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(0);
}

// Power-downs and power-ups across slices with random Q-channel delays and denies, several slices off at
// once, under traffic
IDL_TEST(power_cycle_many, 402, false) {
  begin(sim);
  Rng r(sim.opt.seed);
  for (auto& q : sim.qch) {
    q.deny_percent = 35;
    q.accept_delay_max = 200;
    q.exit_delay_max = 100;
  }
  Traffic traffic(sim.opt.seed + 1);
  traffic.lines = slice_pool(sim, all_slices(sim), 768, kPoolLines);
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(2000);

  // The flip target is the least used slice by the counts of the last period. The long period written at the
  // start restarted the period, so every count stays zero and the target is the lowest-numbered one.
  auto least_used = [&](uint32_t service) {
    const Usage usage = sim.read_usage();
    int best = -1;
    for (int s = 0; s < sim.opt.num_slices; s++) {
      if (((service >> s) & 1) && (best < 0 || usage.last[s] < usage.last[best])) best = s;
    }
    return best;
  };

  std::set<int> off;
  int denied = 0, stopped = 0;
  for (int round = 0; round < 12; round++) {
    char what[64];
    const bool up = !off.empty() && (off.size() >= 4 || r.percent(40));
    if (up) {
      auto it = off.begin();
      std::advance(it, r.range(0, static_cast<int>(off.size()) - 1));
      const int slice = *it;
      snprintf(what, sizeof what, "round %d power-up of slice %d", round, slice);
      printf("cycle %llu: %s\n", (unsigned long long)sim.now, what);
      power_up_and_check(sim, slice, what);
      off.erase(slice);
    } else {
      int slice;
      do slice = r.range(0, sim.opt.num_slices - 1);
      while (off.count(slice));
      snprintf(what, sizeof what, "round %d power-down of slice %d", round, slice);
      printf("cycle %llu: %s\n", (unsigned long long)sim.now, what);
      const uint32_t service = sim.in_service();
      const uint64_t denies = sim.qch[slice].denies;
      const uint32_t others = service & ~(1u << slice);
      const int target_before = least_used(others);
      sim.power_down(slice);
      const SeqWatch watch = wait_sequence(sim, kSequenceLimit, what);
      check_seq_log(watch, IDL_SEQ_KIND_POWER_DOWN, slice, what);
      if (sim.qch[slice].denies != denies) {
        // denied: the slice stays powered and takes its home buckets back
        denied++;
        const uint64_t start = sim.now;
        while (!((sim.in_service() >> slice) & 1)) {
          if (sim.now - start > kSequenceLimit) fail("%s: slice not back in service after a deny", what);
          sim.run(64);
        }
        sim.wait_seq_idle(kSequenceLimit);
        if (!(sim.apb_read(IDL_REG_SEQ_STATUS) & IDL_SEQ_STATUS_DENIED)) fail("%s: SEQ_STATUS.DENIED clear after a deny", what);
        // whether the return sets RECONFIG_DONE again is open, so any such setting is collected here
        sim.run(64);
        sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_RECONFIG_DONE);
        check_after_power_up(sim, slice, what);
      } else {
        stopped++;
        check_after_power_down(sim, slice, service, what, least_used(others), target_before);
        off.insert(slice);
      }
    }
    sim.run(r.range(200, 2000));
  }
  for (int slice : off) power_up_and_check(sim, slice, "final power-up");
  printf("power cycles: %d stopped, %d denied\n", stopped, denied);
  if (!denied || !stopped) fail("the run saw %d stops and %d denies, needs both", stopped, denied);
  sim.check_home_table("after every slice is back");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(1);
}

// Traffic first only to slices 0 to 7, so the policy powers down cold slices, least used first, down to
// MIN_LIVE; then only to the buckets of the slices that are off, so their hosts run hot and the policy powers
// the off slices up, lowest first, until all are back.
IDL_TEST(policy_skew, 403, false) {
  begin(sim);
  // The shortest period the specification allows, so that each decision follows the last sequence soon.
  constexpr uint32_t kPeriod = 1024;
  // cycles for one policy power-down or power-up under the traffic, the wait for a period end included
  constexpr uint64_t kPolicyLimit = 30000;
  constexpr int kMinLive = 12;
  const int slices = sim.opt.num_slices;
  auto policy = [&](int low, int high) {
    return IDL_POLICY_ENABLE | (1u << IDL_POLICY_HYSTERESIS_SHIFT) | (static_cast<uint32_t>(kMinLive) << IDL_POLICY_MIN_LIVE_SHIFT) |
           (static_cast<uint32_t>(low) << IDL_POLICY_LOW_PCT_SHIFT) | (static_cast<uint32_t>(high) << IDL_POLICY_HIGH_PCT_SHIFT);
  };
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, 0x00ff, 512, kPoolLines);

  // The traffic starts first, and the REMAP_PERIOD write then restarts the period, so the first short period
  // runs under traffic from its start and gives slices 8 to 15 the same counts of zero. The policy decides at
  // its end.
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.apb_write(IDL_REG_POLICY_CTRL, policy(2, 100));
  sim.apb_write(IDL_REG_REMAP_PERIOD, kPeriod);

  // phase 1: cold slices go down to MIN_LIVE in service
  const uint64_t start = sim.now;
  uint32_t service = all_slices(sim);
  while (__builtin_popcount(service) > kMinLive) {
    if (sim.now - start > 4 * kPolicyLimit) fail("policy powered down only to SLICE_SERVICE %#x", service);
    sim.run(512);
    const uint32_t seen = sim.in_service();
    if (seen != service) printf("cycle %llu: SLICE_SERVICE %#x\n", (unsigned long long)sim.now, seen);
    service = seen;
  }
  // usage counters: the cold slices counted nothing, the total is the sum of the last period
  for (int attempt = 0; attempt < 3; attempt++) {
    const uint32_t total0 = sim.apb_read(IDL_REG_USAGE_TOTAL);
    const Usage usage = sim.read_usage();
    if (usage.total != total0) continue;
    uint64_t sum = 0;
    for (int s = 0; s < slices; s++) sum += usage.last[s];
    expect(usage.total, sum, "USAGE_TOTAL against the sum of USAGE_LAST");
    if (usage.total == 0) fail("USAGE_TOTAL zero under traffic");
    for (int s = 8; s < slices; s++) expect(usage.last[s], 0, "USAGE_LAST of cold slice " + std::to_string(s));
    break;
  }
  sim.run(3 * kPeriod);
  sim.wait_seq_idle(kSequenceLimit);
  service = sim.in_service();
  expect(service, 0xf0ff, "SLICE_SERVICE after the cold phase (slices 8 to 11 least used, lowest first)");
  for (int s = 8; s < 12; s++) {
    sim.wait_until([&] { return sim.qch[s].state() == QChannelModel::kStopped; }, kStopLimit, "Q_STOPPED of a cold slice");
  }

  // phase 2: the off slices' buckets run hot in their hosts
  sim.apb_write(IDL_REG_POLICY_CTRL, policy(0, 20));
  traffic.lines = slice_pool(sim, 0x0f00, 512, kPoolLines + 0x20000);
  const uint64_t phase2 = sim.now;
  while ((service = sim.in_service()) != all_slices(sim)) {
    if (sim.now - phase2 > 4 * kPolicyLimit) fail("policy brought back only SLICE_SERVICE %#x", service);
    sim.run(512);
    const uint32_t seen = sim.in_service();
    if (seen != service) printf("cycle %llu: SLICE_SERVICE %#x\n", (unsigned long long)sim.now, seen);
  }
  sim.apb_write(IDL_REG_POLICY_CTRL, policy(0, 20) & ~IDL_POLICY_ENABLE);
  sim.wait_seq_idle(kSequenceLimit);
  sim.check_home_table("after the policy returned every slice");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(2);
}

// A REMAP_PERIOD write restarts the period under traffic: the current counts restart from zero and the first
// period end follows one new length after the write, against the 100,000 cycles of the reset length.
IDL_TEST(remap_restart, 428, any) {
  begin(sim);
  constexpr uint32_t kPeriod = 3000;
  // the restart lands within three cycles of the write's access phase, and a read samples in its setup phase
  constexpr uint64_t kSlack = 8;
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, all_slices(sim), 256, kPoolLines);
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(4000);

  auto current_sum = [&] {
    uint64_t sum = 0;
    for (int s = 0; s < sim.opt.num_slices; s++) sum += sim.apb_read(IDL_REG_USAGE_CUR(s));
    return sum;
  };
  const uint64_t before = current_sum();
  if (before < 1000) fail("only %llu accesses counted in 4,000 cycles of traffic", (unsigned long long)before);
  expect(sim.apb_read(IDL_REG_USAGE_TOTAL), 0, "USAGE_TOTAL before any period end");

  // the restart: counts of the cut period are dropped and USAGE_LAST keeps its zeros
  sim.apb_write(IDL_REG_REMAP_PERIOD, kPeriod);
  const uint64_t written = sim.now;
  sim.run(4);
  const uint64_t after = current_sum();
  if (after * 4 > before) fail("USAGE_CUR sum %llu shortly after the restart, %llu before it", (unsigned long long)after, (unsigned long long)before);
  for (int s = 0; s < sim.opt.num_slices; s++) expect(sim.apb_read(IDL_REG_USAGE_LAST(s)), 0, "USAGE_LAST after the restart");

  // the first end, one new length after the write
  while (sim.apb_read(IDL_REG_USAGE_TOTAL) == 0) {
    if (sim.now > written + kPeriod + kSlack) fail("no period end within %u cycles of the REMAP_PERIOD write", kPeriod);
  }
  const uint64_t seen = sim.now;
  if (seen + kSlack < written + kPeriod) fail("period ended %llu cycles after the write, expected %u", (unsigned long long)(seen - written), kPeriod);
  printf("first period end seen %llu cycles after the REMAP_PERIOD write\n", (unsigned long long)(seen - written));

  // a second write of the same length in the middle of a period moves the next end by as much
  sim.run(kPeriod / 2);
  const uint32_t total = sim.apb_read(IDL_REG_USAGE_TOTAL);
  sim.apb_write(IDL_REG_REMAP_PERIOD, kPeriod);
  const uint64_t rewritten = sim.now;
  while (sim.apb_read(IDL_REG_USAGE_TOTAL) == total) {
    if (sim.now > rewritten + kPeriod + kSlack) fail("no period end within %u cycles of the second write", kPeriod);
  }
  if (sim.now + kSlack < rewritten + kPeriod) {
    fail("period ended %llu cycles after the second write, expected %u", (unsigned long long)(sim.now - rewritten), kPeriod);
  }
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(3);
}

// firmware moves of single buckets under traffic, two in succession for one bucket, then all back home
IDL_TEST(fw_move, 404, any) {
  begin(sim);
  Rng r(sim.opt.seed);
  Traffic traffic(sim.opt.seed);
  const std::vector<int> buckets = {3, 77, 140, 201, 255, 16};
  for (int b : buckets) {
    const std::vector<uint64_t> lines = bucket_lines(b, 24, kMoveLines);
    traffic.lines.insert(traffic.lines.end(), lines.begin(), lines.end());
  }
  const std::vector<uint64_t> others = slice_pool(sim, all_slices(sim), 256, kPoolLines);
  traffic.lines.insert(traffic.lines.end(), others.begin(), others.end());
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(2000);
  for (int b : buckets) {
    int target;
    do target = r.range(0, sim.opt.num_slices - 1);
    while (target == b % sim.opt.num_slices);
    char what[64];
    snprintf(what, sizeof what, "move of bucket %d to slice %d", b, target);
    move_and_check(sim, b, target, what);
    sim.run(r.range(0, 800));
    if (b == 77) {
      const int next = (target + 3) % sim.opt.num_slices;
      snprintf(what, sizeof what, "second move of bucket %d to slice %d", b, next);
      move_and_check(sim, b, next, what);
    }
  }
  for (int b : buckets) move_and_check(sim, b, b % sim.opt.num_slices, "move back home");
  sim.check_home_table("after every move back");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(3);
}

// moves that must be rejected, power commands that must be refused, and a command without all strobes
IDL_TEST(move_rejected, 405, any) {
  begin(sim);
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, all_slices(sim), 384, kPoolLines);
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.apb_write(IDL_REG_IRQ_ENABLE, IDL_IRQ_MOVE_REJECTED);
  sim.run(500);

  // same slice: rejected, and nothing runs
  expect_rejected_move(sim, 21, 21 % sim.opt.num_slices, "move to its own slice");
  sim.run(2000);
  if (sim.apb_read(IDL_REG_IRQ_STATUS) & IDL_IRQ_RECONFIG_DONE) fail("RECONFIG_DONE after a rejected move");
  if (sim.apb_read(IDL_REG_SEQ_STATUS) & IDL_SEQ_STATUS_BUSY) fail("sequencer busy after a rejected move");
  // rejected moves raise the interrupt while enabled
  sim.move_bucket(22, 22 % sim.opt.num_slices);
  sim.run(kRejectLimit);
  if (!sim.top->irq) fail("irq low after MOVE_REJECTED with the cause enabled");
  sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_MOVE_REJECTED);
  sim.run(4);
  if (sim.top->irq) fail("irq high after MOVE_REJECTED was cleared");

  // a bucket already moving, and any move while another runs; a slow walk keeps the first move running
  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  sim.move_bucket(40, scaled_slice(sim, 9));
  expect_rejected_move(sim, 40, scaled_slice(sim, 11), "second move of a moving bucket");
  expect_rejected_move(sim, 41, scaled_slice(sim, 12), "move while another move runs");
  wait_sequence(sim, kSequenceLimit, "first move");
  expect(sim.read_bucket(40).slice, scaled_slice(sim, 9), "slice of the moved bucket");
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);

  // a command written without all four strobes does nothing
  sim.apb_write(IDL_REG_CMD, IDL_CMD_MOVE | 3u << IDL_CMD_SLICE_SHIFT | 42u << IDL_CMD_BUCKET_SHIFT, 0x3);
  sim.run(2000);
  expect(sim.apb_read(IDL_REG_IRQ_STATUS) & (IDL_IRQ_RECONFIG_DONE | IDL_IRQ_MOVE_REJECTED), 0,
         "IRQ_STATUS after a CMD write with two strobes");
  expect(sim.read_bucket(42).slice, 42 % sim.opt.num_slices, "slice of bucket 42 after a CMD write with two strobes");
  expect(sim.apb_read(IDL_REG_CMD), 0, "CMD readback");

  // slice out of service: powered down, then in tag initialization
  const int off = scaled_slice(sim, 7);
  power_down_and_check(sim, off, "power-down");
  expect_rejected_move(sim, 43, off, "move to a powered-down slice");
  sim.power_down(off);
  sim.wait_irq(IDL_IRQ_CMD_REFUSED, kRejectLimit, "CMD_REFUSED for a power-down of a slice out of service");
  sim.power_up(scaled_slice(sim, 3));
  sim.wait_irq(IDL_IRQ_CMD_REFUSED, kRejectLimit, "CMD_REFUSED for a power-up of a powered slice");
  sim.power_up(off);
  expect_rejected_move(sim, 44, off, "move to a slice in power-up");
  sim.power_down(scaled_slice(sim, 2));
  sim.wait_irq(IDL_IRQ_CMD_REFUSED, kRejectLimit, "CMD_REFUSED for a power-down while a sequence runs");
  wait_sequence(sim, kSequenceLimit, "power-up");
  check_after_power_up(sim, off, "power-up");
  // the moved bucket back home, then no sequence and no rejection left
  move_and_check(sim, 40, 40 % sim.opt.num_slices, "move back");
  sim.check_home_table("at the end");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(4);
}

// DR-8: a firmware move back to a slice in power-down, and to a slice in power-up, is rejected
IDL_TEST(dr8_move_races_power_down, 406, any) {
  begin(sim);
  constexpr int kBucket = 32;  // home slice 0, flips to slice 1
  Traffic traffic(sim.opt.seed);
  traffic.lines = bucket_lines(kBucket, 32, kMoveLines);
  const std::vector<uint64_t> others = slice_pool(sim, 0x0003, 256, kPoolLines);
  traffic.lines.insert(traffic.lines.end(), others.begin(), others.end());
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(1500);

  sim.power_down(0);
  const uint64_t start = sim.now;
  for (;;) {
    const BucketEntry entry = sim.read_bucket(kBucket);
    if (entry.slice == 1 && entry.state == IDL_BUCKET_STATE_NORMAL) break;
    if (sim.now - start > kSequenceLimit) fail("bucket %d never became NORMAL in slice 1", kBucket);
  }
  const bool sequence_running = sim.apb_read(IDL_REG_SEQ_STATUS) & IDL_SEQ_STATUS_BUSY;
  expect_rejected_move(sim, kBucket, 0, "move back to the slice in power-down");
  printf("move issued with the power-down %s\n", sequence_running ? "still running" : "finished");
  wait_sequence(sim, kSequenceLimit, "power-down of slice 0");
  check_after_power_down(sim, 0, all_slices(sim), "power-down of slice 0");

  // power-up: moves to the slice while it initializes its tags and returns buckets are rejected
  sim.power_up(0);
  expect_rejected_move(sim, kBucket, 0, "move to the slice in power-up");
  expect_rejected_move(sim, 48, 0, "move of a home bucket not yet returned");
  wait_sequence(sim, kSequenceLimit, "power-up of slice 0");
  check_after_power_up(sim, 0, "power-up of slice 0");
  sim.check_home_table("at the end");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(5);
}

// Writes from every port to a moving bucket in every cycle, so some arrive in the cycle of the flip; the
// flips are located by polling the table, and the writes accepted around them are counted once every write has
// completed, because a write accepted at a flip waits behind its ID's writes held for the flip.
IDL_TEST(write_in_flip_cycle, 407, any) {
  begin(sim);
  constexpr int kBucket = 37;
  Traffic traffic(sim.opt.seed);
  traffic.lines = bucket_lines(kBucket, 24, kMoveLines);
  traffic.write_percent = 85;
  traffic.max_outstanding = 24;
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(1000);
  sim.keep_finished = true;
  sim.finished.clear();
  std::vector<uint64_t> flips;
  const int targets[] = {scaled_slice(sim, 9), scaled_slice(sim, 5), scaled_slice(sim, 12), scaled_slice(sim, 5)};
  int from = kBucket % sim.opt.num_slices;
  for (int target : targets) {
    if (target == from) continue;
    sim.move_bucket(kBucket, target);
    uint64_t flip = kNever;
    const uint64_t start = sim.now;
    while (flip == kNever) {
      const BucketEntry entry = sim.read_bucket(kBucket);
      if (entry.slice == target) flip = sim.now;
      if (sim.now - start > kSequenceLimit) fail("bucket %d never flipped to slice %d", kBucket, target);
    }
    flips.push_back(flip);
    wait_sequence(sim, kSequenceLimit, "move");
    sim.run(500);
    from = target;
  }
  quiet_traffic(sim, traffic);
  int near_flip = 0;
  for (const TxnP& x : sim.finished) {
    if (!x->write) continue;
    for (uint64_t flip : flips) {
      if (x->t_accept + 8 >= flip && x->t_accept <= flip + 8) {
        near_flip++;
        break;
      }
    }
  }
  printf("writes accepted within 8 cycles of an observed flip: %d\n", near_flip);
  if (near_flip == 0) fail("no write was accepted near a flip");
  sim.keep_finished = false;
  sim.finished.clear();
  sim.per_cycle = nullptr;
  sim.check_final_image(6);
}

// A read that follows a write-through of a draining bucket: issued before the write's B (either value) and
// after it (the new value), with the write-through held in the write-back buffer by a stalled write channel.
// A B may wait for the end of the stall, so each read after a B is issued as soon as that B arrives.
IDL_TEST(read_after_write_through, 408, any) {
  begin(sim);
  constexpr int kBucket = 51;  // home slice 3
  const std::vector<uint64_t> lines = bucket_lines(kBucket, 12, kMoveLines);
  for (size_t i = 0; i < lines.size(); i++) sim.submit(sim.write(static_cast<int>(i % kPorts), 1, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);
  // a second set of uncached lines: write misses of a draining bucket go to memory with their strobes
  const std::vector<uint64_t> cold = bucket_lines(kBucket, 6, kMoveLines + 0x100000);

  stall_writes(sim, true);
  const uint64_t start = sim.now;
  sim.move_bucket(kBucket, (kBucket + 1) % sim.opt.num_slices);
  while (sim.read_bucket(kBucket).state != IDL_BUCKET_STATE_DRAINING) {
    if (sim.now - start > 5000) fail("bucket %d never seen DRAINING", kBucket);
  }
  std::vector<uint64_t> targets(lines.begin(), lines.begin() + 6);
  targets.insert(targets.end(), cold.begin(), cold.end());
  std::vector<TxnP> writes(targets.size());
  std::vector<TxnP> after_b(targets.size());
  int during_stall = 0;
  // the read that must see the write follows its B at once
  auto follow_b = [&] {
    for (size_t i = 0; i < targets.size(); i++) {
      if (!writes[i] || !writes[i]->done || after_b[i]) continue;
      after_b[i] = sim.read(2, 3, targets[i] * kLineBytes, 1, 5);
      sim.submit(after_b[i]);
      if (sim.mems[0].stall_writes) during_stall++;
    }
  };
  sim.per_cycle = follow_b;
  for (size_t i = 0; i < targets.size(); i++) {
    const uint64_t line = targets[i];
    writes[i] = sim.write(0, static_cast<int>(i % 4), line * kLineBytes + 8 * (i % 8), 0, 3, kIncr, 0, sim.rng, 100);
    sim.submit(writes[i]);
    sim.wait_until([&] { return writes[i]->accepted; }, 2000, "write address");
    sim.submit(sim.read(1, 2, line * kLineBytes, 1, 5));  // before its B
  }
  sim.run(kStallCycles);
  stall_writes(sim, false);
  sim.wait_until([&] { return std::all_of(after_b.begin(), after_b.end(), [](const TxnP& r) { return r != nullptr; }); },
                 kSequenceLimit, "B of every draining write");
  printf("reads issued after a B during the write stall: %d of %zu\n", during_stall, targets.size());
  wait_sequence(sim, kSequenceLimit, "move of the draining bucket");
  quiesce(sim);
  sim.per_cycle = nullptr;
  for (const TxnP& r : after_b) {
    if (!r->done) fail("read after a write-through's B never completed");
  }
  const size_t checked = sim.check_memory_latest(targets, sim.now, "memory after the move");
  if (checked != targets.size()) fail("harness: %zu of %zu lines checked", checked, targets.size());
  move_and_check(sim, kBucket, 3, "move back home");
  sim.check_final_image(7);
}

// A QDENY after a complete drain: the slice stays powered, the block continues, the home buckets come back
// in increasing order, and a later power-down of the same slice succeeds.
IDL_TEST(deny_then_return, 409, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 6);
  sim.qch[kSlice].deny_percent = 100;
  sim.qch[kSlice].accept_delay_min = 50;
  sim.qch[kSlice].accept_delay_max = 300;
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, 1u << kSlice, 256, kPoolLines);
  const std::vector<uint64_t> others = slice_pool(sim, all_slices(sim), 256, kPoolLines + 0x10000);
  traffic.lines.insert(traffic.lines.end(), others.begin(), others.end());
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(2000);

  sim.power_down(kSlice);
  SeqWatch watch = wait_sequence(sim, kSequenceLimit, "denied power-down");
  if (sim.qch[kSlice].denies != 1 || sim.qch[kSlice].stops != 0) {
    fail("Q-channel saw %llu denies and %llu stops", (unsigned long long)sim.qch[kSlice].denies,
         (unsigned long long)sim.qch[kSlice].stops);
  }
  const uint64_t start = sim.now;
  for (;;) {
    const uint32_t seq = sim.apb_read(IDL_REG_SEQ_STATUS);
    if (watch.statuses.back() != seq) watch.statuses.push_back(seq);
    if (!(seq & IDL_SEQ_STATUS_BUSY) && ((sim.in_service() >> kSlice) & 1)) break;
    if (sim.now - start > kSequenceLimit) fail("slice %d not back in service after the deny (SEQ_STATUS %#x)", kSlice, seq);
    sim.run(8);
  }
  if (!(watch.statuses.back() & IDL_SEQ_STATUS_DENIED)) fail("SEQ_STATUS %#x without DENIED", watch.statuses.back());
  check_return_order(watch, kSlice, sim.opt.num_slices, "return after the deny");
  sim.run(64);
  sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_RECONFIG_DONE);
  check_after_power_up(sim, kSlice, "return after the deny");
  sim.check_home_table("after the return");

  sim.qch[kSlice].deny_percent = 0;
  power_down_and_check(sim, kSlice, "second power-down");
  power_up_and_check(sim, kSlice, "power-up");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(0);
}

// DR-5: the walk's write-back fence. Dirty lines of a bucket are written back by the walk of a move while
// the memory write channel is stalled; the flip waits, and no fetch of those lines reaches memory before
// their write-back.
IDL_TEST(dr5_walk_fence, 410, any) {
  begin(sim);
  constexpr int kBucket = 16;  // home slice 0
  const std::vector<uint64_t> lines = bucket_lines(kBucket, 16, kMoveLines);
  for (size_t i = 0; i < lines.size(); i++) sim.submit(sim.write(static_cast<int>(i % kPorts), 2, lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);

  // The specification leaves open whether the memory port can take a write-back while the write channel is
  // stalled, so the flip may come during the stall; reads follow the flip whenever it comes.
  stall_writes(sim, true);
  const uint64_t start = sim.now;
  sim.move_bucket(kBucket, 1);
  uint64_t flip = kNever;
  size_t issued = 0;
  while (sim.now - start < kStallCycles) {
    const BucketEntry entry = sim.read_bucket(kBucket);
    if (entry.slice == 1 && flip == kNever) flip = sim.now;
    if (issued < lines.size() && (flip != kNever || sim.now - start > 400)) {
      sim.submit(sim.read(3, 5, lines[issued++] * kLineBytes, 1, 5));
    }
  }
  printf("flip %s the write stall\n", flip == kNever ? "after" : "during");
  stall_writes(sim, false);
  wait_sequence(sim, kSequenceLimit, "move of the dirty bucket");
  expect(sim.read_bucket(kBucket).slice, 1, "slice of the moved bucket");
  for (uint64_t line : lines) finish_txn(sim, sim.read(4, 6, line * kLineBytes, 1, 5));
  quiesce(sim);
  // no fetch of a line reached memory between the move and the line's write-back
  for (uint64_t line : lines) {
    const MemModel& mem = sim.mems[mem_port_of(line)];
    uint64_t written = kNever;
    for (size_t i = 0; i < mem.write_log.size(); i++) {
      if (mem.write_log[i] == line && mem.write_time[i] >= start) {
        written = mem.write_time[i];
        break;
      }
    }
    if (written == kNever) fail("dirty line %#llx never written back by the move", (unsigned long long)line);
    for (const auto& [read_line, time] : mem.read_log) {
      if (read_line == line && time >= start && time < written) {
        fail("fetch of line %#llx at cycle %llu before its write-back at cycle %llu", (unsigned long long)line,
             (unsigned long long)time, (unsigned long long)written);
      }
    }
  }
  const size_t checked = sim.check_memory_latest(lines, start, "memory after the move");
  if (checked != lines.size()) fail("harness: %zu of %zu lines checked", checked, lines.size());
  sim.check_final_image(1);
}

// DR-6: requests that wait in the hold queue are counted when they leave it; moving the bucket again at
// once hangs or flips early if they were not
IDL_TEST(dr6_hold_departure_count, 411, false) {
  begin(sim);
  constexpr int kBucket = 66;  // home slice 2
  Traffic traffic(sim.opt.seed);
  traffic.lines = bucket_lines(kBucket, 32, kMoveLines);
  traffic.write_percent = 30;
  sim.per_cycle = [&] { traffic.tick(sim); };
  for (auto& m : sim.mems) m.min_latency = 250;
  sim.run(1500);
  int held_seen = 0;
  const int route[] = {6, 2, 6, 11, 2};
  for (int target : route) {
    sim.move_bucket(kBucket, target);
    const uint64_t start = sim.now;
    for (;;) {
      const BucketEntry entry = sim.read_bucket(kBucket);
      if (entry.state == IDL_BUCKET_STATE_HELD) held_seen++;
      if (entry.slice == target && entry.state == IDL_BUCKET_STATE_NORMAL) break;
      if (sim.now - start > kSequenceLimit) fail("move of bucket %d to slice %d did not finish", kBucket, target);
    }
    wait_sequence(sim, kSequenceLimit, "move");
  }
  printf("table polls that saw the bucket HELD: %d\n", held_seen);
  if (!held_seen) fail("bucket %d never seen HELD with traffic to it", kBucket);
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(2);
}

namespace {

// misses into the given slices from the given ports, so that the slices' inputs back up into the crossbar
struct Flood {
  std::vector<uint64_t> lines;
  size_t next = 0;
  std::vector<int> ports;
  void tick(Sim& sim) {
    for (int p : ports) {
      if (sim.masters[p].outstanding() >= 48 || next >= lines.size()) continue;
      sim.submit(sim.read(p, static_cast<int>(next % 8), lines[next] * kLineBytes, 1, 5));
      next++;
    }
  }
};

// moves of one bucket back and forth with traffic to it from ports 0 to 3 and a flood of misses from ports
// 4 to 7 into the slice named by flood_old (the old slice) or else the new one; after each return home every
// line of the bucket is read and checked
void move_under_flood(Sim& sim, int bucket, int away, bool flood_old, int rounds) {
  const int home = bucket % sim.opt.num_slices;
  Traffic traffic(sim.opt.seed);
  traffic.lines = bucket_lines(bucket, 24, kMoveLines);
  traffic.ports = {0, 1, 2, 3};
  traffic.write_percent = flood_old ? 80 : 30;
  Flood flood;
  flood.lines = slice_pool(sim, 1u << (flood_old ? home : away), 60000, kFloodLines);
  flood.ports = {4, 5, 6, 7};
  sim.per_cycle = [&] {
    traffic.tick(sim);
    flood.tick(sim);
  };
  sim.run(1000);
  int held_seen = 0;
  for (int round = 0; round < rounds; round++) {
    for (int target : {away, home}) {
      sim.move_bucket(bucket, target);
      const uint64_t start = sim.now;
      for (;;) {
        const BucketEntry entry = sim.read_bucket(bucket);
        if (entry.state == IDL_BUCKET_STATE_HELD) held_seen++;
        if (entry.slice == target && entry.state == IDL_BUCKET_STATE_NORMAL) break;
        if (sim.now - start > kSequenceLimit) fail("round %d: move of bucket %d to slice %d did not finish", round, bucket, target);
      }
      wait_sequence(sim, kSequenceLimit, "move");
      if (target == away) {
        // new data at the new slice, which a line left behind in the old slice would hide after the return
        traffic.enabled = false;
        for (size_t i = 0; i < traffic.lines.size(); i++) {
          sim.submit(sim.write(static_cast<int>(i % 4), 9, traffic.lines[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
        }
        sim.wait_until([&] { for (int p = 0; p < 4; p++) if (!sim.masters[p].idle()) return false; return true; }, 40000, "writes at the new slice");
        traffic.enabled = true;
      } else {
        traffic.enabled = false;
        for (size_t i = 0; i < traffic.lines.size(); i++) sim.submit(sim.read(static_cast<int>(i % 4), 10, traffic.lines[i] * kLineBytes, 1, 5));
        sim.wait_until([&] { for (int p = 0; p < 4; p++) if (!sim.masters[p].idle()) return false; return true; }, 40000, "reads after the return");
        traffic.enabled = true;
      }
    }
  }
  printf("table polls that saw the bucket HELD: %d\n", held_seen);
  traffic.enabled = false;
  flood.ports.clear();
  quiesce(sim);
  sim.per_cycle = nullptr;
}

}  // namespace

// SR-2: writes routed to the old slice while the bucket drained reach it after the hold, delayed behind a
// backed-up input; they must write through, so the old slice holds no line of the bucket at the flip
IDL_TEST(sr2_mask_until_flip, 412, any) {
  begin(sim);
  // away a quarter of the slices from home (slice 4 to 8 of 16)
  move_under_flood(sim, 68, (68 + sim.opt.num_slices / 4) % sim.opt.num_slices, true, 3);
  sim.check_final_image(3);
}

// SR-3: reads looked up while the bucket is HELD and delayed in the crossbar toward a backed-up new slice;
// the bucket stays HELD until they are accepted, so a move straight after cannot lose them
IDL_TEST(sr3_hold_bound_in_crossbar, 413, any) {
  begin(sim);
  // away a quarter of the slices from home (slice 6 to 10 of 16)
  move_under_flood(sim, 70, (70 + sim.opt.num_slices / 4) % sim.opt.num_slices, false, 4);
  sim.check_final_image(4);
}

namespace {

// Target 3 of the requirements, and its reduced-build version: a fully dirty slice (its 12 normal ways and
// its four reserve ways of every set) drains and powers down under eight ports of 50% writes.
void drain_under_traffic(Sim& sim, uint64_t drain_target, uint64_t steady_window, int pool_lines, bool readback) {
  constexpr int kSlice = 9;
  constexpr uint64_t kWaitTarget = 2000;  // cycles any accepted request may wait
  constexpr double kThroughputTarget = 0.60;
  begin(sim);

  // background: whole-line transactions over every slice, warmed into the cache
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, all_slices(sim), pool_lines, kPoolLines);
  traffic.whole_lines = true;
  traffic.write_percent = 50;
  traffic.max_outstanding = 32;
  traffic.ids = 16;
  for (size_t i = 0; i < traffic.lines.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    while (sim.masters[port].outstanding() >= 32) sim.step();
    sim.submit(sim.read(port, static_cast<int>(i % 16), traffic.lines[i] * kLineBytes, 1, 5));
  }
  quiesce(sim);

  // steady rate of that traffic
  uint64_t completed = 0, worst_wait = 0;
  sim.keep_finished = true;
  sim.finished.clear();
  sim.per_cycle = [&] {
    traffic.tick(sim);
    for (const TxnP& x : sim.finished) {
      const uint64_t from = x->write ? std::max(x->t_accept, x->t_wlast) : x->t_accept;
      worst_wait = std::max(worst_wait, x->t_done - from);
      completed++;
    }
    sim.finished.clear();
  };
  sim.run(steady_window / 2);
  completed = 0;
  sim.run(steady_window);
  const double steady = static_cast<double>(completed) / static_cast<double>(steady_window);
  traffic.enabled = false;
  quiesce(sim);

  // Then the slice is emptied by a clean-and-invalidate walk and 16 dirty lines are written to every
  // set. Full-line writes need no fetch. The first 12 lines of a set take its invalid normal ways, and
  // each later one pushes a normal victim into the group's reserve row, whose 16 entries take the four
  // sets' victims without an eviction. A read of every filled line without a miss or a write-back shows
  // that the slice holds all of them, so it is full of dirty lines.
  WalkSpec empty;
  empty.op = IDL_WALK_OP_CLEAN_INV;
  empty.filter = IDL_WALK_FILTER_ALL;
  empty.slice = kSlice;
  sim.start_walk(empty);
  sim.wait_walk_done(kSlice, kSequenceLimit);
  const int per_set = kWays + kRsvEntries / kGroupSets;
  std::vector<uint64_t> fill;
  for (int k = 0; k < per_set; k++) {
    for (int set = 0; set < sim.opt.sets; set++) fill.push_back(slice_set_line(sim, kSlice, set, k, kFillLines));
  }
  for (size_t i = 0; i < fill.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    while (sim.masters[port].outstanding() >= 32) sim.step();
    sim.submit(sim.write(port, static_cast<int>(i % 16), fill[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  }
  quiesce(sim);
  const uint32_t misses0 = sim.apb_read(reg_event(kSlice, kEvMiss));
  const uint32_t read_writebacks0 = sim.apb_read(reg_event(kSlice, kEvWriteback));
  for (size_t i = 0; i < fill.size(); i++) {
    const int port = static_cast<int>(i % kPorts);
    while (sim.masters[port].outstanding() >= 32) sim.step();
    sim.submit(sim.read(port, static_cast<int>(i % 16), fill[i] * kLineBytes, 1, 5));
  }
  quiesce(sim);
  const uint32_t fill_misses = sim.apb_read(reg_event(kSlice, kEvMiss)) - misses0;
  const uint32_t writebacks0 = sim.apb_read(reg_event(kSlice, kEvWriteback));
  const uint32_t fill_writebacks = writebacks0 - read_writebacks0;
  const size_t capacity = static_cast<size_t>(sim.opt.sets) * per_set;
  printf("slice %d filled with %zu dirty lines of its %zu places; reading them back missed %u times and wrote "
         "back %u lines (both must be 0)\n",
         kSlice, fill.size(), capacity, fill_misses, fill_writebacks);
  if (fill_misses != 0 || fill_writebacks != 0) {
    fail("slice %d is not full of dirty lines before the drain", kSlice);
  }

  // the drain under the same traffic, the slice's own lines included
  traffic.enabled = true;
  sim.run(500);
  completed = 0;
  worst_wait = 0;
  const uint64_t start = sim.now;
  sim.power_down(kSlice);
  sim.wait_until([&] { return sim.qch[kSlice].state() == QChannelModel::kStopped; }, 4 * drain_target, "Q_STOPPED of the dirty slice");
  const uint64_t drain = sim.qch[kSlice].stopped_at - start;
  const double during = static_cast<double>(completed) / static_cast<double>(sim.now - start);
  const uint64_t wait_drain = worst_wait;
  wait_sequence(sim, kSequenceLimit, "power-down of the dirty slice");
  traffic.enabled = false;
  quiesce(sim);
  sim.per_cycle = nullptr;
  sim.keep_finished = false;

  const uint32_t writebacks = sim.apb_read(reg_event(kSlice, kEvWriteback)) - writebacks0;
  printf("drain of %zu dirty lines: %llu cycles to Q_STOPPED (target <= %llu)\n", fill.size(),
         (unsigned long long)drain, (unsigned long long)drain_target);
  printf("longest wait of a request completed during the drain: %llu cycles (target <= %llu)\n",
         (unsigned long long)wait_drain, (unsigned long long)kWaitTarget);
  printf("throughput during the drain: %.3f against steady %.3f transactions per cycle, %.1f%% (target >= %.0f%%)\n",
         during, steady, 100.0 * during / steady, 100.0 * kThroughputTarget);
  printf("WRITEBACK count of the slice over the drain: %u\n", writebacks);
  if (sim.qch[kSlice].denies) fail("harness: the drain's Q-channel request was denied");
  sim.figure("drain_time", drain <= drain_target, "drain took %llu cycles, target %llu", (unsigned long long)drain,
             (unsigned long long)drain_target);
  sim.figure("drain_wait", wait_drain <= kWaitTarget, "a request waited %llu cycles during the drain, target %llu",
             (unsigned long long)wait_drain, (unsigned long long)kWaitTarget);
  sim.figure("drain_throughput", during >= kThroughputTarget * steady, "throughput during the drain %.1f%% of steady, target 60%%",
             100.0 * during / steady);

  const size_t checked = sim.check_memory_latest(fill, start, "memory after the drain");
  if (checked != fill.size()) fail("%zu of %zu filled lines were written during the drain", fill.size() - checked, fill.size());
  power_up_and_check(sim, kSlice, "power-up after the drain");
  sim.check_final_image(1, readback);
}

}  // namespace

// the reduced-build version of the drain target: both builds fill 16 lines per set, so the 30,000-cycle
// budget of 16,384 lines is scaled by sets per slice, plus a fixed allowance for the walk's end, the fence
// and the Q-channel handshake
IDL_TEST(perf_drain_under_traffic, 414, false) {
  constexpr uint64_t kFixedAllowance = 2000;
  const uint64_t target = 30000ull * static_cast<uint64_t>(sim.opt.sets) / 1024 + kFixedAllowance;
  drain_under_traffic(sim, target, 4000, 1024, true);
}

// target 3 of the requirements, full size
IDL_TEST(reconfig_under_traffic, 415, true) { drain_under_traffic(sim, 30000, 10000, 8192, false); }

namespace {

// global reset at a point of a power sequence, an access offered in the first cycle after it, then the
// reset state of the table, the service and the sequencer, and a full power cycle afterwards
void reset_at(Sim& sim, Traffic& traffic, const char* what) {
  sim.global_reset(4);
  for (auto& m : sim.masters) m.valid_percent = m.wvalid_percent = 100;
  const uint64_t line = traffic.lines.front();
  TxnP first_read = sim.read(0, 0, line * kLineBytes, 1, 5);
  TxnP first_write = sim.write(1, 0, traffic.lines[1] * kLineBytes, 0, 5, kIncr, 0, sim.rng, 100);
  sim.submit(first_read);
  sim.submit(first_write);
  sim.step();
  if (!first_read->accepted || !first_write->accepted) {
    fail("%s: address offered in the first cycle after reset not accepted (read %d, write %d)", what,
         first_read->accepted, first_write->accepted);
  }
  sim.wait_tags_ready();
  sim.apb_write(IDL_REG_REMAP_PERIOD, kLongPeriod);
  for (int s = 0; s < sim.opt.num_slices; s++) {
    if (sim.qch[s].state() != QChannelModel::kRun) fail("%s: slice %d Q-channel in %s after reset", what, s, QChannelModel::state_name(sim.qch[s].state()));
  }
  expect(sim.in_service(), all_slices(sim), std::string(what) + ": SLICE_SERVICE after reset");
  expect(sim.apb_read(IDL_REG_SEQ_STATUS), 0, std::string(what) + ": SEQ_STATUS after reset");
  sim.check_home_table(what);
}

}  // namespace

// global reset in the middle of a power-down: while its buckets drain, after the first flip, with qreqn
// low waiting for the accept, and with the slice off
IDL_TEST(reset_mid_power_down, 416, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 11);
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, 1u << kSlice, 192, kPoolLines);
  const std::vector<uint64_t> others = slice_pool(sim, all_slices(sim), 192, kPoolLines + 0x10000);
  traffic.lines.insert(traffic.lines.end(), others.begin(), others.end());
  sim.per_cycle = [&] { traffic.tick(sim); };
  const char* points[] = {"draining", "after the first flip", "in Q_REQUEST", "in Q_STOPPED"};
  for (int point = 0; point < 4; point++) {
    sim.run(1500);
    sim.qch[kSlice].accept_delay_min = point == 2 ? 400 : 1;
    sim.qch[kSlice].accept_delay_max = point == 2 ? 600 : 40;
    sim.power_down(kSlice);
    const uint64_t start = sim.now;
    for (;;) {
      if (sim.now - start > kSequenceLimit) fail("reset point %s never reached", points[point]);
      if (point == 0 && sim.read_bucket(kSlice).state == IDL_BUCKET_STATE_DRAINING) break;
      if (point == 1 && sim.read_bucket(kSlice).slice != kSlice) break;
      if (point == 2 && sim.qch[kSlice].state() == QChannelModel::kRequest) break;
      if (point == 3 && sim.qch[kSlice].state() == QChannelModel::kStopped) break;
      sim.run(4);
    }
    sim.run(sim.rng.range(0, 30));
    reset_at(sim, traffic, points[point]);
  }
  power_down_and_check(sim, kSlice, "power-down after the resets");
  power_up_and_check(sim, kSlice, "power-up after the resets");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(2);
}

// global reset in the middle of a power-up: while the slice initializes its tags, while its buckets return,
// and in Q_EXIT before qacceptn rises
IDL_TEST(reset_mid_power_up, 417, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 12);
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, 1u << kSlice, 192, kPoolLines);
  const std::vector<uint64_t> others = slice_pool(sim, all_slices(sim), 192, kPoolLines + 0x10000);
  traffic.lines.insert(traffic.lines.end(), others.begin(), others.end());
  sim.per_cycle = [&] { traffic.tick(sim); };
  const char* points[] = {"in Q_EXIT", "in tag initialization", "while buckets return"};
  for (int point = 0; point < 3; point++) {
    sim.run(1000);
    power_down_and_check(sim, kSlice, "power-down");
    sim.qch[kSlice].exit_delay_min = point == 0 ? 400 : 1;
    sim.qch[kSlice].exit_delay_max = point == 0 ? 600 : 40;
    sim.power_up(kSlice);
    const uint64_t start = sim.now;
    for (;;) {
      if (sim.now - start > kSequenceLimit) fail("reset point %s never reached", points[point]);
      if (point == 0 && sim.qch[kSlice].state() == QChannelModel::kExit) break;
      if (point == 1 && sim.qch[kSlice].state() == QChannelModel::kRun && sim.read_bucket(kSlice).slice != kSlice) break;
      if (point == 2 && sim.read_bucket(kSlice).slice == kSlice) break;
      sim.run(4);
    }
    sim.run(point == 1 ? 8 : sim.rng.range(0, 10));
    reset_at(sim, traffic, points[point]);
  }
  power_down_and_check(sim, kSlice, "power-down after the resets");
  power_up_and_check(sim, kSlice, "power-up after the resets");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(3);
}

// An access to a returned bucket in the first cycle after its flip: a line of each home bucket is written
// dirty in its host before the power-up, and port 7, kept idle, reads it as soon as a table poll shows the
// bucket back; the other ports keep every home bucket busy.
IDL_TEST(access_after_flip, 418, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 13);
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, 1u << kSlice, 256, kPoolLines);
  traffic.ports = {0, 1, 2, 3, 4, 5, 6};
  traffic.write_percent = 60;
  sim.per_cycle = [&] { traffic.tick(sim); };
  sim.run(1000);
  power_down_and_check(sim, kSlice, "power-down");
  std::vector<uint64_t> marker(256, 0);
  for (int b = kSlice; b < 256; b += sim.opt.num_slices) {
    marker[b] = bucket_lines(b, 1, kMoveLines + 0x200000).front();
    finish_txn(sim, sim.write(7, 1, marker[b] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  }
  sim.power_up(kSlice);
  std::set<int> returned;
  int observed = 0;
  bool busy_seen = false;
  const uint64_t start = sim.now;
  for (;;) {
    if (sim.now - start > kSequenceLimit) fail("power-up not finished, %zu home buckets seen back", returned.size());
    const uint32_t seq = sim.apb_read(IDL_REG_SEQ_STATUS);
    // the command reaches the sequencer some cycles after its write
    if (!(seq & IDL_SEQ_STATUS_BUSY)) {
      if (busy_seen) break;
      continue;
    }
    busy_seen = true;
    const int b = seq_bucket(seq);
    if (seq_kind(seq) == IDL_SEQ_KIND_POWER_UP && b % sim.opt.num_slices == kSlice && !returned.count(b)) {
      if (sim.read_bucket(b).slice == kSlice) {
        sim.submit(sim.read(7, 2, marker[b] * kLineBytes, 1, 5));
        sim.submit(sim.write(7, 3, marker[b] * kLineBytes + 16, 0, 3, kIncr, 0, sim.rng, 100));
        returned.insert(b);
        observed++;
      }
    }
  }
  wait_sequence(sim, kSequenceLimit, "power-up");
  printf("flips seen by the table poll: %d of %d\n", observed, 256 / sim.opt.num_slices);
  if (!observed) fail("no flip of a returned bucket was seen");
  check_after_power_up(sim, kSlice, "power-up");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;
  sim.check_final_image(4);
}

// SR-5: eight ports write 8 bytes to one line every 20 cycles while its slice drains, with the completion
// bound on every transaction; the drain must not be starved by the line's write-throughs
IDL_TEST(sr5_busy_line_drain, 419, false) {
  begin(sim);
  constexpr int kSlice = 14;
  constexpr int kPeriod = 20;
  const uint64_t busy = slice_pool(sim, 1u << kSlice, 1, kMoveLines).front();
  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, 1u << kSlice, 128, kPoolLines);
  traffic.ports = {0, 1, 2, 3, 4, 5, 6, 7};
  traffic.max_outstanding = 8;
  uint64_t tick = 0;
  sim.per_cycle = [&] {
    traffic.tick(sim);
    for (int p = 0; p < kPorts; p++) {
      if ((tick + static_cast<uint64_t>(p) * 2) % kPeriod == 0) {
        sim.submit(sim.write(p, 15, busy * kLineBytes + 8 * p, 0, 3, kIncr, 0, sim.rng, 100));
      }
    }
    if (tick % kPeriod == 5) sim.submit(sim.read(static_cast<int>(tick / kPeriod) % kPorts, 14, busy * kLineBytes, 1, 5));
    tick++;
  };
  sim.run(1000);
  power_down_and_check(sim, kSlice, "power-down under one busy line");
  sim.run(2000);
  power_up_and_check(sim, kSlice, "power-up under one busy line");
  sim.run(1000);
  traffic.enabled = false;
  sim.per_cycle = nullptr;
  quiesce(sim);
  sim.check_final_image(5);
}

// two reads of an uncached line join one miss entry, and the walk of a move passes the set before the fill:
// the fill answers both and does not install, so no stale copy stays behind in the old slice
IDL_TEST(drain_fill_mask_race, 420, any) {
  begin(sim);
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = 300;
    m.ready_percent = 100;
  }
  sim.apb_write(IDL_REG_SEQ_CTRL, 1);
  const int delays[] = {0, 10, 40, 100};
  int round = 0;
  for (int delay : delays) {
    const int bucket = 80 + round;  // home slices 0 to 3
    const int home = bucket % sim.opt.num_slices;
    const int away = (home + 5) % sim.opt.num_slices;
    const uint64_t x = bucket_lines(bucket, 1, kMoveLines + 0x300000 + 0x1000 * round).front();
    TxnP first = sim.read(0, 1, x * kLineBytes, 1, 5);
    TxnP second = sim.read(1, 1, x * kLineBytes + 32, 0, 5);
    sim.submit(first);
    sim.submit(second);
    sim.wait_until([&] { return first->accepted && second->accepted; }, 1000, "read addresses");
    sim.run(delay);
    move_and_check(sim, bucket, away, "move during the fill");
    if (!first->done || !second->done) sim.wait_until([&] { return first->done && second->done; }, 5000, "the merged reads");
    // new data at the new slice, then back home: a line installed behind the walk would answer with old data
    finish_txn(sim, sim.write(2, 2, x * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
    move_and_check(sim, bucket, home, "move back");
    finish_txn(sim, sim.read(3, 3, x * kLineBytes, 1, 5));
    round++;
  }
  for (auto& m : sim.mems) {
    m.min_latency = 150;
    m.max_latency = 300;
  }
  sim.check_final_image(6);
}

// DR-3: a partial and a full write (and, in a second form, four reads) join one miss entry and the bucket
// starts draining before the fill: every target completes from the fill buffer, the line is written through
// and the move finishes
IDL_TEST(dr3_nonfill_targets, 421, any) {
  begin(sim);
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = 300;
    m.ready_percent = 100;
  }
  for (int round = 0; round < 4; round++) {
    const bool reads = round & 1;
    const int bucket = 96 + round;  // home slices 0 to 3
    const int away = (bucket + 7) % sim.opt.num_slices;
    const uint64_t x = bucket_lines(bucket, 1, kMoveLines + 0x400000 + 0x1000 * round).front();
    std::vector<TxnP> targets;
    if (reads) {
      for (int i = 0; i < 4; i++) targets.push_back(sim.read(i, 4, x * kLineBytes + 16 * i, 0, 4));
    } else {
      targets.push_back(sim.write(0, 4, x * kLineBytes + 8, 0, 3, kIncr, 0, sim.rng, 100));
      targets.push_back(sim.write(0, 4, x * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
    }
    for (const TxnP& t : targets) sim.submit(t);
    sim.wait_until([&] { for (const TxnP& t : targets) if (!t->accepted) return false; return true; }, 1000, "addresses");
    sim.run(20);
    move_and_check(sim, bucket, away, "move with merged targets in flight");
    sim.wait_until([&] { for (const TxnP& t : targets) if (!t->done) return false; return true; }, 5000, "merged targets");
    quiesce(sim);
    if (!reads) {
      const size_t checked = sim.check_memory_latest({x}, sim.now, "line written through from the fill");
      if (checked != 1) fail("harness: written line not checked");
    }
    finish_txn(sim, sim.read(5, 5, x * kLineBytes, 1, 5));
    move_and_check(sim, bucket, bucket % sim.opt.num_slices, "move back");
  }
  sim.check_final_image(7);
}

// The drain meets a double-bit error in a clean line and in a dirty line: the clean one is invalidated
// without a write, the dirty one is written back with AWUSER poison and its good words, and the error is
// logged with the dirty line's address.
IDL_TEST(drain_double_error, 422, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 9);
  constexpr int kCleanSet = 5, kDirtySet = 6;
  constexpr int kBadWord = 5;
  for (auto& m : sim.mems) m.allow_poison = true;
  // one line in an empty set sits in way 0, the lowest invalid way
  const uint64_t clean = slice_set_line(sim, kSlice, kCleanSet, 0, kMoveLines);
  const uint64_t dirty = slice_set_line(sim, kSlice, kDirtySet, 0, kMoveLines);
  finish_txn(sim, sim.read(0, 0, clean * kLineBytes, 1, 5));
  finish_txn(sim, sim.write(0, 0, dirty * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);
  inject_error(kSlice, kCleanSet, 0, 2, 10, 11);
  inject_error(kSlice, kDirtySet, 0, kBadWord, 3, 40);
  sim.apb_write(IDL_REG_ERR_INFO, IDL_ERR_INFO_VALID);
  sim.apb_write(IDL_REG_IRQ_STATUS, 0xffffffff);

  Traffic traffic(sim.opt.seed);
  traffic.lines = slice_pool(sim, all_slices(sim) & ~(1u << kSlice), 256, kPoolLines);
  sim.per_cycle = [&] { traffic.tick(sim); };
  power_down_and_check(sim, kSlice, "power-down over two bad lines");
  quiet_traffic(sim, traffic);
  sim.per_cycle = nullptr;

  if (memory_writes_of(sim, clean) != 0) fail("clean line with a double-bit error written to memory by the drain");
  if (memory_writes_of(sim, dirty) != 1) fail("dirty line with a double-bit error written %zu times by the drain", memory_writes_of(sim, dirty));
  if (!sim.mems[mem_port_of(dirty)].poisoned(dirty)) fail("write-back of the dirty line without AWUSER poison");
  for (int b = 0; b < kLineBytes; b++) {
    if (b / 8 == kBadWord) continue;
    const uint64_t addr = dirty * kLineBytes + b;
    const std::vector<uint8_t> allowed = sim.model.committed_values(addr);
    if (std::find(allowed.begin(), allowed.end(), sim.mem_byte(addr)) == allowed.end()) {
      fail("good byte %d of the poisoned write-back is %02x, expected %02x", b, sim.mem_byte(addr), allowed.front());
    }
  }
  const uint32_t info = sim.apb_read(IDL_REG_ERR_INFO);
  if (!(info & IDL_ERR_INFO_VALID)) fail("no error logged (ERR_INFO %#x)", info);
  expect((info & IDL_ERR_INFO_TYPE_MASK) >> IDL_ERR_INFO_TYPE_SHIFT, IDL_ERR_TYPE_ECC_UNCORR, "ERR_INFO.TYPE");
  expect((info & IDL_ERR_INFO_SLICE_MASK) >> IDL_ERR_INFO_SLICE_SHIFT, kSlice, "ERR_INFO.SLICE");
  expect((info & IDL_ERR_INFO_PORT_MASK) >> IDL_ERR_INFO_PORT_SHIFT, static_cast<uint64_t>(mem_port_of(dirty)), "ERR_INFO.MEM_PORT");
  expect(sim.apb_read(IDL_REG_ERR_ADDR_LO), (dirty * kLineBytes) & 0xffffffffu, "ERR_ADDR_LO");
  expect(sim.apb_read(IDL_REG_ERR_ADDR_HI), (dirty * kLineBytes) >> 32, "ERR_ADDR_HI");
  if (!(sim.apb_read(IDL_REG_IRQ_STATUS) & IDL_IRQ_ECC_UNCORR)) fail("IRQ_STATUS without ECC_UNCORR after the drain");

  // the clean line reads memory's good copy from its new slice; the dirty line is rewritten whole
  finish_txn(sim, sim.read(1, 1, clean * kLineBytes, 1, 5));
  finish_txn(sim, sim.write(1, 1, dirty * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  power_up_and_check(sim, kSlice, "power-up");
  sim.check_final_image(0);
}

// DR-4: walker slots that need more write-back entries than are free replay, and reads of lines already
// walked return the dirty data. Normal ways first: eight fully dirty sets drain into a stalled write channel.
// Then a fellow group whose reserve row is full and dirty, which needs reserve storage.
IDL_TEST(dr4_walker_wbb_reserve, 423, any) {
  begin(sim);
  const int kSlice = scaled_slice(sim, 10);
  auto drain_with_reads = [&](const std::vector<uint64_t>& lines, const char* what) {
    stall_writes(sim, true);
    const uint64_t start = sim.now;
    sim.power_down(kSlice);
    sim.run(300);
    for (size_t i = 0; i < lines.size(); i++) {
      sim.submit(sim.read(1 + static_cast<int>(i % 7), static_cast<int>(i % 8), lines[i] * kLineBytes, 1, 5));
      sim.run(6);
    }
    sim.run(kStallCycles);
    stall_writes(sim, false);
    wait_sequence(sim, kSequenceLimit, what);
    check_after_power_down(sim, kSlice, all_slices(sim), what);
    quiesce(sim);
    const size_t checked = sim.check_memory_latest(lines, start, what);
    if (checked != lines.size()) fail("%s: %zu of %zu lines written meanwhile", what, lines.size() - checked, lines.size());
    power_up_and_check(sim, kSlice, what);
  };

  std::vector<uint64_t> normal;
  for (int set = 0; set < 8; set++) {
    for (int way = 0; way < 12; way++) normal.push_back(slice_set_line(sim, kSlice, set, way, kFillLines));
  }
  for (size_t i = 0; i < normal.size(); i++) finish_txn(sim, sim.write(0, 1, normal[i] * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);
  drain_with_reads(normal, "drain of eight fully dirty sets");

  // a fellow group's four sets with 12 dirty normal lines each and 16 dirty lines in its reserve row
  const int group = 3;
  const int stride = sim.opt.sets / 4;
  const uint32_t moves0 = sim.apb_read(reg_event(kSlice, IDL_EVENT_MOVE));
  std::vector<uint64_t> reserve;
  for (int member = 0; member < 4; member++) {
    for (int way = 0; way < 16; way++) reserve.push_back(slice_set_line(sim, kSlice, group + member * stride, way, kFillLines + 0x100000));
  }
  for (uint64_t line : reserve) finish_txn(sim, sim.write(0, 1, line * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  quiesce(sim);
  const uint32_t moves = sim.apb_read(reg_event(kSlice, IDL_EVENT_MOVE)) - moves0;
  if (moves < 16) fail("only %u normal victims moved to reserve storage, the reserve row is not full", moves);
  drain_with_reads(reserve, "drain of a group with a full dirty reserve row");
  sim.check_final_image(1);
}



// A power-down begins while an atomic to one of the slice's buckets waits in a miss entry for its fill: the
// atomic completes once, the power-down finishes, and memory holds the atomic's result.
IDL_TEST(power_down_atomic_in_mshr, 424, any) {
  begin(sim);
  constexpr int kSlice = 3;
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = 300;
    m.ready_percent = 100;
  }
  const int delays[] = {0, 60, 0, 150};
  for (int round = 0; round < 4; round++) {
    const bool returns = round >= 2;
    const uint64_t line = slice_pool(sim, 1u << kSlice, 1, kMoveLines + 0x500000 + 0x1000 * round).front();
    const uint64_t addr = line * kLineBytes + 8 * (round % 8);
    TxnP x = atomic_add8(sim, sim.rng, round, 6, addr, returns);
    sim.submit(x);
    sim.wait_until([&] { return x->accepted; }, 1000, "atomic address");
    sim.run(delays[round]);
    char what[64];
    snprintf(what, sizeof what, "round %d power-down with an atomic in flight", round);
    power_down_and_check(sim, kSlice, what);
    sim.wait_until([&] { return x->done; }, 5000, "the atomic");
    quiesce(sim);
    const size_t checked = sim.check_memory_latest({line}, sim.now, what);
    if (checked != 1) fail("harness: the atomic's line not checked");
    power_up_and_check(sim, kSlice, what);
  }
  for (auto& m : sim.mems) {
    m.min_latency = 150;
    m.max_latency = 300;
  }
  sim.check_final_image(2);
}

// DR-3 with atomics: an atomic and reads that join its miss entry, and in the second form a second atomic to
// another word of the line, while the bucket starts draining before the fill. The fill applies the atomic in
// its buffer without install, answers every target, and writes the line through, and the second atomic
// fetches the written line without install; the move finishes and memory holds both results.
IDL_TEST(dr3_atomic_drain, 425, any) {
  begin(sim);
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = 300;
    m.ready_percent = 100;
  }
  const int delays[] = {20, 20, 120, 0};
  for (int round = 0; round < 4; round++) {
    const bool second = round & 1;
    const int bucket = 104 + round;  // home slices 8 to 11
    const int away = (bucket + 3) % sim.opt.num_slices;
    const uint64_t x = bucket_lines(bucket, 1, kMoveLines + 0x600000 + 0x1000 * round).front();
    const uint64_t base = x * kLineBytes + 8 * round;
    std::vector<TxnP> targets;
    TxnP first = atomic_add8(sim, sim.rng, 0, 9, base, true);
    sim.submit(first);
    sim.wait_until([&] { return first->accepted; }, 1000, "atomic address");
    targets.push_back(first);
    sim.run(8);
    if (second) {
      TxnP other = atomic_add8(sim, sim.rng, 1, 9, (base + 32) % kLineBytes + x * kLineBytes, round == 3);
      sim.submit(other);
      sim.wait_until([&] { return other->accepted; }, 1000, "second atomic address");
      targets.push_back(other);
    }
    for (int i = 0; i < 3; i++) targets.push_back(sim.read(2 + i, 4, x * kLineBytes + 16 * i, 0, 4));
    for (size_t i = second ? 2 : 1; i < targets.size(); i++) sim.submit(targets[i]);
    sim.run(delays[round]);
    move_and_check(sim, bucket, away, "move with an atomic miss in flight");
    sim.wait_until([&] { for (const TxnP& t : targets) if (!t->done) return false; return true; }, 5000, "atomic and merged reads");
    quiesce(sim);
    const size_t checked = sim.check_memory_latest({x}, sim.now, "line written through by the atomic's fill");
    if (checked != 1) fail("harness: the atomic's line not checked");
    finish_txn(sim, sim.read(5, 5, x * kLineBytes, 1, 5));
    move_and_check(sim, bucket, bucket % sim.opt.num_slices, "move back");
  }
  for (auto& m : sim.mems) {
    m.min_latency = 150;
    m.max_latency = 300;
  }
  sim.check_final_image(3);
}

namespace {

// Eight ports keep seven reads of one line outstanding each, and with atomics an AtomicLoad ADD to their own
// word now and then, while the line's bucket drains for a power-down walk and memory answers in 300 cycles.
void hot_line_drain(Sim& sim, int slice, uint64_t from, bool atomics_on, int image_seed) {
  constexpr size_t kReadsPerPort = 7;
  constexpr int kAtomicPeriod = 97;
  constexpr int kHotCycles = 1200;
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = 300;
    m.ready_percent = 100;
  }
  const uint64_t x = slice_pool(sim, 1u << slice, 1, from).front();
  finish_txn(sim, sim.read(0, 0, x * kLineBytes, 1, 5));

  struct PortLoad {
    std::vector<TxnP> reads;
    TxnP atomic;
  };
  std::vector<PortLoad> load(kPorts);
  bool on = true;
  int reads = 0, atomics = 0;
  sim.per_cycle = [&] {
    for (int p = 0; p < kPorts; p++) {
      PortLoad& port = load[p];
      port.reads.erase(std::remove_if(port.reads.begin(), port.reads.end(), [](const TxnP& t) { return t->done; }),
                       port.reads.end());
      if (port.atomic && port.atomic->done) port.atomic = nullptr;
      if (!on) continue;
      if (port.reads.size() < kReadsPerPort && (sim.now + p) % 3 == 0) {
        TxnP r = sim.read(p, p, x * kLineBytes, 1, 5);
        sim.submit(r);
        port.reads.push_back(r);
        reads++;
      }
      if (atomics_on && !port.atomic && (sim.now + 11 * p) % kAtomicPeriod == 0) {
        port.atomic = atomic_add8(sim, sim.rng, p, 8 + p, x * kLineBytes + 8 * p, true);
        sim.submit(port.atomic);
        atomics++;
      }
    }
  };
  // The traffic stops during the walk, and the bucket table is checked once the requests have completed,
  // because a held bucket whose requests still leave its hold queue at the end of the sequence is the case
  // of DR-14, which is not what this test is about.
  sim.run(2000);
  const uint32_t service = sim.in_service();
  sim.power_down(slice);
  sim.run(kHotCycles);
  on = false;
  sim.wait_until([&] {
    for (const PortLoad& port : load) if (!port.reads.empty() || port.atomic) return false;
    return true;
  }, 20000, "the hot line's transactions");
  sim.per_cycle = nullptr;
  wait_sequence(sim, kSequenceLimit, "power-down under one hot line");
  check_after_power_down(sim, slice, service, "power-down under one hot line");
  quiesce(sim);
  if (reads < 500 || (atomics_on && atomics < 16)) fail("harness: only %d reads and %d atomics issued", reads, atomics);
  // Requests held through the flip are served by the bucket's new slice, which installs the line and keeps
  // an atomic's result dirty, so that slice is cleaned before memory is compared. Its copy was fetched after
  // the drain, so a write-through that the drain lost still shows in memory.
  if (atomics_on) {
    const std::vector<BucketEntry> table = sim.read_bucket_table();
    WalkSpec clean;
    clean.op = IDL_WALK_OP_CLEAN;
    clean.filter = IDL_WALK_FILTER_ALL;
    clean.slice = table[bucket_of(x)].slice;
    sim.start_walk(clean);
    sim.wait_walk_done(clean.slice, kSequenceLimit);
    quiesce(sim);
  }
  const size_t checked = sim.check_memory_latest({x}, sim.now, "hot line after the drain");
  if (checked != 1) fail("harness: the hot line not checked");
  power_up_and_check(sim, slice, "power-up after the hot line");
  for (auto& m : sim.mems) {
    m.min_latency = 150;
    m.max_latency = 300;
  }
  sim.check_final_image(image_seed);
}

}  // namespace

// DR-28: reads of one hot line through a power-down walk. A fill that does not install serves the requests
// waiting in the replay table as further targets, so every read completes within the bound.
IDL_TEST(drain_hot_line_reads, 426, false) {
  begin(sim);
  hot_line_drain(sim, 6, kMoveLines + 0x700000, false, 4);
}

// DR-28 with atomics: the same reads, and an AtomicLoad ADD from each port to its own word of the line now
// and then; every transaction completes within the bound and memory holds every atomic's result.
IDL_TEST(drain_hot_line_atomics, 427, false) {
  begin(sim);
  hot_line_drain(sim, 7, kMoveLines + 0x780000, true, 5);
}

}  // namespace idl
