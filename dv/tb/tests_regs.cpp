#include <cstdio>
#include <vector>

#include "ecc_hook.h"
#include "idl_regs.h"
#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kRegLines = 0x500000000ull / kLineBytes;  // lines of these tests

struct RwReg {
  uint32_t addr;
  uint32_t bits;  // writable bits
  uint32_t reset;
};

// every read-write register with its fields, from the register table of the specification
std::vector<RwReg> rw_regs() {
  std::vector<RwReg> regs = {
      {IDL_REG_IRQ_ENABLE, IDL_IRQ_ALL, IDL_IRQ_ENABLE_RESET},
      {IDL_REG_MEMPORT_CTRL, IDL_MEMPORT_CTRL_DRAIN_SHARE_EN | IDL_MEMPORT_CTRL_DRAIN_SHARE_MASK |
           IDL_MEMPORT_CTRL_DRAIN_RESERVE_MASK,
       IDL_MEMPORT_CTRL_RESET},
      {IDL_REG_RSV_ENABLE, IDL_RSV_ENABLE_MASK, IDL_RSV_ENABLE_RESET},
      {IDL_REG_POLICY_CTRL,
       IDL_POLICY_ENABLE | IDL_POLICY_HYSTERESIS_MASK | IDL_POLICY_MIN_LIVE_MASK | IDL_POLICY_LOW_PCT_MASK |
           IDL_POLICY_HIGH_PCT_MASK,
       IDL_POLICY_CTRL_RESET},
      {IDL_REG_REMAP_PERIOD, 0xFFFFFFFFu, IDL_REMAP_PERIOD_RESET},
      {IDL_REG_SEQ_CTRL, IDL_SEQ_CTRL_STEAL_MASK, IDL_SEQ_CTRL_RESET},
      {IDL_REG_WALK_BASE_LO, 0xFFFFFFFFu, 0},
      {IDL_REG_WALK_BASE_HI, 0x0000FFFFu, 0},
      {IDL_REG_WALK_LIMIT_LO, 0xFFFFFFFFu, 0},
      {IDL_REG_WALK_LIMIT_HI, 0x0000FFFFu, 0},
  };
  for (unsigned p = 0; p < IDL_NUM_PARTITIONS; p++) {
    regs.push_back({IDL_REG_PART_MASK(p), IDL_PART_MASK_WAYS_MASK, IDL_PART_MASK_RESET});
  }
  for (unsigned i = 0; i < IDL_NUM_WALK_BUCKET_REGS; i++) regs.push_back({IDL_REG_WALK_BUCKETS(i), 0xFFFFFFFFu, 0});
  return regs;
}

