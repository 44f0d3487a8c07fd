#include "harness.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <ctime>
#include <set>

#include "idl_regs.h"
#include "regs.h"
#include "sig.h"
#include "verilated.h"

namespace idl {

void fail(const char* fmt, ...) {
  char buf[2048];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buf, sizeof buf, fmt, args);
  va_end(args);
  throw TestFailure(buf);
}

const char* resp_name(int resp) {
  static const char* names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

// upstream port field widths
constexpr int kIdW = 8, kAddrW = 48, kLenW = 8, kSizeW = 3, kBurstW = 2, kUserW = 4, kAtopW = 6;
constexpr int kRespW = 2;

static bool atop_returns_data(uint8_t atop) { return (atop >> 4) == 2 || (atop >> 4) == 3; }

// a burst of n beats over k lines counts k lines, and an illegal one the line of its address
static std::vector<uint64_t> txn_lines(const Txn& x) {
  if (!burst_legal(x.burst, x.len, x.size, x.addr)) return {x.addr / kLineBytes};
  return burst_lines(x.addr, x.len, x.size, x.burst);
}

// ---------------------------------------------------------------------------------------------------------
// AXI master

void AxiMaster::init(Sim* sim, int port, uint64_t seed) {
  sim_ = sim;
  port_ = port;
  rng_ = Rng(seed * 131 + port);
}

void AxiMaster::push(const TxnP& txn) {
  if (txn->write) {
    aw_queue_.push_back(txn);
  } else {
    ar_queue_.push_back(txn);
  }
  live_.push_back(txn);
}

void AxiMaster::clear() {
  ar_queue_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  reads_.clear();
  writes_.clear();
  live_.clear();
  ar_cur_.reset();
  aw_cur_.reset();
  w_cur_.reset();
  reads_out_ = writes_out_ = 0;
}

bool AxiMaster::idle() const { return live_.empty(); }

size_t AxiMaster::outstanding() const { return live_.size(); }

bool AxiMaster::id_busy(int id) const {
  auto r = reads_.find(id);
  auto w = writes_.find(id);
  return (r != reads_.end() && !r->second.empty()) || (w != writes_.end() && !w->second.empty());
}

void AxiMaster::drive(Vidl_top* t) {
  const bool run = !sim_->in_reset;

  // read address
  if (run && !ar_cur_ && !ar_queue_.empty() && reads_out_ < max_reads && rng_.percent(valid_percent)) {
    ar_cur_ = ar_queue_.front();
    ar_queue_.pop_front();
    ar_cur_->t_present = sim_->now;
  }
  if (!run) ar_cur_.reset();
  set_bit(t->s_axi_arvalid, port_, ar_cur_ != nullptr);
  if (ar_cur_) {
    const Txn& x = *ar_cur_;
    set_field(t->s_axi_arid, port_ * kIdW, kIdW, x.id);
    set_field(t->s_axi_araddr, port_ * kAddrW, kAddrW, x.addr);
    set_field(t->s_axi_arlen, port_ * kLenW, kLenW, x.len);
    set_field(t->s_axi_arsize, port_ * kSizeW, kSizeW, x.size);
    set_field(t->s_axi_arburst, port_ * kBurstW, kBurstW, x.burst);
    set_bit(t->s_axi_arlock, port_, x.lock);
    set_field(t->s_axi_aruser, port_ * kUserW, kUserW, x.user);
    set_field(t->s_axi_arcache, port_ * 4, 4, 0x3);
    set_field(t->s_axi_arprot, port_ * 3, 3, 0);
    set_field(t->s_axi_arqos, port_ * 4, 4, 0);
  }

  // write address; an atomic waits until its ID is free, as AXI requires
  if (run && !aw_cur_ && !aw_queue_.empty() && writes_out_ < max_writes && rng_.percent(valid_percent)) {
    const TxnP& head = aw_queue_.front();
    bool blocked = head->atop != 0 && id_busy(head->id);
    // a plain write must not reuse the ID of an atomic in flight
    auto w = writes_.find(head->id);
    if (w != writes_.end()) {
      for (const TxnP& other : w->second) blocked |= other->atop != 0;
    }
    if (!blocked) {
      aw_cur_ = head;
      aw_queue_.pop_front();
      aw_cur_->t_present = sim_->now;
    }
  }
  if (!run) aw_cur_.reset();
  set_bit(t->s_axi_awvalid, port_, aw_cur_ != nullptr);
  if (aw_cur_) {
    const Txn& x = *aw_cur_;
    set_field(t->s_axi_awid, port_ * kIdW, kIdW, x.id);
    set_field(t->s_axi_awaddr, port_ * kAddrW, kAddrW, x.addr);
    set_field(t->s_axi_awlen, port_ * kLenW, kLenW, x.len);
    set_field(t->s_axi_awsize, port_ * kSizeW, kSizeW, x.size);
    set_field(t->s_axi_awburst, port_ * kBurstW, kBurstW, x.burst);
    set_bit(t->s_axi_awlock, port_, x.lock);
    set_field(t->s_axi_awuser, port_ * kUserW, kUserW, x.user);
    set_field(t->s_axi_awatop, port_ * kAtopW, kAtopW, x.atop);
    set_field(t->s_axi_awcache, port_ * 4, 4, 0x3);
    set_field(t->s_axi_awprot, port_ * 3, 3, 0);
    set_field(t->s_axi_awqos, port_ * 4, 4, 0);
  }

  // write data, in the order of accepted write addresses; with early_w the data of the write address on offer
  // may be offered before that address is accepted, as AXI allows
  if (run && !w_cur_ && rng_.percent(wvalid_percent)) {
    if (!w_queue_.empty()) {
      w_cur_ = w_queue_.front();
    } else if (early_w && aw_cur_ && aw_cur_->beats_sent <= aw_cur_->len) {
      w_cur_ = aw_cur_;
    }
  }
  if (!run) w_cur_.reset();
  set_bit(t->s_axi_wvalid, port_, w_cur_ != nullptr);
  if (w_cur_) {
    const Txn& x = *w_cur_;
    const int beat = x.beats_sent;
    set_bytes(t->s_axi_wdata, port_ * kBusBytes, x.wdata[beat].data(), kBusBytes);
    set_field(t->s_axi_wstrb, port_ * kBusBytes, kBusBytes, x.wstrb[beat]);
    set_bit(t->s_axi_wlast, port_, beat == x.len);
  }

  rready_ = run && rng_.percent(rready_percent);
  bready_ = run && rng_.percent(bready_percent);
  set_bit(t->s_axi_rready, port_, rready_);
  set_bit(t->s_axi_bready, port_, bready_);
}

void AxiMaster::sample(Vidl_top* t) {
  if (sim_->in_reset) return;
  const uint64_t now = sim_->now;

  if (ar_cur_ && get_bit(t->s_axi_arready, port_)) {
    TxnP x = ar_cur_;
    ar_cur_.reset();
    x->accepted = true;
    x->line_list = txn_lines(*x);
    x->t_accept = now;
    if (sim_->opt.verbose) printf("%llu: port %d AR id %d addr %#llx len %d\n", (unsigned long long)now, port_, x->id, (unsigned long long)x->addr, x->len);
    reads_[x->id].push_back(x);
    reads_out_++;
    x->stall_at_accept = stalls;
    sim_->on_accept(x);
  }

  if (aw_cur_ && get_bit(t->s_axi_awready, port_)) {
    TxnP x = aw_cur_;
    aw_cur_.reset();
    x->accepted = true;
    x->line_list = txn_lines(*x);
    x->t_accept = now;
    if (sim_->opt.verbose) printf("%llu: port %d AW id %d addr %#llx len %d\n", (unsigned long long)now, port_, x->id, (unsigned long long)x->addr, x->len);
    writes_[x->id].push_back(x);
    if (x->atomic_returns) reads_[x->id].push_back(x);
    writes_out_++;
    x->stall_at_accept = stalls;
    sim_->on_accept(x);
    if (x->beats_sent <= x->len) w_queue_.push_back(x);
    sim_->on_aw_accept(*x);
  }

  if (w_cur_ && get_bit(t->s_axi_wready, port_)) {
    TxnP x = w_cur_;
    w_cur_.reset();
    x->beats_sent++;
    if (x->beats_sent == x->len + 1) {
      x->t_wlast = now;
      if (!w_queue_.empty() && w_queue_.front() == x) w_queue_.pop_front();
    }
  }

  // read data
  const bool rvalid = get_bit(t->s_axi_rvalid, port_);
  const bool bvalid = get_bit(t->s_axi_bvalid, port_);
  if ((rvalid && !rready_) || (bvalid && !bready_)) stalls++;
  if (rvalid && rready_) {
    const int rid = static_cast<int>(get_field(t->s_axi_rid, port_ * kIdW, kIdW));
    auto it = reads_.find(rid);
    if (it == reads_.end() || it->second.empty()) fail("port %d: R beat with RID %d and no read outstanding", port_, rid);
    TxnP x = it->second.front();
    Beat data;
    get_bytes(t->s_axi_rdata, port_ * kBusBytes, data.data(), kBusBytes);
    const uint8_t resp = static_cast<uint8_t>(get_field(t->s_axi_rresp, port_ * kRespW, kRespW));
    const bool last = get_bit(t->s_axi_rlast, port_);
    const int beats = x->write ? 1 : x->len + 1;
    const int beat = x->beats_rx;
    if (last != (beat == beats - 1)) {
      fail("port %d id %d addr %#llx: RLAST %d on beat %d of %d", port_, rid, (unsigned long long)x->addr, last,
           beat, beats);
    }
    x->beats_rx++;
    r_beats++;
    if (sim_->opt.verbose) printf("%llu: port %d R id %d beat %d resp %d last %d\n", (unsigned long long)now, port_, rid, beat, resp, last);
    sim_->on_read_beat(*x, beat, data, resp);
    if (last) {
      it->second.pop_front();
      x->r_rx = true;
      if (!x->write || x->b_rx) {
        if (!x->write) reads_out_--;
        x->done = true;
        x->t_done = now;
        sim_->on_complete(*this, *x);
      }
    }
  }

  // write response
  if (bvalid && bready_) {
    const int bid = static_cast<int>(get_field(t->s_axi_bid, port_ * kIdW, kIdW));
    auto it = writes_.find(bid);
    if (it == writes_.end() || it->second.empty()) fail("port %d: B with BID %d and no write outstanding", port_, bid);
    TxnP x = it->second.front();
    if (x->beats_sent != x->len + 1) {
      fail("port %d id %d addr %#llx: B before the last W beat (%d of %d sent)", port_, bid,
           (unsigned long long)x->addr, x->beats_sent, x->len + 1);
    }
    it->second.pop_front();
    x->bresp = static_cast<uint8_t>(get_field(t->s_axi_bresp, port_ * kRespW, kRespW));
    if (sim_->opt.verbose) printf("%llu: port %d B id %d resp %d\n", (unsigned long long)now, port_, bid, x->bresp);
    x->b_rx = true;
    writes_out_--;
    sim_->on_b(*x);
    if (!x->atomic_returns || x->r_rx) {
      x->done = true;
      x->t_done = now;
      sim_->on_complete(*this, *x);
    }
  }

  // retire finished transactions
  for (size_t i = 0; i < live_.size();) {
    if (live_[i]->done) {
      sim_->on_done(*live_[i]);
      sim_->on_retire(live_[i]);
      live_[i] = live_.back();
      live_.pop_back();
    } else {
      i++;
    }
  }
}

uint64_t AxiMaster::oldest_live(uint64_t now) const {
  uint64_t oldest = now;
  for (const TxnP& x : live_) {
    if (x->accepted) oldest = std::min(oldest, x->t_accept);
  }
  return oldest;
}

void AxiMaster::add_open_lines(uint64_t& lines, std::unordered_map<uint64_t, int>& accesses) const {
  for (const TxnP& x : live_) {
    if (!x->accepted || x->done) continue;
    lines += x->line_list.size();
    for (uint64_t line : x->line_list) accesses[line]++;
  }
}

uint64_t AxiMaster::bound_of(const Txn& x) const {
  return 2000 + 8ull * x.bound_lines + 400ull * x.bound_accesses + (stalls - x.stall_at_accept);
}

static uint64_t bound_start(const Txn& x, uint64_t init_time) {
  uint64_t start = x.t_accept;
  if (x.write) start = std::max(start, x.t_wlast);
  return std::max(start, init_time);
}

uint64_t AxiMaster::bound_excess(const Txn& x, uint64_t now, uint64_t init_time) const {
  const uint64_t start = bound_start(x, init_time);
  if (now < start) return 0;
  const uint64_t bound = bound_of(x);
  return now - start > bound ? now - start - bound : 0;
}

std::string AxiMaster::describe(const Txn& x) const {
  char text[256];
  snprintf(text, sizeof text, "port %d %s id %d addr %#llx len %d, handshake%s at cycle %llu, bound %llu (L %d, M %d)",
           port_, x.write ? "write" : "read", x.id, (unsigned long long)x.addr, x.len,
           x.write ? " or last W beat" : "", (unsigned long long)bound_start(x, 0), (unsigned long long)bound_of(x),
           x.bound_lines, x.bound_accesses);
  return text;
}

void AxiMaster::check_bound(uint64_t now, uint64_t init_time) const {
  for (const TxnP& x : live_) {
    if (!x->accepted) continue;
    if (x->write && x->beats_sent != x->len + 1) continue;
    const uint64_t excess = bound_excess(*x, now, init_time);
    if (excess) {
      sim_->bound_missed(excess, false, "not complete " + std::to_string(bound_of(*x) + excess) + " cycles after, " +
                                            describe(*x));
    }
  }
}

void AxiMaster::check_done(Txn& x, uint64_t now, uint64_t init_time) const {
  x.bound = bound_of(x);
  const uint64_t excess = bound_excess(x, now, init_time);
  if (excess) {
    sim_->bound_missed(excess, true, "completed " + std::to_string(x.bound + excess) + " cycles after, " + describe(x));
  }
}

// ---------------------------------------------------------------------------------------------------------
// downstream memory

constexpr int kMemIdW = 8, kMemDataBytes = 64;

void MemModel::init(Sim* sim, int index, uint64_t seed) {
  sim_ = sim;
  index_ = index;
  rng_ = Rng(seed * 977 + index + 17);
}

uint8_t MemModel::byte_at(uint64_t addr) const {
  auto it = lines_.find(addr / kLineBytes);
  if (it != lines_.end()) return it->second[addr % kLineBytes];
  return sim_->model.base_value(addr);
}

bool MemModel::poisoned(uint64_t line) const {
  auto it = poison_.find(line);
  return it != poison_.end() && it->second;
}

int MemModel::awid_of(uint64_t line) {
  const uint64_t upper = (line * kLineBytes >> 8) & ((1ull << 40) - 1);
  int id = 0;
  for (int k = 0; k < 5; k++) id ^= static_cast<int>((upper >> (8 * k)) & 0xff);
  return id;
}

void MemModel::reset_channels() {
  // writes whose data memory took still land, in the order of their IDs
  for (Pending& write : writes_) {
    if (!write.applied) apply_write(write);
  }
  reads_.clear();
  writes_.clear();
  aw_wait_.clear();
  live_arids_.clear();
  read_lines_.clear();
  write_lines_.clear();
  r_cur_ = b_cur_ = -1;
}

bool MemModel::applied_through(uint64_t count) const {
  for (const Pending& write : writes_) {
    if (write.order < count && !write.applied) return false;
  }
  return true;
}

bool MemModel::ready_now(bool& last_low) {
  // ready at least one cycle in two
  const bool ready = last_low || rng_.percent(ready_percent);
  last_low = !ready;
  return ready;
}

void MemModel::apply_write(Pending& write) {
  auto it = lines_.find(write.line);
  if (it == lines_.end()) {
    std::array<uint8_t, kLineBytes> fresh;
    for (int b = 0; b < kLineBytes; b++) fresh[b] = sim_->model.base_value(write.line * kLineBytes + b);
    it = lines_.emplace(write.line, fresh).first;
  }
  for (int b = 0; b < kLineBytes; b++) {
    if (write.strobe[b]) it->second[b] = write.data[b];
  }
  poison_[write.line] = write.poison;
  write.applied = true;
  write_log.push_back(write.line);
  write_time.push_back(sim_->now);
  apply_log.push_back({write.id, write.line, write.order, write.arrival, sim_->now, write.due});
}

// the oldest pending entry of an ID goes first: AXI keeps the order of responses of one ID
template <typename T>
static bool oldest_of_id(const std::vector<T>& pending, size_t index) {
  for (size_t i = 0; i < index; i++) {
    if (pending[i].id == pending[index].id) return false;
  }
  return true;
}

void MemModel::drive_pins(MemPins& pins) {
  const bool run = !sim_->in_reset;
  arready_ = run && ready_now(ar_low_);
  awready_ = run && !stall_writes && ready_now(aw_low_);
  wready_ = run && !stall_writes && ready_now(w_low_);
  pins.arready = arready_;
  pins.awready = awready_;
  pins.wready = wready_;

  if (r_cur_ < 0 && run) {
    std::vector<int> due;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].due <= sim_->now && oldest_of_id(reads_, i)) due.push_back(static_cast<int>(i));
    }
    if (!due.empty()) r_cur_ = due[rng_.range(0, static_cast<int>(due.size()) - 1)];
  }
  pins.rvalid = r_cur_ >= 0;
  if (r_cur_ >= 0) {
    const Pending& p = reads_[r_cur_];
    pins.rid = p.id;
    std::copy(p.data.begin(), p.data.end(), pins.rdata);
    pins.rresp = p.resp;
    pins.rlast = true;
  }

  // A write takes effect when memory answers it. Only the oldest write of an ID can, so writes of one ID are
  // applied and answered in order whatever their latencies, and writes of different IDs in random order.
  if (b_cur_ < 0 && run) {
    std::vector<int> due;
    for (size_t i = 0; i < writes_.size(); i++) {
      if (writes_[i].due <= sim_->now && oldest_of_id(writes_, i)) due.push_back(static_cast<int>(i));
    }
    if (!due.empty()) {
      b_cur_ = due[rng_.range(0, static_cast<int>(due.size()) - 1)];
      apply_write(writes_[b_cur_]);
    }
  }
  pins.bvalid = b_cur_ >= 0;
  if (b_cur_ >= 0) {
    const Pending& p = writes_[b_cur_];
    pins.bid = p.id;
    pins.bresp = p.resp;
  }
}

