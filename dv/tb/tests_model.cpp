#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>
#include <map>
#include <vector>

#include "tests.h"

namespace idl {

namespace {

constexpr uint64_t kSelfLines = 0x7c0000000ull / kLineBytes;

// a request as a memory port of the block would send it
struct MemRequest {
  bool write = false;
  int id = 0;
  uint64_t line = 0;
  uint8_t fill = 0;
  bool w_first = false;  // the W beat goes out ahead of its address
};

// Drives one memory model on its own, without the design: requests are offered in order, each write's W
// beat after its address, and every response is taken at once.
class MemDriver {
 public:
  explicit MemDriver(Sim& sim, bool rules = false) : sim_(sim) {
    memory_.init(&sim, 0, sim.opt.seed);
    memory_.distinct_arids = rules;
    memory_.line_order = rules;
    memory_.check_awid = rules;
    memory_.check_wdata = rules;
    memory_.check_strobes = false;
    memory_.ready_percent = 60;
    memory_.min_latency = 1;
    memory_.max_latency = 300;
  }

  void push(const MemRequest& request) { queue_.push_back(request); }

  void step() {
    memory_.drive_pins(pins_);
    pins_.rready = true;
    pins_.bready = take_b;
    pins_.arvalid = pins_.awvalid = pins_.wvalid = false;
    if (!queue_.empty() && !queue_.front().write) {
      const MemRequest& r = queue_.front();
      pins_.arvalid = true;
      pins_.arid = r.id;
      pins_.araddr = r.line * kLineBytes;
      set_shape(&pins_.arlen, &pins_.arsize, &pins_.arburst, &pins_.arcache, &pins_.arprot);
    } else if (!queue_.empty()) {
      const MemRequest& w = queue_.front();
      pins_.awvalid = w.w_first ? w_done_ : !aw_done_;
      pins_.awid = w.id;
      pins_.awaddr = w.line * kLineBytes;
      set_shape(&pins_.awlen, &pins_.awsize, &pins_.awburst, &pins_.awcache, &pins_.awprot);
      pins_.awuser = false;
      pins_.wvalid = w.w_first ? !w_done_ : aw_done_;
      pins_.wlast = true;
      for (int b = 0; b < kLineBytes; b++) {
        pins_.wdata[b] = static_cast<uint8_t>(w.fill + b);
        pins_.wstrb[b] = true;
      }
    }
    const MemPins seen = pins_;
    memory_.sample_pins(seen);

    if (seen.rvalid) reads.push_back({seen.rid, seen.rdata[0]});
    if (seen.bvalid) writes.push_back(seen.bid);
    if (seen.arvalid && seen.arready) queue_.pop_front();
    const bool first = !queue_.empty() && queue_.front().w_first;
    if (seen.awvalid && seen.awready) {
      aw_done_ = true;
      if (first) {
        queue_.pop_front();
        aw_done_ = w_done_ = false;
      }
    }
    if (seen.wvalid && seen.wready) {
      w_done_ = true;
      if (!first) {
        queue_.pop_front();
        aw_done_ = w_done_ = false;
      }
    }
    sim_.now++;
  }

  bool idle() const { return queue_.empty() && memory_.idle(); }
  bool sent() const { return queue_.empty(); }
  const MemModel& memory() const { return memory_; }
  MemModel& memory() { return memory_; }
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }
  void run_until_idle(const char* what) {
    for (uint64_t limit = 400000; !idle(); limit--) {
      if (limit == 0) fail("memory model self-test: %s not answered", what);
      step();
    }
  }

  bool take_b = true;

  std::vector<std::pair<int, uint8_t>> reads;  // (ID, first data byte) of every R beat
  std::vector<int> writes;                     // ID of every B

 private:
  static void set_shape(uint64_t* len, uint64_t* size, uint64_t* burst, uint64_t* cache, uint64_t* prot) {
    *len = 0;
    *size = 6;
    *burst = kIncr;
    *cache = 0x3;
    *prot = 0;
  }

  Sim& sim_;
  MemModel memory_;
  MemPins pins_;
  std::deque<MemRequest> queue_;
  bool aw_done_ = false;
  bool w_done_ = false;
};

// lines of memory port 0
std::vector<uint64_t> port0_lines(int count) {
  std::vector<uint64_t> lines;
  for (uint64_t line = kSelfLines; static_cast<int>(lines.size()) < count; line++) {
    if (mem_port_of(line) == 0) lines.push_back(line);
  }
  return lines;
}

}  // namespace

