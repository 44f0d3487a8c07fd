#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "regs.h"

namespace idl {

namespace {

constexpr uint64_t kBase = 0x100000000ull;  // test region

void start(Sim& sim, int reset_cycles = 8) {
  sim.reset(reset_cycles);
  sim.wait_tags_ready();
}

void expect_eq(uint64_t got, uint64_t want, const char* what) {
  if (got != want) fail("%s is %#llx, expected %#llx", what, (unsigned long long)got, (unsigned long long)want);
}

// the k-th line at or after from whose slice and set are given
uint64_t line_in(const Sim& sim, int slice, int set, int k, uint64_t from = kBase / kLineBytes) {
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  uint64_t line = (from / sets) * sets + static_cast<uint64_t>(set);
  if (line < from) line += sets;
  for (;; line += sets) {
    if (bucket_of(line) % sim.opt.num_slices == slice) {
      if (k-- == 0) return line;
    }
  }
}

TxnP full_line_write(Sim& sim, int port, int id, uint64_t line, int user = 0) {
  return sim.write(port, id, line * kLineBytes, 1, 5, kIncr, user, sim.rng, 100);
}

// one transaction at a time
TxnP run_one(Sim& sim, const TxnP& txn, uint64_t limit = 200000) {
  sim.submit(txn);
  sim.wait_until([&] { return txn->done; }, limit, "a single transaction");
  return txn;
}

// a random legal transaction on the given lines
TxnP random_txn(Sim& sim, Rng& r, int port, const std::vector<uint64_t>& lines, bool write, int max_len, int ids,
                int user = 0) {
  const uint64_t line = lines[r.range(0, static_cast<int>(lines.size()) - 1)];
  int size = r.percent(70) ? 5 : r.range(0, 5);
  int burst = r.percent(80) ? kIncr : kWrap;
  int len;
  uint64_t addr;
  if (burst == kWrap) {
    static const int wrap_lens[] = {1, 3, 7, 15};
    len = wrap_lens[r.range(0, 3)];
    addr = line * kLineBytes + (static_cast<uint64_t>(r.range(0, 63)) & ~((1ull << size) - 1));
  } else {
    len = r.range(0, max_len - 1);
    addr = line * kLineBytes + static_cast<uint64_t>(r.range(0, 63));
    if (r.percent(50)) addr &= ~((1ull << size) - 1);
  }
  const int id = r.range(0, ids - 1);
  if (write) return sim.write(port, id, addr, len, size, burst, user, r, r.percent(50) ? 100 : 60);
  return sim.read(port, id, addr, len, size, burst, user);
}

void set_random_backpressure(Sim& sim, Rng& r) {
  for (auto& m : sim.masters) {
    m.valid_percent = r.range(30, 100);
    m.wvalid_percent = r.range(30, 100);
    m.rready_percent = r.range(30, 100);
    m.bready_percent = r.range(30, 100);
    m.early_w = r.percent(50);
  }
  for (auto& m : sim.mems) m.ready_percent = r.range(50, 90);
}

TxnP random_atomic(Sim& sim, Rng& r, int port, int ids);

// keep every port busy with random traffic until count transactions per port have been issued, a share of
// them atomics, at most one at a time per port
void random_traffic(Sim& sim, Rng& r, const std::vector<uint64_t>& shared, int per_port, int max_len, int ids,
                    int write_percent, int atomic_percent = 0) {
  std::vector<TxnP> atomic_out(kPorts);
  std::vector<std::vector<uint64_t>> own(kPorts);
  for (int p = 0; p < kPorts; p++) {
    for (int i = 0; i < 16; i++) own[p].push_back(kBase / kLineBytes + 0x10000 * (p + 1) + r.range(0, 4095));
  }
  std::vector<int> issued(kPorts, 0);
  const uint64_t limit = sim.now + 50ull * per_port * max_len + 400000;
  for (;;) {
    bool more = false;
    for (int p = 0; p < kPorts; p++) {
      if (issued[p] >= per_port) continue;
      more = true;
      if (sim.masters[p].outstanding() >= 24) continue;
      if ((!atomic_out[p] || atomic_out[p]->done) && r.percent(atomic_percent)) {
        atomic_out[p] = random_atomic(sim, r, p, ids);
        sim.submit(atomic_out[p]);
        issued[p]++;
        continue;
      }
      const std::vector<uint64_t>& pool = r.percent(50) ? shared : own[p];
      sim.submit(random_txn(sim, r, p, pool, r.percent(write_percent), max_len, ids));
      issued[p]++;
    }
    if (!more) break;
    sim.step();
    if (sim.now > limit) fail("random traffic did not make progress");
  }
  sim.drain();
}

uint32_t read_event(Sim& sim, int slice, int event) { return sim.apb_read(reg_event(slice, event)); }

}  // namespace

// single reads and writes, registers readable
IDL_TEST(smoke, 11, any) {
  start(sim);
  expect_eq(sim.apb_read(kRegId), 0x49444C4C, "ID");
  expect_eq(sim.apb_read(kRegVersion), 0x00020000, "VERSION");
  const uint64_t a = kBase + 0x1000;
  run_one(sim, sim.read(0, 1, a, 1, 5));
  run_one(sim, full_line_write(sim, 0, 2, a / kLineBytes));
  run_one(sim, sim.read(0, 1, a, 1, 5));
  run_one(sim, sim.read(3, 7, a + 32, 0, 5));
  TxnP partial = sim.write(5, 3, a + 8, 0, 3, kIncr, 0, sim.rng, 100);
  run_one(sim, partial);
  run_one(sim, sim.read(6, 0, a, 1, 5));
  for (int p = 0; p < kPorts; p++) {
    run_one(sim, sim.write(p, p, a + 0x40 * (p + 1), 0, 5, kIncr, 0, sim.rng, 100));
    run_one(sim, sim.read((p + 1) % kPorts, p, a + 0x40 * (p + 1), 0, 5));
  }
  sim.check_image_by_readback(2);
}

// random traffic with backpressure on every channel, final image read back through the cache
IDL_TEST(random, 21, any) {
  start(sim);
  Rng r(sim.opt.seed);
  set_random_backpressure(sim, r);
  std::vector<uint64_t> shared;
  for (int i = 0; i < 48; i++) shared.push_back(kBase / kLineBytes + r.range(0, 255));
  random_traffic(sim, r, shared, 300, 8, 8, 50, 6);
  for (auto& m : sim.masters) m.rready_percent = m.bready_percent = 100;
  sim.check_image_by_readback(0);
}

// long INCR, WRAP, narrow and unaligned bursts
IDL_TEST(bursts, 31, any) {
  start(sim);
  Rng r(sim.opt.seed);
  const uint64_t a = kBase + 0x200000;
  // 256-beat INCR write and read, then one crossing 4 KiB
  run_one(sim, sim.write(0, 1, a, 255, 5, kIncr, 0, r, 100));
  run_one(sim, sim.read(1, 1, a, 255, 5));
  run_one(sim, sim.write(2, 1, a + 0x3000 - 0x60 + 3, 15, 5, kIncr, 0, r, 80));
  run_one(sim, sim.read(3, 2, a + 0x3000 - 0x80, 11, 5));
  // WRAP of every legal length and size
  static const int wrap_lens[] = {1, 3, 7, 15};
  for (int size = 0; size <= 5; size++) {
    for (int len : wrap_lens) {
      const uint64_t total = (1ull << size) * (len + 1);
      const uint64_t start_addr = a + 0x8000 + size * 0x1000 + ((r.next() % (total / (1ull << size))) << size) + total * 2;
      run_one(sim, sim.write(4, size, start_addr, len, size, kWrap, 0, r, 90));
      run_one(sim, sim.read(5, size, start_addr + (static_cast<uint64_t>(len / 2) << size), len, size, kWrap));
      run_one(sim, sim.read(5, size, start_addr & ~(total - 1), len, size, kWrap));
    }
  }
  // narrow and unaligned INCR, concurrent on all ports
  for (int i = 0; i < 400; i++) {
    const int port = r.range(0, kPorts - 1);
    const int size = r.range(0, 5);
    const uint64_t addr = a + 0x10000 + static_cast<uint64_t>(r.range(0, 0x3ff));
    const int len = r.range(0, 20);
    if (r.percent(50)) {
      sim.submit(sim.write(port, r.range(0, 3), addr, len, size, kIncr, 0, r, 70));
    } else {
      sim.submit(sim.read(port, r.range(0, 3), addr, len, size, kIncr));
    }
    sim.run(r.range(0, 10));
  }
  sim.drain();
  sim.check_image_by_readback(7);
}

// FIXED, reserved and malformed bursts answer SLVERR and touch nothing
IDL_TEST(illegal, 41, any) {
  start(sim);
  Rng r(sim.opt.seed);
  const uint64_t a = kBase + 0x300000;
  run_one(sim, full_line_write(sim, 0, 0, a / kLineBytes));
  struct Shape {
    int len, size, burst;
    uint64_t offset;
  };
  const Shape shapes[] = {
      {3, 5, kFixed, 0},    {0, 2, kFixed, 4},    {1, 5, kReserved, 0}, {2, 5, kWrap, 0},
      {4, 3, kWrap, 0},     {3, 5, kWrap, 8},     {1, 6, kIncr, 0},     {0, 7, kIncr, 0},
      {31, 5, kWrap, 0},
  };
  for (const Shape& s : shapes) {
    TxnP rd = sim.read(1, 3, a + s.offset, s.len, s.size, s.burst);
    if (!rd->expect_error) fail("harness: shape not illegal");
    run_one(sim, rd);
    if (rd->beats_rx != s.len + 1) fail("illegal read answered %d beats, expected %d", rd->beats_rx, s.len + 1);
    TxnP wr = sim.write(2, 4, a + s.offset, s.len, s.size, s.burst, 0, r, 100);
    run_one(sim, wr);
  }
  // same line still holds the first write
  run_one(sim, sim.read(3, 0, a, 1, 5));
  sim.check_image_by_readback(0);
}

// exclusive accesses are performed as normal ones and answered OKAY
IDL_TEST(exclusive, 51, any) {
  start(sim);
  const uint64_t a = kBase + 0x400000;
  for (int p = 0; p < kPorts; p++) {
    TxnP rd = sim.read(p, 9, a + 64 * p, 0, 3);
    rd->lock = true;
    run_one(sim, rd);
    TxnP wr = sim.write(p, 9, a + 64 * p, 0, 3, kIncr, 0, sim.rng, 100);
    wr->lock = true;
    run_one(sim, wr);
    TxnP check = sim.read(p, 10, a + 64 * p, 0, 5);
    run_one(sim, check);
  }
  sim.check_image_by_readback(1);
}

namespace {

uint64_t load_bytes(const std::vector<uint8_t>& bytes, bool big) {
  uint64_t v = 0;
  const size_t n = bytes.size();
  for (size_t i = 0; i < n; i++) v |= static_cast<uint64_t>(bytes[big ? n - 1 - i : i]) << (8 * i);
  return v;
}

std::vector<uint8_t> store_bytes(uint64_t v, size_t n, bool big) {
  std::vector<uint8_t> out(n);
  for (size_t i = 0; i < n; i++) out[big ? n - 1 - i : i] = static_cast<uint8_t>(v >> (8 * i));
  return out;
}

int64_t sign_extend(uint64_t v, size_t n) {
  if (n == 8) return static_cast<int64_t>(v);
  const int shift = 64 - 8 * static_cast<int>(n);
  return static_cast<int64_t>(v << shift) >> shift;
}

// AXI5 atomic arithmetic on n bytes
uint64_t atomic_op(int op, uint64_t mem, uint64_t data, size_t n) {
  const uint64_t mask = n == 8 ? ~0ull : ((1ull << (8 * n)) - 1);
  switch (op) {
    case 0: return (mem + data) & mask;
    case 1: return mem & ~data & mask;
    case 2: return (mem ^ data) & mask;
    case 3: return (mem | data) & mask;
    case 4: return sign_extend(mem, n) >= sign_extend(data, n) ? mem : data;
    case 5: return sign_extend(mem, n) <= sign_extend(data, n) ? mem : data;
    case 6: return mem >= data ? mem : data;
    default: return mem <= data ? mem : data;
  }
}

// an atomic with its expected original data and the bytes it writes, from the settled model value
TxnP make_atomic(Sim& sim, Rng& r, int port, int id, uint64_t addr, uint8_t atop, int size,
                 std::vector<std::pair<uint64_t, uint8_t>>* written) {
  TxnP x = sim.write(port, id, addr, 0, size, kIncr, 0, r, 0);
  x->atop = atop;
  const int kind = atop >> 4;
  const bool compare = atop == 0x31;
  const bool swap = atop == 0x30;
  x->atomic_returns = kind == 2 || kind == 3;
  const size_t total = 1u << size;
  const size_t n = compare ? total / 2 : total;
  const int lane = static_cast<int>(addr % kBusBytes);
  for (size_t i = 0; i < total; i++) x->wstrb[0] |= 1u << (lane + i);
  std::vector<uint8_t> original(n), operand(n);
  for (size_t i = 0; i < n; i++) {
    if (!sim.model.settled_value(addr + i, &original[i])) fail("atomic test: ambiguous model value");
  }
  // compare value at the addressed half (the address is aligned to the whole size), swap value above it
  if (compare && r.percent(50)) {
    for (size_t i = 0; i < n; i++) x->wdata[0][lane + i] = original[i];
  }
  for (size_t i = 0; i < n; i++) operand[i] = x->wdata[0][lane + i];
  std::vector<uint8_t> result;
  if (compare) {
    if (operand == original) {
      for (size_t i = 0; i < n; i++) result.push_back(x->wdata[0][lane + n + i]);
    }
  } else if (swap) {
    result = operand;
  } else {
    const bool big = (atop >> 3) & 1;
    const uint64_t v = atomic_op(atop & 7, load_bytes(original, big), load_bytes(operand, big), n);
    result = store_bytes(v, n, big);
  }
  x->atomic_expect = original;
  written->clear();
  for (size_t i = 0; i < result.size(); i++) written->push_back({addr + i, result[i]});
  return x;
}

// A random atomic on lines that only this port's atomics touch, so the model value is settled when it is
// made. One in five breaks a rule of the legality table and expects SLVERR.
TxnP random_atomic(Sim& sim, Rng& r, int port, int ids) {
  const uint64_t line = kBase / kLineBytes + 0x10000 * (port + 1) + 0x2000 + r.range(0, 3);
  // AXI5 lets no other transaction share the ID of an atomic in flight
  const int id = ids + r.range(0, 3);
  const int kind = r.range(1, 3);
  uint8_t atop;
  int size;
  if (kind == 3) {
    atop = static_cast<uint8_t>(r.percent(50) ? 0x30 : 0x31);
  } else {
    atop = static_cast<uint8_t>((kind << 4) | (r.range(0, 1) << 3) | r.range(0, 7));
  }
  const bool compare = atop == 0x31;
  size = compare ? r.range(1, 5) : r.range(0, 3);
  const int value_size = compare ? size - 1 : size;
  // make_atomic places a compare value in the lower half of its container
  const int align = compare ? size : value_size;
  uint64_t addr = line * kLineBytes + ((static_cast<uint64_t>(r.range(0, 63)) >> align) << align);
  if (r.percent(20)) {
    TxnP bad;
    switch (r.range(0, 3)) {
      case 0:
        bad = sim.write(port, id, (addr & ~7ull) | 1, 0, std::max(size, compare ? 2 : 1), kIncr, 0, r, 100);
        bad->atop = atop;
        break;
      case 1:
        bad = sim.write(port, id, line * kLineBytes, 1, 3, kIncr, 0, r, 100);
        bad->atop = atop;
        break;
      case 2:
        bad = sim.write(port, id, line * kLineBytes, 0, compare ? 0 : 4, kIncr, 0, r, 100);
        bad->atop = atop;
        break;
      default:
        bad = sim.write(port, id, line * kLineBytes, 0, 3, kIncr, 0, r, 100);
        bad->atop = static_cast<uint8_t>(0x32 + r.range(0, 13));
        break;
    }
    const bool reserved = (bad->atop >> 4) == 3 && bad->atop != 0x30 && bad->atop != 0x31;
    bad->atomic_returns = !reserved && ((bad->atop >> 4) == 2 || (bad->atop >> 4) == 3);
    bad->expect_error = true;
    return bad;
  }
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  TxnP x = make_atomic(sim, r, port, id, addr, atop, size, &bytes);
  x->atomic_written = bytes;
  x->atomic_model = true;
  return x;
}

}  // namespace

// AXI5 atomics of every kind, operation, size and endianness, one at a time, then illegal ones
IDL_TEST(atomics, 61, any) {
  start(sim);
  Rng r(sim.opt.seed);
  const uint64_t a = kBase + 0x500000;
  for (int i = 0; i < 8; i++) run_one(sim, full_line_write(sim, 0, 0, a / kLineBytes + i));
  int count = 0;
  for (int kind = 1; kind <= 3; kind++) {
    for (int op = 0; op < 8; op++) {
      for (int big = 0; big <= 1; big++) {
        for (int size = 0; size <= 5; size++) {
          uint8_t atop;
          if (kind == 3) {
            if (big || op > 1) continue;
            atop = static_cast<uint8_t>(0x30 | op);
          } else {
            atop = static_cast<uint8_t>((kind << 4) | (big << 3) | op);
          }
          const bool compare = atop == 0x31;
          if (compare ? size < 1 : size > 3) continue;
          const uint64_t addr = a + 64 * (count % 8) + ((static_cast<uint64_t>(r.range(0, 63)) >> size) << size);
          std::vector<std::pair<uint64_t, uint8_t>> bytes;
          TxnP x = make_atomic(sim, r, count % kPorts, 20 + count % 4, addr, atop, size, &bytes);
          sim.submit(x);
          sim.wait_until([&] { return x->accepted; }, 20000, "atomic address");
          x->model_write = sim.model.write_accepted(x->port, x->id, sim.now, bytes);
          sim.wait_until([&] { return x->done; }, 20000, "atomic completion");
          count++;
        }
      }
    }
  }
  // illegal: misaligned, too wide, more than one beat
  TxnP bad1 = sim.write(0, 30, a + 3, 0, 2, kIncr, 0, r, 100);
  bad1->atop = 0x20;
  bad1->atomic_returns = true;
  bad1->expect_error = true;
  run_one(sim, bad1);
  TxnP bad2 = sim.write(1, 31, a + 64, 0, 4, kIncr, 0, r, 100);
  bad2->atop = 0x10;
  bad2->expect_error = true;
  run_one(sim, bad2);
  TxnP bad3 = sim.write(2, 32, a + 128, 1, 3, kIncr, 0, r, 100);
  bad3->atop = 0x30;
  bad3->atomic_returns = true;
  bad3->expect_error = true;
  run_one(sim, bad3);
  sim.check_image_by_readback(3);
}

// downstream read and write errors
IDL_TEST(mem_errors, 71, any) {
  start(sim);
  Rng r(sim.opt.seed);
  const uint64_t x_line = kBase / kLineBytes + 0x60000;
  sim.apb_write(kRegIrqEnable, kIrqMemReadErr | kIrqMemWriteErr);

  // read of a line whose fetch fails
  sim.mems[mem_port_of(x_line)].read_errors[x_line] = 1;
  TxnP rd = sim.read(0, 1, x_line * kLineBytes, 1, 5);
  rd->error_lines.insert(x_line);
  run_one(sim, rd);
  sim.run(20);
  uint32_t status = sim.apb_read(kRegIrqStatus);
  if (!(status & kIrqMemReadErr)) fail("IRQ_STATUS %#x without MEM_READ_ERR after a failed fetch", status);
  if (!sim.top->irq) fail("irq low with MEM_READ_ERR enabled and set");
  uint32_t info = sim.apb_read(kRegErrInfo);
  if (!(info & 1) || ((info >> 1) & 7) != kErrTypeMemRead) fail("ERR_INFO %#x after a failed fetch", info);
  expect_eq(sim.apb_read(kRegErrAddrLo), (x_line * kLineBytes) & 0xffffffffu, "ERR_ADDR_LO");
  expect_eq(sim.apb_read(kRegErrAddrHi), (x_line * kLineBytes) >> 32, "ERR_ADDR_HI");
  expect_eq((info >> 12) & 3, mem_port_of(x_line), "ERR_INFO.MEM_PORT");
  // not installed: the next read fetches again and gets good data
  run_one(sim, sim.read(1, 1, x_line * kLineBytes, 1, 5));

  // a partial write whose fetch fails is written to memory with its strobes
  const uint64_t y_line = x_line + 0x41;
  sim.mems[mem_port_of(y_line)].read_errors[y_line] = 1;
  TxnP wr = sim.write(2, 2, y_line * kLineBytes + 8, 0, 3, kIncr, 0, r, 100);
  run_one(sim, wr);
  {
    const MemModel& mem = sim.mems[mem_port_of(y_line)];
    const uint64_t give_up = sim.now + 3000;
    auto written = [&] { return std::count(mem.write_log.begin(), mem.write_log.end(), y_line) > 0; };
    while (!written() && sim.now < give_up) sim.step();
    if (!written()) fail("a write whose fill failed was not written to memory within 3000 cycles of its B");
    sim.run(50);
  }
  for (int b = 8; b < 16; b++) {
    const uint64_t addr = y_line * kLineBytes + b;
    uint8_t want;
    sim.model.settled_value(addr, &want);
    if (sim.mem_byte(addr) != want) {
      fail("memory byte %#llx is %02x after a write whose fill failed, expected %02x", (unsigned long long)addr,
           sim.mem_byte(addr), want);
    }
  }
  // first error stays logged
  expect_eq(sim.apb_read(kRegErrAddrLo), (x_line * kLineBytes) & 0xffffffffu, "ERR_ADDR_LO kept");

  // write error: a partition without allocation writes through
  sim.apb_write(kRegIrqStatus, 0xffffffff);
  sim.apb_write(kRegErrInfo, 1);
  sim.apb_write(reg_part_mask(5), 0);
  const uint64_t z_line = x_line + 0x83;
  sim.mems[mem_port_of(z_line)].write_errors[z_line] = 1;
  TxnP wz = sim.write(3, 3, z_line * kLineBytes, 1, 5, kIncr, 5, r, 100);
  run_one(sim, wz);
  sim.wait_until([&] { return (sim.apb_read(kRegIrqStatus) & kIrqMemWriteErr) != 0; }, 5000, "MEM_WRITE_ERR");
  info = sim.apb_read(kRegErrInfo);
  if (!(info & 1) || ((info >> 1) & 7) != kErrTypeMemWrite) fail("ERR_INFO %#x after a failed write", info);
  expect_eq(sim.apb_read(kRegErrAddrLo), (z_line * kLineBytes) & 0xffffffffu, "ERR_ADDR_LO of the write error");
  sim.apb_write(kRegIrqStatus, kIrqMemWriteErr | kIrqMemReadErr);
  sim.run(4);
  if (sim.top->irq) fail("irq still high after IRQ_STATUS was cleared");
  sim.apb_write(reg_part_mask(5), 0xfff);
  sim.check_image_by_readback(4);
}

// global reset in mid-traffic, then an access offered in the first cycle after reset
IDL_TEST(reset, 81, any) {
  start(sim);
  Rng r(sim.opt.seed);
  set_random_backpressure(sim, r);
  std::vector<uint64_t> shared;
  for (int i = 0; i < 32; i++) shared.push_back(kBase / kLineBytes + 0x70000 + r.range(0, 127));
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 600; i++) {
      const int p = r.range(0, kPorts - 1);
      if (sim.masters[p].outstanding() < 16) sim.submit(random_txn(sim, r, p, shared, r.percent(50), 4, 4));
      sim.step();
    }
    // reset with traffic in flight; cached data is lost, memory keeps what it took
    sim.in_reset = true;
    for (auto& m : sim.masters) m.clear();
    for (auto& m : sim.mems) m.reset_channels();
    auto snapshot = std::make_shared<std::unordered_map<uint64_t, uint8_t>>();
    for (uint64_t line : sim.model.touched_lines()) {
      for (int b = 0; b < kLineBytes; b++) (*snapshot)[line * kLineBytes + b] = sim.mem_byte(line * kLineBytes + b);
    }
    const uint32_t seed = sim.model.seed();
    sim.model.rebase([snapshot, seed](uint64_t addr) {
      auto it = snapshot->find(addr);
      return it != snapshot->end() ? it->second : init_byte(addr, seed);
    });
    sim.reset(3 + round);
    // offered in the first cycle after reset
    for (auto& m : sim.masters) m.valid_percent = m.wvalid_percent = 100;
    TxnP first_read = sim.read(0, 0, shared[0] * kLineBytes, 1, 5);
    TxnP first_write = sim.write(1, 0, shared[1] * kLineBytes, 0, 5, kIncr, 0, r, 100);
    sim.submit(first_read);
    sim.submit(first_write);
    sim.step();
    if (!first_read->accepted || !first_write->accepted) {
      fail("address offered in the first cycle after reset was not accepted (read %d, write %d)",
           first_read->accepted, first_write->accepted);
    }
    sim.wait_tags_ready();
    sim.drain();
    set_random_backpressure(sim, r);
  }
  sim.check_image_by_readback(0);
}