void MemModel::drive(Vidl_top* t) {
  drive_pins(pins_);
  set_bit(t->m_axi_arready, index_, pins_.arready);
  set_bit(t->m_axi_awready, index_, pins_.awready);
  set_bit(t->m_axi_wready, index_, pins_.wready);
  set_bit(t->m_axi_rvalid, index_, pins_.rvalid);
  if (pins_.rvalid) {
    set_field(t->m_axi_rid, index_ * kMemIdW, kMemIdW, pins_.rid);
    set_bytes(t->m_axi_rdata, index_ * kMemDataBytes, pins_.rdata, kMemDataBytes);
    set_field(t->m_axi_rresp, index_ * kRespW, kRespW, pins_.rresp);
    set_bit(t->m_axi_rlast, index_, pins_.rlast);
  }
  set_bit(t->m_axi_bvalid, index_, pins_.bvalid);
  if (pins_.bvalid) {
    set_field(t->m_axi_bid, index_ * kMemIdW, kMemIdW, pins_.bid);
    set_field(t->m_axi_bresp, index_ * kRespW, kRespW, pins_.bresp);
  }
}

void MemModel::sample(Vidl_top* t) {
  MemPins& pins = pins_;
  pins.arvalid = get_bit(t->m_axi_arvalid, index_);
  pins.arid = static_cast<int>(get_field(t->m_axi_arid, index_ * kMemIdW, kMemIdW));
  pins.araddr = get_field(t->m_axi_araddr, index_ * kAddrW, kAddrW);
  pins.arlen = get_field(t->m_axi_arlen, index_ * kLenW, kLenW);
  pins.arsize = get_field(t->m_axi_arsize, index_ * kSizeW, kSizeW);
  pins.arburst = get_field(t->m_axi_arburst, index_ * kBurstW, kBurstW);
  pins.arcache = get_field(t->m_axi_arcache, index_ * 4, 4);
  pins.arprot = get_field(t->m_axi_arprot, index_ * 3, 3);
  pins.awvalid = get_bit(t->m_axi_awvalid, index_);
  pins.awid = static_cast<int>(get_field(t->m_axi_awid, index_ * kMemIdW, kMemIdW));
  pins.awaddr = get_field(t->m_axi_awaddr, index_ * kAddrW, kAddrW);
  pins.awlen = get_field(t->m_axi_awlen, index_ * kLenW, kLenW);
  pins.awsize = get_field(t->m_axi_awsize, index_ * kSizeW, kSizeW);
  pins.awburst = get_field(t->m_axi_awburst, index_ * kBurstW, kBurstW);
  pins.awcache = get_field(t->m_axi_awcache, index_ * 4, 4);
  pins.awprot = get_field(t->m_axi_awprot, index_ * 3, 3);
  pins.awuser = get_bit(t->m_axi_awuser, index_);
  pins.wvalid = get_bit(t->m_axi_wvalid, index_);
  get_bytes(t->m_axi_wdata, index_ * kMemDataBytes, pins.wdata, kMemDataBytes);
  for (int b = 0; b < kLineBytes; b++) pins.wstrb[b] = get_bit(t->m_axi_wstrb, index_ * kMemDataBytes + b);
  pins.wlast = get_bit(t->m_axi_wlast, index_);
  pins.rready = get_bit(t->m_axi_rready, index_);
  pins.bready = get_bit(t->m_axi_bready, index_);
  sample_pins(pins);
}