// The downstream memory model keeps AXI's order of one ID: writes of one AWID, issued back to back with
// random latencies, take effect and get B in issue order, and so do reads of one ARID. Requests of different
// IDs are seen to overtake each other, so the same latencies would break the order without the rule.
IDL_TEST(mem_model_same_id_order, 901, any) {
  MemDriver driver(sim);
  constexpr int kPairs = 60;  // first data bytes 4k to 4k + 3 stay distinct
  const std::vector<uint64_t> lines = port0_lines(2 * kPairs);
  // group k: lines 2k, 2k + 1 and 2k again on one ID, then line 2k + 1 on another ID
  std::map<int, std::vector<uint64_t>> issue_order;
  for (int k = 0; k < kPairs; k++) {
    const int same = 2 * (k % 32);
    const MemRequest requests[] = {{true, same, lines[2 * k], static_cast<uint8_t>(4 * k)},
                                   {true, same, lines[2 * k + 1], static_cast<uint8_t>(4 * k + 1)},
                                   {true, same, lines[2 * k], static_cast<uint8_t>(4 * k + 2)},
                                   {true, same + 65, lines[2 * k + 1], static_cast<uint8_t>(4 * k + 3)}};
    for (const MemRequest& request : requests) {
      driver.push(request);
      issue_order[request.id].push_back(request.line);
    }
  }
  uint64_t limit = 400000;
  while (!driver.idle()) {
    driver.step();
    if (--limit == 0) fail("memory model self-test: writes not answered");
  }

  // the later of two same-ID writes of a line is the one that stays
  for (int k = 0; k < kPairs; k++) {
    const uint8_t got = driver.memory().byte_at(lines[2 * k] * kLineBytes);
    if (got != static_cast<uint8_t>(4 * k + 2)) {
      fail("memory model self-test: line %#llx holds the older of two same-ID writes (%02x, expected %02x)",
           (unsigned long long)lines[2 * k], got, static_cast<uint8_t>(4 * k + 2));
    }
  }

  // B of one ID in issue order
  const auto& log = driver.memory().b_log;
  std::map<int, std::vector<uint64_t>> answer_order;
  for (const auto& [id, line] : log) answer_order[id].push_back(line);
  for (const auto& [id, order] : issue_order) {
    if (answer_order[id] != order) fail("memory model self-test: B of ID %d not in issue order", id);
  }

  // B of different IDs overtook: the later write of line 2k + 1 (ID same + 65) answered first
  std::map<uint64_t, int> first_answer;
  int overtaken = 0;
  for (int k = 0; k < kPairs; k++) first_answer[lines[2 * k + 1]] = -1;
  for (const auto& [id, line] : log) {
    auto it = first_answer.find(line);
    if (it == first_answer.end() || it->second >= 0) continue;
    it->second = id;
    overtaken += id >= 65;
  }

  // reads: line 2k on ID 7 and line 2k + 1 on IDs 8 to 11; the first data byte names the line
  std::map<uint8_t, int> issue_index;
  for (int k = 0; k < kPairs; k++) {
    driver.push({false, 7, lines[2 * k], 0});
    driver.push({false, 8 + (k % 4), lines[2 * k + 1], 0});
    issue_index[static_cast<uint8_t>(4 * k + 2)] = 2 * k;
    // the two writes of line 2k + 1 have different IDs, so memory may apply them in either order
    issue_index[static_cast<uint8_t>(4 * k + 1)] = 2 * k + 1;
    issue_index[static_cast<uint8_t>(4 * k + 3)] = 2 * k + 1;
  }
  limit = 400000;
  while (!driver.idle()) {
    driver.step();
    if (--limit == 0) fail("memory model self-test: reads not answered");
  }
  if (static_cast<int>(driver.reads.size()) != 2 * kPairs) fail("memory model self-test: %zu R beats for %d reads", driver.reads.size(), 2 * kPairs);
  std::map<int, int> last_index;
  int read_overtaken = 0, latest = -1;
  for (const auto& [id, first] : driver.reads) {
    if (!issue_index.count(first)) fail("memory model self-test: R beat of ID %d with unknown data %02x", id, first);
    const int index = issue_index[first];
    if (last_index.count(id) && index < last_index[id]) fail("memory model self-test: R beat of ID %d out of issue order", id);
    last_index[id] = index;
    if (index < latest) read_overtaken++;
    latest = std::max(latest, index);
  }
  printf("mem_model_same_id_order: %zu B and %zu R beats in issue order per ID; %d B and %d R beats of another "
         "ID answered ahead of an older request\n",
         log.size(), driver.reads.size(), overtaken, read_overtaken);
  if (overtaken == 0 || read_overtaken == 0) fail("memory model self-test: no response of another ID overtook, so the order check shows nothing");
}