// value of a mapped offset after reset and tag initialization, false for an unmapped one
bool reset_value(const Sim& sim, uint32_t addr, uint32_t* value) {
  const uint32_t slices = (1u << sim.opt.num_slices) - 1;
  *value = 0;
  if (addr % 4 != 0) return false;
  for (const RwReg& reg : rw_regs()) {
    if (reg.addr == addr) {
      *value = reg.reset;
      return true;
    }
  }
  if (addr >= IDL_REG_EVENT(0, 0) && addr < IDL_REG_EVENT(IDL_NUM_SLICES, 0)) {
    const uint32_t stride = IDL_REG_EVENT(1, 0) - IDL_REG_EVENT(0, 0);
    return (addr - IDL_REG_EVENT(0, 0)) % stride < IDL_REG_EVENT(0, IDL_NUM_EVENTS) - IDL_REG_EVENT(0, 0);
  }
  if (addr >= IDL_REG_USAGE_CUR(0) && addr < IDL_REG_USAGE_CUR(IDL_NUM_SLICES)) return true;
  if (addr >= IDL_REG_USAGE_LAST(0) && addr < IDL_REG_USAGE_LAST(IDL_NUM_SLICES)) return true;
  if (addr >= IDL_REG_BUCKET_TABLE(0) && addr < IDL_REG_BUCKET_TABLE(IDL_NUM_BUCKET_TABLE_REGS)) {
    const uint32_t first = (addr - IDL_REG_BUCKET_TABLE(0)) / 4 * 4;
    for (uint32_t k = 0; k < 4; k++) {
      const uint32_t entry = ((first + k) % sim.opt.num_slices) |
                             (IDL_BUCKET_STATE_NORMAL << IDL_BUCKET_TABLE_STATE_SHIFT);
      *value |= entry << (8 * k);
    }
    return true;
  }
  switch (addr) {
    case IDL_REG_ID: *value = IDL_ID_VALUE; return true;
    case IDL_REG_VERSION: *value = IDL_VERSION_VALUE; return true;
    case IDL_REG_SLICE_STATUS:
      *value = (slices << IDL_SLICE_STATUS_TAGS_READY_SHIFT) | (slices << IDL_SLICE_STATUS_POWERED_SHIFT);
      return true;
    case IDL_REG_SLICE_SERVICE: *value = slices; return true;
    case IDL_REG_IRQ_STATUS:
    case IDL_REG_ERR_ADDR_LO:
    case IDL_REG_ERR_ADDR_HI:
    case IDL_REG_ERR_INFO:
    case IDL_REG_SEQ_STATUS:
    case IDL_REG_CMD:
    case IDL_REG_WALK_CTRL:
    case IDL_REG_WALK_STATUS:
    case IDL_REG_USAGE_TOTAL: return true;
    default: return false;
  }
}

void expect_eq(uint64_t got, uint64_t want, const char* what) {
  if (got != want) fail("%s is %#llx, expected %#llx", what, (unsigned long long)got, (unsigned long long)want);
}

void expect_read(Sim& sim, uint32_t addr, uint32_t want, bool error) {
  bool slverr = false;
  const uint32_t got = sim.apb_read(addr, &slverr);
  if (slverr != error) fail("read of %#x answered PSLVERR %d, expected %d", addr, slverr, error);
  if (got != want) fail("read of %#x gave %#x, expected %#x", addr, got, want);
}

void expect_write(Sim& sim, uint32_t addr, uint32_t data, uint8_t strb, bool error) {
  bool slverr = false;
  sim.apb_write(addr, data, strb, &slverr);
  if (slverr != error) fail("write of %#x answered PSLVERR %d, expected %d", addr, slverr, error);
}

// the whole map against its reset values
void check_reset_map(Sim& sim) {
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    uint32_t want;
    const bool mapped = reset_value(sim, addr, &want);
    expect_read(sim, addr, want, !mapped);
  }
}

// the read-write registers against their reset values
void check_reset_rw(Sim& sim) {
  for (const RwReg& reg : rw_regs()) expect_read(sim, reg.addr, reg.reset, false);
}

uint32_t strobe_bits(uint8_t strb) {
  uint32_t bits = 0;
  for (int b = 0; b < 4; b++) {
    if ((strb >> b) & 1) bits |= 0xFFu << (8 * b);
  }
  return bits;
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

// a read miss into an empty set, so that the line sits in way 0
uint64_t install_clean(Sim& sim, int slice, int set) {
  const uint64_t line = line_at(sim, slice, set, 0, kRegLines);
  run_txn(sim, sim.read(0, 0, line * kLineBytes, 1, 5));
  settle(sim);
  return line;
}

// One cause: its status bit is set whatever the enable, irq follows the enable, and W1C clears both.
void check_cause(Sim& sim, uint32_t bit, const char* name, const std::function<void()>& raise,
                 uint64_t limit = 20000) {
  sim.apb_write(IDL_REG_IRQ_ENABLE, IDL_IRQ_ALL & ~bit);
  sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_ALL);
  raise();
  sim.wait_until([&] { return (sim.apb_read(IDL_REG_IRQ_STATUS) & bit) != 0; }, limit, name);
  sim.apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_ALL & ~bit);
  sim.run(2);
  if (sim.top->irq) fail("irq high with %s set but disabled", name);
  sim.apb_write(IDL_REG_IRQ_ENABLE, bit);
  sim.run(2);
  if (!sim.top->irq) fail("irq low with %s set and enabled", name);
  sim.apb_write(IDL_REG_IRQ_STATUS, bit);
  sim.run(2);
  if (sim.top->irq) fail("irq still high after %s was cleared", name);
  if (sim.apb_read(IDL_REG_IRQ_STATUS) & bit) fail("%s still set after writing 1 to it", name);
  sim.apb_write(IDL_REG_IRQ_ENABLE, 0);
}

