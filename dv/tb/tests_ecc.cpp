#include <algorithm>
#include <cstdio>

#include "ecc_hook.h"
#include "regs.h"
#include "tag_model.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kEccLines = 0x300000000ull / kLineBytes;   // lines under test
constexpr uint64_t kPushLines = 0x380000000ull / kLineBytes;  // lines that push them out of the cache

void ecc_start(Sim& sim) {
  sim.reset(8);
  sim.wait_tags_ready();
}

void check_eq(uint64_t got, uint64_t want, const char* what) {
  if (got != want) fail("%s is %#llx, expected %#llx", what, (unsigned long long)got, (unsigned long long)want);
}

int slice_of(const Sim& sim, uint64_t line) { return bucket_of(line) % sim.opt.num_slices; }

// the k-th line at or after from that the reset bucket table puts in the given slice and set
uint64_t line_at(const Sim& sim, int slice, int set, int k, uint64_t from) {
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  uint64_t line = (from / sets) * sets + static_cast<uint64_t>(set);
  if (line < from) line += sets;
  for (;; line += sets) {
    if (slice_of(sim, line) == slice && k-- == 0) return line;
  }
}

bool memory_idle(const Sim& sim) {
  for (const auto& m : sim.mems) {
    if (!m.idle()) return false;
  }
  return true;
}

// nothing queued anywhere: masters done, memory idle, array commands retired
void settle(Sim& sim) {
  sim.drain();
  sim.wait_until([&] { return memory_idle(sim); }, 20000, "memory idle");
  sim.run(200);
}

TxnP run_txn(Sim& sim, const TxnP& txn) {
  sim.submit(txn);
  sim.wait_until([&] { return txn->done; }, 40000, "transaction completion");
  return txn;
}

uint32_t event(Sim& sim, int slice, int e) { return sim.apb_read(reg_event(slice, e)); }

uint64_t memory_reads(const Sim& sim) {
  uint64_t reads = 0;
  for (const auto& m : sim.mems) reads += m.reads_done;
  return reads;
}

size_t writes_of(const Sim& sim, uint64_t line) {
  const auto& log = sim.mems[mem_port_of(line)].write_log;
  return static_cast<size_t>(std::count(log.begin(), log.end(), line));
}