namespace {

// runs a check that must reject its input
void expect_reject(const char* what, const std::function<void()>& check) {
  try {
    check();
  } catch (const TestFailure& e) {
    printf("%s: rejected (%s)\n", what, e.what());
    return;
  }
  fail("harness self-check: %s was accepted", what);
}

}  // namespace

// The harness's stricter checks on faulty inputs, without the design: each must reject its fault and accept
// the legal case next to it.
IDL_TEST(harness_checks_reject, 902, any) {
  // a read ordered after an earlier read of the line returns data older than that read did
  {
    RefMemory model(sim.opt.seed);
    const uint64_t line = kSelfLines + 5;
    const uint64_t addr = line * kLineBytes + 3;
    const uint8_t old_value = model.base_value(addr);
    const uint8_t new_value = static_cast<uint8_t>(old_value + 1);
    const uint64_t write = model.write_accepted(0, 0, 100, {{addr, new_value}});
    std::string why;
    if (!model.line_consistent({{addr, new_value}}, 105, 110, &why)) fail("harness self-check: first read rejected: %s", why.c_str());
    model.read_completed(line, model.visible_writes({{addr, new_value}}, 105, 110), 110);
    if (!model.byte_allowed(addr, old_value, 111, 115)) fail("harness self-check: the byte rule alone rejects the stale value");
    if (!model.line_consistent({{addr, old_value}}, 108, 115, &why)) {
      fail("harness self-check: a read overlapping the first one was held to its order: %s", why.c_str());
    }
    expect_reject("read after an earlier read's last beat returning older data", [&] {
      if (!model.line_consistent({{addr, old_value}}, 111, 115, &why)) fail("%s", why.c_str());
    });
    // reads of one port and ID are ordered by their address handshakes, whenever the earlier one ends
    const uint64_t other_line = line + 1;
    const uint64_t other = other_line * kLineBytes;
    const uint8_t other_old = model.base_value(other);
    model.write_accepted(1, 1, 100, {{other, static_cast<uint8_t>(other_old ^ 0x5a)}});
    model.read_completed(other_line, model.visible_writes({{other, static_cast<uint8_t>(other_old ^ 0x5a)}}, 105, 110), 110, 2, 3, 105);
    if (!model.line_consistent({{other, other_old}}, 107, 112, &why, 2, 4)) {
      fail("harness self-check: a read of another ID was held to an unordered read: %s", why.c_str());
    }
    expect_reject("read of the same port and ID returning older data than the read before it", [&] {
      if (!model.line_consistent({{other, other_old}}, 107, 112, &why, 2, 3)) fail("%s", why.c_str());
    });
    model.write_completed(write, 130);
    if (!model.line_consistent({{addr, new_value}}, 140, 145, &why)) fail("harness self-check: read after the B rejected: %s", why.c_str());
  }

  // a read that completes one cycle past the completion bound, between two periodic checks, with three lines
  // open and two other accesses to its line
  {
    Txn read;
    read.accepted = true;
    read.t_accept = 1000;
    read.bound_lines = 3;
    read.bound_accesses = 2;
    const AxiMaster& master = sim.masters[0];
    read.stall_at_accept = master.stalls;
    const uint64_t bound = 2000 + 8 * 3 + 400 * 2;
    auto expect_excess = [](const char* what, uint64_t got, uint64_t want) {
      if (got != want) fail("harness self-check: %s is %llu cycles past the bound, expected %llu", what, (unsigned long long)got, (unsigned long long)want);
    };
    expect_excess("read completed at the bound", master.bound_excess(read, read.t_accept + bound, 0), 0);
    expect_excess("read completed one cycle later", master.bound_excess(read, read.t_accept + bound + 1, 0), 1);
    Txn write = read;
    write.write = true;
    write.t_wlast = 1100;
    expect_excess("write completed at the bound from its last W beat", master.bound_excess(write, write.t_wlast + bound, 0), 0);
    expect_excess("write completed one cycle later", master.bound_excess(write, write.t_wlast + bound + 1, 0), 1);
  }

  // a write-back without every strobe, and a write-through that strobes a byte never written
  {
    const uint64_t line = kSelfLines + 0x40;
    const int port = mem_port_of(line);
    bool strobe[kLineBytes];
    for (bool& b : strobe) b = true;
    sim.check_partial_write(port, line, strobe);
    strobe[17] = false;
    expect_reject("write-back of an undrained line missing one strobe", [&] { sim.check_partial_write(port, line, strobe); });
    std::vector<std::pair<uint64_t, uint8_t>> bytes;
    for (int b = 0; b < 8; b++) bytes.push_back({line * kLineBytes + b, static_cast<uint8_t>(b)});
    sim.model.write_accepted(0, 0, 10, bytes);
    sim.mems[port].read_error_lines.insert(line);
    for (int b = 0; b < kLineBytes; b++) strobe[b] = b < 8;
    sim.check_partial_write(port, line, strobe);
    strobe[9] = true;
    expect_reject("write-through strobing a byte no write wrote", [&] { sim.check_partial_write(port, line, strobe); });
  }
}