void MemModel::sample_pins(const MemPins& pins) {
  if (sim_->in_reset) return;
  const uint64_t now = sim_->now;
  constexpr size_t kMaxOutstanding = 256;

  auto check_shape = [&](const char* kind, uint64_t addr, uint64_t len, uint64_t size, uint64_t burst, uint64_t cache,
                         uint64_t prot) {
    if (addr % kLineBytes) fail("memory port %d: %s address %#llx not line aligned", index_, kind, (unsigned long long)addr);
    if (len != 0 || size != 6 || burst != kIncr) {
      fail("memory port %d: %s %#llx with len %llu size %llu burst %llu", index_, kind, (unsigned long long)addr,
           (unsigned long long)len, (unsigned long long)size, (unsigned long long)burst);
    }
    if (cache != 0x3 || prot != 0) fail("memory port %d: %s cache %llx prot %llx", index_, kind, (unsigned long long)cache, (unsigned long long)prot);
    const uint64_t line = addr / kLineBytes;
    if (mem_port_of(line) != index_) {
      fail("memory port %d: %s of line %#llx that belongs to port %d", index_, kind, (unsigned long long)line,
           mem_port_of(line));
    }
  };

  if (arready_ && pins.arvalid) {
    const int id = pins.arid;
    const uint64_t addr = pins.araddr;
    const uint64_t line = addr / kLineBytes;
    check_shape("read", addr, pins.arlen, pins.arsize, pins.arburst, pins.arcache, pins.arprot);
    if (distinct_arids && live_arids_.count(id)) fail("cycle %llu: memory port %d: read of line %#llx reuses ARID %d, which an older read still holds", (unsigned long long)now, index_, (unsigned long long)line, id);
    if (line_order && write_lines_.count(line)) {
      fail("cycle %llu: memory port %d: read of line %#llx while an older write of the line has no B", (unsigned long long)now,
           index_, (unsigned long long)line);
    }
    if (reads_.size() >= kMaxOutstanding) fail("cycle %llu: memory port %d: more than %zu reads outstanding", (unsigned long long)now, index_, kMaxOutstanding);
    live_arids_.insert(id);
    read_lines_.insert(line);
    Pending p{};
    p.id = id;
    p.line = line;
    p.due = now + rng_.range(min_latency, max_latency);
    p.resp = kOkay;
    auto err = read_errors.find(p.line);
    if (err != read_errors.end() && err->second > 0) {
      p.resp = kSlvErr;
      read_error_lines.insert(p.line);
      if (--err->second == 0) read_errors.erase(err);
    }
    for (int b = 0; b < kLineBytes; b++) p.data[b] = byte_at(addr + b);
    reads_.push_back(p);
    read_log.push_back({p.line, now});
    if (sim_->opt.verbose) printf("%llu: memory %d AR id %d line %#llx\n", (unsigned long long)now, index_, id, (unsigned long long)p.line);
  }

  if (awready_ && pins.awvalid) {
    const int id = pins.awid;
    const uint64_t addr = pins.awaddr;
    const uint64_t line = addr / kLineBytes;
    check_shape("write", addr, pins.awlen, pins.awsize, pins.awburst, pins.awcache, pins.awprot);
    if (check_awid && id != awid_of(line)) {
      fail("cycle %llu: memory port %d: write of line %#llx on AWID %d, not its line's AWID %d", (unsigned long long)now, index_,
           (unsigned long long)line, id, awid_of(line));
    }
    if (line_order && read_lines_.count(line)) {
      fail("cycle %llu: memory port %d: write of line %#llx while an older read of the line has not had its data",
           (unsigned long long)now, index_, (unsigned long long)line);
    }
    // writes of one line on different IDs have no order in AXI, whatever ID rule the port follows
    if (line_order && write_lines_.count(line)) {
      int other = -1;
      for (const Pending& w : writes_) {
        if (w.line == line && w.id != id) other = w.id;
      }
      for (const AwInfo& w : aw_wait_) {
        if (w.line == line && w.id != id) other = w.id;
      }
      if (other >= 0) {
        fail("cycle %llu: memory port %d: write of line %#llx on AWID %d while an older write of the line on AWID %d has no B",
             (unsigned long long)now, index_, (unsigned long long)line, id, other);
      }
    }
    if (writes_.size() + aw_wait_.size() >= kMaxOutstanding) {
      fail("cycle %llu: memory port %d: more than %zu writes outstanding", (unsigned long long)now, index_, kMaxOutstanding);
    }
    write_lines_.insert(line);
    aw_wait_.push_back({id, line, pins.awuser, now});
    if (pins.awuser && !allow_poison) {
      fail("memory port %d: write of line %#llx with AWUSER poison and no data error injected", index_, (unsigned long long)line);
    }
    if (sim_->opt.verbose) printf("%llu: memory %d AW id %d line %#llx\n", (unsigned long long)now, index_, id, (unsigned long long)line);
  }

  if (wready_ && pins.wvalid) {
    if (aw_wait_.empty()) fail("cycle %llu: memory port %d: W beat ahead of its write address", (unsigned long long)now, index_);
    const AwInfo aw = aw_wait_.front();
    aw_wait_.pop_front();
    if (!pins.wlast) fail("memory port %d: W beat without WLAST", index_);
    if (check_strobes) sim_->check_partial_write(index_, aw.line, pins.wstrb);
    strobe_log.push_back({aw.line, static_cast<int>(std::count(pins.wstrb, pins.wstrb + kLineBytes, true))});
    if (check_wdata && !aw.poison) sim_->check_write_data(index_, aw.line, pins.wdata, pins.wstrb);
    Pending p{};
    p.id = aw.id;
    p.line = aw.line;
    p.due = std::max(aw.time + rng_.range(min_latency, max_latency), now + 1);
    p.resp = kOkay;
    std::copy(pins.wdata, pins.wdata + kLineBytes, p.data.begin());
    std::copy(pins.wstrb, pins.wstrb + kLineBytes, p.strobe.begin());
    p.poison = aw.poison;
    p.applied = false;
    p.order = next_order_++;
    p.arrival = now;
    auto err = write_errors.find(aw.line);
    if (err != write_errors.end() && err->second > 0) {
      p.resp = kSlvErr;
      if (--err->second == 0) write_errors.erase(err);
    }
    writes_.push_back(p);
  }

  const size_t live = outstanding();
  max_outstanding = std::max(max_outstanding, live);
  outstanding_sum += live;

  if (r_cur_ >= 0 && pins.rready) {
    live_arids_.erase(live_arids_.find(reads_[r_cur_].id));
    read_lines_.erase(read_lines_.find(reads_[r_cur_].line));
    reads_.erase(reads_.begin() + r_cur_);
    r_cur_ = -1;
    reads_done++;
  }
  if (b_cur_ >= 0 && pins.bready) {
    write_lines_.erase(write_lines_.find(writes_[b_cur_].line));
    b_log.push_back({writes_[b_cur_].id, writes_[b_cur_].line});
    writes_.erase(writes_.begin() + b_cur_);
    b_cur_ = -1;
    writes_done++;
  }
}

