#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vidl_top.h"
#include "axi_beats.h"
#include "ref_mem.h"
#include "tag_model.h"

namespace idl {

constexpr int kPorts = 8;
constexpr int kMemPorts = 4;

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

// a figure missed against its target or bound, or a named soft check that failed; the test goes on
struct Miss {
  std::string name;
  std::string text;
  uint64_t excess = 0;  // completion bound only: the worst excess, with its text
  uint64_t count = 0;
};

// exit status of a test whose checks passed and that missed only figures
constexpr int kMissedStatus = 3;

[[noreturn]] void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  int range(int lo, int hi) { return lo + static_cast<int>(engine_() % static_cast<uint64_t>(hi - lo + 1)); }
  bool percent(int p) { return static_cast<int>(engine_() % 100) < p; }

 private:
  std::mt19937_64 engine_;
};

using Beat = std::array<uint8_t, kBusBytes>;

// one upstream AXI transaction and what came back
struct Txn {
  uint64_t uid = 0;
  bool write = false;
  int port = 0;
  int id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint8_t size = 5;
  uint8_t burst = kIncr;
  uint8_t user = 0;
  bool lock = false;
  uint8_t atop = 0;
  std::vector<Beat> wdata;
  std::vector<uint32_t> wstrb;

  // expectations
  bool expect_error = false;          // every beat or B is SLVERR
  std::set<uint64_t> error_lines;     // lines answered with SLVERR
  bool check_data = true;
  std::vector<uint8_t> atomic_expect;  // original bytes returned by an atomic
  bool atomic_returns = false;
  // bytes an atomic writes, registered in the model at its acceptance when atomic_model is set
  std::vector<std::pair<uint64_t, uint8_t>> atomic_written;
  bool atomic_model = false;

  // progress
  bool accepted = false;
  bool done = false;
  uint64_t t_present = 0;
  uint64_t t_accept = 0;
  uint64_t t_wlast = 0;
  uint64_t t_done = 0;
  // terms of the completion bound: lines open on every port at the address handshake, the most line
  // accesses of the other open transactions to one of its lines, and its port's response stalls
  std::vector<uint64_t> line_list;
  int bound_lines = 0;
  int bound_accesses = 0;
  uint64_t stall_at_accept = 0;
  uint64_t bound = 0;  // set at completion
  int beats_sent = 0;
  int beats_rx = 0;
  bool b_rx = false;
  bool r_rx = false;
  uint8_t bresp = 0;
  std::vector<Beat> rdata;
  std::vector<uint8_t> rresp;
  uint64_t model_write = 0;
  uint64_t piece_line = ~0ull;
  std::vector<std::pair<uint64_t, uint8_t>> piece;  // bytes of the current line seen by a read
  std::vector<std::pair<uint64_t, std::vector<uint64_t>>> seen;  // per line, in-flight writes the read showed
};
using TxnP = std::shared_ptr<Txn>;

class Sim;

class AxiMaster {
 public:
  AxiMaster() : rng_(1) {}
  void init(Sim* sim, int port, uint64_t seed);
  void push(const TxnP& txn);
  void drive(Vidl_top* top);
  void sample(Vidl_top* top);
  void clear();
  bool idle() const;
  size_t outstanding() const;
  void check_bound(uint64_t now, uint64_t init_time) const;
  // the completion bound of one transaction, checked at the cycle it completes
  void check_done(Txn& x, uint64_t now, uint64_t init_time) const;
  uint64_t bound_of(const Txn& x) const;
  // cycles past the bound at cycle now, 0 within it
  uint64_t bound_excess(const Txn& x, uint64_t now, uint64_t init_time) const;
  uint64_t oldest_live(uint64_t now) const;
  // lines of every accepted transaction not yet complete
  void add_open_lines(uint64_t& lines, std::unordered_map<uint64_t, int>& accesses) const;