// Two writes of one line on the line's AWID, the second sent before memory answers the first, with latencies
// drawn from 1 to 300 cycles. Memory applies and answers them in the order they were sent, so the line keeps
// the second. Pairs in which the second write drew the shorter latency show that a memory without the rule
// would have applied it first. Writes of different IDs and reads are answered in any order.
IDL_TEST(mem_model_line_write_order, 903, any) {
  MemDriver driver(sim, true);
  driver.memory().check_wdata = false;
  constexpr int kPairs = 100;
  const std::vector<uint64_t> lines = port0_lines(kPairs);
  std::map<int, std::vector<uint64_t>> issue_order;
  for (int k = 0; k < kPairs; k++) {
    const int id = MemModel::awid_of(lines[k]);
    driver.push({true, id, lines[k], static_cast<uint8_t>(2 * k)});
    driver.push({true, id, lines[k], static_cast<uint8_t>(2 * k + 1)});
    issue_order[id].push_back(lines[k]);
    issue_order[id].push_back(lines[k]);
  }
  driver.run_until_idle("writes");
  const MemModel& memory = driver.memory();

  std::map<uint64_t, std::vector<MemModel::Applied>> per_line;
  for (const MemModel::Applied& applied : memory.apply_log) per_line[applied.line].push_back(applied);
  int together = 0, reversed_latency = 0;
  for (int k = 0; k < kPairs; k++) {
    const std::vector<MemModel::Applied>& pair = per_line[lines[k]];
    if (pair.size() != 2) fail("memory model self-test: line %#llx applied %zu times for 2 writes", (unsigned long long)lines[k], pair.size());
    if (pair[0].order > pair[1].order) fail("memory model self-test: the writes of line %#llx applied out of order", (unsigned long long)lines[k]);
    const uint8_t got = memory.byte_at(lines[k] * kLineBytes);
    if (got != static_cast<uint8_t>(2 * k + 1)) {
      fail("memory model self-test: line %#llx holds %02x, expected %02x of the second write", (unsigned long long)lines[k], got,
           static_cast<uint8_t>(2 * k + 1));
    }
    if (pair[1].arrival < pair[0].time) {
      together++;
      reversed_latency += pair[1].due < pair[0].due;
    }
  }

  // B of one ID in the order sent; B of different IDs overtaking
  std::map<int, std::vector<uint64_t>> answer_order;
  int overtaken = 0;
  uint64_t latest = 0;
  std::map<uint64_t, int> index_of;
  for (int k = 0; k < kPairs; k++) index_of[lines[k]] = k;
  for (const auto& [id, line] : memory.b_log) {
    answer_order[id].push_back(line);
    const uint64_t index = static_cast<uint64_t>(index_of[line]);
    if (index < latest) overtaken++;
    latest = std::max(latest, index);
  }
  for (const auto& [id, order] : issue_order) {
    if (answer_order[id] != order) fail("memory model self-test: B of AWID %d not in the order sent", id);
  }

  // reads of every line, each on an ARID of its own, after the writes' B
  for (int k = 0; k < kPairs; k++) driver.push({false, k, lines[k], 0});
  driver.run_until_idle("reads");
  int read_overtaken = 0, last = -1;
  for (const auto& [id, first] : driver.reads) {
    if (first != static_cast<uint8_t>(2 * id + 1)) fail("memory model self-test: read of line %d returned %02x", id, first);
    if (id < last) read_overtaken++;
    last = std::max(last, id);
  }
  printf("mem_model_line_write_order: %d line pairs, %d of them outstanding together, %d of those with the second "
         "write due first, all applied in order; %d B of other IDs and %d R beats answered ahead of older requests\n",
         kPairs, together, reversed_latency, overtaken, read_overtaken);
  if (reversed_latency == 0) fail("memory model self-test: no second write was due first, so the order shows nothing");
  if (overtaken == 0 || read_overtaken == 0) fail("memory model self-test: no response overtook an older one of another ID");
}