// ---------------------------------------------------------------------------------------------------------
// simulation

Sim::Sim(const Options& o, VerilatedContext* ctx) : opt(o), model(o.seed), rng(o.seed * 7919 + 3) {
  top = new Vidl_top{ctx};
  for (int p = 0; p < kPorts; p++) masters[p].init(this, p, o.seed);
  for (int m = 0; m < kMemPorts; m++) mems[m].init(this, m, o.seed);
  qch.resize(opt.num_slices);
  for (int s = 0; s < opt.num_slices; s++) qch[s].init(this, s, o.seed);
  top->clk = 0;
  top->rst_n = 0;
  set_field(top->qacceptn, 0, opt.num_slices, ~0ull);
  top->qdeny = 0;
  top->psel = 0;
  top->penable = 0;
  top->eval();
}

Sim::~Sim() {
  top->final();
  delete top;
}

uint8_t Sim::mem_byte(uint64_t addr) const { return mems[mem_port_of(addr / kLineBytes)].byte_at(addr); }

void Sim::step() {
  top->clk = 0;
  top->rst_n = in_reset ? 0 : 1;
  for (auto& m : masters) m.drive(top);
  for (auto& m : mems) m.drive(top);
  drive_apb();
  for (auto& q : qch) q.drive(top);
  top->eval();

  if (in_reset) check_reset_outputs();
  for (auto& q : qch) q.sample(top);
  for (auto& m : masters) m.sample(top);
  if (!accepted_now_.empty()) count_open_lines();
  accepted_now_.clear();
  retired_now_.clear();
  for (auto& m : mems) m.sample(top);
  sample_apb();

  top->clk = 1;
  top->eval();
  if (Verilated::threadContextp()->gotError()) {
    // Assertions that fire while reset is held are counted apart, so that the rand_init test reports them.
    // At the first edge of a reset the slices are not in reset yet (their reset leaves their reset
    // chain, which rst_n clears at that edge), so from a random start state their checkers may see it
    // there; that edge is counted on its own.
    if (!in_reset) fail("design assertion failed at cycle %llu", (unsigned long long)now);
    if (now == reset_end) {
      reset_first_edge_assertions++;
    } else {
      reset_assertions++;
    }
    Verilated::threadContextp()->gotError(false);
  }
  now++;
  if (now > opt.max_cycles) fail("watchdog: %llu cycles", (unsigned long long)now);
  if (bound_check && init_time != kNever && (now & 63) == 0) {
    for (auto& m : masters) m.check_bound(now, std::max(init_time, bound_restart));
  }
  if ((now & 0x3fff) == 0) {
    // the oldest live transaction bounds what the model must remember
    uint64_t oldest = now;
    for (auto& m : masters) oldest = std::min(oldest, m.oldest_live(now));
    model.collect_garbage(oldest);
  }
  if (opt.progress && now % opt.progress == 0) print_progress();
  if (per_cycle) per_cycle();
}

// what the models see, without an APB access, so that the run goes on exactly as without it
void Sim::print_progress() {
  static const char kStates[] = "RQSXDC";
  std::string qstates;
  for (const auto& q : qch) qstates += kStates[q.state()];
  uint64_t oldest = now;
  size_t open = 0;
  for (const auto& m : masters) {
    oldest = std::min(oldest, m.oldest_live(now));
    open += m.outstanding();
  }
  size_t memory = 0;
  for (const auto& m : mems) memory += m.outstanding();
  printf("progress %llu at %.0f s of CPU: q %s, %zu open, oldest %llu cycles, %llu done, memory %zu open, %llu reads %llu writes\n",
         (unsigned long long)now, static_cast<double>(clock()) / CLOCKS_PER_SEC, qstates.c_str(), open, (unsigned long long)(now - oldest),
         (unsigned long long)completed, memory, (unsigned long long)(mems[0].reads_done + mems[1].reads_done +
         mems[2].reads_done + mems[3].reads_done), (unsigned long long)(mems[0].writes_done + mems[1].writes_done +
         mems[2].writes_done + mems[3].writes_done));
}

void Sim::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; i++) step();
}

void Sim::wait_until(const std::function<bool()>& cond, uint64_t limit, const char* what) {
  const uint64_t start = now;
  while (!cond()) {
    step();
    if (now - start > limit) fail("timeout after %llu cycles waiting for %s", (unsigned long long)limit, what);
  }
}

void Sim::check_reset_outputs() {
  // outputs are unknown until the first clock edge in reset
  if (now == 0 || now == reset_end) return;
  auto zero = [&](uint64_t value, const char* name) {
    if (value) fail("cycle %llu: %s asserted during reset", (unsigned long long)now, name);
  };
  zero(top->s_axi_awready, "s_axi_awready");
  zero(top->s_axi_wready, "s_axi_wready");
  zero(top->s_axi_arready, "s_axi_arready");
  zero(top->s_axi_bvalid, "s_axi_bvalid");
  zero(top->s_axi_rvalid, "s_axi_rvalid");
  zero(top->m_axi_awvalid, "m_axi_awvalid");
  zero(top->m_axi_wvalid, "m_axi_wvalid");
  zero(top->m_axi_arvalid, "m_axi_arvalid");
  zero(top->m_axi_bready, "m_axi_bready");
  zero(top->m_axi_rready, "m_axi_rready");
  zero(top->pready, "pready");
}

void Sim::reset(int cycles) {
  in_reset = true;
  part_mask_ = make_part_masks();
  for (auto& m : masters) m.clear();
  for (auto& m : mems) m.reset_channels();
  for (auto& q : qch) q.reset();
  apb_state_ = 0;
  reset_end = now;  // first reset cycle: outputs may still show the old state
  for (int i = 0; i < cycles; i++) step();
  in_reset = false;
  reset_end = now;
  init_time = kNever;
}

void Sim::wait_tags_ready() {
  const uint32_t want = static_cast<uint32_t>(((1ull << opt.num_slices) - 1) << 16);
  const uint64_t start = now;
  // The bound counts from the end of tag initialization, which lies after the last read that did not show it;
  // that cycle is taken, not the later poll that saw it.
  uint64_t not_ready = reset_end;
  for (;;) {
    const uint32_t status = apb_read(kRegSliceStatus);
    if ((status & want) == want) break;
    not_ready = apb_sample_time_;
    if (now - start > 200000) fail("slices never finished tag initialization (SLICE_STATUS %#x)", status);
    run(16);
  }
  init_time = not_ready + 1;
}