  int valid_percent = 100;
  int wvalid_percent = 100;
  int rready_percent = 100;
  int bready_percent = 100;
  int max_reads = 64;
  int max_writes = 64;
  bool early_w = false;
  uint64_t r_beats = 0;
  uint64_t stalls = 0;  // cycles with rvalid or bvalid held against a low ready

 private:
  bool id_busy(int id) const;
  std::string describe(const Txn& x) const;

  Sim* sim_ = nullptr;
  int port_ = 0;
  Rng rng_;
  std::deque<TxnP> ar_queue_, aw_queue_, w_queue_;
  std::map<int, std::deque<TxnP>> reads_, writes_;
  std::vector<TxnP> live_;
  TxnP ar_cur_, aw_cur_, w_cur_;
  bool rready_ = false, bready_ = false;
  int reads_out_ = 0, writes_out_ = 0;
};

// one downstream port's channels as the memory model sees them
struct MemPins {
  bool arvalid = false, awvalid = false, wvalid = false, wlast = false, rready = false, bready = false;
  int arid = 0, awid = 0;
  uint64_t araddr = 0, arlen = 0, arsize = 0, arburst = 0, arcache = 0, arprot = 0;
  uint64_t awaddr = 0, awlen = 0, awsize = 0, awburst = 0, awcache = 0, awprot = 0;
  bool awuser = false;
  uint8_t wdata[kLineBytes] = {};
  bool wstrb[kLineBytes] = {};
  bool arready = false, awready = false, wready = false;
  bool rvalid = false, rlast = false, bvalid = false;
  int rid = 0, bid = 0;
  uint8_t rdata[kLineBytes] = {};
  uint8_t rresp = 0, bresp = 0;
};

class MemModel {
 public:
  MemModel() : rng_(1) {}
  void init(Sim* sim, int index, uint64_t seed);
  void drive(Vidl_top* top);
  void sample(Vidl_top* top);
  // the same without the design, for the model's own tests
  void drive_pins(MemPins& pins);
  void sample_pins(const MemPins& pins);
  // global reset: writes whose data memory took are applied, every other request is dropped
  void reset_channels();
  bool idle() const { return reads_.empty() && writes_.empty() && aw_wait_.empty(); }
  uint8_t byte_at(uint64_t addr) const;
  bool has_line(uint64_t line) const { return lines_.count(line) != 0; }
  bool poisoned(uint64_t line) const;
  size_t outstanding() const { return reads_.size() + writes_.size() + aw_wait_.size(); }
  // count of W beats taken so far, and whether every write among the first count of them has been applied
  uint64_t writes_taken() const { return next_order_; }
  bool applied_through(uint64_t count) const;
  // the AWID that the specification gives every write of a line
  static int awid_of(uint64_t line);

  int ready_percent = 70;
  int min_latency = 150;
  int max_latency = 300;
  bool stall_writes = false;
  bool allow_poison = false;
  // rules of the specification for the block's side
  bool distinct_arids = true;  // every outstanding read has an ARID of its own
  bool line_order = true;      // no read of a line before the B of its older writes, no write before the data of its older reads
  bool check_awid = true;      // every write carries the AWID of its line
  bool check_strobes = true;  // partial strobes only where the specification allows a write-through
  bool check_wdata = true;    // the data of each W beat is data the model knows for its write's line
  std::map<uint64_t, int> read_errors;   // line -> count of reads to answer with SLVERR
  std::map<uint64_t, int> write_errors;  // line -> count of writes to answer with SLVERR
  std::set<uint64_t> read_error_lines;   // lines whose fetch was answered with SLVERR
  uint64_t reads_done = 0, writes_done = 0;
  size_t max_outstanding = 0;
  uint64_t outstanding_sum = 0;
  std::vector<uint64_t> write_log;  // lines written, in the order memory applied them
  std::vector<uint64_t> write_time;  // cycle of each write_log entry
  std::vector<std::pair<uint64_t, uint64_t>> read_log;  // (line, cycle) of every read address taken
  std::vector<std::pair<int, uint64_t>> b_log;  // (ID, line) of every B handshake, in order
  std::vector<std::pair<uint64_t, int>> strobe_log;  // (line, strobes set) of every W beat, in order
  // every write applied: its ID, line, place in the order of W beats, the cycles of its W beat and of its
  // application, and the cycle its latency made it due
  struct Applied {
    int id;
    uint64_t line;
    uint64_t order;
    uint64_t arrival;
    uint64_t time;
    uint64_t due;
  };
  std::vector<Applied> apply_log;

