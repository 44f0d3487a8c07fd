#include <algorithm>
#include <cstdio>
#include <set>
#include <vector>

#include "regs.h"
#include "tag_model.h"
#include "tests.h"

// offsets and fields of the register map, for builds whose header predates them
#ifndef IDL_REG_SLICE_SERVICE
#define IDL_REG_SLICE_SERVICE 0x028u
#endif
#ifndef IDL_REG_RSV_ENABLE
#define IDL_REG_RSV_ENABLE 0x02Cu
#endif
#ifndef IDL_REG_SEQ_STATUS
#define IDL_REG_SEQ_STATUS 0x03Cu
#endif
#ifndef IDL_REG_CMD
#define IDL_REG_CMD 0x080u
#endif
#ifndef IDL_REG_WALK_CTRL
#define IDL_REG_WALK_CTRL 0x084u
#endif
#ifndef IDL_REG_WALK_STATUS
#define IDL_REG_WALK_STATUS 0x098u
#endif
#ifndef IDL_REG_BUCKET_TABLE
#define IDL_REG_BUCKET_TABLE(i) (0x600u + 0x4u * (unsigned)(i))
#endif
#ifndef IDL_IRQ_CMD_REFUSED
#define IDL_IRQ_CMD_REFUSED (1u << 7)
#endif
#ifndef IDL_EVENT_MOVE
#define IDL_EVENT_MOVE 9u
#endif