bool Sim::idle() const {
  for (const auto& m : masters) {
    if (!m.idle()) return false;
  }
  return true;
}

void Sim::drain(uint64_t limit) { wait_until([&] { return idle(); }, limit, "outstanding transactions"); }

// APB

void Sim::drive_apb() {
  top->psel = apb_state_ == 1 || apb_state_ == 2;
  top->penable = apb_state_ == 2;
  top->pwrite = apb_write_;
  top->paddr = apb_addr_;
  top->pwdata = apb_wdata_;
  top->pstrb = apb_write_ ? apb_strb_ : 0;
  top->pprot = 0;
}

void Sim::sample_apb() {
  if (in_reset) return;
  if (apb_state_ == 2) {
    if (!top->pready) fail("APB access to %#x with pready low (the port has no wait states)", apb_addr_);
    apb_sample_time_ = now;
    apb_rdata_ = top->prdata;
    apb_err_ = top->pslverr;
    apb_state_ = 3;
  } else if (apb_state_ == 1) {
    apb_state_ = 2;
  }
}

uint32_t Sim::apb_read(uint32_t addr, bool* slverr) {
  apb_addr_ = addr;
  apb_write_ = false;
  apb_state_ = 1;
  while (apb_state_ != 3) step();
  apb_state_ = 0;
  if (slverr) {
    *slverr = apb_err_;
  } else if (apb_err_) {
    fail("APB read of %#x answered PSLVERR", addr);
  }
  if (addr >= IDL_REG_BUCKET_TABLE(0) && addr < IDL_REG_BUCKET_TABLE(IDL_NUM_BUCKET_TABLE_REGS) && !apb_err_) {
    note_bucket_word(static_cast<int>((addr - IDL_REG_BUCKET_TABLE(0)) / 4), apb_rdata_);
  }
  return apb_rdata_;
}

void Sim::note_apb_write(uint32_t addr, uint32_t data, uint8_t strb) {
  uint32_t byte_mask = 0;
  for (int k = 0; k < 4; k++) {
    if ((strb >> k) & 1) byte_mask |= 0xffu << (8 * k);
  }
  if (addr == IDL_REG_CMD && strb == 0xf) {
    const uint32_t op = (data & IDL_CMD_OP_MASK) >> IDL_CMD_OP_SHIFT;
    const int slice = static_cast<int>((data & IDL_CMD_SLICE_MASK) >> IDL_CMD_SLICE_SHIFT);
    const int bucket = static_cast<int>((data & IDL_CMD_BUCKET_MASK) >> IDL_CMD_BUCKET_SHIFT);
    // a power-down or power-up drains the slice's home buckets (a bucket that came to the slice from elsewhere
    // was drained, and marked, on its way there); a move drains its bucket
    if (op == 0 || op == 1) {
      for (int b = 0; b < 256; b++) {
        if (b % opt.num_slices == slice) drain_marked_[b] = true;
      }
    } else if (op == 2) {
      drain_marked_[bucket] = true;
    }
  } else if (addr == IDL_REG_POLICY_CTRL && (byte_mask & 0xff) && (data & IDL_POLICY_ENABLE)) {
    drain_all_ = true;
  } else if (addr >= IDL_REG_PART_MASK(0) && addr <= IDL_REG_PART_MASK(15) && addr % 4 == 0) {
    const int part = static_cast<int>((addr - IDL_REG_PART_MASK(0)) / 4);
    part_mask_[part] = (part_mask_[part] & ~byte_mask) | (data & byte_mask);
    if ((part_mask_[part] & IDL_PART_MASK_WAYS_MASK) == 0) empty_parts_ |= 1u << part;
  }
}

void Sim::check_partial_write(int port, uint64_t line, const bool* strobe) {
  int set = 0;
  for (int b = 0; b < kLineBytes; b++) set += strobe[b];
  if (set == kLineBytes) return;
  auto parts = line_parts_.find(line);
  const bool empty_mask = parts != line_parts_.end() && (parts->second & empty_parts_);
  const bool drained = drain_all_ || drain_marked_[bucket_of(line)];
  const bool fetch_failed = mems[port].read_error_lines.count(line) != 0;
  if (!drained && !empty_mask && !fetch_failed) {
    fail("cycle %llu: memory port %d: write of line %#llx (bucket %d) with %d of 64 strobes; a write-back carries "
         "the whole line, and no command drained the bucket, no partition that wrote the line had an empty mask "
         "and no fetch of the line failed",
         (unsigned long long)now, port, (unsigned long long)line, bucket_of(line), set);
  }
  for (int b = 0; b < kLineBytes; b++) {
    if (strobe[b] && !model.byte_written(line * kLineBytes + b)) {
      fail("cycle %llu: memory port %d: write-through of line %#llx strobes byte %d, which no upstream write "
           "wrote",
           (unsigned long long)now, port, (unsigned long long)line, b);
    }
  }
}

void Sim::check_write_data(int port, uint64_t line, const uint8_t* data, const bool* strobe) {
  for (int b = 0; b < kLineBytes; b++) {
    if (!strobe[b] || model.value_known(line * kLineBytes + b, data[b])) continue;
    fail("cycle %llu: memory port %d: write of line %#llx carries %02x in byte %d, a value that byte never held nor "
         "was written with, so the W beat belongs to another write address",
         (unsigned long long)now, port, (unsigned long long)line, data[b], b);
  }
}

void Sim::apb_write(uint32_t addr, uint32_t data, uint8_t strb, bool* slverr) {
  note_apb_write(addr, data, strb);
  apb_addr_ = addr;
  apb_wdata_ = data;
  apb_strb_ = strb;
  apb_write_ = true;
  apb_state_ = 1;
  while (apb_state_ != 3) step();
  apb_state_ = 0;
  apb_write_ = false;
  if (slverr) {
    *slverr = apb_err_;
  } else if (apb_err_) {
    fail("APB write of %#x answered PSLVERR", addr);
  }
}

// transactions

TxnP Sim::read(int port, int id, uint64_t addr, int len, int size, int burst, int user) {
  auto x = std::make_shared<Txn>();
  x->uid = next_uid_++;
  x->write = false;
  x->port = port;
  x->id = id;
  x->addr = addr & ((1ull << 48) - 1);
  x->len = static_cast<uint8_t>(len);
  x->size = static_cast<uint8_t>(size);
  x->burst = static_cast<uint8_t>(burst);
  x->user = static_cast<uint8_t>(user);
  x->expect_error = !burst_legal(x->burst, x->len, x->size, x->addr);
  return x;
}

TxnP Sim::write(int port, int id, uint64_t addr, int len, int size, int burst, int user, Rng& r, int strobe_percent) {
  auto x = read(port, id, addr, len, size, burst, user);
  x->write = true;
  x->uid = next_uid_++;
  for (int beat = 0; beat <= len; beat++) {
    Beat data;
    for (auto& b : data) b = static_cast<uint8_t>(r.next());
    uint32_t strb = 0;
    for (int lane = 0; lane < kBusBytes; lane++) {
      if (r.percent(strobe_percent)) strb |= 1u << lane;
    }
    x->wdata.push_back(data);
    x->wstrb.push_back(strb);
  }
  return x;
}

void Sim::submit(const TxnP& txn) { masters[txn->port].push(txn); }

void Sim::on_aw_accept(Txn& x) {
  if (x.expect_error) return;
  for (int beat = 0; beat <= x.len; beat++) {
    line_parts_[beat_lanes(x.addr, x.len, x.size, x.burst, beat).addr / kLineBytes] |= 1u << (x.user & 15);
  }
  std::vector<std::pair<uint64_t, uint8_t>> bytes;
  if (x.atop != 0) {
    // an atomic's own bytes are registered by the atomic test, here or through the model directly
    if (x.atomic_model) x.model_write = model.write_accepted(x.port, x.id, now, x.atomic_written);
    return;
  }
  for (int beat = 0; beat <= x.len; beat++) {
    const BeatLanes lanes = beat_lanes(x.addr, x.len, x.size, x.burst, beat);
    for (int lane = lanes.first_lane; lane <= lanes.last_lane; lane++) {
      if ((x.wstrb[beat] >> lane) & 1) bytes.push_back({lanes.bus_base + lane, x.wdata[beat][lane]});
    }
  }
  x.model_write = model.write_accepted(x.port, x.id, now, bytes);
}