// random initial state of every flop and RAM, short reset, traffic
IDL_TEST(rand_init, 91, any) {
  start(sim, 2);
  Rng r(sim.opt.seed);
  std::vector<uint64_t> shared;
  for (int i = 0; i < 16; i++) shared.push_back(kBase / kLineBytes + 0x90000 + r.range(0, 63));
  random_traffic(sim, r, shared, 60, 4, 4, 50);
  sim.check_image_by_readback(5);
  // the first edge of the reset is before the slices' reset and is reported, not failed
  std::printf("design assertions at the first reset edge, before the slices' reset: %llu\n",
              (unsigned long long)sim.reset_first_edge_assertions);
  if (sim.reset_assertions) {
    fail("design assertions failed at %llu clock edges while reset was held (random initial state)",
         (unsigned long long)sim.reset_assertions);
  }
}

namespace {

// Serialized single-port traffic: exact hit class of every access against the tag model and the counters.
// With avoid_reserve, no access touches a line that the model holds in reserve storage, which makes every
// prediction independent of reserve storage except the write-back count.
void hitclass_run(Sim& sim, bool avoid_reserve) {
  start(sim);
  Rng r(sim.opt.seed);
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  std::vector<std::array<uint32_t, kEvents>> base(sim.opt.num_slices);
  for (int s = 0; s < sim.opt.num_slices; s++) {
    for (int e = 0; e < kEvents; e++) base[s][e] = read_event(sim, s, e);
  }
  // a few sets of a few slices; per fellow group at most 16 lines so the reserve row never overflows
  std::vector<uint64_t> pool;
  const int groups = sim.opt.sets / kGroupSets;
  for (int k = 0; k < 4; k++) {
    const int slice = (k * 5) % sim.opt.num_slices;
    const int set = (k * 7) % groups;
    for (int i = 0; i < 14; i++) pool.push_back(line_in(sim, slice, set, i));
    pool.push_back(line_in(sim, slice, set + groups, 0));
    pool.push_back(line_in(sim, slice, set + 2 * groups, 0));
  }
  const uint16_t masks[4][4] = {
      {0xfff, 0x00f, 0x3c0, 0x000},
      {0xfff, 0x0f0, 0x801, 0x000},
      {0x003, 0xfff, 0x000, 0x400},
      {0xfff, 0xfff, 0xfff, 0xfff},
  };
  int phase = -1;
  std::vector<uint32_t> last_class(sim.opt.num_slices * 3);
  for (int s = 0; s < sim.opt.num_slices; s++) {
    for (int c = 0; c < 3; c++) last_class[s * 3 + c] = base[s][kEvDirectHit + c];
  }
  const int accesses = 320;
  for (int i = 0; i < accesses; i++) {
    if (i % (accesses / 4) == 0) {
      // masks changed in operation, one of them empty
      phase++;
      for (int p = 0; p < 4; p++) {
        sim.apb_write(reg_part_mask(p), masks[phase][p]);
        tags.set_mask(p, masks[phase][p]);
      }
    }
    uint64_t line = pool[r.range(0, static_cast<int>(pool.size()) - 1)];
    while (avoid_reserve && tags.in_reserve(line)) line = pool[r.range(0, static_cast<int>(pool.size()) - 1)];
    const int part = r.range(0, 3);
    const bool write = r.percent(40);
    TxnP x;
    if (write) {
      x = r.percent(50) ? sim.write(0, 1, line * kLineBytes, 1, 5, kIncr, part, r, 100)
                        : sim.write(0, 1, line * kLineBytes + 16, 0, 3, kIncr, part, r, 100);
    } else {
      x = sim.read(0, 2, line * kLineBytes + (r.percent(50) ? 0 : 32), 0, 5, kIncr, part);
    }
    run_one(sim, x);
    // let any fill, install or write-through finish before the next access
    sim.wait_until([&] { for (auto& m : sim.mems) if (!m.idle()) return false; return true; }, 5000, "memory idle");
    sim.run(60);
    const HitClass want = tags.access(line, write, part);
    const int slice = tags.slice_of(line);
    int got = -1;
    for (int c = 0; c < 3; c++) {
      const uint32_t v = read_event(sim, slice, kEvDirectHit + c);
      if (v != last_class[slice * 3 + c]) {
        if (got >= 0 || v != last_class[slice * 3 + c] + 1) fail("access %d: several class counters moved", i);
        got = c;
      }
      last_class[slice * 3 + c] = v;
    }
    static const char* names[] = {"direct hit", "indirect hit", "miss"};
    if (got != static_cast<int>(want)) {
      fail("access %d (%s line %#llx slice %d set %d part %d mask %#x): expected %s, counters show %s", i,
           write ? "write" : "read", (unsigned long long)line, slice, static_cast<int>(line % sim.opt.sets), part,
           tags.mask(part), names[want], got < 0 ? "no class" : names[got]);
    }
  }
  static const char* event_names[] = {"ACCESS", "DIRECT_HIT", "INDIRECT_HIT", "MISS", "EVICT", "WRITEBACK"};
  for (int s = 0; s < sim.opt.num_slices; s++) {
    for (int e = 0; e <= kEvWriteback; e++) {
      if (avoid_reserve && e == kEvWriteback) continue;
      const uint32_t got = read_event(sim, s, e) - base[s][e];
      if (got != tags.count(s, e)) {
        fail("slice %d %s counted %u, model %u", s, event_names[e], got, tags.count(s, e));
      }
    }
  }
  if (tags.reserve_lru_used()) fail("harness: the access pattern overflowed a reserve row");
  for (int p = 0; p < 4; p++) sim.apb_write(reg_part_mask(p), 0xfff);
  sim.check_image_by_readback(0);
}

}  // namespace

