#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "ecc_hook.h"
#include "regs.h"
#include "tag_model.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kLockLines = 0x400000000ull / kLineBytes;  // lines under test
constexpr uint64_t kFillLines = 0x480000000ull / kLineBytes;  // lines that push them out
constexpr uint64_t kOtherLines = 0x500000000ull / kLineBytes;  // background traffic

void begin(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
}

void expect(uint64_t got, uint64_t want, const std::string& what) {
  if (got != want) fail("%s is %#llx, expected %#llx", what.c_str(), (unsigned long long)got, (unsigned long long)want);
}

int home_slice(const Sim& sim, uint64_t line) { return bucket_of(line) % sim.opt.num_slices; }

// the k-th line at or after from that the reset bucket table puts in the given slice and set
uint64_t line_in(const Sim& sim, int slice, int set, int k, uint64_t from) {
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  uint64_t line = (from / sets) * sets + static_cast<uint64_t>(set);
  if (line < from) line += sets;
  for (;; line += sets) {
    if (home_slice(sim, line) == slice && k-- == 0) return line;
  }
}

bool memory_idle(const Sim& sim) {
  for (const auto& m : sim.mems) {
    if (!m.idle()) return false;
  }
  return true;
}

void settle(Sim& sim, int tail = 200) {
  sim.drain();
  sim.wait_until([&] { return memory_idle(sim); }, 20000, "memory idle");
  sim.run(tail);
}

TxnP run_txn(Sim& sim, const TxnP& txn) {
  sim.submit(txn);
  sim.wait_until([&] { return txn->done; }, 40000, "transaction completion");
  return txn;
}

uint32_t event(Sim& sim, int slice, int e) { return sim.apb_read(reg_event(slice, e)); }

size_t writes_of(const Sim& sim, uint64_t line) {
  const auto& log = sim.mems[mem_port_of(line)].write_log;
  return static_cast<size_t>(std::count(log.begin(), log.end(), line));
}

// memory's copy of a line against the model, skipping the given 64-bit words
void check_memory(Sim& sim, uint64_t line, uint8_t skip_words, const std::string& what) {
  for (int b = 0; b < kLineBytes; b++) {
    if ((skip_words >> (b / 8)) & 1) continue;
    const uint64_t addr = line * kLineBytes + b;
    uint8_t want;
    if (!sim.model.settled_value(addr, &want)) {
      fail("%s: model value of byte %#llx is ambiguous", what.c_str(), (unsigned long long)addr);
    }
    if (sim.mem_byte(addr) != want) {
      fail("%s: memory byte %d of line %#llx is %02x, expected %02x", what.c_str(), b, (unsigned long long)line,
           sim.mem_byte(addr), want);
    }
  }
}

void wait_written(Sim& sim, uint64_t line, size_t at_least, const std::string& what) {
  const uint64_t give_up = sim.now + 5000;
  while (writes_of(sim, line) < at_least && sim.now < give_up) sim.step();
  sim.wait_until([&] { return memory_idle(sim); }, 20000, "memory idle");
  if (writes_of(sim, line) < at_least) {
    fail("%s: line %#llx written to memory %zu times, expected at least %zu", what.c_str(), (unsigned long long)line,
         writes_of(sim, line), at_least);
  }
}

// a failure inside one variant names the variant
template <typename Body>
void variant(const std::string& name, Body body) {
  try {
    body();
  } catch (const TestFailure& e) {
    throw TestFailure(name + ": " + e.what());
  }
}

}  // namespace