void Sim::on_read_beat(Txn& x, int beat, const Beat& data, uint8_t resp) {
  x.rdata.push_back(data);
  x.rresp.push_back(resp);
  if (x.write) {
    // the data beat of an atomic
    const uint8_t want = x.expect_error ? kSlvErr : kOkay;
    if (resp != want) {
      fail("port %d atomic id %d addr %#llx: RRESP %s, expected %s", x.port, x.id, (unsigned long long)x.addr,
           resp_name(resp), resp_name(want));
    }
    if (x.expect_error || !x.check_data) return;
    const int first = static_cast<int>(x.addr % kBusBytes);
    for (size_t i = 0; i < x.atomic_expect.size(); i++) {
      if (data[first + i] != x.atomic_expect[i]) {
        fail("port %d atomic id %d addr %#llx: returned byte %zu is %02x, expected original %02x", x.port, x.id,
             (unsigned long long)x.addr, i, data[first + i], x.atomic_expect[i]);
      }
    }
    return;
  }
  if (x.expect_error) {
    if (resp != kSlvErr) {
      fail("port %d read id %d addr %#llx burst %d len %d size %d: beat %d RRESP %s, expected SLVERR", x.port, x.id,
           (unsigned long long)x.addr, x.burst, x.len, x.size, beat, resp_name(resp));
    }
    return;
  }
  const BeatLanes lanes = beat_lanes(x.addr, x.len, x.size, x.burst, beat);
  const uint64_t line = lanes.addr / kLineBytes;
  const uint8_t want = x.error_lines.count(line) ? kSlvErr : kOkay;
  if (resp != want) {
    fail("port %d read id %d addr %#llx len %d size %d burst %d: beat %d (line %#llx) RRESP %s, expected %s", x.port,
         x.id, (unsigned long long)x.addr, x.len, x.size, x.burst, beat, (unsigned long long)line, resp_name(resp),
         resp_name(want));
  }
  if (want != kOkay || !x.check_data) return;
  auto check_piece = [&]() {
    std::string why;
    if (x.piece.empty()) return;
    if (!model.line_consistent(x.piece, x.t_accept, now, &why, x.port, x.id)) {
      fail("port %d read id %d addr %#llx len %d: line %#llx: %s (AR at %llu, now %llu)", x.port, x.id,
           (unsigned long long)x.addr, x.len, (unsigned long long)x.piece_line, why.c_str(),
           (unsigned long long)x.t_accept, (unsigned long long)now);
    }
    x.seen.push_back({x.piece_line, model.visible_writes(x.piece, x.t_accept, now)});
    x.piece.clear();
  };
  if (line != x.piece_line) check_piece();
  x.piece_line = line;
  for (int lane = lanes.first_lane; lane <= lanes.last_lane; lane++) x.piece.push_back({lanes.bus_base + lane, data[lane]});
  if (beat == x.len) {
    check_piece();
    // later reads of these lines are ordered after this one
    for (const auto& [seen_line, writes] : x.seen) model.read_completed(seen_line, writes, now, x.port, x.id, x.t_accept);
  }
  for (int lane = lanes.first_lane; lane <= lanes.last_lane; lane++) {
    const uint64_t addr = lanes.bus_base + lane;
    if (!model.byte_allowed(addr, data[lane], x.t_accept, now)) {
      fail("port %d read id %d addr %#llx len %d size %d burst %d: beat %d byte %#llx is %02x; %s (AR at %llu, now %llu)",
           x.port, x.id, (unsigned long long)x.addr, x.len, x.size, x.burst, beat, (unsigned long long)addr, data[lane],
           model.describe_byte(addr, x.t_accept, now).c_str(), (unsigned long long)x.t_accept, (unsigned long long)now);
    }
  }
}

void Sim::on_b(Txn& x) {
  const uint8_t want = x.expect_error ? kSlvErr : kOkay;
  if (x.bresp != want) {
    fail("port %d write id %d addr %#llx len %d size %d burst %d atop %#x: BRESP %s, expected %s", x.port, x.id,
         (unsigned long long)x.addr, x.len, x.size, x.burst, x.atop, resp_name(x.bresp), resp_name(want));
  }
  if (x.model_write) model.write_completed(x.model_write, now);
}

void Sim::on_complete(const AxiMaster& master, Txn& x) {
  if (bound_check && init_time != kNever) master.check_done(x, now, std::max(init_time, bound_restart));
}

// Transactions accepted in one cycle count each other, and those completed in it, as open.
void Sim::count_open_lines() {
  uint64_t lines = 0;
  std::unordered_map<uint64_t, int> accesses;
  for (const auto& m : masters) m.add_open_lines(lines, accesses);
  for (const TxnP& x : retired_now_) {
    if (!x->accepted) continue;
    lines += x->line_list.size();
    for (uint64_t line : x->line_list) accesses[line]++;
  }
  for (const TxnP& x : accepted_now_) {
    x->bound_lines = static_cast<int>(lines);
    x->bound_accesses = 0;
    for (uint64_t line : x->line_list) x->bound_accesses = std::max(x->bound_accesses, accesses[line] - 1);
  }
}

Miss& Sim::miss_of(const char* name) {
  for (Miss& m : misses) {
    if (m.name == name) return m;
  }
  misses.push_back(Miss{name, "", 0, 0});
  return misses.back();
}

bool Sim::figure(const char* name, bool met, const char* fmt, ...) {
  if (met) return true;
  char text[2048];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  Miss& miss = miss_of(name);
  if (!miss.count) miss.text = text;
  miss.count++;
  printf("MISS %s %s: %s\n", opt.test.c_str(), name, text);
  return false;
}

void Sim::bound_missed(uint64_t excess, bool completed, const std::string& text) {
  Miss& miss = miss_of("completion_bound");
  const bool first = miss.excess == 0;
  if (completed) miss.count++;
  if (excess > miss.excess) {
    miss.excess = excess;
    miss.text = text;
  }
  if (first) printf("MISS %s completion_bound: cycle %llu: %s\n", opt.test.c_str(), (unsigned long long)now, text.c_str());
}

void Sim::on_done(Txn& x) {
  completed++;
  if (keep_finished) finished.push_back(std::make_shared<Txn>(x));
}

void Sim::check_image_by_readback(int port) {
  const std::vector<uint64_t> lines = model.touched_lines();
  size_t i = 0;
  while (i < lines.size()) {
    for (int k = 0; k < 32 && i < lines.size(); k++, i++) {
      submit(read(port, k, lines[i] * kLineBytes, 1, 5));
    }
    drain();
  }
}

// ---------------------------------------------------------------------------------------------------------
// Q-channel power controller

namespace {

// cycles for the two-flop synchronizers and the slice's power state to follow a Q-channel input
constexpr uint64_t kQSettle = 8;
// cycles by which a bucket table readback may trail the table
constexpr uint64_t kTableLag = 4;
constexpr uint64_t kPollGap = 32;

}  // namespace

const char* QChannelModel::state_name(State state) {
  static const char* names[] = {"Q_RUN", "Q_REQUEST", "Q_STOPPED", "Q_EXIT", "Q_DENIED", "Q_CONTINUE"};
  return names[state];
}

void QChannelModel::init(Sim* sim, int slice, uint64_t seed) {
  sim_ = sim;
  slice_ = slice;
  rng_ = Rng(seed * 313 + slice * 7 + 5);
  reset();
}

void QChannelModel::reset() {
  state_ = kRun;
  entered_ = sim_ ? sim_->now : 0;
  qacceptn_ = true;
  qdeny_ = false;
  qreqn_low_ = false;
  qreqn_low_since_ = kNever;
}

void QChannelModel::enter(State state) {
  if (sim_->opt.verbose) {
    printf("%llu: slice %d %s -> %s\n", (unsigned long long)sim_->now, slice_, state_name(state_), state_name(state));
  }
  state_ = state;
  entered_ = sim_->now;
}

void QChannelModel::drive(Vidl_top* t) {
  const uint64_t now = sim_->now;
  if (!sim_->in_reset && now >= due_) {
    if (state_ == kRequest) {
      if (decide_deny_) {
        qdeny_ = true;
        denies++;
        enter(kDenied);
      } else {
        qacceptn_ = false;
        stops++;
        stopped_at = now;
        enter(kStopped);
      }
    } else if (state_ == kExit) {
      qacceptn_ = true;
      exits++;
      enter(kRun);
    } else if (state_ == kContinue) {
      qdeny_ = false;
      enter(kRun);
    }
  }
  set_bit(t->qacceptn, slice_, qacceptn_);
  set_bit(t->qdeny, slice_, qdeny_);
}