// Each rule that the memory model holds the block to, on a trace that breaks it and on the legal trace next to it.
IDL_TEST(mem_model_checks_reject, 904, any) {
  const std::vector<uint64_t> lines = port0_lines(300);
  const uint64_t x = lines[0], y = lines[1];
  const int x_id = MemModel::awid_of(x), y_id = MemModel::awid_of(y);
  // the data that upstream wrote to X and Y, as the model knows it
  constexpr uint8_t kX = 0x10, kY = 0x90;
  std::vector<std::pair<uint64_t, uint8_t>> x_bytes, y_bytes;
  for (int b = 0; b < kLineBytes; b++) {
    x_bytes.push_back({x * kLineBytes + b, static_cast<uint8_t>(kX + b)});
    y_bytes.push_back({y * kLineBytes + b, static_cast<uint8_t>(kY + b)});
  }
  sim.model.write_accepted(0, 0, sim.now, x_bytes);
  sim.model.write_accepted(0, 1, sim.now, y_bytes);
  auto legal = [&](const char* what, const std::vector<MemRequest>& requests, bool settle_between) {
    MemDriver driver(sim, true);
    driver.memory().min_latency = 100;
    for (const MemRequest& request : requests) {
      driver.push(request);
      if (settle_between) driver.run_until_idle(what);
    }
    driver.run_until_idle(what);
  };
  auto broken = [&](const char* what, const std::vector<MemRequest>& requests) {
    expect_reject(what, [&] {
      MemDriver driver(sim, true);
      driver.memory().min_latency = 100;
      for (const MemRequest& request : requests) driver.push(request);
      driver.run_until_idle(what);
    });
  };

  legal("reads on two ARIDs", {{false, 5, x, 0}, {false, 6, y, 0}}, false);
  broken("two outstanding reads on one ARID", {{false, 5, x, 0}, {false, 5, y, 0}});

  legal("write on its line's AWID", {{true, x_id, x, kX}}, false);
  broken("write on another AWID than its line's", {{true, x_id ^ 1, x, kX}});

  legal("read of a line after the B of its write", {{true, x_id, x, kX}, {false, 1, x, 0}}, true);
  broken("read of a line while its older write has no B", {{true, x_id, x, kX}, {false, 1, x, 0}});

  legal("write of a line after the data of its read", {{false, 1, x, 0}, {true, x_id, x, kX}}, true);
  broken("write of a line while its older read has not had its data", {{false, 1, x, 0}, {true, x_id, x, kX}});

  legal("two writes of a line on its AWID", {{true, x_id, x, kX}, {true, x_id, x, kX}}, false);
  // with the AWID rule off, as the harness runs by default
  expect_reject("two writes of a line on different AWIDs, the first without B", [&] {
    MemDriver driver(sim, true);
    driver.memory().check_awid = false;
    driver.memory().min_latency = 100;
    driver.push({true, x_id, x, kX});
    driver.push({true, x_id ^ 1, x, kX});
    driver.run_until_idle("two writes");
  });

  MemRequest early{true, x_id, x, kX};
  early.w_first = true;
  broken("W beat ahead of its write address", {early});

  // the second trace puts Y's data under X's address
  legal("W beats in the order of their addresses", {{true, x_id, x, kX}, {true, y_id, y, kY}}, false);
  broken("W beat of Y's write under X's address", {{true, x_id, x, kY}, {true, y_id, y, kX}});

  // 256 writes held without B are legal, a 257th is not
  for (int count : {256, 257}) {
    auto run = [&] {
      MemDriver driver(sim, true);
      driver.memory().check_wdata = false;
      driver.take_b = false;
      for (int i = 0; i < count; i++) driver.push({true, MemModel::awid_of(lines[i]), lines[i], 0});
      for (uint64_t limit = 20000; !driver.sent(); limit--) {
        if (limit == 0) fail("memory model self-test: %d writes not taken", count);
        driver.step();
      }
      driver.take_b = true;
      driver.run_until_idle("held writes");
    };
    if (count == 256) {
      run();
    } else {
      expect_reject("257 writes outstanding", run);
    }
  }
}

}  // namespace idl