// Install one line in an empty set of its slice, so that it sits in way 0 (lowest invalid allowed way):
// clean by a read miss, dirty by a full-line write that needs no fetch.
uint64_t install(Sim& sim, int slice, int set, bool dirty) {
  const uint64_t line = line_at(sim, slice, set, 0, kEccLines);
  if (dirty) {
    run_txn(sim, sim.write(0, 0, line * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
  } else {
    run_txn(sim, sim.read(0, 0, line * kLineBytes, 1, 5));
  }
  settle(sim);
  return line;
}

TxnP line_read(Sim& sim, int port, int id, uint64_t line, bool error) {
  TxnP x = sim.read(port, id, line * kLineBytes, 1, 5);
  if (error) x->error_lines.insert(line);
  return x;
}

// Push a line out of normal and reserve storage with read misses to other lines of its slice and set:
// 12 normal ways and a 16-entry reserve row hold at most 28 lines, so 48 fills evict it.
void push_out(Sim& sim, uint64_t line) {
  const int slice = slice_of(sim, line);
  const int set = static_cast<int>(line % static_cast<uint64_t>(sim.opt.sets));
  for (int i = 0; i < 48; i++) {
    const uint64_t other = line_at(sim, slice, set, i, kPushLines);
    sim.submit(sim.read(1 + i % 7, 8 + i % 8, other * kLineBytes, 1, 5));
  }
  settle(sim);
}

// memory's copy of the line against the model, skipping the given 64-bit words
void check_memory(Sim& sim, uint64_t line, uint8_t skip_words, const char* what) {
  for (int b = 0; b < kLineBytes; b++) {
    if ((skip_words >> (b / 8)) & 1) continue;
    const uint64_t addr = line * kLineBytes + b;
    uint8_t want;
    if (!sim.model.settled_value(addr, &want)) fail("%s: model value of byte %#llx is ambiguous", what, (unsigned long long)addr);
    if (sim.mem_byte(addr) != want) {
      fail("%s: memory byte %d of line %#llx is %02x, expected %02x", what, b, (unsigned long long)line,
           sim.mem_byte(addr), want);
    }
  }
}

// wait for the write-back of a line that an eviction must send
void wait_written(Sim& sim, uint64_t line, size_t count, const char* what) {
  const uint64_t give_up = sim.now + 5000;
  while (writes_of(sim, line) < count && sim.now < give_up) sim.step();
  sim.wait_until([&] { return memory_idle(sim); }, 20000, "memory idle");
  if (writes_of(sim, line) != count) {
    fail("%s: line %#llx written to memory %zu times, expected %zu", what, (unsigned long long)line,
         writes_of(sim, line), count);
  }
}

// Wait until memory has stayed idle for a whole window after the masters are done. The B response of a
// partial write that meets an uncorrectable word in a clean line comes before its run as a miss, so the
// fetch of memory's good copy can reach memory after every master is done and memory was idle.
void settle_refetch(Sim& sim) {
  constexpr int kQuietCycles = 400;
  sim.drain();
  int quiet = 0;
  sim.wait_until([&] {
    quiet = memory_idle(sim) ? quiet + 1 : 0;
    return quiet >= kQuietCycles;
  }, 20000, "memory idle after the re-fetch");
}

// a read of one whole line returns exactly the model's settled bytes
void check_line_read(Sim& sim, const TxnP& x, uint64_t line, const char* what) {
  if (x->rdata.size() * kBusBytes < static_cast<size_t>(kLineBytes)) {
    fail("%s: read of line %#llx returned %zu beats", what, (unsigned long long)line, x->rdata.size());
  }
  for (int b = 0; b < kLineBytes; b++) {
    const uint64_t addr = line * kLineBytes + b;
    uint8_t want;
    if (!sim.model.settled_value(addr, &want)) fail("%s: model value of byte %#llx is ambiguous", what, (unsigned long long)addr);
    const uint8_t got = x->rdata[static_cast<size_t>(b / kBusBytes)][static_cast<size_t>(b % kBusBytes)];
    if (got != want) {
      fail("%s: read byte %d of line %#llx is %02x, expected %02x", what, b, (unsigned long long)line, got, want);
    }
  }
}

// one 8-byte write with every strobe set
TxnP word_write(Sim& sim, int port, int id, uint64_t addr, int size = 3) {
  return sim.write(port, id, addr, 0, size, kIncr, 0, sim.rng, 100);
}

}  // namespace

// single-bit errors in data and check bits of clean and dirty lines are corrected, counted and flagged
IDL_TEST(ecc_single, 201, any) {
  ecc_start(sim);
  check_eq(sim.apb_read(kRegIrqStatus), 0, "IRQ_STATUS after reset");
  sim.apb_write(kRegIrqEnable, kIrqEccCorr);
  struct Case {
    int slice, set;
    bool dirty;
    int word, bit;
  };
  const Case cases[] = {{3, 5, true, 2, 17}, {4, 6, true, 5, 66}, {5, 7, false, 0, 63}, {6, 8, false, 7, 71}};
  int port = 0;
  for (const Case& c : cases) {
    const uint64_t line = install(sim, scaled_slice(sim, c.slice), c.set, c.dirty);
    const uint32_t corr0 = event(sim, scaled_slice(sim, c.slice), kEvEccCorr);
    const uint32_t uncorr0 = event(sim, scaled_slice(sim, c.slice), kEvEccUncorr);
    inject_error(scaled_slice(sim, c.slice), c.set, 0, c.word, c.bit);
    run_txn(sim, line_read(sim, port++ % kPorts, 3, line, false));
    settle(sim);
    if (event(sim, scaled_slice(sim, c.slice), kEvEccCorr) != corr0 + 1) {
      fail("slice %d line %#llx word %d bit %d: ECC_CORR counted %u lines, expected 1", scaled_slice(sim, c.slice),
           (unsigned long long)line, c.word, c.bit, event(sim, scaled_slice(sim, c.slice), kEvEccCorr) - corr0);
    }
    check_eq(event(sim, scaled_slice(sim, c.slice), kEvEccUncorr) - uncorr0, 0, "ECC_UNCORR count after a single-bit error");
    const uint32_t status = sim.apb_read(kRegIrqStatus);
    if ((status & (kIrqEccCorr | kIrqEccUncorr)) != kIrqEccCorr) {
      fail("IRQ_STATUS %#x after a single-bit error (word %d bit %d), expected ECC_CORR only", status, c.word, c.bit);
    }
    if (!sim.top->irq) fail("irq low with ECC_CORR set and enabled");
    sim.apb_write(kRegIrqStatus, kIrqEccCorr);
    sim.run(4);
    if (sim.top->irq) fail("irq still high after ECC_CORR was cleared");
    // the line still reads correctly, whether or not the error was scrubbed
    run_txn(sim, line_read(sim, port++ % kPorts, 4, line, false));
    settle(sim);
    sim.apb_write(kRegIrqStatus, kIrqEccCorr);
  }
  // one flip in each of two words: one line read with corrected words
  {
    const int slice = scaled_slice(sim, 9);
    const uint64_t line = install(sim, slice, 9, true);
    const uint32_t corr0 = event(sim, slice, kEvEccCorr);
    inject_error(slice, 9, 0, 1, 0);
    inject_error(slice, 9, 0, 6, 70);
    run_txn(sim, line_read(sim, 5, 3, line, false));
    settle(sim);
    check_eq(event(sim, slice, kEvEccCorr) - corr0, 1, "ECC_CORR count of a line with two corrected words");
    if (!(sim.apb_read(kRegIrqStatus) & kIrqEccCorr)) fail("IRQ_STATUS without ECC_CORR after two corrected words");
  }
  // a corrected error is not an error of the log
  const uint32_t info = sim.apb_read(kRegErrInfo);
  if (info & IDL_ERR_INFO_VALID) fail("ERR_INFO %#x valid after single-bit errors only", info);
  sim.check_image_by_readback(7);
}

// double-bit errors: SLVERR on the beats of that line only, logged, flagged, interrupt when enabled
IDL_TEST(ecc_double_read, 202, any) {
  ecc_start(sim);
  auto check_log = [&](uint64_t line, int slice, const char* what) {
    const uint32_t info = sim.apb_read(kRegErrInfo);
    if (!(info & IDL_ERR_INFO_VALID)) fail("%s: ERR_INFO %#x not valid", what, info);
    check_eq((info & IDL_ERR_INFO_TYPE_MASK) >> IDL_ERR_INFO_TYPE_SHIFT, IDL_ERR_TYPE_ECC_UNCORR, "ERR_INFO.TYPE");
    check_eq((info & IDL_ERR_INFO_SLICE_MASK) >> IDL_ERR_INFO_SLICE_SHIFT, static_cast<uint64_t>(slice),
             "ERR_INFO.SLICE");
    check_eq(sim.apb_read(kRegErrAddrLo), (line * kLineBytes) & 0xffffffffull, "ERR_ADDR_LO");
    check_eq(sim.apb_read(kRegErrAddrHi), (line * kLineBytes) >> 32, "ERR_ADDR_HI");
  };

  // dirty line, two data bits of one word
  const int slice_a = scaled_slice(sim, 6), set_a = 9;
  const uint64_t la = install(sim, slice_a, set_a, true);
  const uint32_t uncorr_a = event(sim, slice_a, kEvEccUncorr);
  inject_error(slice_a, set_a, 0, 3, 5, 40);
  run_txn(sim, line_read(sim, 0, 1, la, true));
  settle(sim);
  check_eq(event(sim, slice_a, kEvEccUncorr) - uncorr_a, 1, "ECC_UNCORR count after one read");
  check_log(la, slice_a, "first uncorrectable read");
  uint32_t status = sim.apb_read(kRegIrqStatus);
  if (!(status & kIrqEccUncorr)) fail("IRQ_STATUS %#x without ECC_UNCORR after an uncorrectable read", status);
  if (status & kIrqEccCorr) fail("IRQ_STATUS %#x with ECC_CORR after a double-bit error only", status);
  if (sim.top->irq) fail("irq high with IRQ_ENABLE zero");
  sim.apb_write(kRegIrqEnable, kIrqEccUncorr);
  sim.run(2);
  if (!sim.top->irq) fail("irq low with ECC_UNCORR set and enabled");

  // the line stays uncorrectable: a narrow read of a good word, and bursts that cover neighbour lines, get
  // SLVERR on this line's beats only
  TxnP narrow = sim.read(1, 2, la * kLineBytes + 4, 0, 2);
  narrow->error_lines.insert(la);
  run_txn(sim, narrow);
  TxnP two_lines = sim.read(2, 3, la * kLineBytes, 3, 5);
  two_lines->error_lines.insert(la);
  run_txn(sim, two_lines);
  TxnP before = sim.read(3, 4, la * kLineBytes - 32, 2, 5);
  before->error_lines.insert(la);
  run_txn(sim, before);
  settle(sim);
  check_eq(event(sim, slice_a, kEvEccUncorr) - uncorr_a, 4, "ECC_UNCORR count after four reads of the line");

  // clean line, one data and one check bit; the log keeps the first error
  const int slice_b = scaled_slice(sim, 7), set_b = 30;
  const uint64_t lb = install(sim, slice_b, set_b, false);
  const uint32_t uncorr_b = event(sim, slice_b, kEvEccUncorr);
  inject_error(slice_b, set_b, 0, 6, 12, 70);
  run_txn(sim, line_read(sim, 4, 5, lb, true));
  settle(sim);
  check_eq(event(sim, slice_b, kEvEccUncorr) - uncorr_b, 1, "ECC_UNCORR count of the clean line");
  check_log(la, slice_a, "log after a second error");

  // cleared log and status take the next error
  sim.apb_write(kRegErrInfo, IDL_ERR_INFO_VALID);
  sim.apb_write(kRegIrqStatus, IDL_IRQ_ALL);
  sim.run(2);
  if (sim.top->irq) fail("irq still high after IRQ_STATUS was cleared");
  if (sim.apb_read(kRegErrInfo) & IDL_ERR_INFO_VALID) fail("ERR_INFO.VALID not cleared by writing 1");
  const int slice_c = scaled_slice(sim, 8), set_c = 40;
  const uint64_t lc = install(sim, slice_c, set_c, true);
  inject_error(slice_c, set_c, 0, 0, 64, 65);
  run_txn(sim, line_read(sim, 5, 6, lc, true));
  settle(sim);
  check_log(lc, slice_c, "log after it was cleared");
  status = sim.apb_read(kRegIrqStatus);
  if (!(status & kIrqEccUncorr)) fail("IRQ_STATUS %#x without ECC_UNCORR after the third error", status);
  if (!sim.top->irq) fail("irq low with ECC_UNCORR set and enabled");
}

// DR-7: partial writes to a clean line with an uncorrectable word re-fetch memory's good copy
IDL_TEST(ecc_clean_partial_write, 203, any) {
  ecc_start(sim);
  for (auto& m : sim.mems) m.allow_poison = true;  // checked per line below
  struct Variant {
    int slice, set, error_word;
    bool two_ports;
    const char* what;
  };
  const Variant variants[] = {
      {9, 12, 5, false, "word 5 uncovered, same port back to back"},
      {10, 13, 5, true, "word 5 uncovered, two ports in one cycle"},
      {11, 14, 0, false, "word 0 covered by W1, same port back to back"},
      {12, 15, 1, true, "word 1 covered by W2, two ports in one cycle"},
  };
  for (const Variant& v : variants) {
    const uint64_t line = install(sim, scaled_slice(sim, v.slice), v.set, false);
    inject_error(scaled_slice(sim, v.slice), v.set, 0, v.error_word, 9, 50);
    const uint64_t reads0 = memory_reads(sim);
    TxnP w1 = word_write(sim, v.two_ports ? 1 : 0, 1, line * kLineBytes);
    TxnP w2 = word_write(sim, v.two_ports ? 2 : 0, 2, line * kLineBytes + 8);
    sim.submit(w1);
    sim.submit(w2);
    sim.step();
    if (v.two_ports && (!w1->accepted || !w2->accepted || w1->t_accept != w2->t_accept)) {
      fail("%s: harness did not offer both write addresses in one cycle", v.what);
    }
    sim.wait_until([&] { return w1->done && w2->done; }, 40000, "both partial writes");
    settle_refetch(sim);
    const uint64_t reads = memory_reads(sim) - reads0;
    // memory's data with both writes, no error, read back before the count is judged
    const TxnP back = run_txn(sim, line_read(sim, 3, 7, line, false));
    settle(sim);
    check_line_read(sim, back, line, v.what);
    if (reads != 1) {
      fail("%s: %llu memory reads for the two writes, expected one fetch of memory's good copy", v.what,
           (unsigned long long)reads);
    }
    if (writes_of(sim, line) != 0) fail("%s: line %#llx written to memory before its eviction", v.what, (unsigned long long)line);
    // after eviction memory holds the good data with both writes, without poison
    push_out(sim, line);
    wait_written(sim, line, 1, v.what);
    if (sim.mems[mem_port_of(line)].poisoned(line)) fail("%s: write-back of line %#llx carries AWUSER poison", v.what, (unsigned long long)line);
    check_memory(sim, line, 0, v.what);
  }

  // Reads and a write issued once both B responses arrived are ordered after the writes, so they merge
  // behind the re-fetch or hit the refilled line; a same-ID write overlaps W1.
  for (auto& m : sim.mems) m.min_latency = 280;
  const char* what = "reads and writes behind the re-fetch";
  const int slice = scaled_slice(sim, 13);
  const uint64_t line = install(sim, slice, 31, false);
  inject_error(slice, 31, 0, 5, 9, 50);
  const uint64_t reads0 = memory_reads(sim);
  TxnP w1 = word_write(sim, 0, 1, line * kLineBytes);
  TxnP w2 = word_write(sim, 0, 2, line * kLineBytes + 8);
  TxnP w3 = sim.write(0, 1, line * kLineBytes + 4, 0, 2, kIncr, 0, sim.rng, 100);
  sim.submit(w1);
  sim.submit(w2);
  sim.submit(w3);
  sim.wait_until([&] { return w1->done && w2->done; }, 40000, "both partial writes");
  sim.submit(line_read(sim, 4, 1, line, false));
  sim.submit(line_read(sim, 5, 1, line, false));
  sim.submit(word_write(sim, 6, 3, line * kLineBytes + 16));
  settle(sim);
  if (memory_reads(sim) - reads0 != 1) {
    fail("%s: %llu memory reads, expected one fetch of memory's good copy", what,
         (unsigned long long)(memory_reads(sim) - reads0));
  }
  const TxnP back = run_txn(sim, line_read(sim, 7, 1, line, false));
  settle(sim);
  check_line_read(sim, back, line, what);
  push_out(sim, line);
  wait_written(sim, line, 1, what);
  if (sim.mems[mem_port_of(line)].poisoned(line)) fail("%s: write-back carries AWUSER poison", what);
  check_memory(sim, line, 0, what);
}

// a partial write to a dirty line with an uncorrectable word that it does not cover: its bytes land, the
// word stays poisoned, reads get SLVERR and the write-back carries AWUSER poison
IDL_TEST(ecc_dirty_partial_write, 204, any) {
  ecc_start(sim);
  for (auto& m : sim.mems) m.allow_poison = true;
  struct Variant {
    int slice, set;
    int error_words[2];
    uint64_t offset;
    int size;
    const char* what;
  };
  const Variant variants[] = {
      {13, 16, {6, -1}, 0, 3, "word 6 bad, write of word 0"},
      {14, 17, {6, -1}, 48, 2, "word 6 bad, write of half of word 6"},
      {0, 19, {1, 4}, 8, 3, "words 1 and 4 bad, write of word 1"},
  };
  for (const Variant& v : variants) {
    const uint64_t line = install(sim, scaled_slice(sim, v.slice), v.set, true);
    uint8_t lost = 0;
    for (int w : v.error_words) {
      if (w < 0) continue;
      inject_error(scaled_slice(sim, v.slice), v.set, 0, w, 3, 33);
      // a word that the write covers entirely is rewritten; any other stays poisoned
      const uint64_t lo = v.offset, hi = v.offset + (1u << v.size);
      if (!(lo <= static_cast<uint64_t>(8 * w) && hi >= static_cast<uint64_t>(8 * w + 8))) lost |= 1u << w;
    }
    const uint64_t reads0 = memory_reads(sim);
    run_txn(sim, word_write(sim, 0, 1, line * kLineBytes + v.offset, v.size));
    settle(sim);
    // the data of a dirty line exists nowhere else, so nothing is fetched
    if (memory_reads(sim) != reads0) fail("%s: the write to a dirty line read memory", v.what);
    run_txn(sim, line_read(sim, 1, 2, line, true));
    settle(sim);
    push_out(sim, line);
    wait_written(sim, line, 1, v.what);
    if (!sim.mems[mem_port_of(line)].poisoned(line)) {
      fail("%s: write-back of line %#llx without AWUSER poison", v.what, (unsigned long long)line);
    }
    check_memory(sim, line, lost, v.what);
  }
}

// a partial write to a dirty line that covers its only uncorrectable word entirely leaves a good line
IDL_TEST(ecc_dirty_covering_write, 205, any) {
  ecc_start(sim);
  for (auto& m : sim.mems) m.allow_poison = true;
  const int slice = scaled_slice(sim, 15), set = 18;
  // control: the same injection without a covering write reads as uncorrectable
  const int control_slice = (slice + sim.opt.num_slices - 1) % sim.opt.num_slices;
  const uint64_t control = install(sim, control_slice, set, true);
  inject_error(control_slice, set, 0, 2, 0, 63);
  run_txn(sim, line_read(sim, 2, 3, control, true));
  settle(sim);
  const uint64_t line = install(sim, slice, set, true);
  inject_error(slice, set, 0, 2, 0, 63);
  run_txn(sim, word_write(sim, 0, 1, line * kLineBytes + 16));
  settle(sim);
  run_txn(sim, line_read(sim, 1, 2, line, false));
  settle(sim);
  push_out(sim, line);
  wait_written(sim, line, 1, "covering write");
  if (sim.mems[mem_port_of(line)].poisoned(line)) fail("write-back of line %#llx carries AWUSER poison", (unsigned long long)line);
  check_memory(sim, line, 0, "covering write");

  // full-line writes over a dirty line with two bad words and over a clean one with a bad word
  const struct {
    int slice, set;
    bool dirty;
    const char* what;
  } full[] = {{12, 31, true, "full-line write over a dirty line"}, {13, 32, false, "full-line write over a clean line"}};
  for (const auto& f : full) {
    const uint64_t target = install(sim, scaled_slice(sim, f.slice), f.set, f.dirty);
    inject_error(scaled_slice(sim, f.slice), f.set, 0, 2, 10, 11);
    if (f.dirty) inject_error(scaled_slice(sim, f.slice), f.set, 0, 5, 66, 12);
    run_txn(sim, sim.write(0, 2, target * kLineBytes, 1, 5, kIncr, 0, sim.rng, 100));
    settle(sim);
    run_txn(sim, line_read(sim, 1, 2, target, false));
    settle(sim);
    push_out(sim, target);
    wait_written(sim, target, 1, f.what);
    if (sim.mems[mem_port_of(target)].poisoned(target)) fail("%s: write-back carries AWUSER poison", f.what);
    check_memory(sim, target, 0, f.what);
  }

  // a word poisoned by one partial write is replaced whole by a later write that covers it
  const char* what = "poisoned word covered by a later write";
  const uint64_t healed = install(sim, 0, 33, true);
  inject_error(0, 33, 0, 6, 3, 33);
  run_txn(sim, word_write(sim, 0, 3, healed * kLineBytes));
  settle(sim);
  run_txn(sim, line_read(sim, 1, 3, healed, true));
  settle(sim);
  run_txn(sim, word_write(sim, 0, 3, healed * kLineBytes + 48));
  settle(sim);
  run_txn(sim, line_read(sim, 1, 3, healed, false));
  settle(sim);
  push_out(sim, healed);
  wait_written(sim, healed, 1, what);
  if (sim.mems[mem_port_of(healed)].poisoned(healed)) fail("%s: write-back carries AWUSER poison", what);
  check_memory(sim, healed, 0, what);
}

// evictions: a dirty line with an uncorrectable word is written back with poison, a clean one is dropped,
// a dirty one with a single-bit error is written back corrected
IDL_TEST(ecc_evict_poison, 206, any) {
  ecc_start(sim);
  for (auto& m : sim.mems) m.allow_poison = true;

  const uint64_t dirty = install(sim, 1, 20, true);
  inject_error(1, 20, 0, 4, 1, 2);
  push_out(sim, dirty);
  wait_written(sim, dirty, 1, "dirty line with a double-bit error");
  if (!sim.mems[mem_port_of(dirty)].poisoned(dirty)) {
    fail("write-back of dirty line %#llx with a double-bit error without AWUSER poison", (unsigned long long)dirty);
  }
  check_memory(sim, dirty, 1u << 4, "dirty line with a double-bit error");

  const uint64_t clean = install(sim, 2, 21, false);
  inject_error(2, 21, 0, 4, 20, 21);
  push_out(sim, clean);
  sim.run(2000);
  if (writes_of(sim, clean) != 0) {
    fail("clean line %#llx with a double-bit error written to memory %zu times on eviction", (unsigned long long)clean,
         writes_of(sim, clean));
  }
  // gone from the cache: the next read misses and fetches memory's good copy
  const uint64_t reads0 = memory_reads(sim);
  const uint32_t miss0 = event(sim, 2, kEvMiss);
  run_txn(sim, line_read(sim, 0, 3, clean, false));
  settle(sim);
  check_eq(memory_reads(sim) - reads0, 1, "memory reads for the read after the eviction");
  check_eq(event(sim, 2, kEvMiss) - miss0, 1, "MISS count of the read after the eviction");

  const uint64_t single = install(sim, 3, 22, true);
  inject_error(3, 22, 0, 3, 12);
  push_out(sim, single);
  wait_written(sim, single, 1, "dirty line with a single-bit error");
  if (sim.mems[mem_port_of(single)].poisoned(single)) {
    fail("write-back of dirty line %#llx with a corrected error carries AWUSER poison", (unsigned long long)single);
  }
  check_memory(sim, single, 0, "dirty line with a single-bit error");
}

namespace {

// an 8-byte-or-narrower little-endian ADD atomic; with an expected error nothing is registered in the model
TxnP atomic_add(Sim& sim, int port, int id, uint64_t addr, bool load, int size, bool error) {
  TxnP x = sim.write(port, id, addr, 0, size, kIncr, 0, sim.rng, 0);
  x->atop = load ? 0x20 : 0x10;
  x->atomic_returns = load;
  x->expect_error = error;
  const int n = 1 << size;
  const int lane = static_cast<int>(addr % kBusBytes);
  for (int i = 0; i < n; i++) x->wstrb[0] |= 1u << (lane + i);
  uint64_t original = 0, operand = 0;
  for (int i = 0; i < n; i++) {
    uint8_t byte;
    if (!sim.model.settled_value(addr + i, &byte)) fail("atomic: ambiguous model value");
    x->atomic_expect.push_back(byte);
    original |= static_cast<uint64_t>(byte) << (8 * i);
    operand |= static_cast<uint64_t>(x->wdata[0][lane + i]) << (8 * i);
  }
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  const uint64_t sum = original + operand;
  for (int i = 0; i < n; i++) bytes.push_back({addr + i, static_cast<uint8_t>(sum >> (8 * i))});
  sim.submit(x);
  sim.wait_until([&] { return x->accepted; }, 20000, "atomic address");
  if (!error) x->model_write = sim.model.write_accepted(x->port, x->id, sim.now, bytes);
  sim.wait_until([&] { return x->done; }, 40000, "atomic completion");
  return x;
}

}  // namespace

// single-bit errors meeting partial writes: the merge keeps the corrected bytes
IDL_TEST(ecc_single_merge, 207, any) {
  ecc_start(sim);
  struct Variant {
    int slice, set;
    bool dirty;
    int word, bit;
    uint64_t offset;
    int size;
    const char* what;
  };
  const Variant variants[] = {
      {7, 26, false, 5, 3, 0, 3, "clean line, flip in word 5, write of word 0"},
      {8, 27, true, 5, 44, 40, 1, "dirty line, flip in byte 45, write of bytes 40-41"},
      {9, 28, false, 0, 68, 0, 2, "clean line, check bit of word 0, write of bytes 0-3"},
  };
  for (const Variant& v : variants) {
    const uint64_t line = install(sim, scaled_slice(sim, v.slice), v.set, v.dirty);
    inject_error(scaled_slice(sim, v.slice), v.set, 0, v.word, v.bit);
    run_txn(sim, word_write(sim, 0, 1, line * kLineBytes + v.offset, v.size));
    settle(sim);
    run_txn(sim, line_read(sim, 1, 2, line, false));
    settle(sim);
    push_out(sim, line);
    wait_written(sim, line, 1, v.what);
    if (sim.mems[mem_port_of(line)].poisoned(line)) fail("%s: write-back carries AWUSER poison", v.what);
    check_memory(sim, line, 0, v.what);
  }
}

// DR-7 atomics: on a clean line an atomic meeting an uncorrectable word works on memory's good copy; on a
// dirty line one that touches such a word gets SLVERR and changes nothing, also on the B of an AtomicStore
// (DR-19), and one that does not is performed
IDL_TEST(ecc_atomic, 208, any) {
  ecc_start(sim);
  for (auto& m : sim.mems) m.allow_poison = true;

  const uint64_t clean = install(sim, scaled_slice(sim, 4), 23, false);
  inject_error(scaled_slice(sim, 4), 23, 0, 2, 7, 8);
  uint64_t reads0 = memory_reads(sim);
  atomic_add(sim, 0, 1, clean * kLineBytes + 16, true, 3, false);
  settle(sim);
  check_eq(memory_reads(sim) - reads0, 1, "memory reads of an atomic on a clean line with a bad word");
  run_txn(sim, line_read(sim, 1, 2, clean, false));
  settle(sim);

  const uint64_t touched = install(sim, scaled_slice(sim, 5), 24, true);
  inject_error(scaled_slice(sim, 5), 24, 0, 3, 7, 8);
  reads0 = memory_reads(sim);
  atomic_add(sim, 2, 3, touched * kLineBytes + 28, true, 2, true);
  settle(sim);
  check_eq(memory_reads(sim) - reads0, 0, "memory reads of an atomic on a dirty line");
  run_txn(sim, line_read(sim, 3, 4, touched, true));
  settle(sim);
  push_out(sim, touched);
  wait_written(sim, touched, 1, "dirty line after a refused atomic");
  if (!sim.mems[mem_port_of(touched)].poisoned(touched)) fail("write-back of line %#llx without AWUSER poison", (unsigned long long)touched);
  check_memory(sim, touched, 1u << 3, "dirty line after a refused atomic");

  // DR-19: an AtomicStore, which returns no data, waits for the line's read too, so its B carries the SLVERR
  const uint64_t stored = install(sim, scaled_slice(sim, 7), 26, true);
  inject_error(scaled_slice(sim, 7), 26, 0, 4, 7, 8);
  reads0 = memory_reads(sim);
  atomic_add(sim, 6, 7, stored * kLineBytes + 32, false, 3, true);
  settle(sim);
  check_eq(memory_reads(sim) - reads0, 0, "memory reads of an AtomicStore on a dirty line");
  run_txn(sim, line_read(sim, 7, 8, stored, true));
  settle(sim);
  push_out(sim, stored);
  wait_written(sim, stored, 1, "dirty line after a refused AtomicStore");
  if (!sim.mems[mem_port_of(stored)].poisoned(stored)) fail("write-back of line %#llx without AWUSER poison", (unsigned long long)stored);
  check_memory(sim, stored, 1u << 4, "dirty line after a refused AtomicStore");

  const uint64_t apart = install(sim, scaled_slice(sim, 6), 25, true);
  inject_error(scaled_slice(sim, 6), 25, 0, 3, 7, 8);
  atomic_add(sim, 4, 5, apart * kLineBytes + 40, false, 2, false);
  settle(sim);
  run_txn(sim, line_read(sim, 5, 6, apart, true));
  settle(sim);
  push_out(sim, apart);
  wait_written(sim, apart, 1, "dirty line after an atomic on a good word");
  if (!sim.mems[mem_port_of(apart)].poisoned(apart)) fail("write-back of line %#llx without AWUSER poison", (unsigned long long)apart);
  check_memory(sim, apart, 1u << 3, "dirty line after an atomic on a good word");
}

// errors travel with a line moved to reserve storage and back on an indirect hit
IDL_TEST(ecc_reserve_move, 209, any) {
  ecc_start(sim);
  for (auto& m : sim.mems) m.allow_poison = true;
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  struct Variant {
    int slice, set;
    int bit_b;
    const char* what;
  };
  const Variant variants[] = {{10, 29, 33, "double-bit error"}, {11, 30, -1, "single-bit error"}};
  for (const Variant& v : variants) {
    const bool bad = v.bit_b >= 0;
    const uint64_t line = install(sim, scaled_slice(sim, v.slice), v.set, true);
    tags.access(line, true, 0);
    inject_error(scaled_slice(sim, v.slice), v.set, 0, 6, 2, v.bit_b);
    // serialized fills of the set until the model has moved the line to the reserve row
    for (int i = 0; !tags.in_reserve(line); i++) {
      if (i == 24) fail("%s: harness never moved the line to reserve storage", v.what);
      const uint64_t other = line_at(sim, scaled_slice(sim, v.slice), v.set, i, kPushLines);
      run_txn(sim, sim.read(1, 1, other * kLineBytes, 1, 5));
      settle(sim);
      tags.access(other, false, 0);
    }
    if (writes_of(sim, line) != 0) fail("%s: line moved to reserve storage was written back", v.what);
    const uint32_t indirect0 = event(sim, scaled_slice(sim, v.slice), kEvIndirectHit);
    const uint32_t corr0 = event(sim, scaled_slice(sim, v.slice), kEvEccCorr);
    const uint32_t uncorr0 = event(sim, scaled_slice(sim, v.slice), kEvEccUncorr);
    run_txn(sim, line_read(sim, 2, 2, line, bad));
    settle(sim);
    if (tags.access(line, false, 0) != kIndirectHit) fail("harness: model does not predict an indirect hit");
    check_eq(event(sim, scaled_slice(sim, v.slice), kEvIndirectHit) - indirect0, 1, "INDIRECT_HIT count of the moved line");
    check_eq(event(sim, scaled_slice(sim, v.slice), bad ? kEvEccUncorr : kEvEccCorr) - (bad ? uncorr0 : corr0), 1,
             "ECC count of the read served from reserve storage");
    // swapped back into the normal set with its error
    run_txn(sim, line_read(sim, 3, 3, line, bad));
    settle(sim);
    tags.access(line, false, 0);
    push_out(sim, line);
    wait_written(sim, line, 1, v.what);
    if (sim.mems[mem_port_of(line)].poisoned(line) != bad) {
      fail("%s: write-back of line %#llx with AWUSER poison %d", v.what, (unsigned long long)line, !bad);
    }
    check_memory(sim, line, bad ? 1u << 6 : 0, v.what);
  }
}

// More atomics on clean lines with an uncorrectable word than the slice has read credits: each is sent back
// by its ECC result and answered from its miss, and read hits of the slice still complete afterwards
IDL_TEST(ecc_atomic_credits, 210, any) {
  ecc_start(sim);
  const int kSlice = scaled_slice(sim, 4);
  constexpr int kAtomics = 12;
  uint64_t last = 0;
  for (int k = 0; k < kAtomics; k++) {
    const int set = 30 + k;
    last = install(sim, kSlice, set, false);
    inject_error(kSlice, set, 0, 1, 9, 10);
    atomic_add(sim, k % kPorts, 7, last * kLineBytes + 8, k & 1, 3, false);
    settle(sim);
  }
  for (int k = 0; k < 4; k++) run_txn(sim, line_read(sim, k, 8, last, false));
  settle(sim);
}

}  // namespace idl