 private:
  struct Pending {
    int id;
    uint64_t line;
    uint64_t due;
    uint8_t resp;
    std::array<uint8_t, kLineBytes> data;
    // writes only
    std::array<bool, kLineBytes> strobe;
    bool poison;
    bool applied;
    uint64_t order;
    uint64_t arrival;
  };
  struct AwInfo {
    int id;
    uint64_t line;
    bool poison;
    uint64_t time;
  };
  bool ready_now(bool& last_low);
  void apply_write(Pending& write);

  Sim* sim_ = nullptr;
  int index_ = 0;
  Rng rng_;
  MemPins pins_;
  std::unordered_map<uint64_t, std::array<uint8_t, kLineBytes>> lines_;
  std::unordered_map<uint64_t, bool> poison_;
  std::vector<Pending> reads_, writes_;
  std::deque<AwInfo> aw_wait_;
  std::multiset<int> live_arids_;
  std::multiset<uint64_t> read_lines_, write_lines_;
  uint64_t next_order_ = 0;
  bool arready_ = false, awready_ = false, wready_ = false;
  bool ar_low_ = false, aw_low_ = false, w_low_ = false;
  int r_cur_ = -1, b_cur_ = -1;
};

// Power controller side of one slice's Q-channel. It accepts or denies each quiescence request after a
// random delay and checks the block's side of the handshake.
class QChannelModel {
 public:
  enum State { kRun, kRequest, kStopped, kExit, kDenied, kContinue };

  QChannelModel() : rng_(1) {}
  void init(Sim* sim, int slice, uint64_t seed);
  void reset();
  void drive(Vidl_top* top);
  void sample(Vidl_top* top);
  State state() const { return state_; }
  bool qreqn_low() const { return qreqn_low_; }
  uint64_t qreqn_low_since() const { return qreqn_low_since_; }
  static const char* state_name(State state);

  int deny_percent = 0;
  int accept_delay_min = 1;
  int accept_delay_max = 40;
  int exit_delay_min = 1;
  int exit_delay_max = 40;
  uint64_t requests = 0, stops = 0, denies = 0, exits = 0;
  uint64_t stopped_at = kNever;  // cycle of the last entry into Q_STOPPED
  uint64_t requested_at = kNever;  // cycle of the last qreqn fall

 private:
  void enter(State state);

  Sim* sim_ = nullptr;
  int slice_ = 0;
  Rng rng_;
  State state_ = kRun;
  uint64_t entered_ = 0;
  uint64_t due_ = 0;
  bool decide_deny_ = false;
  bool qacceptn_ = true, qdeny_ = false;
  bool qreqn_low_ = false;
  uint64_t qreqn_low_since_ = kNever;
};

// one bucket table entry as the registers show it
struct BucketEntry {
  int slice = 0;
  int state = 0;
};

// a maintenance walk as firmware starts it
struct WalkSpec {
  int op = 1;
  int filter = 0;
  int slice = 0;
  int steal = 1;
  uint64_t base = 0;
  uint64_t limit = 0;
  std::array<uint32_t, 8> buckets{};
};

struct Usage {
  std::vector<uint32_t> current, last;
  uint32_t total = 0;
};

// random background traffic on a pool of lines, kept up by Traffic::tick once a cycle
struct Traffic {
  explicit Traffic(uint64_t seed) : rng(seed) {}
  void tick(Sim& sim);
  TxnP make(Sim& sim, int port, uint64_t line, bool write);