void check_log(Sim& sim, uint64_t line, uint32_t type, bool overflow, const char* what) {
  const uint32_t info = sim.apb_read(IDL_REG_ERR_INFO);
  const uint32_t want = IDL_ERR_INFO_VALID | (type << IDL_ERR_INFO_TYPE_SHIFT) |
                        (static_cast<uint32_t>(slice_of(sim, line)) << IDL_ERR_INFO_SLICE_SHIFT) |
                        (static_cast<uint32_t>(mem_port_of(line)) << IDL_ERR_INFO_PORT_SHIFT) |
                        (overflow ? IDL_ERR_INFO_OVERFLOW : 0u);
  if (info != want) fail("%s: ERR_INFO %#x, expected %#x", what, info, want);
  expect_eq(sim.apb_read(IDL_REG_ERR_ADDR_LO), (line * kLineBytes) & 0xFFFFFFFFull, "ERR_ADDR_LO");
  expect_eq(sim.apb_read(IDL_REG_ERR_ADDR_HI), (line * kLineBytes) >> 32, "ERR_ADDR_HI");
}

}  // namespace

// reset values, read-write fields, unmapped offsets, and the interrupt causes the slices and memory ports raise
IDL_TEST(registers, 401, false) {
  sim.reset(8);
  sim.wait_tags_ready();
  Rng r(sim.opt.seed);
  check_reset_map(sim);

  // reads and writes of every unmapped word, and of unaligned offsets across the map, answer PSLVERR
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    uint32_t want;
    if (reset_value(sim, addr, &want)) continue;
    expect_read(sim, addr, 0, true);
    expect_write(sim, addr, static_cast<uint32_t>(r.next()), 0xF, true);
  }
  for (uint32_t addr = 1; addr < 0x1000; addr += 0x1D) {
    if (addr % 4 == 0) continue;
    expect_read(sim, addr, 0, true);
    expect_write(sim, addr, static_cast<uint32_t>(r.next()), 0xF, true);
  }
  // writes to read-only registers are ignored without error
  const uint32_t read_only[] = {IDL_REG_ID,           IDL_REG_VERSION,        IDL_REG_ERR_ADDR_LO,
                                IDL_REG_ERR_ADDR_HI,  IDL_REG_SLICE_STATUS,   IDL_REG_SLICE_SERVICE,
                                IDL_REG_SEQ_STATUS,   IDL_REG_EVENT(2, 9),    IDL_REG_USAGE_CUR(3),
                                IDL_REG_USAGE_LAST(4), IDL_REG_USAGE_TOTAL,   IDL_REG_BUCKET_TABLE(5)};
  for (uint32_t addr : read_only) {
    uint32_t want;
    reset_value(sim, addr, &want);
    expect_write(sim, addr, 0xFFFFFFFFu, 0xF, false);
    expect_read(sim, addr, want, false);
  }
  check_reset_rw(sim);

  // every read-write field: all ones, all zeros, random data under random strobes, then the reset value
  for (const RwReg& reg : rw_regs()) {
    expect_write(sim, reg.addr, 0xFFFFFFFFu, 0xF, false);
    expect_read(sim, reg.addr, reg.bits, false);
    expect_write(sim, reg.addr, 0, 0xF, false);
    expect_read(sim, reg.addr, 0, false);
    uint32_t value = 0;
    for (int k = 0; k < 4; k++) {
      const uint32_t data = static_cast<uint32_t>(r.next());
      const uint8_t strb = static_cast<uint8_t>(r.range(0, 15));
      const uint32_t bits = strobe_bits(strb) & reg.bits;
      expect_write(sim, reg.addr, data, strb, false);
      value = (value & ~bits) | (data & bits);
      expect_read(sim, reg.addr, value, false);
    }
    expect_write(sim, reg.addr, reg.reset, 0xF, false);
  }
  check_reset_rw(sim);

  // a CMD write with an OP of 3 is refused by the registers themselves
  check_cause(sim, IDL_IRQ_CMD_REFUSED, "CMD_REFUSED of a CMD with OP 3",
              [&] { sim.apb_write(IDL_REG_CMD, 3u | (2u << IDL_CMD_SLICE_SHIFT)); });
  check_cause(sim, IDL_IRQ_CMD_REFUSED, "CMD_REFUSED of a walk with OP 0", [&] {
    sim.apb_write(IDL_REG_WALK_CTRL, 4u << IDL_WALK_SLICE_SHIFT);
  });
  expect_eq(sim.apb_read(IDL_REG_WALK_STATUS), 1u << (IDL_WALK_STATUS_REFUSED_SHIFT + 4), "WALK_STATUS");
  sim.apb_write(IDL_REG_WALK_STATUS, 0xFFFFFFFFu);
  expect_eq(sim.apb_read(IDL_REG_WALK_STATUS), 0, "WALK_STATUS after its clear");

  // downstream read error
  const uint64_t read_line = kRegLines + 0x1234;
  check_cause(sim, IDL_IRQ_MEM_READ_ERR, "MEM_READ_ERR", [&] {
    sim.mems[mem_port_of(read_line)].read_errors[read_line] = 1;
    TxnP rd = sim.read(1, 1, read_line * kLineBytes, 1, 5);
    rd->error_lines.insert(read_line);
    run_txn(sim, rd);
  });
  check_log(sim, read_line, IDL_ERR_TYPE_MEM_READ, false, "read error");

  // downstream write error, through a partition that does not allocate; the log keeps the read error
  const uint64_t write_line = kRegLines + 0x2345;
  sim.apb_write(IDL_REG_PART_MASK(6), 0);
  check_cause(sim, IDL_IRQ_MEM_WRITE_ERR, "MEM_WRITE_ERR", [&] {
    sim.mems[mem_port_of(write_line)].write_errors[write_line] = 1;
    run_txn(sim, sim.write(2, 2, write_line * kLineBytes, 1, 5, kIncr, 6, r, 100));
  });
  sim.apb_write(IDL_REG_PART_MASK(6), IDL_PART_MASK_RESET);
  check_log(sim, read_line, IDL_ERR_TYPE_MEM_READ, true, "log after a second error");
  sim.apb_write(IDL_REG_ERR_INFO, IDL_ERR_INFO_VALID);
  expect_eq(sim.apb_read(IDL_REG_ERR_INFO) & (IDL_ERR_INFO_VALID | IDL_ERR_INFO_OVERFLOW), 0,
            "ERR_INFO.VALID and OVERFLOW after the clear");

  // uncorrectable data error
  const int slice_u = scaled_slice(sim, 5), set_u = 11;
  const uint64_t uncorr_line = install_clean(sim, slice_u, set_u);
  check_cause(sim, IDL_IRQ_ECC_UNCORR, "ECC_UNCORR", [&] {
    inject_error(slice_u, set_u, 0, 2, 7, 33);
    TxnP rd = sim.read(3, 3, uncorr_line * kLineBytes, 1, 5);
    rd->error_lines.insert(uncorr_line);
    run_txn(sim, rd);
  });
  check_log(sim, uncorr_line, IDL_ERR_TYPE_ECC_UNCORR, false, "uncorrectable read");
  expect_eq(sim.apb_read(IDL_REG_EVENT(slice_u, IDL_EVENT_ECC_UNCORR)), 1, "ECC_UNCORR count");
  sim.apb_write(IDL_REG_ERR_INFO, IDL_ERR_INFO_VALID);

  // corrected data error, not logged
  const int slice_c = scaled_slice(sim, 9), set_c = 13;
  const uint64_t corr_line = install_clean(sim, slice_c, set_c);
  check_cause(sim, IDL_IRQ_ECC_CORR, "ECC_CORR", [&] {
    inject_error(slice_c, set_c, 0, 4, 21);
    run_txn(sim, sim.read(4, 4, corr_line * kLineBytes, 1, 5));
  });
  expect_eq(sim.apb_read(IDL_REG_EVENT(slice_c, IDL_EVENT_ECC_CORR)), 1, "ECC_CORR count");
  expect_eq(sim.apb_read(IDL_REG_ERR_INFO) & IDL_ERR_INFO_VALID, 0, "ERR_INFO.VALID after a corrected error only");
  settle(sim);
  if (sim.top->irq) fail("irq high at the end with IRQ_ENABLE zero");
}