// every hit class, reserve storage included, with partition masks changed in operation and an empty mask
IDL_TEST(hitclass, 101, any) { hitclass_run(sim, false); }

// normal-storage replacement and masks only: never touches a line that sits in reserve storage
IDL_TEST(hitclass_normal, 102, any) { hitclass_run(sim, true); }

// DR-1: MSHRs full, same-ID writes and read-write-read sequences to one line
IDL_TEST(dr1, 111, any) {
  start(sim);
  Rng r(sim.opt.seed);
  const int slice = scaled_slice(sim, 3);
  // background misses into one slice from the other ports
  std::vector<uint64_t> flood;
  for (int i = 0; i < 2000; i++) flood.push_back(line_in(sim, slice, i % sim.opt.sets, i / sim.opt.sets, kBase / kLineBytes + 0x100000));
  size_t next = 0;
  for (auto& m : sim.mems) m.min_latency = 250;
  for (int round = 0; round < 24; round++) {
    for (int p = 1; p < kPorts; p++) {
      for (int k = 0; k < 12 && next < flood.size(); k++) sim.submit(sim.read(p, k % 4, flood[next++] * kLineBytes, 0, 5));
    }
    sim.run(40);
    const uint64_t x = line_in(sim, slice, round % sim.opt.sets, 100 + round);
    // same-ID writes overlapping
    sim.submit(sim.write(0, 5, x * kLineBytes + 4, 0, 4, kIncr, 0, r, 100));
    sim.submit(sim.write(0, 5, x * kLineBytes, 0, 5, kIncr, 0, r, 100));
    sim.submit(sim.read(0, 6, x * kLineBytes, 1, 5));
    TxnP w = sim.write(0, 5, x * kLineBytes + 8, 0, 3, kIncr, 0, r, 100);
    sim.submit(w);
    sim.wait_until([&] { return w->done; }, 40000, "same-ID write");
    sim.submit(sim.read(0, 6, x * kLineBytes, 1, 5));
    TxnP w2 = sim.write(1, 7, x * kLineBytes + 12, 0, 2, kIncr, 0, r, 100);
    sim.submit(w2);
    sim.wait_until([&] { return w2->done; }, 40000, "write");
    sim.submit(sim.read(2, 7, x * kLineBytes, 1, 5));
  }
  sim.drain();
  sim.check_image_by_readback(0);
}