  Rng rng;
  std::vector<uint64_t> lines;
  std::vector<int> ports{0, 1, 2, 3, 4, 5, 6, 7};
  bool enabled = true;
  int write_percent = 50;
  int max_outstanding = 16;
  int ids = 8;
  bool whole_lines = false;  // every transaction one aligned 64-byte line
  uint64_t issued = 0;
};

struct Options {
  std::string test;
  uint32_t seed = 1;
  int num_slices = 16;
  int sets = 1024;
  uint64_t max_cycles = 2000000;
  bool verbose = false;
  bool no_bound = false;
  bool zero_init = false;
  uint64_t progress = 0;  // cycles between progress lines, 0 for none
};

class Sim {
 public:
  Sim(const Options& opt, VerilatedContext* ctx);
  ~Sim();

  void step();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& cond, uint64_t limit, const char* what);
  void reset(int cycles);
  void wait_tags_ready();
  bool idle() const;
  void drain(uint64_t limit = 400000);

  uint32_t apb_read(uint32_t addr, bool* slverr = nullptr);
  void apb_write(uint32_t addr, uint32_t data, uint8_t strb = 0xf, bool* slverr = nullptr);

  // firmware over APB
  void command(int op, int slice, int bucket);
  void power_down(int slice) { command(0, slice, 0); }
  void power_up(int slice) { command(1, slice, 0); }
  void move_bucket(int bucket, int target) { command(2, target, bucket); }
  void start_walk(const WalkSpec& walk);
  // waits for an IRQ_STATUS bit, clears it and returns the status seen
  uint32_t wait_irq(uint32_t bits, uint64_t limit, const char* what);
  void wait_reconfig_done(uint64_t limit);
  void wait_walk_done(int slice, uint64_t limit);
  void wait_seq_idle(uint64_t limit);
  std::vector<BucketEntry> read_bucket_table();
  BucketEntry read_bucket(int bucket);
  Usage read_usage();
  uint32_t in_service() { return apb_read(0x028) & 0xffff; }
  uint32_t powered() { return apb_read(0x020) & 0xffff; }
  // every bucket NORMAL in its home slice
  void check_home_table(const char* what);

  // memory holds the latest data of each line not written since t; returns the lines checked
  size_t check_memory_latest(const std::vector<uint64_t>& lines, uint64_t t, const char* what);
  // readback of every written line through the cache, then clean walks of every slice in service and the
  // downstream image against the model
  void check_final_image(int port, bool readback = true);
  // reset with traffic lost and the model rebased on memory's contents
  void global_reset(int cycles);

  // transaction builders
  TxnP read(int port, int id, uint64_t addr, int len, int size, int burst = kIncr, int user = 0);
  TxnP write(int port, int id, uint64_t addr, int len, int size, int burst, int user, Rng& rng,
             int strobe_percent = 100);
  void submit(const TxnP& txn);

  // model hooks used by the masters
  void on_aw_accept(Txn& txn);
  void on_read_beat(Txn& txn, int beat, const Beat& data, uint8_t resp);
  void on_b(Txn& txn);
  void on_done(Txn& txn);
  void on_complete(const AxiMaster& master, Txn& x);
  void on_accept(const TxnP& x) { accepted_now_.push_back(x); }
  void on_retire(const TxnP& x) { retired_now_.push_back(x); }

  // A figure against its target, or a named soft check: a miss prints one line, is recorded, and the test
  // goes on. The result line then lists every figure missed.
  bool figure(const char* name, bool met, const char* fmt, ...) __attribute__((format(printf, 4, 5)));
  // a transaction past the completion bound, by how much; counted when it completes
  void bound_missed(uint64_t excess, bool completed, const std::string& text);
  std::vector<Miss> misses;
  // a downstream write without every strobe must be a write-through that the specification names
  void check_partial_write(int port, uint64_t line, const bool* strobe);
  // every strobed byte of a downstream write holds a value that the model knows for that byte
  void check_write_data(int port, uint64_t line, const uint8_t* data, const bool* strobe);

  // readback of every line the model has seen written, through the cache
  void check_image_by_readback(int port);
  // line of the memory image (downstream contents)
  uint8_t mem_byte(uint64_t addr) const;

  Vidl_top* top;
  uint64_t now = 0;
  Options opt;
  AxiMaster masters[kPorts];
  MemModel mems[kMemPorts];
  std::vector<QChannelModel> qch;
  RefMemory model;
  Rng rng;
  bool in_reset = false;
  bool bound_check = true;
  uint64_t init_time = kNever;
  // the bound counts from here for older transactions, after a stall that broke its premise
  uint64_t bound_restart = 0;
  uint64_t completed = 0;
  uint64_t reset_end = 0;
  uint64_t reset_assertions = 0;  // clock edges in reset at which a design assertion failed
  uint64_t reset_first_edge_assertions = 0;  // the same at the first edge of a reset, before the slices' own
  std::vector<TxnP> finished;
  bool keep_finished = false;
  std::function<void()> per_cycle;

 private:
  void drive_apb();
  void sample_apb();
  void check_reset_outputs();
  void print_progress();
  void note_bucket_word(int word, uint32_t value);
  void note_apb_write(uint32_t addr, uint32_t data, uint8_t strb);
  void count_open_lines();
  Miss& miss_of(const char* name);

  uint64_t next_uid_ = 1;
  std::vector<TxnP> accepted_now_, retired_now_;
  uint64_t apb_sample_time_ = 0;
  // what makes a write-through possible: buckets that a command may have drained (all of them once the
  // policy was enabled), partitions whose allocation mask was empty at some time, and the partitions that
  // wrote each line
  std::vector<bool> drain_marked_ = std::vector<bool>(256, false);
  bool drain_all_ = false;
  std::array<uint32_t, 16> part_mask_ = make_part_masks();
  uint32_t empty_parts_ = 0;
  std::unordered_map<uint64_t, uint32_t> line_parts_;
  static std::array<uint32_t, 16> make_part_masks() {
    std::array<uint32_t, 16> masks;
    masks.fill(0xfff);
    return masks;
  }
  int apb_state_ = 0;  // 0 idle, 1 setup, 2 access, 3 done
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_rdata_ = 0;
  uint8_t apb_strb_ = 0;
  bool apb_write_ = false, apb_err_ = false;
};