namespace idl {
namespace reserve_top {

constexpr uint64_t kPoolLines = 0x700000000ull / kLineBytes;
constexpr uint64_t kOtherLines = 0x780000000ull / kLineBytes;
constexpr int kWalkClean = 1;
constexpr int kWalkCleanInvalidate = 2;
constexpr int kWalkReserveDisable = 3;

// the k-th line of the pool region that the reset bucket table puts in this slice and set
uint64_t pool_line(const Sim& sim, int slice, int set, int k, uint64_t from = kPoolLines) {
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  uint64_t line = (from / sets) * sets + static_cast<uint64_t>(set);
  if (line < from) line += sets;
  for (;; line += sets) {
    if (static_cast<int>(bucket_of(line) % sim.opt.num_slices) == slice && k-- == 0) return line;
  }
}

// lines spread over every slice but the excluded ones
std::vector<uint64_t> background_lines(const Sim& sim, Rng& r, int count, const std::set<int>& excluded) {
  std::vector<uint64_t> lines;
  while (static_cast<int>(lines.size()) < count) {
    const uint64_t line = kOtherLines + static_cast<uint64_t>(r.range(0, 1 << 16));
    if (!excluded.count(static_cast<int>(bucket_of(line) % sim.opt.num_slices))) lines.push_back(line);
  }
  return lines;
}

uint32_t fw_read(Sim& sim, uint32_t addr, const char* name) {
  bool error = false;
  const uint32_t value = sim.apb_read(addr, &error);
  if (error) fail("read of %s (%#x) answered PSLVERR", name, addr);
  return value;
}

void fw_write(Sim& sim, uint32_t addr, uint32_t value, const char* name) {
  bool error = false;
  sim.apb_write(addr, value, 0xf, &error);
  if (error) fail("write of %#x to %s (%#x) answered PSLVERR", value, name, addr);
}

uint32_t event_of(Sim& sim, int slice, unsigned event) {
  if (event >= IDL_NUM_EVENTS) fail("event %u is beyond the %u event counters of this build's register header", event, IDL_NUM_EVENTS);
  return sim.apb_read(reg_event(slice, static_cast<int>(event)));
}

void set_reserve_enable(Sim& sim, int slice, bool on) {
  uint32_t value = fw_read(sim, IDL_REG_RSV_ENABLE, "RSV_ENABLE");
  value = on ? (value | (1u << slice)) : (value & ~(1u << slice));
  fw_write(sim, IDL_REG_RSV_ENABLE, value, "RSV_ENABLE");
  const uint32_t back = fw_read(sim, IDL_REG_RSV_ENABLE, "RSV_ENABLE");
  const uint32_t present = static_cast<uint32_t>((1ull << sim.opt.num_slices) - 1);
  if (back != (value & present)) fail("RSV_ENABLE reads %#x after a write of %#x", back, value);
}

// a firmware walk of one whole slice; returns the cycle its DONE bit was seen
uint64_t fw_walk(Sim& sim, int op, int slice, int steal, uint64_t limit) {
  fw_write(sim, IDL_REG_WALK_STATUS, 0xffffffffu, "WALK_STATUS");
  fw_write(sim, IDL_REG_IRQ_STATUS, IDL_IRQ_WALK_DONE | IDL_IRQ_CMD_REFUSED, "IRQ_STATUS");
  const uint32_t ctrl = static_cast<uint32_t>(op) | (static_cast<uint32_t>(slice) << 4) |
                        (static_cast<uint32_t>(steal) << 8);
  fw_write(sim, IDL_REG_WALK_CTRL, ctrl, "WALK_CTRL");
  const uint64_t start = sim.now;
  for (;;) {
    const uint32_t status = fw_read(sim, IDL_REG_WALK_STATUS, "WALK_STATUS");
    if (status & (1u << (16 + slice))) fail("walk op %d of slice %d refused (WALK_STATUS %#x)", op, slice, status);
    if (status & (1u << slice)) break;
    if (sim.now - start > limit) fail("walk op %d of slice %d not done after %llu cycles", op, slice, (unsigned long long)limit);
    sim.run(32);
  }
  const uint64_t done = sim.now;
  const uint32_t irq = fw_read(sim, IDL_REG_IRQ_STATUS, "IRQ_STATUS");
  if (!(irq & IDL_IRQ_WALK_DONE)) fail("walk of slice %d done in WALK_STATUS but WALK_DONE clear (IRQ_STATUS %#x)", slice, irq);
  fw_write(sim, IDL_REG_WALK_STATUS, 1u << slice, "WALK_STATUS");
  fw_write(sim, IDL_REG_IRQ_STATUS, IDL_IRQ_WALK_DONE, "IRQ_STATUS");
  return done;
}

// a firmware power-down; returns its length in cycles, from the CMD write to RECONFIG_DONE
uint64_t fw_power_down(Sim& sim, int slice, uint64_t limit, bool* denied) {
  fw_write(sim, IDL_REG_IRQ_STATUS, IDL_IRQ_RECONFIG_DONE | IDL_IRQ_CMD_REFUSED, "IRQ_STATUS");
  const uint64_t start = sim.now;
  fw_write(sim, IDL_REG_CMD, static_cast<uint32_t>(slice) << 4, "CMD");
  for (;;) {
    const uint32_t irq = fw_read(sim, IDL_REG_IRQ_STATUS, "IRQ_STATUS");
    if (irq & IDL_IRQ_CMD_REFUSED) fail("power-down of slice %d refused (IRQ_STATUS %#x)", slice, irq);
    if (irq & IDL_IRQ_RECONFIG_DONE) break;
    if (sim.now - start > limit) {
      fail("power-down of slice %d not done after %llu cycles (SEQ_STATUS %#x)", slice, (unsigned long long)limit,
           fw_read(sim, IDL_REG_SEQ_STATUS, "SEQ_STATUS"));
    }
    sim.run(32);
  }
  const uint64_t cycles = sim.now - start;
  fw_write(sim, IDL_REG_IRQ_STATUS, IDL_IRQ_RECONFIG_DONE, "IRQ_STATUS");
  *denied = (fw_read(sim, IDL_REG_SEQ_STATUS, "SEQ_STATUS") >> 16) & 1;
  const bool powered = (fw_read(sim, kRegSliceStatus, "SLICE_STATUS") >> slice) & 1;
  if (!*denied && powered) fail("power-down of slice %d done without a deny, but the slice is still powered", slice);
  for (int word = 0; word < 64; word++) {
    const uint32_t entries = fw_read(sim, IDL_REG_BUCKET_TABLE(word), "BUCKET_TABLE");
    for (int k = 0; k < 4; k++) {
      const uint32_t entry = (entries >> (8 * k)) & 0xff;
      if (!*denied && static_cast<int>(entry & 0xf) == slice) {
        fail("bucket %d still maps to slice %d after its power-down", 4 * word + k, slice);
      }
    }
  }
  return cycles;
}

// Random traffic kept up once a cycle. Each stream drives its ports, reading its read lines and writing its
// write lines.
struct Stream {
  std::vector<int> ports;
  std::vector<uint64_t> reads;
  std::vector<uint64_t> writes;
  int write_percent = 50;
  int max_outstanding = 12;
  bool enabled = true;
};

class Load {
 public:
  explicit Load(uint64_t seed) : rng_(seed) {}