// DR-2: dirty X evicted into a stalled memory write channel, then a partial write to X
IDL_TEST(dr2, 121, any) {
  start(sim);
  Rng r(sim.opt.seed);
  const int slice = scaled_slice(sim, 6), set = 9;
  const uint64_t x = line_in(sim, slice, set, 0);
  run_one(sim, full_line_write(sim, 0, 1, x));
  sim.bound_check = false;
  for (auto& m : sim.mems) m.stall_writes = true;
  // enough other lines of X's set to push X out of normal and reserve storage; the reads may wait behind the
  // stalled write channel, so their completion is not required before the partial write
  std::vector<TxnP> pushers;
  for (int i = 1; i <= 60; i++) {
    pushers.push_back(sim.read(1 + i % 7, i % 8, line_in(sim, slice, set, i) * kLineBytes, 0, 5));
    sim.submit(pushers.back());
  }
  const uint64_t give_up = sim.now + 20000;
  while (sim.now < give_up) {
    bool all = true;
    for (const TxnP& t : pushers) all &= t->done;
    if (all) break;
    sim.step();
  }
  TxnP partial = sim.write(0, 2, x * kLineBytes + 20, 0, 2, kIncr, 0, r, 100);
  sim.submit(partial);
  sim.run(3000);
  for (auto& m : sim.mems) m.stall_writes = false;
  sim.drain();
  sim.bound_check = !sim.opt.no_bound;
  bool x_written = false;
  // The partial write was answered before its fetch, which waits for the held write-back. A read of X
  // completes only after that fetch has filled X, so the pushers below find X in its set.
  run_one(sim, sim.read(0, 3, x * kLineBytes, 0, 5));
  // push X out again and check memory's copy
  for (int i = 61; i <= 120; i++) sim.submit(sim.read(1 + i % 7, i % 8, line_in(sim, slice, set, i) * kLineBytes, 0, 5));
  sim.drain();
  sim.run(1000);
  sim.wait_until([&] { for (auto& m : sim.mems) if (!m.idle()) return false; return true; }, 10000, "memory idle");
  for (uint64_t l : sim.mems[mem_port_of(x)].write_log) x_written |= l == x;
  if (!x_written) fail("line %#llx was never written back", (unsigned long long)x);
  for (int b = 0; b < kLineBytes; b++) {
    const uint64_t addr = x * kLineBytes + b;
    uint8_t want;
    sim.model.settled_value(addr, &want);
    if (sim.mem_byte(addr) != want) {
      fail("memory image of line %#llx byte %d is %02x, expected %02x", (unsigned long long)x, b,
           sim.mem_byte(addr), want);
    }
  }
  sim.check_image_by_readback(0);
}