void QChannelModel::sample(Vidl_top* t) {
  if (sim_->in_reset) return;
  const uint64_t now = sim_->now;
  if (now < sim_->reset_end + kQSettle) return;
  const bool low = !get_bit(t->qreqn, slice_);
  const bool active = get_bit(t->qactive, slice_);
  if (low != qreqn_low_) {
    qreqn_low_ = low;
    qreqn_low_since_ = low ? now : kNever;
  }
  const uint64_t age = now - entered_;
  switch (state_) {
    case kRun:
      if (low) {
        requests++;
        requested_at = now;
        decide_deny_ = rng_.percent(deny_percent);
        due_ = now + static_cast<uint64_t>(rng_.range(accept_delay_min, accept_delay_max));
        enter(kRequest);
      } else if (!active && age > kQSettle) {
        fail("cycle %llu: slice %d qactive low in Q_RUN", (unsigned long long)now, slice_);
      }
      break;
    case kRequest:
      if (!low) fail("cycle %llu: slice %d raised qreqn in Q_REQUEST before qacceptn or qdeny answered", (unsigned long long)now, slice_);
      break;
    case kStopped:
      // qactive rises with the exit request, so the request is taken first
      if (!low) {
        due_ = now + static_cast<uint64_t>(rng_.range(exit_delay_min, exit_delay_max));
        enter(kExit);
      } else if (active && age > kQSettle) {
        fail("cycle %llu: slice %d qactive high in Q_STOPPED", (unsigned long long)now, slice_);
      }
      break;
    case kExit:
      if (low) fail("cycle %llu: slice %d lowered qreqn in Q_EXIT before qacceptn rose", (unsigned long long)now, slice_);
      break;
    case kDenied:
      if (!low) {
        due_ = now + static_cast<uint64_t>(rng_.range(exit_delay_min, exit_delay_max));
        enter(kContinue);
      }
      break;
    case kContinue:
      if (low) fail("cycle %llu: slice %d lowered qreqn in Q_CONTINUE before qdeny fell", (unsigned long long)now, slice_);
      break;
  }
}

void Sim::note_bucket_word(int word, uint32_t value) {
  for (int k = 0; k < 4; k++) {
    const int bucket = 4 * word + k;
    const int slice = static_cast<int>((value >> (8 * k)) & IDL_BUCKET_TABLE_SLICE_MASK);
    if (slice >= opt.num_slices) fail("BUCKET_TABLE: bucket %d names slice %d of %d", bucket, slice, opt.num_slices);
    const QChannelModel& q = qch[slice];
    if (q.qreqn_low() && now > q.qreqn_low_since() + kTableLag) {
      fail("cycle %llu: BUCKET_TABLE maps bucket %d to slice %d, whose qreqn has been low since cycle %llu",
           (unsigned long long)now, bucket, slice, (unsigned long long)q.qreqn_low_since());
    }
  }
}

// ---------------------------------------------------------------------------------------------------------
// firmware

void Sim::command(int op, int slice, int bucket) {
  apb_write(IDL_REG_CMD, static_cast<uint32_t>(op) << IDL_CMD_OP_SHIFT | static_cast<uint32_t>(slice) << IDL_CMD_SLICE_SHIFT |
                             static_cast<uint32_t>(bucket) << IDL_CMD_BUCKET_SHIFT);
}

void Sim::start_walk(const WalkSpec& walk) {
  apb_write(IDL_REG_WALK_BASE_LO, static_cast<uint32_t>(walk.base));
  apb_write(IDL_REG_WALK_BASE_HI, static_cast<uint32_t>(walk.base >> 32) & 0xffff);
  apb_write(IDL_REG_WALK_LIMIT_LO, static_cast<uint32_t>(walk.limit));
  apb_write(IDL_REG_WALK_LIMIT_HI, static_cast<uint32_t>(walk.limit >> 32) & 0xffff);
  for (int i = 0; i < 8; i++) apb_write(IDL_REG_WALK_BUCKETS(i), walk.buckets[i]);
  apb_write(IDL_REG_WALK_CTRL, static_cast<uint32_t>(walk.op) << IDL_WALK_OP_SHIFT |
                                   static_cast<uint32_t>(walk.filter) << IDL_WALK_FILTER_SHIFT |
                                   static_cast<uint32_t>(walk.slice) << IDL_WALK_SLICE_SHIFT |
                                   static_cast<uint32_t>(walk.steal) << IDL_WALK_STEAL_SHIFT);
}

uint32_t Sim::wait_irq(uint32_t bits, uint64_t limit, const char* what) {
  const uint64_t start = now;
  for (;;) {
    const uint32_t status = apb_read(IDL_REG_IRQ_STATUS);
    if (status & bits) {
      apb_write(IDL_REG_IRQ_STATUS, status & bits);
      return status;
    }
    if (now - start > limit) {
      const uint32_t seq = apb_read(IDL_REG_SEQ_STATUS);
      fail("no %s within %llu cycles (IRQ_STATUS %#x, SEQ_STATUS %#x, SLICE_SERVICE %#x)", what,
           (unsigned long long)limit, status, seq, apb_read(IDL_REG_SLICE_SERVICE));
    }
    run(kPollGap);
  }
}

void Sim::wait_reconfig_done(uint64_t limit) { wait_irq(IDL_IRQ_RECONFIG_DONE, limit, "RECONFIG_DONE"); }

void Sim::wait_walk_done(int slice, uint64_t limit) {
  const uint64_t start = now;
  const uint32_t bit = 1u << slice;
  for (;;) {
    const uint32_t status = apb_read(IDL_REG_WALK_STATUS);
    if (status & (bit << IDL_WALK_STATUS_REFUSED_SHIFT)) fail("walk on slice %d refused (WALK_STATUS %#x)", slice, status);
    if (status & bit) break;
    if (now - start > limit) {
      fail("walk on slice %d not done within %llu cycles (WALK_STATUS %#x, SLICE_SERVICE %#x)", slice,
           (unsigned long long)limit, status, apb_read(IDL_REG_SLICE_SERVICE));
    }
    run(kPollGap);
  }
  const uint32_t irq = apb_read(IDL_REG_IRQ_STATUS);
  if (!(irq & IDL_IRQ_WALK_DONE)) fail("WALK_STATUS shows slice %d done but IRQ_STATUS %#x lacks WALK_DONE", slice, irq);
  apb_write(IDL_REG_WALK_STATUS, bit);
  // the cause stays set for walks of other slices that are done and not yet collected
  if (!(apb_read(IDL_REG_WALK_STATUS) & IDL_WALK_STATUS_DONE_MASK)) apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_WALK_DONE);
  const uint32_t busy = apb_read(IDL_REG_SLICE_SERVICE) >> IDL_SLICE_SERVICE_WALK_BUSY_SHIFT;
  if (busy & bit) fail("SLICE_SERVICE still shows a walk running on slice %d after its DONE", slice);
}

void Sim::wait_seq_idle(uint64_t limit) {
  const uint64_t start = now;
  for (;;) {
    const uint32_t status = apb_read(IDL_REG_SEQ_STATUS);
    if (!(status & IDL_SEQ_STATUS_BUSY)) return;
    if (now - start > limit) fail("sequencer still busy after %llu cycles (SEQ_STATUS %#x)", (unsigned long long)limit, status);
    run(kPollGap);
  }
}

std::vector<BucketEntry> Sim::read_bucket_table() {
  std::vector<BucketEntry> table(IDL_NUM_BUCKETS);
  for (int word = 0; word < static_cast<int>(IDL_NUM_BUCKET_TABLE_REGS); word++) {
    const uint32_t value = apb_read(IDL_REG_BUCKET_TABLE(word));
    for (int k = 0; k < 4; k++) {
      const uint32_t byte = (value >> (8 * k)) & 0xff;
      table[4 * word + k].slice = static_cast<int>(byte & IDL_BUCKET_TABLE_SLICE_MASK);
      table[4 * word + k].state = static_cast<int>((byte & IDL_BUCKET_TABLE_STATE_MASK) >> IDL_BUCKET_TABLE_STATE_SHIFT);
    }
  }
  return table;
}

BucketEntry Sim::read_bucket(int bucket) {
  const uint32_t value = apb_read(IDL_REG_BUCKET_TABLE(bucket / 4));
  const uint32_t byte = (value >> (8 * (bucket % 4))) & 0xff;
  BucketEntry entry;
  entry.slice = static_cast<int>(byte & IDL_BUCKET_TABLE_SLICE_MASK);
  entry.state = static_cast<int>((byte & IDL_BUCKET_TABLE_STATE_MASK) >> IDL_BUCKET_TABLE_STATE_SHIFT);
  return entry;
}

Usage Sim::read_usage() {
  Usage usage;
  for (int s = 0; s < opt.num_slices; s++) {
    usage.current.push_back(apb_read(IDL_REG_USAGE_CUR(s)));
    usage.last.push_back(apb_read(IDL_REG_USAGE_LAST(s)));
  }
  usage.total = apb_read(IDL_REG_USAGE_TOTAL);
  return usage;
}