namespace {

struct LockRun {
  bool against_fill;  // offset counts from Y's memory response, else from Y's read address
  int offset;
  bool y_writes;  // Y is an 8-byte write miss instead of a read miss
};

// A partial write to a clean line X with an uncorrectable word locks X until its ECC result, and a fill of Y
// into the same set through a partition whose mask allows only way 0 wants X's way. The install never evicts
// the locked X. While the lock waits for the ECC result the fill waits for it. Once the result has sent the
// write back to run as a miss, the fill completes from its buffer without install. X's write is redone on
// memory's good copy, no poisoned write of X reaches memory, and Y reads (or holds, when Y writes) its data.
// Which of the two happens depends on the cycle of the write against Y's fill, so the EVICT count of the two
// installs is checked against what the cache holds afterwards, which a partition that never allocates reads
// without changing it.
void lock_victim_sweep(Sim& sim, const std::vector<LockRun>& runs, const char* test) {
  begin(sim);
  constexpr int kOneWay = 5;  // partition that may allocate way 0 only
  constexpr int kNoAlloc = 6;  // partition that allocates nothing, to look without disturbing
  constexpr int kLatency = 200;
  sim.apb_write(reg_part_mask(kOneWay), 0x001);
  sim.apb_write(reg_part_mask(kNoAlloc), 0x000);
  // With reserve storage on, Y's install moves X into the reserve row and both stay cached, so it is
  // switched off to make the one allowed way the only place for either line.
  sim.apb_write(kRegRsvEnable, 0);
  for (auto& m : sim.mems) {
    m.min_latency = m.max_latency = kLatency;
    m.ready_percent = 100;
  }

  // Evictions counted per run: two when Y's install evicts X before the write meets it, one when X is already
  // invalid at Y's install or when X's re-fetch installs first, zero when Y's fill gives up on the locked way.
  // Printed as a map, to show that the sweep crosses from one to the other.
  std::vector<int> evictions;
  std::vector<std::string> errors;
  std::vector<uint64_t> lines_x;
  std::vector<std::string> runs_named;
  int index = 0;
  for (const LockRun& run : runs) {
    const int slice = index % sim.opt.num_slices;
    const int set = 1 + index / sim.opt.num_slices;
    index++;
    char name[96];
    snprintf(name, sizeof name, "slice %d set %d, write %+d cycles from Y's %s%s", slice, set, run.offset,
             run.against_fill ? "memory response" : "address", run.y_writes ? " (Y a partial write)" : "");
    runs_named.push_back(name);
    variant(name, [&] {
      // clean X alone in an empty set: the lowest invalid allowed way, way 0
      const uint64_t x = line_in(sim, slice, set, 0, kLockLines);
      const uint64_t y = line_in(sim, slice, set, 1, kLockLines);
      run_txn(sim, sim.read(0, 0, x * kLineBytes, 1, 5, kIncr, kOneWay));
      settle(sim, 50);
      inject_error(slice, set, 0, 5, 9, 50);

      const uint32_t evict0 = event(sim, slice, kEvEvict);
      TxnP req_y = run.y_writes ? sim.write(1, 3, y * kLineBytes + 24, 0, 3, kIncr, kOneWay, sim.rng, 100)
                                 : sim.read(1, 3, y * kLineBytes, 1, 5, kIncr, kOneWay);
      TxnP write_x = sim.write(2, 4, x * kLineBytes, 0, 3, kIncr, kOneWay, sim.rng, 100);
      if (run.against_fill) {
        MemModel& mem = sim.mems[mem_port_of(y)];
        sim.submit(req_y);
        sim.wait_until([&] { return mem.outstanding() > 0; }, 2000, "Y's memory read");
        // the handshake was sampled in the previous cycle; the response is due kLatency cycles after it
        const uint64_t respond = sim.now - 1 + kLatency;
        const uint64_t present = respond + run.offset;
        while (sim.now < present) sim.step();
        sim.submit(write_x);
      } else if (run.offset >= 0) {
        sim.submit(req_y);
        sim.run(run.offset);
        sim.submit(write_x);
      } else {
        sim.submit(write_x);
        sim.run(-run.offset);
        sim.submit(req_y);
      }
      sim.wait_until([&] { return req_y->done && write_x->done; }, 40000, "Y's request and X's write");
      if (!run.against_fill && run.offset == 0 && req_y->t_present != write_x->t_present) {
        fail("harness did not offer Y's request and X's write in one cycle");
      }
      // a fetch can leave a few cycles after the B response, so memory is idle twice, 300 cycles apart
      settle(sim);
      sim.run(300);
      settle(sim);
      const uint32_t evicted = event(sim, slice, kEvEvict) - evict0;
      evictions.push_back(static_cast<int>(evicted));

      // which of X and Y the one allowed way holds, read by the partition that never allocates
      const uint32_t miss0 = event(sim, slice, kEvMiss);
      run_txn(sim, sim.read(3, 5, x * kLineBytes, 1, 5, kIncr, kNoAlloc));
      const bool x_cached = event(sim, slice, kEvMiss) == miss0;
      run_txn(sim, sim.read(4, 5, y * kLineBytes, 1, 5, kIncr, kNoAlloc));
      const bool y_cached = event(sim, slice, kEvMiss) == miss0 + (x_cached ? 0u : 1u);
      settle(sim, 50);

      // Two evictions (Y evicts X, X's re-fetch evicts Y) and none (Y gives up, X's re-fetch fills the way
      // that the ECC result emptied) both leave X cached. One eviction leaves whichever installed last.
      const char* problem = nullptr;
      if (evicted > 2) {
        problem = "more than two normal victims for two installs";
      } else if (x_cached && y_cached) {
        problem = "X and Y both cached in a set with one allowed way";
      } else if (!x_cached && !y_cached) {
        problem = "neither X nor Y cached after both completed";
      } else if (evicted != 1 && !x_cached) {
        problem = "Y cached although X's re-fetch installed last";
      }
      if (problem) {
        char line[200];
        snprintf(line, sizeof line, "%s: %s (EVICT %u, X %s, Y %s)", name, problem, evicted,
                 x_cached ? "cached" : "not cached", y_cached ? "cached" : "not cached");
        errors.push_back(line);
      }
      lines_x.push_back(x);
    });
    printf("  run %d done at cycle %llu\n", index, (unsigned long long)sim.now);
    fflush(stdout);
  }
  // Every write of X that memory receives carries no poison (the memory models refuse poison). Once every X
  // is pushed out of the cache, memory holds the good line with the write.
  for (size_t i = 0; i < lines_x.size(); i++) {
    const uint64_t x = lines_x[i];
    const int slice = home_slice(sim, x);
    const int set = static_cast<int>(x % static_cast<uint64_t>(sim.opt.sets));
    for (int k = 0; k < 48; k++) {
      const uint64_t other = line_in(sim, slice, set, k, kFillLines);
      sim.submit(sim.read(static_cast<int>((i + k) % kPorts), 8 + k % 8, other * kLineBytes, 1, 5));
    }
    if (i % 16 == 15) sim.drain();
  }
  settle(sim);
  for (size_t i = 0; i < lines_x.size(); i++) {
    const uint64_t x = lines_x[i];
    variant(runs_named[i], [&] {
      wait_written(sim, x, 1, "X after it was pushed out");
      if (sim.mems[mem_port_of(x)].poisoned(x)) fail("memory's copy of X is poisoned");
      check_memory(sim, x, 0, "X after it was pushed out");
    });
  }

  printf("evictions per run (offset:count):");
  int gave_up = 0;
  for (size_t i = 0; i < runs.size(); i++) {
    printf("%s %s%+d:%d", i % 12 ? "" : "\n ", runs[i].y_writes ? "w" : runs[i].against_fill ? "f" : "a", runs[i].offset,
           evictions[i]);
    if (evictions[i] == 0) gave_up++;
  }
  printf("\n%s: %zu runs, %d fills gave up on the locked way, %llu cycles\n", test, runs.size(), gave_up,
         (unsigned long long)sim.now);
  if (!errors.empty()) {
    for (const std::string& e : errors) printf("  %s\n", e.c_str());
    fail("%zu of %zu runs left the set in a state that no order of the two installs gives (first: %s)", errors.size(),
         runs.size(), errors.front().c_str());
  }
}

}  // namespace