// DR-3: a partition mask emptied while its miss is in flight
IDL_TEST(dr3, 131, any) {
  start(sim);
  Rng r(sim.opt.seed);
  const int slice = scaled_slice(sim, 2);
  const int part = 6;
  for (int round = 0; round < 4; round++) {
    const bool write = round & 1;
    const uint64_t y = line_in(sim, slice, 11 + round, 0);
    sim.apb_write(reg_part_mask(part), 0xfff);
    const uint32_t miss0 = read_event(sim, slice, kEvMiss);
    for (auto& m : sim.mems) m.min_latency = 280;
    TxnP x = write ? sim.write(0, 1, y * kLineBytes + 4, 0, 2, kIncr, part, r, 100)
                   : sim.read(0, 1, y * kLineBytes, 1, 5, kIncr, part);
    sim.submit(x);
    sim.wait_until([&] { return x->accepted; }, 2000, "address");
    sim.run(40);
    sim.apb_write(reg_part_mask(part), 0);
    sim.wait_until([&] { return x->done; }, 20000, "miss");
    // the fill's write-through is sent some cycles after the fetch returns, and memory applies it when it
    // answers it
    settle_memory(sim, 5000);
    sim.run(100);
    for (auto& m : sim.mems) m.min_latency = 150;
    if (write) {
      // written through from the fill
      for (int b = 4; b < 8; b++) {
        const uint64_t addr = y * kLineBytes + b;
        uint8_t want;
        sim.model.settled_value(addr, &want);
        if (sim.mem_byte(addr) != want) fail("write whose mask emptied in flight: memory byte %d is %02x, expected %02x", b, sim.mem_byte(addr), want);
      }
    }
    // not installed: the next access by an allocating partition misses
    sim.apb_write(reg_part_mask(part), 0xfff);
    run_one(sim, sim.read(1, 1, y * kLineBytes, 1, 5, kIncr, part));
    sim.wait_until([&] { for (auto& m : sim.mems) if (!m.idle()) return false; return true; }, 5000, "memory idle");
    const uint32_t misses = read_event(sim, slice, kEvMiss) - miss0;
    if (misses != 2) fail("line of a fill whose mask emptied: %u misses counted for two accesses, expected 2", misses);
  }
  sim.check_image_by_readback(0);
}