// the interrupt causes that the reconfiguration controller raises
IDL_TEST(registers_reconfig, 402, any) {
  sim.reset(8);
  sim.wait_tags_ready();
  const uint32_t cmd_slice = IDL_CMD_SLICE_SHIFT;
  const uint32_t cmd_bucket = IDL_CMD_BUCKET_SHIFT;

  // a power-up of a powered slice is refused
  check_cause(sim, IDL_IRQ_CMD_REFUSED, "CMD_REFUSED of a power-up of a powered slice",
              [&] { sim.apb_write(IDL_REG_CMD, IDL_CMD_POWER_UP | (2u << cmd_slice)); }, 2000);

  // a move of a bucket to its own slice is rejected
  check_cause(sim, IDL_IRQ_MOVE_REJECTED, "MOVE_REJECTED", [&] {
    sim.apb_write(IDL_REG_CMD, IDL_CMD_MOVE | (1u << cmd_slice) | (1u << cmd_bucket));
  }, 2000);
  expect_eq(sim.apb_read(IDL_REG_BUCKET_TABLE(0)) >> 8 & 0xFF, 1, "BUCKET_TABLE entry of a rejected move");

  // a firmware walk, clean of the whole slice
  check_cause(sim, IDL_IRQ_WALK_DONE, "WALK_DONE", [&] {
    sim.apb_write(IDL_REG_WALK_CTRL, IDL_WALK_OP_CLEAN | (IDL_WALK_FILTER_ALL << IDL_WALK_FILTER_SHIFT) |
                                         (3u << IDL_WALK_SLICE_SHIFT) | (1u << IDL_WALK_STEAL_SHIFT));
  }, 100000);
  expect_eq(sim.apb_read(IDL_REG_WALK_STATUS), 1u << 3, "WALK_STATUS after the walk");

  // an accepted move of bucket 0 to slice 1
  check_cause(sim, IDL_IRQ_RECONFIG_DONE, "RECONFIG_DONE", [&] {
    sim.apb_write(IDL_REG_CMD, IDL_CMD_MOVE | (1u << cmd_slice) | (0u << cmd_bucket));
  }, 100000);
  expect_eq(sim.apb_read(IDL_REG_BUCKET_TABLE(0)) & 0xFF, 1, "BUCKET_TABLE entry of bucket 0 after its move");
  expect_eq(sim.apb_read(IDL_REG_SEQ_STATUS) & IDL_SEQ_STATUS_BUSY, 0, "SEQ_STATUS.BUSY after the move");
}

}  // namespace idl