// The sweep runs in four parts, so that they can run side by side: the write offered around Y's read
// address, across the early and the late half of Y's fill, and with Y a partial write.
IDL_TEST(ecc_lock_victim_address, 301, any) {
  std::vector<LockRun> runs;
  for (int k : {-16, -4, -1, 0, 1, 4, 16}) runs.push_back({false, k, false});
  lock_victim_sweep(sim, runs, "ecc_lock_victim_address");
}

IDL_TEST(ecc_lock_victim_fill_early, 301, any) {
  std::vector<LockRun> runs;
  for (int d = -24; d <= -7; d++) runs.push_back({true, d, false});
  lock_victim_sweep(sim, runs, "ecc_lock_victim_fill_early");
}

IDL_TEST(ecc_lock_victim_fill_late, 301, any) {
  std::vector<LockRun> runs;
  for (int d = -6; d <= 12; d++) runs.push_back({true, d, false});
  lock_victim_sweep(sim, runs, "ecc_lock_victim_fill_late");
}

IDL_TEST(ecc_lock_victim_write, 301, any) {
  std::vector<LockRun> runs;
  for (int d = -6; d <= 4; d++) runs.push_back({true, d, true});
  lock_victim_sweep(sim, runs, "ecc_lock_victim_write");
}

// An uncorrectable word in a dirty line X that other lines of its set push out of the cache: the read of the
// evicted line logs X's own address (not that of the line whose fill evicted it), TYPE 2, X's slice and
// downstream port, counts once in ECC_UNCORR of that slice, and the write-back carries AWUSER poison. The
// fills are serialized and the log is cleared before each, so every count and log entry is tied to one fill.
IDL_TEST(ecc_evict_log, 302, any) {
  begin(sim);
  for (auto& m : sim.mems) m.allow_poison = true;  // checked per line below
  struct Case {
    int slice, set, bad_word;
    bool write_fills;
  };
  const Case cases[] = {{3, 7, 3, false}, {12, 40, 6, true}, {8, 21, 0, false}};
  std::vector<uint64_t> poisoned_ok;
  int moves_counted = 0;
  for (const Case& c : cases) {
    char name[96];
    snprintf(name, sizeof name, "slice %d set %d, %s fills", scaled_slice(sim, c.slice), c.set, c.write_fills ? "full-line write" : "read");
    variant(name, [&] {
      sim.apb_write(kRegErrInfo, IDL_ERR_INFO_VALID);
      sim.apb_write(kRegIrqStatus, IDL_IRQ_ALL);
      if (sim.apb_read(kRegErrInfo) & IDL_ERR_INFO_VALID) fail("ERR_INFO.VALID not cleared by writing 1");

      const uint64_t x = line_in(sim, scaled_slice(sim, c.slice), c.set, 0, kLockLines);
      poisoned_ok.push_back(x);
      run_txn(sim, sim.write(0, 0, x * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
      settle(sim);
      inject_error(scaled_slice(sim, c.slice), c.set, 0, c.bad_word, 5, 40);

      bool evicted = false;
      for (int i = 0; i < 64 && !evicted; i++) {
        sim.apb_write(kRegErrInfo, IDL_ERR_INFO_VALID);
        sim.apb_write(kRegIrqStatus, IDL_IRQ_ALL);
        const uint32_t uncorr0 = event(sim, scaled_slice(sim, c.slice), kEvEccUncorr);
        const size_t writes0 = writes_of(sim, x);
        const uint64_t filler = line_in(sim, scaled_slice(sim, c.slice), c.set, i, kFillLines);
        if (c.write_fills) {
          run_txn(sim, sim.write(1 + i % 7, 1, filler * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
        } else {
          run_txn(sim, sim.read(1 + i % 7, 1, filler * kLineBytes, 1, 5));
        }
        settle(sim, 100);
        const uint64_t give_up = sim.now + 200;
        while (writes_of(sim, x) == writes0 && sim.now < give_up) sim.step();
        sim.wait_until([&] { return memory_idle(sim); }, 20000, "memory idle");
        sim.run(50);

        const uint32_t counted = event(sim, scaled_slice(sim, c.slice), kEvEccUncorr) - uncorr0;
        const uint32_t info = sim.apb_read(kRegErrInfo);
        const uint32_t status = sim.apb_read(kRegIrqStatus);
        evicted = writes_of(sim, x) != writes0;
        char step[64];
        snprintf(step, sizeof step, "fill %d (line %#llx)", i, (unsigned long long)filler);
        if (writes_of(sim, x) > writes0 + 1) fail("%s: X written back %zu times", step, writes_of(sim, x) - writes0);
        if (!evicted && counted == 0) {
          // no line with a bad word was read
          if (info & IDL_ERR_INFO_VALID) fail("%s: ERR_INFO %#x valid without an uncorrectable read", step, info);
          if (status & kIrqEccUncorr) fail("%s: IRQ_STATUS %#x with ECC_UNCORR and nothing counted", step, status);
          continue;
        }
        if (!evicted) {
          // X displaced into reserve storage without leaving the cache: if the move's read is counted, it is
          // a read of X and logged as such
          moves_counted++;
        }
        if (evicted) expect(counted, 1, std::string(step) + ": ECC_UNCORR count of the eviction of X");
        if (counted != 1) fail("%s: ECC_UNCORR counted %u reads for one displacement of X", step, counted);
        if (!(info & IDL_ERR_INFO_VALID)) fail("%s: ERR_INFO %#x not valid after an uncorrectable read", step, info);
        expect((info & IDL_ERR_INFO_TYPE_MASK) >> IDL_ERR_INFO_TYPE_SHIFT, IDL_ERR_TYPE_ECC_UNCORR,
               std::string(step) + ": ERR_INFO.TYPE");
        expect((info & IDL_ERR_INFO_SLICE_MASK) >> IDL_ERR_INFO_SLICE_SHIFT, static_cast<uint64_t>(scaled_slice(sim, c.slice)),
               std::string(step) + ": ERR_INFO.SLICE");
        expect((info & IDL_ERR_INFO_PORT_MASK) >> IDL_ERR_INFO_PORT_SHIFT, static_cast<uint64_t>(mem_port_of(x)),
               std::string(step) + ": ERR_INFO.MEM_PORT");
        const uint64_t logged = (static_cast<uint64_t>(sim.apb_read(kRegErrAddrHi) & IDL_ERR_ADDR_HI_MASK) << 32) |
                                sim.apb_read(kRegErrAddrLo);
        if (logged != x * kLineBytes) {
          fail("%s: ERR_ADDR %#llx, expected X's address %#llx (the filling line is %#llx)", step,
               (unsigned long long)logged, (unsigned long long)(x * kLineBytes),
               (unsigned long long)(filler * kLineBytes));
        }
        if (!(status & kIrqEccUncorr)) fail("%s: IRQ_STATUS %#x without ECC_UNCORR", step, status);
      }
      if (!evicted) fail("X never left the cache after 64 fills of its set");
      if (!sim.mems[mem_port_of(x)].poisoned(x)) fail("write-back of X %#llx without AWUSER poison", (unsigned long long)x);
      check_memory(sim, x, static_cast<uint8_t>(1u << c.bad_word), "X after its eviction");
    });
  }
  // no other line reached memory with poison
  for (const auto& m : sim.mems) {
    for (uint64_t line : m.write_log) {
      if (m.poisoned(line) && std::find(poisoned_ok.begin(), poisoned_ok.end(), line) == poisoned_ok.end()) {
        fail("line %#llx without a data error reached memory with AWUSER poison", (unsigned long long)line);
      }
    }
  }
  printf("ecc_evict_log: %d displacements into reserve storage counted a read, %llu cycles\n", moves_counted,
         (unsigned long long)sim.now);
}

// Eight ports write 8 bytes each into one line about every 20 cycles for 20,000 cycles, while the same ports
// read that line, thrash its set and run traffic elsewhere. Every transaction meets the completion bound (the
// harness checks it), every read returns what the model allows, and the final contents of every line read back
// through the cache match the latest writes.
IDL_TEST(busy_line_writes, 303, any) {
  begin(sim);
  Rng r(sim.opt.seed);
  for (auto& m : sim.masters) {
    m.rready_percent = 85;
    m.bready_percent = 85;
  }
  const int slice = scaled_slice(sim, 5), set = 10;
  const uint64_t busy = line_in(sim, slice, set, 0, kLockLines);
  std::vector<uint64_t> neighbours;
  for (int i = 0; i < 20; i++) neighbours.push_back(line_in(sim, slice, set, i, kFillLines));
  std::vector<uint64_t> elsewhere;
  for (int i = 0; i < 256; i++) elsewhere.push_back(kOtherLines + static_cast<uint64_t>(r.range(0, 1 << 16)));

  // A port that already has kBacklog writes of the line waiting skips its turn, so that its other writes, which
  // queue behind them in the master, keep moving.
  constexpr size_t kBacklog = 24;
  std::vector<uint64_t> next_write(kPorts);
  std::vector<std::vector<TxnP>> pending(kPorts);
  for (int p = 0; p < kPorts; p++) next_write[p] = sim.now + static_cast<uint64_t>(r.range(0, 19));
  uint64_t busy_writes = 0, busy_reads = 0, others = 0, skipped = 0;
  const uint64_t start = sim.now;
  const uint64_t stop = sim.now + 20000;
  while (sim.now < stop) {
    for (int p = 0; p < kPorts; p++) {
      std::vector<TxnP>& mine = pending[p];
      mine.erase(std::remove_if(mine.begin(), mine.end(), [](const TxnP& t) { return t->done; }), mine.end());
      if (sim.now >= next_write[p] && mine.size() >= kBacklog) {
        skipped++;
        next_write[p] = sim.now + static_cast<uint64_t>(r.range(16, 24));
      }
      if (sim.now >= next_write[p]) {
        // mostly the port's own word, sometimes another port's word or a span across two words
        uint64_t offset = 8ull * static_cast<uint64_t>(p);
        if (r.percent(20)) offset = 8ull * static_cast<uint64_t>(r.range(0, 7));
        if (r.percent(10)) offset = 4ull + 8ull * static_cast<uint64_t>(r.range(0, 6));
        const int size = (offset % 8) ? 2 : 3;
        TxnP w = sim.write(p, r.range(0, 3), busy * kLineBytes + offset, size == 2 ? 1 : 0, size, kIncr, 0, r, 100);
        sim.submit(w);
        mine.push_back(w);
        busy_writes++;
        next_write[p] = sim.now + static_cast<uint64_t>(r.range(16, 24));
      }
      if (sim.masters[p].outstanding() < 40 && r.percent(10)) {
        const int pick = r.range(0, 9);
        TxnP x;
        if (pick < 2) {
          x = sim.read(p, r.range(4, 7), busy * kLineBytes + (r.percent(50) ? 0 : 32), r.range(0, 1), 5);
          busy_reads++;
        } else {
          const std::vector<uint64_t>& pool = pick < 6 ? neighbours : elsewhere;
          const uint64_t line = pool[r.range(0, static_cast<int>(pool.size()) - 1)];
          if (r.percent(40)) {
            x = sim.write(p, r.range(8, 11), line * kLineBytes, r.range(0, 1), 5, kIncr, 0, r, r.percent(50) ? 100 : 60);
          } else {
            x = sim.read(p, r.range(8, 11), line * kLineBytes, r.range(0, 1), 5);
          }
          others++;
        }
        sim.submit(x);
      }
    }
    sim.step();
    if (sim.now % 1000 == 0) {
      printf("  cycle %llu: %llu writes of the line issued, %llu turns skipped, %llu other transactions\n",
             (unsigned long long)(sim.now - start), (unsigned long long)busy_writes, (unsigned long long)skipped,
             (unsigned long long)others);
      fflush(stdout);
    }
  }
  sim.drain();
  for (auto& m : sim.masters) m.rready_percent = m.bready_percent = 100;
  printf("busy_line_writes: %llu writes (%llu turns skipped) and %llu reads of line %#llx, %llu other "
         "transactions, drained at %llu cycles after the start\n",
         (unsigned long long)busy_writes, (unsigned long long)skipped, (unsigned long long)busy_reads,
         (unsigned long long)busy, (unsigned long long)others, (unsigned long long)(sim.now - start));
  // the line from every port, then every touched line
  for (int p = 0; p < kPorts; p++) run_txn(sim, sim.read(p, 1, busy * kLineBytes, 1, 5));
  sim.check_image_by_readback(0);
}

}  // namespace idl