void Sim::check_home_table(const char* what) {
  const std::vector<BucketEntry> table = read_bucket_table();
  for (int b = 0; b < static_cast<int>(IDL_NUM_BUCKETS); b++) {
    if (table[b].slice != b % opt.num_slices || table[b].state != IDL_BUCKET_STATE_NORMAL) {
      fail("%s: bucket %d in slice %d state %d, expected NORMAL in its home slice %d", what, b, table[b].slice,
           table[b].state, b % opt.num_slices);
    }
  }
}

size_t Sim::check_memory_latest(const std::vector<uint64_t>& lines, uint64_t t, const char* what) {
  // memory applies a write when it answers it, so the writes it has taken are waited for
  uint64_t taken[kMemPorts];
  for (int m = 0; m < kMemPorts; m++) taken[m] = mems[m].writes_taken();
  wait_until(
      [&] {
        for (int m = 0; m < kMemPorts; m++) {
          if (!mems[m].applied_through(taken[m])) return false;
        }
        return true;
      },
      5000, "memory to apply the writes it took");
  size_t checked = 0;
  for (uint64_t line : lines) {
    if (model.line_written_since(line, t)) continue;
    checked++;
    for (int b = 0; b < kLineBytes; b++) {
      const uint64_t addr = line * kLineBytes + b;
      const std::vector<uint8_t> allowed = model.committed_values(addr);
      const uint8_t got = mem_byte(addr);
      if (std::find(allowed.begin(), allowed.end(), got) == allowed.end()) {
        fail("%s: memory byte %#llx (line %#llx, bucket %d) is %02x, latest data %02x", what, (unsigned long long)addr,
             (unsigned long long)line, bucket_of(line), got, allowed.front());
      }
    }
  }
  return checked;
}

void Sim::check_final_image(int port, bool readback) {
  drain();
  if (readback) check_image_by_readback(port);
  wait_seq_idle(400000);
  const uint32_t service = in_service();
  const uint64_t start = now;
  apb_write(IDL_REG_WALK_STATUS, 0xffffffff);
  for (int s = 0; s < opt.num_slices; s++) {
    if (!((service >> s) & 1)) continue;
    WalkSpec walk;
    walk.op = IDL_WALK_OP_CLEAN;
    walk.filter = IDL_WALK_FILTER_ALL;
    walk.slice = s;
    start_walk(walk);
  }
  for (;;) {
    const uint32_t status = apb_read(IDL_REG_WALK_STATUS);
    if (status >> IDL_WALK_STATUS_REFUSED_SHIFT) fail("final image: clean walk refused (WALK_STATUS %#x)", status);
    if ((status & service) == service) break;
    if (now - start > 400000) fail("final image: clean walks not done (WALK_STATUS %#x, slices %#x)", status, service);
    run(kPollGap);
  }
  apb_write(IDL_REG_WALK_STATUS, 0xffffffff);
  apb_write(IDL_REG_IRQ_STATUS, IDL_IRQ_WALK_DONE);
  settle_memory(*this, 20000);
  const std::vector<uint64_t> lines = model.touched_lines();
  const size_t checked = check_memory_latest(lines, start, "final image after clean walks");
  if (checked != lines.size()) fail("final image: %zu of %zu lines written during the check", lines.size() - checked, lines.size());
}

void Sim::global_reset(int cycles) {
  in_reset = true;
  for (auto& m : masters) m.clear();
  for (auto& m : mems) m.reset_channels();
  // Cached data is lost, memory keeps what it took. The new base covers every line memory ever took, not
  // only those the model saw written since the last reset, so a line written back before an earlier reset
  // keeps its value.
  std::set<uint64_t> kept;
  for (uint64_t line : model.touched_lines()) kept.insert(line);
  for (const auto& m : mems) kept.insert(m.write_log.begin(), m.write_log.end());
  auto snapshot = std::make_shared<std::unordered_map<uint64_t, uint8_t>>();
  for (uint64_t line : kept) {
    for (int b = 0; b < kLineBytes; b++) (*snapshot)[line * kLineBytes + b] = mem_byte(line * kLineBytes + b);
  }
  const uint32_t seed = model.seed();
  model.rebase([snapshot, seed](uint64_t addr) {
    auto it = snapshot->find(addr);
    return it != snapshot->end() ? it->second : init_byte(addr, seed);
  });
  reset(cycles);
}

std::vector<uint64_t> bucket_lines(int bucket, int count, uint64_t from) {
  std::vector<uint64_t> lines;
  for (uint64_t line = from; static_cast<int>(lines.size()) < count; line++) {
    if (bucket_of(line) == bucket) lines.push_back(line);
  }
  return lines;
}

uint64_t slice_set_line(const Sim& sim, int slice, int set, int k, uint64_t from) {
  const uint64_t sets = static_cast<uint64_t>(sim.opt.sets);
  uint64_t line = (from / sets) * sets + static_cast<uint64_t>(set);
  if (line < from) line += sets;
  for (;; line += sets) {
    if (home_slice_of(sim, line) == slice && k-- == 0) return line;
  }
}

bool memory_quiet(const Sim& sim) {
  for (const auto& m : sim.mems) {
    if (!m.idle()) return false;
  }
  return true;
}

// The memory port may still hold writes it took from the slices after memory has answered all it was
// sent, so memory counts as settled only once it has stayed idle for longer than the port takes from a
// pick to its write address.
void settle_memory(Sim& sim, uint64_t limit) {
  constexpr uint64_t kQuietCycles = 32;
  uint64_t quiet = 0;
  const uint64_t start = sim.now;
  for (;;) {
    quiet = memory_quiet(sim) ? quiet + 1 : 0;
    if (quiet > kQuietCycles) return;
    if (sim.now - start > limit) fail("memory not idle for %llu cycles within %llu cycles", (unsigned long long)kQuietCycles, (unsigned long long)limit);
    sim.step();
  }
}

void stall_writes(Sim& sim, bool on) {
  for (auto& m : sim.mems) m.stall_writes = on;
  sim.bound_check = !on && !sim.opt.no_bound;
  if (!on) sim.bound_restart = sim.now;
}

void hold_draining(Sim& sim, int bucket, int target) {
  sim.apb_write(IDL_REG_SEQ_CTRL, 15);
  WalkSpec slow;
  slow.op = IDL_WALK_OP_CLEAN;
  slow.filter = IDL_WALK_FILTER_ALL;
  slow.slice = bucket % sim.opt.num_slices;
  slow.steal = 15;
  sim.start_walk(slow);
  stall_writes(sim, true);
  sim.move_bucket(bucket, target);
  const uint64_t start = sim.now;
  while (sim.read_bucket(bucket).state != IDL_BUCKET_STATE_DRAINING) {
    if (sim.now - start > 2000) fail("bucket %d never seen DRAINING", bucket);
  }
}

void quiesce(Sim& sim, int tail) {
  sim.drain();
  sim.wait_until([&] { return memory_quiet(sim); }, 20000, "memory idle");
  sim.run(tail);
}

TxnP finish_txn(Sim& sim, const TxnP& txn, uint64_t limit) {
  sim.submit(txn);
  sim.wait_until([&] { return txn->done; }, limit, "transaction completion");
  return txn;
}

size_t memory_writes_of(const Sim& sim, uint64_t line) {
  const auto& log = sim.mems[mem_port_of(line)].write_log;
  return static_cast<size_t>(std::count(log.begin(), log.end(), line));
}

// ---------------------------------------------------------------------------------------------------------
// background traffic

TxnP Traffic::make(Sim& sim, int port, uint64_t line, bool write) {
  const uint64_t base = line * kLineBytes;
  const int id = rng.range(0, ids - 1);
  int len = 1, size = 5, burst = kIncr;
  uint64_t addr = base;
  if (!whole_lines) {
    const int shape = rng.range(0, 9);
    if (shape < 4) {
      // whole line
    } else if (shape < 6) {
      len = 0;
      addr = base + 32 * rng.range(0, 1);
    } else if (shape < 8) {
      len = 0;
      size = 3;
      addr = base + 8 * rng.range(0, 7);
    } else if (shape < 9) {
      len = 3;
      size = 4;
      burst = kWrap;
      addr = base + 16 * rng.range(0, 3);
    } else {
      len = rng.range(0, 3);
      size = 2;
      addr = base + 4 * rng.range(0, 11);
    }
  }
  if (write) return sim.write(port, id, addr, len, size, burst, 0, rng, rng.percent(70) ? 100 : 70);
  return sim.read(port, id, addr, len, size, burst);
}

void Traffic::tick(Sim& sim) {
  if (!enabled || lines.empty() || sim.in_reset) return;
  for (int p : ports) {
    if (static_cast<int>(sim.masters[p].outstanding()) >= max_outstanding) continue;
    const uint64_t line = lines[rng.range(0, static_cast<int>(lines.size()) - 1)];
    sim.submit(make(sim, p, line, rng.percent(write_percent)));
    issued++;
  }
}

}  // namespace idl