const char* resp_name(int resp);

// line helpers on the reset bucket table
inline int home_slice_of(const Sim& sim, uint64_t line) { return bucket_of(line) % sim.opt.num_slices; }
inline int set_of(const Sim& sim, uint64_t line) { return static_cast<int>(line % static_cast<uint64_t>(sim.opt.sets)); }
// count lines of one bucket at or after from
std::vector<uint64_t> bucket_lines(int bucket, int count, uint64_t from);
// the k-th line at or after from whose home slice and set are given
uint64_t slice_set_line(const Sim& sim, int slice, int set, int k, uint64_t from);
bool memory_quiet(const Sim& sim);
// masters done and memory idle
void settle_memory(Sim& sim, uint64_t limit);
// memory's write channels held (and the completion bound off) or released
void stall_writes(Sim& sim, bool on);
// a move of the bucket started and seen DRAINING, kept there by a slow firmware walk of its home slice run
// first, with memory's write channels stalled
void hold_draining(Sim& sim, int bucket, int target);
// every normal way and reserve entry of the slice filled with a dirty line from base on, checked by reading back
std::vector<uint64_t> fill_slice_dirty(Sim& sim, int slice, uint64_t base);
void quiesce(Sim& sim, int tail = 200);
TxnP finish_txn(Sim& sim, const TxnP& txn, uint64_t limit = 40000);
size_t memory_writes_of(const Sim& sim, uint64_t line);

}  // namespace idl