namespace {

std::vector<uint64_t> spread_lines(int count, uint64_t from) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < count; i++) lines.push_back(from + static_cast<uint64_t>(i) * 17);
  return lines;
}

}  // namespace

// DR-9 throughput target: eight ports, all-hit uniform 64-byte reads
IDL_TEST(throughput, 141, true) {
  start(sim);
  Rng r(sim.opt.seed);
  const std::vector<uint64_t> lines = spread_lines(2048, kBase / kLineBytes + 0x200000);
  for (size_t i = 0; i < lines.size(); i++) {
    sim.submit(sim.read(i % kPorts, static_cast<int>(i % 16), lines[i] * kLineBytes, 1, 5));
    if (i % 256 == 255) sim.drain();
  }
  sim.drain();
  for (auto& m : sim.masters) m.rready_percent = m.valid_percent = 100;
  sim.per_cycle = [&] {
    for (int p = 0; p < kPorts; p++) {
      while (sim.masters[p].outstanding() < 72) {
        const uint64_t line = lines[r.range(0, static_cast<int>(lines.size()) - 1)];
        sim.submit(sim.read(p, r.range(0, 15), line * kLineBytes, 1, 5));
      }
    }
  };
  sim.run(5000);
  uint64_t beats0 = 0;
  for (auto& m : sim.masters) beats0 += m.r_beats;
  const uint64_t window = 100000;
  sim.run(window);
  uint64_t beats = 0;
  for (auto& m : sim.masters) beats += m.r_beats;
  sim.per_cycle = nullptr;
  const double pct = 100.0 * static_cast<double>(beats - beats0) / (kPorts * static_cast<double>(window));
  printf("throughput: %.1f%% (target >= 85%%)\n", pct);
  sim.drain();
  sim.figure("throughput", pct >= 85.0, "%.1f%% of the read-data peak, target 85%%", pct);
}