  void tick(Sim& sim) {
    for (Stream& stream : streams) {
      if (!stream.enabled) continue;
      for (int port : stream.ports) {
        if (static_cast<int>(sim.masters[port].outstanding()) >= stream.max_outstanding) continue;
        const bool write = !stream.writes.empty() && (stream.reads.empty() || rng_.percent(stream.write_percent));
        const std::vector<uint64_t>& lines = write ? stream.writes : stream.reads;
        sim.submit(make(sim, port, lines[rng_.range(0, static_cast<int>(lines.size()) - 1)], write));
      }
    }
  }

  void attach(Sim& sim) {
    sim.per_cycle = [this, &sim] { tick(sim); };
  }

  std::vector<Stream> streams;

 private:
  TxnP make(Sim& sim, int port, uint64_t line, bool write) {
    const int id = rng_.range(0, 7);
    const uint64_t base = line * kLineBytes;
    const int shape = rng_.range(0, 9);
    if (write) {
      if (shape < 5) return sim.write(port, id, base, 1, 5, kIncr, 0, rng_, 100);
      if (shape < 8) return sim.write(port, id, base + 32 * rng_.range(0, 1), 0, 5, kIncr, 0, rng_, 60);
      return sim.write(port, id, base + 8 * rng_.range(0, 7), 0, 3, kIncr, 0, rng_, 100);
    }
    if (shape < 6) return sim.read(port, id, base, 1, 5);
    if (shape < 8) return sim.read(port, id, base + 32 * rng_.range(0, 1), 0, 5);
    if (shape < 9) return sim.read(port, id, base + 8 * rng_.range(0, 7), 0, 3);
    return sim.read(port, id, base + 32 * rng_.range(0, 1), 1, 5, kWrap);
  }

