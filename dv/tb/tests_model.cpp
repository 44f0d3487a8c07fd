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
};

// Drives one memory model on its own, without the design: requests are offered in order, each write's W
// beat after its address, and every response is taken at once.
class MemDriver {
 public:
  explicit MemDriver(Sim& sim) : sim_(sim) {
    memory_.init(&sim, 0, sim.opt.seed);
    memory_.distinct_ids = false;
    memory_.one_per_line = false;
    memory_.check_strobes = false;
    memory_.ready_percent = 60;
    memory_.min_latency = 1;
    memory_.max_latency = 300;
  }

  void push(const MemRequest& request) { queue_.push_back(request); }

  void step() {
    memory_.drive_pins(pins_);
    pins_.rready = pins_.bready = true;
    pins_.arvalid = pins_.awvalid = pins_.wvalid = false;
    if (!queue_.empty() && !queue_.front().write) {
      const MemRequest& r = queue_.front();
      pins_.arvalid = true;
      pins_.arid = r.id;
      pins_.araddr = r.line * kLineBytes;
      set_shape(&pins_.arlen, &pins_.arsize, &pins_.arburst, &pins_.arcache, &pins_.arprot);
    } else if (!queue_.empty()) {
      const MemRequest& w = queue_.front();
      pins_.awvalid = !aw_done_;
      pins_.awid = w.id;
      pins_.awaddr = w.line * kLineBytes;
      set_shape(&pins_.awlen, &pins_.awsize, &pins_.awburst, &pins_.awcache, &pins_.awprot);
      pins_.awuser = false;
      pins_.wvalid = aw_done_;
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
    if (seen.awvalid && seen.awready) aw_done_ = true;
    if (seen.wvalid && seen.wready) {
      queue_.pop_front();
      aw_done_ = false;
    }
    sim_.now++;
  }

  bool idle() const { return queue_.empty() && memory_.idle(); }
  const MemModel& memory() const { return memory_; }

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
IDL_TEST(mem_model_same_id_order, 901, false) {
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
IDL_TEST(harness_checks_reject, 902, false) {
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

  // a read that completes one cycle past the completion bound, between two periodic checks
  {
    Txn read;
    read.accepted = true;
    read.t_accept = 1000;
    read.bound_lines = 1;
    const uint64_t bound = 2000 + 8;
    sim.masters[0].check_done(read, read.t_accept + bound, 0);
    expect_reject("read completed one cycle past the bound", [&] { sim.masters[0].check_done(read, read.t_accept + bound + 1, 0); });
    Txn write = read;
    write.write = true;
    write.t_wlast = 1100;
    sim.masters[0].check_done(write, write.t_wlast + bound, 0);
    expect_reject("write completed one cycle past the bound from its last W beat",
                  [&] { sim.masters[0].check_done(write, write.t_wlast + bound + 1, 0); });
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

}  // namespace idl