// unloaded read-hit latency target
IDL_TEST(hit_latency, 151, true) {
  start(sim);
  const std::vector<uint64_t> lines = spread_lines(32, kBase / kLineBytes + 0x300000);
  std::vector<TxnP> warm;
  for (uint64_t line : lines) {
    warm.push_back(sim.read(0, 0, line * kLineBytes, 1, 5));
    sim.submit(warm.back());
  }
  auto all_done = [](const std::vector<TxnP>& txns) {
    return std::all_of(txns.begin(), txns.end(), [](const TxnP& x) { return x->done; });
  };
  sim.wait_until([&] { return all_done(warm); }, 200000, "the fills of the hit lines");
  sim.run(200);
  uint64_t worst = 0;
  for (size_t i = 0; i < lines.size(); i++) {
    TxnP x = run_one(sim, sim.read(static_cast<int>(i % kPorts), 1, lines[i] * kLineBytes, 1, 5));
    worst = std::max(worst, x->t_done - x->t_accept);
    sim.run(50);
  }
  printf("hit latency: %llu cycles (target <= 20)\n", (unsigned long long)worst);
  sim.figure("hit_latency", worst <= 20, "read hit latency %llu cycles, target 20", (unsigned long long)worst);

  // indirect hits: thirteen lines through a set push the first into its group's reserve row. The eight sets
  // lie in eight slices, so their fills run side by side, each set's in its own order.
  TagModel tags(sim.opt.num_slices, sim.opt.sets, true);
  uint64_t worst_indirect = 0;
  const uint64_t from = kBase / kLineBytes + 0x380000;
  auto set_line = [&](int k, int i) { return line_in(sim, (3 * k + 1) % sim.opt.num_slices, 40 + 5 * k, i, from); };
  for (int i = 0; i <= kWays; i++) {
    std::vector<TxnP> fills;
    for (int k = 0; k < 8; k++) {
      fills.push_back(sim.read(0, 0, set_line(k, i) * kLineBytes, 1, 5));
      sim.submit(fills.back());
    }
    sim.wait_until([&] { return all_done(fills); }, 200000, "the fills of the reserve rows");
    sim.wait_until([&] { for (auto& m : sim.mems) if (!m.idle()) return false; return true; }, 5000, "memory idle");
    sim.run(60);
    for (int k = 0; k < 8; k++) tags.access(set_line(k, i), false, 0);
  }
  for (int k = 0; k < 8; k++) {
    const uint64_t first = set_line(k, 0);
    if (!tags.in_reserve(first)) fail("harness: line %#llx not pushed into reserve storage", (unsigned long long)first);
    TxnP x = run_one(sim, sim.read(k % kPorts, 1, first * kLineBytes, 1, 5));
    if (tags.access(first, false, 0) != kIndirectHit) fail("harness: model does not predict an indirect hit");
    worst_indirect = std::max(worst_indirect, x->t_done - x->t_accept);
    sim.run(60);
  }
  printf("indirect hit latency: %llu cycles (target <= 24)\n", (unsigned long long)worst_indirect);
  sim.figure("indirect_hit_latency", worst_indirect <= 24, "indirect hit latency %llu cycles, target 24",
             (unsigned long long)worst_indirect);
}