  Rng rng_;
};

// every line written once as a whole line from all eight ports, then the traffic drained
void fill_lines(Sim& sim, Rng& r, const std::vector<uint64_t>& lines) {
  size_t next = 0;
  while (next < lines.size()) {
    for (int p = 0; p < kPorts && next < lines.size(); p++) {
      if (sim.masters[p].outstanding() < 16) {
        sim.submit(sim.write(p, static_cast<int>(next % 8), lines[next] * kLineBytes, 1, 5, kIncr, 0, r, 100));
        next++;
      }
    }
    sim.step();
  }
  sim.drain();
}

// no traffic upstream, and downstream quiet for a while so that queued write-backs have reached memory
void settle_traffic(Sim& sim) {
  sim.per_cycle = nullptr;
  sim.drain();
  uint64_t quiet = 0;
  sim.wait_until(
      [&] {
        bool idle = true;
        for (const auto& m : sim.mems) idle = idle && m.idle();
        quiet = idle ? quiet + 1 : 0;
        return quiet >= 1000;
      },
      200000, "downstream memory quiet");
}

// memory holds the model's latest value of every byte of these lines
void check_memory_holds(Sim& sim, const std::vector<uint64_t>& lines, const char* what) {
  for (uint64_t line : lines) {
    for (int b = 0; b < kLineBytes; b++) {
      const uint64_t addr = line * kLineBytes + static_cast<uint64_t>(b);
      const uint8_t value = sim.mem_byte(addr);
      if (!sim.model.byte_allowed(addr, value, sim.now, sim.now)) {
        fail("%s: memory byte %#llx of line %#llx (set %d) is %02x; %s", what, (unsigned long long)addr,
             (unsigned long long)line, static_cast<int>(line % static_cast<uint64_t>(sim.opt.sets)), value,
             sim.model.describe_byte(addr, sim.now, sim.now).c_str());
      }
    }
  }
}

void start_clean(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
}

// The lines of four fellow groups of one slice, 18 per set, so that every group overflows its normal sets
// and its reserve row. A quarter is written during the walks, a quarter is never touched during them, and
// the rest is read.
struct GroupPool {
  std::vector<uint64_t> all, written, untouched, read;
};

GroupPool group_pool(const Sim& sim, int slice, const std::vector<int>& groups, int per_set) {
  GroupPool pool;
  const int group_count = sim.opt.sets / kGroupSets;
  for (int g : groups) {
    for (int member = 0; member < kGroupSets; member++) {
      for (int k = 0; k < per_set; k++) pool.all.push_back(pool_line(sim, slice, member * group_count + g, k));
    }
  }
  for (size_t i = 0; i < pool.all.size(); i++) {
    if (i % 4 == 0) {
      pool.written.push_back(pool.all[i]);
    } else if (i % 4 == 1) {
      pool.untouched.push_back(pool.all[i]);
    } else {
      pool.read.push_back(pool.all[i]);
    }
  }
  return pool;
}

}  // namespace reserve_top

using namespace reserve_top;

// Review case SR-1. Lines move between the normal sets and the reserve row of their fellow group (indirect-hit
// swaps with dirty victims, victims of read misses moved into full rows) while a clean-and-invalidate walk
// passes the group, first a firmware walk and then the walk of a power-down. Lines that were not written
// during a walk must be in memory when it ends, lines not accessed must miss, and a clean walk that follows
// finds no dirty line beyond those written during the first walk.
IDL_TEST(sr1_walk_unit_reserve_move, 401, any) {
  start_clean(sim);
  Rng r(sim.opt.seed);
  const int slice = scaled_slice(sim, 5);
  const GroupPool pool = group_pool(sim, slice, {0, 1, 2, 3}, 18);
  const std::vector<uint64_t> others = background_lines(sim, r, 256, {slice});
  std::vector<uint64_t> moving = pool.read;
  moving.insert(moving.end(), pool.written.begin(), pool.written.end());
  std::vector<uint64_t> not_written = pool.read;
  not_written.insert(not_written.end(), pool.untouched.begin(), pool.untouched.end());

  // firmware walk
  fill_lines(sim, r, pool.all);
  const uint32_t evicts_before = event_of(sim, slice, kEvEvict);
  const uint32_t indirect_before = event_of(sim, slice, kEvIndirectHit);
  Load load(sim.opt.seed + 1);
  load.streams.push_back({{0, 1, 2, 3, 4}, moving, pool.written, 25, 12, true});
  load.streams.push_back({{5, 6, 7}, others, others, 50, 12, true});
  load.attach(sim);
  sim.run(3000);
  fw_walk(sim, kWalkCleanInvalidate, slice, 4, 200000);
  sim.run(500);
  settle_traffic(sim);
  const uint32_t evicts = event_of(sim, slice, kEvEvict) - evicts_before;
  const uint32_t indirect = event_of(sim, slice, kEvIndirectHit) - indirect_before;
  printf("firmware walk: %u evictions and %u indirect hits in slice %d around it\n", evicts, indirect, slice);
  if (evicts == 0 || indirect == 0) {
    fail("harness: no line moved between normal and reserve storage (%u evictions, %u indirect hits)", evicts, indirect);
  }
  check_memory_holds(sim, not_written, "after the clean-and-invalidate walk");

  // lines not accessed since the walk miss
  for (size_t i = 0; i < pool.untouched.size(); i += 3) {
    const uint32_t misses = event_of(sim, slice, kEvMiss);
    TxnP x = sim.read(0, 1, pool.untouched[i] * kLineBytes, 1, 5);
    sim.submit(x);
    sim.wait_until([&] { return x->done; }, 20000, "a read after the walk");
    sim.run(20);
    if (event_of(sim, slice, kEvMiss) != misses + 1) {
      fail("line %#llx, untouched since the clean-and-invalidate walk, did not miss", (unsigned long long)pool.untouched[i]);
    }
  }

  // only lines written during the first walk may still be dirty
  std::set<uint64_t> dirty_allowed;
  for (uint64_t line : pool.written) dirty_allowed.insert(line);
  const uint32_t writebacks = event_of(sim, slice, kEvWriteback);
  fw_walk(sim, kWalkClean, slice, 1, 200000);
  settle_traffic(sim);
  const uint32_t late = event_of(sim, slice, kEvWriteback) - writebacks;
  if (late > dirty_allowed.size()) {
    fail("clean walk after the clean-and-invalidate walk wrote back %u lines, but only %zu were written since", late,
         dirty_allowed.size());
  }
  check_memory_holds(sim, pool.all, "after the clean walk");

  // power-down walk
  fill_lines(sim, r, pool.all);
  load.attach(sim);
  sim.run(3000);
  bool denied = false;
  const uint64_t cycles = fw_power_down(sim, slice, 400000, &denied);
  printf("power-down of slice %d took %llu cycles%s\n", slice, (unsigned long long)cycles, denied ? " (denied)" : "");
  sim.run(500);
  settle_traffic(sim);
  check_memory_holds(sim, not_written, "after the power-down walk");
  sim.check_image_by_readback(0);
}

// Reserve storage off from the start in four slices, then switched on in each in turn under traffic on all
// eight ports. While off, no victim moves and nothing can hit indirectly; once on, both happen without a walk.
IDL_TEST(rsv_enable_under_traffic, 402, any) {
  start_clean(sim);
  Rng r(sim.opt.seed);
  const std::vector<int> slices = {scaled_slice(sim, 2), scaled_slice(sim, 6), scaled_slice(sim, 11), scaled_slice(sim, 15)};
  uint32_t enabled = 0xffffu;
  for (int s : slices) enabled &= ~(1u << s);
  fw_write(sim, IDL_REG_RSV_ENABLE, enabled, "RSV_ENABLE");
  std::vector<uint64_t> hot;
  for (int s : slices) {
    const GroupPool pool = group_pool(sim, s, {3, 8}, 20);
    hot.insert(hot.end(), pool.all.begin(), pool.all.end());
  }
  const std::vector<uint64_t> others = background_lines(sim, r, 256, {});
  Load load(sim.opt.seed + 1);
  load.streams.push_back({{0, 1, 2, 3, 4, 5}, hot, hot, 40, 12, true});
  load.streams.push_back({{6, 7}, others, others, 50, 12, true});
  std::vector<uint32_t> moves(16), indirect(16);
  for (int s : slices) {
    moves[s] = event_of(sim, s, IDL_EVENT_MOVE);
    indirect[s] = event_of(sim, s, kEvIndirectHit);
  }
  load.attach(sim);
  sim.run(15000);
  std::set<int> off(slices.begin(), slices.end());
  for (int s : slices) {
    for (int t : off) {
      const uint32_t m = event_of(sim, t, IDL_EVENT_MOVE) - moves[t];
      const uint32_t i = event_of(sim, t, kEvIndirectHit) - indirect[t];
      if (m != 0 || i != 0) fail("slice %d with reserve storage off: %u victim moves and %u indirect hits", t, m, i);
    }
    set_reserve_enable(sim, s, true);
    off.erase(s);
    const uint32_t m0 = event_of(sim, s, IDL_EVENT_MOVE);
    const uint32_t i0 = event_of(sim, s, kEvIndirectHit);
    sim.run(8000);
    const uint32_t m = event_of(sim, s, IDL_EVENT_MOVE) - m0;
    const uint32_t i = event_of(sim, s, kEvIndirectHit) - i0;
    printf("slice %d switched on: %u victim moves and %u indirect hits in 8,000 cycles\n", s, m, i);
    if (m == 0 || i == 0) fail("slice %d after reserve storage was switched on: %u victim moves, %u indirect hits", s, m, i);
  }
  settle_traffic(sim);
  sim.check_image_by_readback(0);
}

// Reserve storage on (the reset value, so firmware writes nothing), then switched off in four slices in turn
// under traffic on all eight ports. While off and before the walk, victims leave the cache and lookups still
// hit lines in the reserve rows. After the reserve disable walk nothing hits indirectly. Clean walks and the
// memory image follow.
IDL_TEST(rsv_disable_under_traffic, 403, any) {
  start_clean(sim);
  Rng r(sim.opt.seed);
  const uint32_t reset_value = fw_read(sim, IDL_REG_RSV_ENABLE, "RSV_ENABLE");
  const uint32_t present = static_cast<uint32_t>((1ull << sim.opt.num_slices) - 1);
  if (reset_value != present) fail("RSV_ENABLE reads %#x after reset, expected %#x", reset_value, present);
  const std::vector<int> slices = {scaled_slice(sim, 1), scaled_slice(sim, 4), scaled_slice(sim, 9), scaled_slice(sim, 12)};
  std::vector<uint64_t> hot;
  for (int s : slices) {
    const GroupPool pool = group_pool(sim, s, {2, 7}, 20);
    hot.insert(hot.end(), pool.all.begin(), pool.all.end());
  }
  const std::vector<uint64_t> others = background_lines(sim, r, 256, {});
  Load load(sim.opt.seed + 1);
  load.streams.push_back({{0, 1, 2, 3, 4, 5}, hot, hot, 40, 12, true});
  load.streams.push_back({{6, 7}, others, others, 50, 12, true});
  std::vector<uint32_t> moves(16), indirect(16);
  for (int s : slices) {
    moves[s] = event_of(sim, s, IDL_EVENT_MOVE);
    indirect[s] = event_of(sim, s, kEvIndirectHit);
  }
  load.attach(sim);
  sim.run(15000);
  for (int s : slices) {
    const uint32_t m = event_of(sim, s, IDL_EVENT_MOVE) - moves[s];
    const uint32_t i = event_of(sim, s, kEvIndirectHit) - indirect[s];
    if (m == 0 || i == 0) fail("harness: slice %d shows %u victim moves and %u indirect hits with reserve storage on", s, m, i);
  }

  for (int s : slices) {
    set_reserve_enable(sim, s, false);
    // operations already past the ordering point when the write completed may still move a victim
    sim.run(64);
    const uint32_t m0 = event_of(sim, s, IDL_EVENT_MOVE);
    const uint32_t i0 = event_of(sim, s, kEvIndirectHit);
    sim.run(4000);
    const uint32_t m1 = event_of(sim, s, IDL_EVENT_MOVE);
    const uint32_t i1 = event_of(sim, s, kEvIndirectHit);
    if (m1 != m0) fail("slice %d moved %u victims into reserve storage after it was switched off", s, m1 - m0);
    if (i1 == i0) fail("slice %d: no indirect hit on lines left in its reserve rows before the disable walk", s);
    fw_walk(sim, kWalkReserveDisable, s, 1, 200000);
    sim.run(50);
    const uint32_t m2 = event_of(sim, s, IDL_EVENT_MOVE);
    const uint32_t i2 = event_of(sim, s, kEvIndirectHit);
    sim.run(4000);
    const uint32_t m3 = event_of(sim, s, IDL_EVENT_MOVE);
    const uint32_t i3 = event_of(sim, s, kEvIndirectHit);
    printf("slice %d switched off: %u indirect hits before its disable walk, %u after\n", s, i1 - i0, i3 - i2);
    if (m3 != m2) fail("slice %d moved %u victims into reserve storage after its disable walk", s, m3 - m2);
    if (i3 != i2) fail("slice %d counted %u indirect hits after its reserve disable walk", s, i3 - i2);
  }

  settle_traffic(sim);
  for (int s : slices) fw_walk(sim, kWalkClean, s, 1, 200000);
  settle_traffic(sim);
  check_memory_holds(sim, hot, "after the clean walks");
  sim.check_image_by_readback(0);
}

// Target 3 on one slice whose normal and reserve storage hold only dirty lines: 16 lines of every set, which
// fill its 12 normal ways and its four reserve ways. The slice powers down under traffic of 50% writes on all
// eight ports, then memory must hold every one of those lines.
IDL_TEST(power_down_full_reserve, 404, any) {
  start_clean(sim);
  Rng r(sim.opt.seed);
  const int slice = scaled_slice(sim, 9);
  const int per_set = kWays + kRsvEntries / kGroupSets;
  std::vector<uint64_t> full;
  for (int k = 0; k < per_set; k++) {
    for (int set = 0; set < sim.opt.sets; set++) full.push_back(pool_line(sim, slice, set, k));
  }
  // with reserve storage on, a victim that counts as evicted and is not written back has moved there
  std::vector<uint32_t> base(kEvWriteback + 1);
  for (int e = 0; e <= kEvWriteback; e++) base[e] = event_of(sim, slice, e);
  size_t writes_before = 0;
  for (const auto& m : sim.mems) writes_before += m.write_log.size();
  fill_lines(sim, r, full);
  sim.run(2000);
  size_t memory_writes = 0;
  for (const auto& m : sim.mems) memory_writes += m.write_log.size();
  memory_writes -= writes_before;
  const uint32_t misses = event_of(sim, slice, kEvMiss) - base[kEvMiss];
  const uint32_t evicts = event_of(sim, slice, kEvEvict) - base[kEvEvict];
  const uint32_t writebacks = event_of(sim, slice, kEvWriteback) - base[kEvWriteback];
  const size_t reserve_lines = static_cast<size_t>(sim.opt.sets / kGroupSets) * kRsvEntries;
  if (misses != full.size() || evicts != reserve_lines || writebacks != 0 || memory_writes != 0) {
    fail("filling slice %d: %u misses, %u evictions, %u write-backs and %zu lines written to memory, expected %zu, "
         "%zu, 0 and 0", slice, misses, evicts, writebacks, memory_writes, full.size(), reserve_lines);
  }
  const uint32_t misses_before_reads = event_of(sim, slice, kEvMiss);
  for (size_t i = 0; i < full.size(); i++) sim.submit(sim.read(static_cast<int>(i % kPorts), 3, full[i] * kLineBytes, 1, 5));
  sim.drain();
  const uint32_t read_misses = event_of(sim, slice, kEvMiss) - misses_before_reads;
  if (read_misses != 0) fail("slice %d holds exactly its %zu filled lines, but reading them missed %u times", slice, full.size(), read_misses);

  // traffic elsewhere, and from the power-down command on also to lines of the slice's buckets outside the
  // filled ones, so that the filled lines stay dirty until the drain
  const std::vector<uint64_t> others = background_lines(sim, r, 384, {slice});
  std::vector<uint64_t> own;
  for (int i = 0; i < 128; i++) own.push_back(pool_line(sim, slice, r.range(0, sim.opt.sets - 1), per_set + r.range(0, 7)));
  const std::vector<int> ports = {0, 1, 2, 3, 4, 5, 6, 7};
  Load load(sim.opt.seed + 1);
  load.streams.push_back({ports, others, others, 50, 10, true});
  load.streams.push_back({ports, own, own, 50, 14, false});
  load.attach(sim);
  sim.run(3000);
  load.streams[1].enabled = true;
  bool denied = false;
  const uint64_t cycles = fw_power_down(sim, slice, 600000, &denied);
  printf("power_down_full_reserve: slice %d with %zu dirty lines (%zu in reserve storage) drained and %s in %llu "
         "cycles; target 3 (30,000 cycles) is stated for a full-size slice of 16,384 lines, so the figure needs the "
         "full build\n",
         slice, full.size(), reserve_lines, denied ? "was denied Q-channel entry" : "powered down",
         (unsigned long long)cycles);
  sim.run(500);
  settle_traffic(sim);
  check_memory_holds(sim, full, "after the power-down");
  sim.check_image_by_readback(0);
}

// Random traffic with reserve storage as reset leaves it: bursts of every shape over lines packed into a few
// fellow groups of four slices, with backpressure on every channel. Lines must hit in reserve storage.
IDL_TEST(random_reserve, 405, any) {
  start_clean(sim);
  Rng r(sim.opt.seed);
  for (auto& m : sim.masters) {
    m.valid_percent = r.range(40, 100);
    m.wvalid_percent = r.range(40, 100);
    m.rready_percent = r.range(40, 100);
    m.bready_percent = r.range(40, 100);
    m.early_w = r.percent(50);
  }
  for (auto& m : sim.mems) m.ready_percent = r.range(50, 90);
  // four slices apart, or every slice of a build of four
  const std::vector<int> slices = sim.opt.num_slices >= 16 ? std::vector<int>{0, 3, 8, 13} : std::vector<int>{0, 1, 2, 3};
  std::vector<uint64_t> hot;
  for (int s : slices) {
    const GroupPool pool = group_pool(sim, s, {1, 6}, 19);
    hot.insert(hot.end(), pool.all.begin(), pool.all.end());
  }
  uint32_t indirect_before = 0;
  for (int s : slices) indirect_before += event_of(sim, s, kEvIndirectHit);
  int issued = 0;
  const int total = 6000;
  sim.per_cycle = [&] {
    for (int p = 0; p < kPorts && issued < total; p++) {
      if (sim.masters[p].outstanding() >= 16) continue;
      const uint64_t line = hot[r.range(0, static_cast<int>(hot.size()) - 1)];
      const bool write = r.percent(45);
      const int id = r.range(0, 7);
      const int shape = r.range(0, 9);
      uint64_t addr = line * kLineBytes;
      int len = 1, size = 5, burst = kIncr;
      if (shape < 3) {
        // a burst over two or three lines
        len = r.range(2, 5);
        addr += 32 * r.range(0, 1);
      } else if (shape < 5) {
        size = r.range(0, 4);
        len = r.range(0, 7);
        addr += static_cast<uint64_t>(r.range(0, 63)) & ~((1ull << size) - 1);
      } else if (shape < 6) {
        burst = kWrap;
        len = 3;
        size = 4;
        addr += 16 * r.range(0, 3);
      }
      sim.submit(write ? sim.write(p, id, addr, len, size, burst, 0, r, r.percent(50) ? 100 : 70)
                       : sim.read(p, id, addr, len, size, burst));
      issued++;
    }
  };
  sim.wait_until([&] { return issued >= total; }, 2000000, "random traffic issue");
  sim.per_cycle = nullptr;
  sim.drain();
  uint32_t indirect = 0;
  for (int s : slices) indirect += event_of(sim, s, kEvIndirectHit);
  printf("random_reserve: %u indirect hits\n", indirect - indirect_before);
  if (indirect == indirect_before) fail("no indirect hit, so reserve storage was not in use after reset");
  for (auto& m : sim.masters) m.rready_percent = m.bready_percent = 100;
  sim.check_image_by_readback(0);
}

}  // namespace idl