// DR-11: miss-heavy run of reads and partial writes to fresh lines, downstream outstanding count
IDL_TEST(dr11, 161, false) {
  start(sim);
  Rng r(sim.opt.seed);
  for (auto& m : sim.masters) m.rready_percent = m.bready_percent = 100;
  for (auto& m : sim.mems) m.ready_percent = 100;
  uint64_t next_line = kBase / kLineBytes + 0x400000;
  size_t peak_total = 0;
  uint64_t total_sum = 0;
  bool measuring = false;
  sim.per_cycle = [&] {
    for (int p = 0; p < kPorts; p++) {
      while (sim.masters[p].outstanding() < 64) {
        if (r.percent(50)) {
          sim.submit(sim.read(p, r.range(0, 15), next_line * kLineBytes, 7, 5));
          next_line += 4;
        } else {
          sim.submit(sim.write(p, r.range(0, 15), next_line * kLineBytes + 8, 0, 3, kIncr, 0, r, 100));
          next_line += 1;
        }
      }
    }
    size_t total = 0;
    for (auto& m : sim.mems) total += m.outstanding();
    if (measuring) {
      peak_total = std::max(peak_total, total);
      total_sum += total;
    }
  };
  const uint64_t window = 10000;
  sim.run(3000);
  uint64_t sum0[kMemPorts], reads0[kMemPorts];
  for (int m = 0; m < kMemPorts; m++) {
    sum0[m] = sim.mems[m].outstanding_sum;
    reads0[m] = sim.mems[m].reads_done;
    sim.mems[m].max_outstanding = 0;
  }
  measuring = true;
  sim.run(window);
  sim.per_cycle = nullptr;
  double lines_per_cycle = 0;
  for (int m = 0; m < kMemPorts; m++) {
    const double avg = static_cast<double>(sim.mems[m].outstanding_sum - sum0[m]) / window;
    const double rate = static_cast<double>(sim.mems[m].reads_done - reads0[m]) / window;
    lines_per_cycle += rate;
    printf("memory port %d: downstream outstanding average %.1f, peak %zu, %.3f fetches per cycle\n", m, avg,
           sim.mems[m].max_outstanding, rate);
  }
  printf("downstream outstanding in all: average %.1f, peak %zu; %.2f fetches per cycle; MSHR occupancy is not "
         "visible at the ports\n",
         static_cast<double>(total_sum) / window, peak_total, lines_per_cycle);
  sim.drain();
  // 4 x 128 trackers was the limit that the review found too small
  if (peak_total <= 512) fail("downstream outstanding never exceeded 512 (peak %zu)", peak_total);
}

// DR-12: heavy random traffic on few buckets, every request within its completion bound, nothing hangs
IDL_TEST(dr12, 171, any) {
  start(sim);
  Rng r(sim.opt.seed);
  set_random_backpressure(sim, r);
  std::vector<uint64_t> shared;
  for (int i = 0; i < 64; i++) shared.push_back(line_in(sim, i % 2, i % sim.opt.sets, i / sim.opt.sets));
  random_traffic(sim, r, shared, 400, 16, 16, 40);
  for (auto& m : sim.masters) m.rready_percent = m.bready_percent = 100;
  sim.check_image_by_readback(0);
}

}  // namespace idl
