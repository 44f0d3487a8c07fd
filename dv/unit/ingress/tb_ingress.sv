module tb_ingress;
  import idl_pkg::*;
  import atomic_model_pkg::*;

  typedef longint unsigned u64;

  localparam int PORT = 5;
  localparam int BUS_BYTES = 32;
  localparam u64 REGION_BASE = 64'h0000_C35A_4000_0000;
  localparam int REGION_LINES = 8192;
  localparam int ATOMIC_ID_BASE = 240;
  localparam longint MAX_CYCLES = 600000;
  localparam int STALL_LIMIT = 20000;

  // one AXI transaction as the master sees it, with its predicted line requests
  class txn_c;
    int serial;
    bit write;
    bit atomic;
    bit atomic_read;
    int id;
    u64 addr;
    int len;
    int size;
    int burst;
    int user;
    int atop;
    bit err;
    u64 beats[$];
    u64 lines[$];
    logic [UP_DATA_W-1:0] wdata[$];
    logic [UP_STRB_W-1:0] wstrb[$];
    logic [LINE_BYTES-1:0] lmask[$];
    logic [LINE_W-1:0] ldata[$];
    bit line_err[$];
    int rbeat;
    int wbeat;
    int acks;
    int issued;
    bit any_err;
    bit b_done;
    bit r_done;
    logic [UP_DATA_W-1:0] atomic_old;
    longint accept_cycle;
  endclass

  class pend_c;
    bit read;
    longint due;
    txn_c txn;
    int idx;
    rdb_slot_t slot;
    wr_txn_t dut_txn;
    u64 line;
    bit atomic;
    logic [LINE_W-1:0] old_line;
  endclass

  logic clk;
  logic rst_n;

  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_SIZE_W-1:0] awsize;
  logic [AXI_BURST_W-1:0] awburst;
  logic [PART_W-1:0] awuser;
  logic [AXI_ATOP_W-1:0] awatop;
  logic wvalid;
  logic wready;
  logic [UP_DATA_W-1:0] wdata;
  logic [UP_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [AXI_RESP_W-1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [AXI_SIZE_W-1:0] arsize;
  logic [AXI_BURST_W-1:0] arburst;
  logic [PART_W-1:0] aruser;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [UP_DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic rlast;

  idl_line_req_if line_req ();
  idl_line_rsp_if line_rsp ();

  idl_ingress #(
      .PORT_INDEX(PORT)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'b0011),
      .s_axi_awprot (3'b000),
      .s_axi_awqos  (4'h0),
      .s_axi_awuser (awuser),
      .s_axi_awatop (awatop),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (1'b1),
      .s_axi_arcache(4'b0011),
      .s_axi_arprot (3'b000),
      .s_axi_arqos  (4'h0),
      .s_axi_aruser (aruser),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .line_req     (line_req),
      .line_rsp     (line_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // test state
  longint cycle;
  int checks;
  int errors;
  int serial;
  longint last_progress;

  // knobs of the current phase
  int valid_pct;
  int rready_pct;
  int bready_pct;
  int lreq_ready_pct;
  int delay_min;
  int delay_max;
  int err_pct;
  int gen_budget;
  int gen_mode;
  int write_pct;
  int max_queued;

  // master queues
  txn_c ar_q[$];
  txn_c aw_q[$];
  txn_c w_q[$];
  txn_c ar_cur;
  txn_c aw_cur;
  txn_c w_cur;
  txn_c rq[256][$];
  txn_c wq[256][$];
  txn_c rd_exp_t[$];
  int rd_exp_i[$];
  txn_c wr_exp_t[$];
  int wr_exp_i[$];
  int outstanding;
  bit atomic_id_busy[16];

  // line memory behind the request port and the master's own reference image
  byte unsigned line_mem[u64];
  byte unsigned ref_mem[u64];
  int read_lock[u64];
  bit write_lock[u64];
  pend_c pend[$];
  pend_c rsp_cur;
  bit slot_busy[RDB_SLOTS];

  // measurements
  longint lat_ar_cycle;
  longint lat_req_cycle;
  longint lat_rsp_cycle;
  longint lat_r_cycle;
  bit lat_armed;
  longint r_beats;
  longint r_first;
  longint r_last;
  longint req_count;
  longint req_first;
  longint req_last;
  int reset_cycles;
  bit expect_ready_after_reset;
  int completed;
  int cover_count[string];

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endfunction

  // contents of never written memory
  function automatic byte unsigned fill_byte(u64 a);
    u64 h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h[63:56] ^ h[31:24]);
  endfunction

  function automatic byte unsigned mem_get(u64 a);
    return line_mem.exists(a) ? line_mem[a] : fill_byte(a);
  endfunction

  function automatic byte unsigned ref_get(u64 a);
    return ref_mem.exists(a) ? ref_mem[a] : fill_byte(a);
  endfunction

  function automatic bit [7:0] tb_bucket(u64 line);
    bit [7:0] b;
    b = 0;
    for (int k = 0; k < 42; k += 8) begin
      b ^= 8'((line >> k) & 64'hff);
    end
    return b;
  endfunction

  // AXI burst address of beat i
  function automatic u64 beat_address(u64 a, int len, int size, int burst, int i);
    u64 nbytes;
    u64 aligned;
    u64 total;
    u64 lower;
    u64 r;
    nbytes  = u64'(1) << size;
    aligned = (a / nbytes) * nbytes;
    if (i == 0) begin
      return a;
    end
    if (burst == 1) begin
      return aligned + u64'(i) * nbytes;
    end
    total = nbytes * u64'(len + 1);
    lower = (a / total) * total;
    r = aligned + u64'(i) * nbytes;
    if (r >= lower + total) begin
      r -= total;
    end
    return r;
  endfunction

  // the specification's legality table for atomics
  function automatic bit atomic_refused(txn_c t);
    int value_size;
    u64 base;
    bit compare;
    compare = (t.atop == 6'h31);
    if (!((t.atop >> 4) == 1 || (t.atop >> 4) == 2 || t.atop == 6'h30 || compare)) begin
      return 1;
    end
    if (t.len != 0 || !(t.burst == 1 || t.burst == 2)) begin
      return 1;
    end
    if (compare ? (t.size < 1 || t.size > 5) : (t.size > 3)) begin
      return 1;
    end
    value_size = compare ? t.size - 1 : t.size;
    if (t.addr % (u64'(1) << value_size) != 0) begin
      return 1;
    end
    base = t.addr & ~((u64'(1) << t.size) - 1);
    for (u64 b = base; b < base + (u64'(1) << t.size); b++) begin
      if (!t.wstrb[0][b%BUS_BYTES]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit predict_error(txn_c t);
    if (t.write && t.atop != 0) begin
      return atomic_refused(t);
    end
    if (t.size > 5) begin
      return 1;
    end
    if (t.burst == 0 || t.burst == 3) begin
      return 1;
    end
    if (t.burst == 2) begin
      if (!(t.len == 1 || t.len == 3 || t.len == 7 || t.len == 15)) begin
        return 1;
      end
      if (t.addr % (u64'(1) << t.size) != 0) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // beats, line order and gathered write lines from the master's view
  function automatic void predict(txn_c t);
    u64 l;
    int found;
    t.err = predict_error(t);
    t.atomic = t.write && (t.atop != 0);
    t.atomic_read = t.atomic && ((t.atop >> 4) == 2 || t.atop == 6'h30 || t.atop == 6'h31);
    t.beats.delete();
    t.lines.delete();
    t.lmask.delete();
    t.ldata.delete();
    t.line_err.delete();
    if (t.err) begin
      return;
    end
    for (int i = 0; i <= t.len; i++) begin
      t.beats.push_back(beat_address(t.addr, t.len, t.size, t.burst, i));
    end
    if (t.atomic) begin
      // one line with the whole container
      u64 base;
      base = t.addr & ~((u64'(1) << t.size) - 1);
      t.lines.push_back(t.addr >> 6);
      t.lmask.push_back('0);
      t.ldata.push_back('0);
      for (u64 b = base; b < base + (u64'(1) << t.size); b++) begin
        t.lmask[0][b%64] = 1'b1;
        t.ldata[0][(b%64)*8+:8] = t.wdata[0][(b%BUS_BYTES)*8+:8];
      end
    end else if (!t.write) begin
      foreach (t.beats[i]) begin
        l = t.beats[i] >> 6;
        found = 0;
        foreach (t.lines[j]) begin
          if (t.lines[j] == l) begin
            found = 1;
          end
        end
        if (!found) begin
          t.lines.push_back(l);
        end
      end
    end else begin
      for (int i = t.len; i >= 0; i--) begin
        l = t.beats[i] >> 6;
        found = 0;
        foreach (t.lines[j]) begin
          if (t.lines[j] == l) begin
            found = 1;
          end
        end
        if (!found) begin
          t.lines.push_front(l);
        end
      end
      foreach (t.lines[j]) begin
        t.lmask.push_back('0);
        t.ldata.push_back('0);
      end
      for (int i = 0; i <= t.len; i++) begin
        u64 a;
        u64 nbytes;
        u64 top;
        nbytes = u64'(1) << t.size;
        a = t.beats[i];
        top = (a / nbytes) * nbytes + nbytes;
        for (u64 b = a; b < top; b++) begin
          int lane;
          lane = int'(b % BUS_BYTES);
          if (t.wstrb[i][lane]) begin
            foreach (t.lines[j]) begin
              if (t.lines[j] == (b >> 6)) begin
                t.lmask[j][b%64] = 1'b1;
                t.ldata[j][(b%64)*8+:8] = t.wdata[i][lane*8+:8];
              end
            end
          end
        end
      end
    end
    foreach (t.lines[j]) begin
      t.line_err.push_back(0);
    end
  endfunction

  function automatic bit lines_free(txn_c t);
    foreach (t.lines[j]) begin
      if (write_lock.exists(t.lines[j])) begin
        return 0;
      end
      if (t.write && read_lock.exists(t.lines[j])) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic void take_locks(txn_c t);
    foreach (t.lines[j]) begin
      if (t.write) begin
        write_lock[t.lines[j]] = 1;
      end else if (read_lock.exists(t.lines[j])) begin
        read_lock[t.lines[j]]++;
      end else begin
        read_lock[t.lines[j]] = 1;
      end
    end
  endfunction

  function automatic void drop_locks(txn_c t);
    foreach (t.lines[j]) begin
      if (t.write) begin
        write_lock.delete(t.lines[j]);
      end else if (read_lock.exists(t.lines[j])) begin
        read_lock[t.lines[j]]--;
        if (read_lock[t.lines[j]] == 0) begin
          read_lock.delete(t.lines[j]);
        end
      end
    end
  endfunction

  function automatic logic [UP_DATA_W-1:0] random_data();
    logic [UP_DATA_W-1:0] d;
    for (int k = 0; k < UP_DATA_W / 32; k++) begin
      d[k*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic u64 random_address();
    u64 a;
    if ($urandom_range(0, 99) < 8) begin
      a = {$urandom, $urandom} & 64'h0000_7fff_ffff_ffff;
    end else begin
      a = REGION_BASE + u64'($urandom_range(0, REGION_LINES - 1)) * 64 +
          u64'($urandom_range(0, 63));
    end
    return a;
  endfunction

  // an address shortly below a boundary at bit 12 to 46, so that a burst from it carries through
  // every address bit from bit 9 up to the boundary
  function automatic u64 carry_address();
    int boundary_bit;
    u64 boundary;
    u64 below;
    boundary_bit = $urandom_range(12, 46);
    boundary = {$urandom, $urandom} & 64'h0000_7fff_ffff_ffff;
    boundary = ((boundary >> boundary_bit) | 1) << boundary_bit;
    if ($urandom_range(0, 3) == 0) begin
      below = u64'($urandom_range(1, 64));
    end else begin
      below = u64'($urandom_range(1, 4096));
    end
    return boundary - below;
  endfunction

  // one random transaction of the current mode, or null when its lines are busy
  function automatic txn_c make_txn(bit write);
    txn_c t;
    int   kind;
    t = new();
    t.write = write;
    t.user = $urandom_range(0, 15);
    t.atop = 0;
    t.id = $urandom_range(0, 23);
    t.addr = random_address();
    t.size = 5;
    t.len = 0;
    t.burst = 1;
    if (gen_mode == 1) begin
      // single-line full reads over many IDs
      t.id   = $urandom_range(0, 63);
      t.addr = REGION_BASE + u64'($urandom_range(0, REGION_LINES - 1)) * 64;
      t.len  = 1;
    end else if (gen_mode == 2) begin
      // one long aligned read
      t.addr = REGION_BASE + u64'($urandom_range(0, 63)) * 4096;
      t.len  = 255;
    end else if (gen_mode == 4) begin
      // INCR bursts across a carry into the upper address bits
      t.addr  = carry_address();
      t.size  = ($urandom_range(0, 3) != 0) ? 5 : $urandom_range(0, 5);
      t.len   = $urandom_range(0, 255);
    end else begin
      kind   = (gen_mode == 3) ? 99 : $urandom_range(0, 99);
      t.size = ($urandom_range(0, 1) != 0) ? 5 : $urandom_range(0, 5);
      if (kind < 72) begin
        t.burst = 1;
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3, 4, 5: t.len = $urandom_range(0, 3);
          6, 7, 8: t.len = $urandom_range(4, 31);
          default: t.len = $urandom_range(32, 255);
        endcase
      end else if (kind < 86) begin
        t.burst = 2;
        case ($urandom_range(
            0, 3
        ))
          0: t.len = 1;
          1: t.len = 3;
          2: t.len = 7;
          default: t.len = 15;
        endcase
        t.addr = t.addr & ~((u64'(1) << t.size) - 1);
      end else if (kind < 89) begin
        t.burst = 2;
        t.len   = $urandom_range(0, 20);
        if (t.len == 1 || t.len == 3 || t.len == 7 || t.len == 15) begin
          t.addr = t.addr | 1;
          t.size = 3;
        end
      end else if (kind < 92) begin
        t.burst = 0;
        t.len   = $urandom_range(0, 15);
      end else if (kind < 94) begin
        t.burst = 3;
        t.len   = $urandom_range(0, 7);
      end else if (kind < 96) begin
        t.burst = 1;
        t.size  = $urandom_range(6, 7);
        t.len   = $urandom_range(0, 7);
      end else if (write) begin
        // atomics use IDs that nothing else has outstanding
        int slot;
        slot = $urandom_range(0, 15);
        if (atomic_id_busy[slot]) begin
          return null;
        end
        t.id = ATOMIC_ID_BASE + slot;
        case ($urandom_range(
            0, 4
        ))
          0: t.atop = 6'h10 | $urandom_range(0, 7);
          1: t.atop = 6'h20 | $urandom_range(0, 7);
          2: t.atop = 6'h30;
          3: t.atop = 6'h31;
          default: t.atop = $urandom_range(1, 63);
        endcase
        t.len  = ($urandom_range(0, 3) == 0) ? 1 : 0;
        t.size = $urandom_range(0, 5);
        t.burst = $urandom_range(0, 3);
        if ($urandom_range(0, 3) != 0) begin
          t.burst = 1;
          t.addr  = t.addr & ~((u64'(1) << (t.atop == 6'h31 && t.size > 0 ? t.size - 1 : t.size)) - 1);
        end
      end else begin
        t.burst = 1;
        t.len   = $urandom_range(0, 3);
      end
    end
    if (write) begin
      for (int i = 0; i <= t.len; i++) begin
        t.wdata.push_back(random_data());
        case ($urandom_range(
            0, 5
        ))
          0: t.wstrb.push_back($urandom);
          1: t.wstrb.push_back('0);
          default: t.wstrb.push_back('1);
        endcase
      end
    end
    predict(t);
    if (!lines_free(t)) begin
      return null;
    end
    take_locks(t);
    if (t.atomic) begin
      atomic_id_busy[t.id-ATOMIC_ID_BASE] = 1;
    end
    // an atomic acts on the reference image now, and its old half is the expected R beat
    if (t.atomic && !t.err) begin
      line_t old_line;
      result_t result;
      for (int b = 0; b < 64; b++) begin
        old_line[b*8+:8] = ref_get(t.lines[0] * 64 + u64'(b));
      end
      result = apply(old_line, 6'(t.atop), t.size, int'(t.addr % 64), t.ldata[0]);
      for (int b = 0; b < 64; b++) begin
        if (result.written[b]) begin
          ref_mem[t.lines[0]*64+u64'(b)] = result.new_line[b*8+:8];
        end
      end
      t.atomic_old = old_line[(t.addr%64>=32)*UP_DATA_W+:UP_DATA_W];
    end
    // writes land in the reference image now; no other access to their lines is in flight
    if (t.write && !t.err && !t.atomic) begin
      foreach (t.lines[j]) begin
        for (int b = 0; b < 64; b++) begin
          if (t.lmask[j][b]) begin
            ref_mem[t.lines[j]*64+u64'(b)] = t.ldata[j][b*8+:8];
          end
        end
      end
    end
    t.serial = serial++;
    return t;
  endfunction

  function automatic void generate_traffic();
    txn_c t;
    bit   write;
    if (gen_budget <= 0 || ar_q.size() + aw_q.size() >= 4 || outstanding >= max_queued) begin
      return;
    end
    write = ($urandom_range(0, 99) < write_pct);
    t = make_txn(write);
    if (t == null) begin
      return;
    end
    gen_budget--;
    outstanding++;
    if (write) begin
      aw_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
  endfunction

  function automatic void count(string what);
    if (cover_count.exists(what)) begin
      cover_count[what]++;
    end else begin
      cover_count[what] = 1;
    end
  endfunction

  // scenario tally of completed transactions
  function automatic void tally(txn_c t);
    string dir;
    u64 nbytes;
    dir = t.write ? "write" : "read";
    nbytes = u64'(1) << t.size;
    if (t.atomic) begin
      count(t.atomic_read ? "atomic with R beat" : "atomic without R beat");
      count(t.err ? "atomic refused" : "atomic performed");
      return;
    end
    if (t.err) begin
      count({dir, " error-only"});
      return;
    end
    if (t.burst == 2 && t.lines.size() > 1 && t.addr % 64 != 0) begin
      count({dir, " wrap back into its first line"});
    end else if (t.burst == 2 && t.lines.size() > 1) begin
      count({dir, " wrap over lines"});
    end else if (t.burst == 2) begin
      count({dir, " wrap inside one line"});
    end
    if (t.size < 5) begin
      count({dir, " narrow"});
    end
    if (t.addr % nbytes != 0) begin
      count({dir, " unaligned start"});
    end
    if ((t.addr >> 12) != (t.beats[t.len] >> 12)) begin
      count({dir, " crossing 4 KiB"});
    end
    if ((t.addr >> 41) != (t.beats[t.len] >> 41)) begin
      count({dir, " carrying into address bit 41"});
    end
    if (t.len > 0 && (t.addr >> 17) != (t.beats[1] >> 17)) begin
      count({dir, " carrying past address bit 16 on its first beat"});
    end
    if (t.lines.size() > RDB_SLOTS) begin
      count({dir, " over 64 lines"});
    end
    foreach (t.line_err[j]) begin
      if (t.line_err[j]) begin
        count({dir, " line with error"});
      end
    end
    if (t.write && t.any_err) begin
      count("write acknowledged with error");
    end
    foreach (t.lmask[j]) begin
      if (t.lmask[j] == '0) begin
        count("write line with empty mask");
      end
    end
  endfunction

  function automatic void finish_txn(txn_c t);
    tally(t);
    drop_locks(t);
    if (t.atomic) begin
      atomic_id_busy[t.id-ATOMIC_ID_BASE] = 0;
    end
    outstanding--;
    completed++;
    last_progress = cycle;
  endfunction

  // read data channel against the reference
  function automatic void check_r();
    txn_c t;
    u64 a;
    int li;
    logic [UP_DATA_W-1:0] expect_data;
    if (rq[rid].size() == 0) begin
      fail($sformatf("R beat for ID %0d with nothing outstanding", rid));
      return;
    end
    t = rq[rid][0];
    r_beats++;
    if (r_first < 0) begin
      r_first = cycle;
    end
    r_last = cycle;
    if (lat_armed && lat_r_cycle < 0) begin
      lat_r_cycle = cycle;
    end
    if (t.write && (t.err || t.any_err)) begin
      check(rresp == RESP_SLVERR && rdata == '0 && rlast, $sformatf("atomic %0d R beat", t.serial));
      void'(rq[rid].pop_front());
      t.r_done = 1;
      if (t.b_done) begin
        finish_txn(t);
      end
      return;
    end
    if (t.write) begin
      check(t.acks == 1, $sformatf("atomic %0d R beat before its answer", t.serial));
      check(rresp == RESP_OKAY && rlast, $sformatf("atomic %0d R beat response", t.serial));
      check(rdata == t.atomic_old, $sformatf(
            "atomic %0d R data %h expected %h", t.serial, rdata, t.atomic_old));
      count("atomic performed with R beat");
      void'(rq[rid].pop_front());
      t.r_done = 1;
      if (t.b_done) begin
        finish_txn(t);
      end
      return;
    end
    check(rlast == (t.rbeat == t.len), $sformatf("read %0d beat %0d RLAST", t.serial, t.rbeat));
    if (t.err) begin
      check(rresp == RESP_SLVERR && rdata == '0, $sformatf(
            "read %0d beat %0d error reply", t.serial, t.rbeat));
    end else begin
      a  = t.beats[t.rbeat];
      li = -1;
      foreach (t.lines[j]) begin
        if (t.lines[j] == (a >> 6)) begin
          li = j;
        end
      end
      if (t.line_err[li]) begin
        check(rresp == RESP_SLVERR, $sformatf(
              "read %0d beat %0d RRESP of failed line", t.serial, t.rbeat));
      end else begin
        for (int k = 0; k < BUS_BYTES; k++) begin
          expect_data[k*8+:8] = ref_get((a & ~u64'(31)) + u64'(k));
        end
        check(rresp == RESP_OKAY, $sformatf("read %0d beat %0d RRESP", t.serial, t.rbeat));
        check(rdata == expect_data, $sformatf(
              "read %0d beat %0d addr %h data %h expected %h",
              t.serial,
              t.rbeat,
              a,
              rdata,
              expect_data
              ));
      end
    end
    t.rbeat++;
    if (rlast || t.rbeat > t.len) begin
      void'(rq[rid].pop_front());
      finish_txn(t);
    end
  endfunction

  function automatic void check_b();
    txn_c t;
    bit   exp_err;
    if (wq[bid].size() == 0) begin
      fail($sformatf("B for ID %0d with nothing outstanding", bid));
      return;
    end
    t = wq[bid][0];
    void'(wq[bid].pop_front());
    exp_err = t.err || t.any_err;
    check(t.wbeat == t.len + 1, $sformatf("write %0d B before its last W beat", t.serial));
    check(t.acks == t.lines.size(), $sformatf(
          "write %0d B with %0d of %0d lines acknowledged", t.serial, t.acks, t.lines.size()));
    check(bresp == (exp_err ? RESP_SLVERR : RESP_OKAY), $sformatf(
          "write %0d BRESP %0d", t.serial, bresp));
    t.b_done = 1;
    if (!t.atomic_read || t.r_done) begin
      finish_txn(t);
    end
  endfunction

  // line requests against the predicted split order
  function automatic void take_line_request(line_req_t req);
    txn_c t;
    int li;
    pend_c p;
    req_count++;
    if (req_first < 0) begin
      req_first = cycle;
    end
    req_last = cycle;
    if (lat_armed && lat_req_cycle < 0) begin
      lat_req_cycle = cycle;
    end
    check(req.port == port_idx_t'(PORT), "line request port");
    check(req.bucket == tb_bucket(u64'(req.line)), "line request bucket");
    p = new();
    p.due = cycle + $urandom_range(delay_min, delay_max);
    p.line = u64'(req.line);
    if (req.op == LREQ_READ) begin
      if (rd_exp_t.size() == 0) begin
        fail($sformatf("unexpected read line %h", req.line));
        return;
      end
      t  = rd_exp_t.pop_front();
      li = rd_exp_i.pop_front();
      check(u64'(req.line) == t.lines[li], $sformatf(
            "read %0d line %0d is %h, expected %h", t.serial, li, req.line, t.lines[li]));
      check(req.part == part_t'(t.user), "read line partition");
      check(!slot_busy[req.slot], $sformatf("read slot %0d reused while busy", req.slot));
      slot_busy[req.slot] = 1;
      p.read = 1;
      p.slot = req.slot;
    end else if (req.op == LREQ_WRITE) begin
      if (wr_exp_t.size() == 0) begin
        fail($sformatf("unexpected write line %h", req.line));
        return;
      end
      t  = wr_exp_t.pop_front();
      li = wr_exp_i.pop_front();
      check(u64'(req.line) == t.lines[li], $sformatf(
            "write %0d line %0d is %h, expected %h", t.serial, li, req.line, t.lines[li]));
      check(req.part == part_t'(t.user), "write line partition");
      check(req.mask == t.lmask[li], $sformatf(
            "write %0d line %0d mask %h, expected %h", t.serial, li, req.mask, t.lmask[li]));
      for (int b = 0; b < 64; b++) begin
        if (req.mask[b]) begin
          check(req.data[b*8+:8] == t.ldata[li][b*8+:8], $sformatf(
                "write %0d line %0d byte %0d", t.serial, li, b));
          line_mem[u64'(req.line)*64+u64'(b)] = req.data[b*8+:8];
        end
      end
      p.read = 0;
      p.dut_txn = req.txn;
      t.issued++;
    end else if (req.op == LREQ_ATOMIC) begin
      line_t old_line;
      result_t result;
      if (wr_exp_t.size() == 0) begin
        fail($sformatf("unexpected atomic line %h", req.line));
        return;
      end
      t  = wr_exp_t.pop_front();
      li = wr_exp_i.pop_front();
      check(t.atomic && !t.err, $sformatf("atomic line %h for a refused or plain write", req.line));
      check(u64'(req.line) == t.lines[li], $sformatf(
            "atomic %0d line is %h, expected %h", t.serial, req.line, t.lines[li]));
      check(req.part == part_t'(t.user), "atomic line partition");
      check(req.mask == t.lmask[li], $sformatf(
            "atomic %0d mask %h, expected %h", t.serial, req.mask, t.lmask[li]));
      check(req.atomic.atop == AXI_ATOP_W'(t.atop) && req.atomic.size == AXI_SIZE_W'(t.size) &&
            req.atomic.offset == OFFSET_W'(t.addr % 64), $sformatf("atomic %0d descriptor", t.serial));
      for (int b = 0; b < 64; b++) begin
        if (req.mask[b]) begin
          check(req.data[b*8+:8] == t.ldata[li][b*8+:8], $sformatf(
                "atomic %0d operand byte %0d", t.serial, b));
        end
        old_line[b*8+:8] = mem_get(u64'(req.line) * 64 + u64'(b));
      end
      result = apply(old_line, req.atomic.atop, int'(req.atomic.size), int'(req.atomic.offset),
                     req.data);
      for (int b = 0; b < 64; b++) begin
        if (result.written[b]) begin
          line_mem[u64'(req.line)*64+u64'(b)] = result.new_line[b*8+:8];
        end
      end
      p.read = 0;
      p.atomic = 1;
      p.old_line = old_line;
      p.dut_txn = req.txn;
      t.issued++;
    end else begin
      fail("line request opcode");
      return;
    end
    p.txn = t;
    p.idx = li;
    pend.push_back(p);
  endfunction

  // response port: one due response per cycle, picked at random
  task automatic present_response();
    int due[$];
    int pick;
    pend_c p;
    line_rsp_t rsp;
    rsp_cur = null;
    foreach (pend[k]) begin
      if (pend[k].due <= cycle) begin
        due.push_back(k);
      end
    end
    if (due.size() == 0) begin
      line_rsp.valid <= 1'b0;
      return;
    end
    pick = due[$urandom_range(0, due.size()-1)];
    p = pend[pick];
    pend.delete(pick);
    rsp = '0;
    rsp.port = port_idx_t'(PORT);
    rsp.error = ($urandom_range(0, 999) < err_pct);
    if (p.read) begin
      rsp.kind = LRSP_READ;
      rsp.slot = p.slot;
      for (int b = 0; b < 64; b++) begin
        rsp.data[b*8+:8] = mem_get(p.line * 64 + u64'(b));
      end
      if (rsp.error) begin
        rsp.data = {random_data(), random_data()};
        p.txn.line_err[p.idx] = 1;
      end
      slot_busy[p.slot] = 0;
    end else begin
      rsp.kind = p.atomic ? LRSP_ATOMIC : LRSP_WRITE;
      rsp.txn  = p.dut_txn;
      rsp.data = p.atomic ? p.old_line : '0;
      if (rsp.error) begin
        p.txn.any_err = 1;
      end
      p.txn.acks++;
    end
    rsp_cur = p;
    line_rsp.valid <= 1'b1;
    line_rsp.rsp   <= rsp;
  endtask

  task automatic drive_ar(txn_c t);
    arvalid <= 1'b1;
    arid <= AXI_ID_W'(t.id);
    araddr <= ADDR_W'(t.addr);
    arlen <= AXI_LEN_W'(t.len);
    arsize <= AXI_SIZE_W'(t.size);
    arburst <= AXI_BURST_W'(t.burst);
    aruser <= PART_W'(t.user);
  endtask

  task automatic drive_aw(txn_c t);
    awvalid <= 1'b1;
    awid <= AXI_ID_W'(t.id);
    awaddr <= ADDR_W'(t.addr);
    awlen <= AXI_LEN_W'(t.len);
    awsize <= AXI_SIZE_W'(t.size);
    awburst <= AXI_BURST_W'(t.burst);
    awuser <= PART_W'(t.user);
    awatop <= AXI_ATOP_W'(t.atop);
    w_q.push_back(t);
  endtask

  function automatic void on_ar_accept(txn_c t);
    t.accept_cycle = cycle;
    rq[t.id].push_back(t);
    foreach (t.lines[j]) begin
      rd_exp_t.push_back(t);
      rd_exp_i.push_back(j);
    end
    if (lat_armed && lat_ar_cycle < 0) begin
      lat_ar_cycle = cycle;
    end
  endfunction

  function automatic void on_aw_accept(txn_c t);
    t.accept_cycle = cycle;
    wq[t.id].push_back(t);
    if (t.atomic_read) begin
      rq[t.id].push_back(t);
    end
    foreach (t.lines[j]) begin
      wr_exp_t.push_back(t);
      wr_exp_i.push_back(j);
    end
  endfunction

  // everything in flight is lost at reset; memory keeps what was written
  function automatic void drop_all();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    ar_cur = null;
    aw_cur = null;
    w_cur  = null;
    for (int i = 0; i < 256; i++) begin
      rq[i].delete();
      wq[i].delete();
    end
    rd_exp_t.delete();
    rd_exp_i.delete();
    wr_exp_t.delete();
    wr_exp_i.delete();
    pend.delete();
    rsp_cur = null;
    read_lock.delete();
    write_lock.delete();
    foreach (slot_busy[s]) begin
      slot_busy[s] = 0;
    end
    foreach (atomic_id_busy[k]) begin
      atomic_id_busy[k] = 0;
    end
    outstanding = 0;
    ref_mem = line_mem;
  endfunction

  task automatic idle_inputs();
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    rready <= 1'b0;
    bready <= 1'b0;
    line_req.ready <= 1'b0;
    line_rsp.valid <= 1'b0;
  endtask

  // one clock of the master, the memory and the checks
  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      fail("cycle watchdog expired");
      $fatal(1, "watchdog");
    end
    if (outstanding > 0 && cycle - last_progress > STALL_LIMIT) begin
      fail($sformatf("no completion for %0d cycles with %0d outstanding", STALL_LIMIT, outstanding
           ));
      $fatal(1, "hang");
    end

    if (!rst_n) begin
      check(!arready && !awready && !wready && !line_rsp.ready, "ready asserted in reset");
    end else begin
      if (expect_ready_after_reset) begin
        check(arready && awready, "ready in the first cycle after reset");
        expect_ready_after_reset = 0;
      end
      if (line_rsp.valid) begin
        check(line_rsp.ready, "line response not taken");
        if (lat_armed && lat_rsp_cycle < 0 && rsp_cur != null && rsp_cur.read) begin
          lat_rsp_cycle = cycle;
        end
      end
      if (arvalid && arready) begin
        on_ar_accept(ar_cur);
        ar_cur = null;
      end
      if (awvalid && awready) begin
        on_aw_accept(aw_cur);
        aw_cur = null;
      end
      if (wvalid && wready) begin
        w_cur.wbeat++;
        if (w_cur.wbeat > w_cur.len) begin
          w_cur = null;
        end
      end
      if (rvalid && rready) begin
        check_r();
      end
      if (bvalid && bready) begin
        check_b();
      end
      if (line_req.valid && line_req.ready) begin
        take_line_request(line_req.req);
      end
    end

    // reset sequencing
    if (reset_cycles > 0) begin
      reset_cycles--;
      rst_n <= 1'b0;
      idle_inputs();
      drop_all();
      if (reset_cycles == 0) begin
        // release, and start a read and a write in the very first cycle out of reset
        txn_c r;
        txn_c w;
        rst_n <= 1'b1;
        gen_mode = 0;
        r = make_txn(0);
        w = make_txn(1);
        if (r != null) begin
          outstanding++;
          ar_cur = r;
          drive_ar(r);
        end
        if (w != null) begin
          outstanding++;
          aw_cur = w;
          drive_aw(w);
          w_cur = w_q.pop_front();
          wvalid <= 1'b1;
          wdata  <= w.wdata[0];
          wstrb  <= w.wstrb[0];
          wlast  <= (w.len == 0);
        end
        expect_ready_after_reset = (r != null) && (w != null);
        last_progress = cycle;
      end
      return;
    end

    generate_traffic();

    // address channels
    if (ar_cur == null) begin
      if (ar_q.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
        ar_cur = ar_q.pop_front();
        drive_ar(ar_cur);
      end else begin
        arvalid <= 1'b0;
      end
    end
    if (aw_cur == null) begin
      if (aw_q.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
        aw_cur = aw_q.pop_front();
        drive_aw(aw_cur);
      end else begin
        awvalid <= 1'b0;
      end
    end

    // write data follows the address order, possibly ahead of its address
    if (!(wvalid && !wready)) begin
      if (w_cur == null && w_q.size() > 0) begin
        w_cur = w_q.pop_front();
      end
      if (w_cur != null && $urandom_range(0, 99) < valid_pct) begin
        wvalid <= 1'b1;
        wdata  <= w_cur.wdata[w_cur.wbeat];
        wstrb  <= w_cur.wstrb[w_cur.wbeat];
        wlast  <= (w_cur.wbeat == w_cur.len);
      end else begin
        wvalid <= 1'b0;
      end
    end

    rready <= ($urandom_range(0, 99) < rready_pct);
    bready <= ($urandom_range(0, 99) < bready_pct);
    line_req.ready <= ($urandom_range(0, 99) < lreq_ready_pct);
    present_response();
  endtask

  task automatic drain(int limit);
    int n;
    n = 0;
    while ((outstanding > 0 || gen_budget > 0) && n < limit) begin
      step();
      n++;
    end
    check(outstanding == 0, $sformatf("drain left %0d transactions outstanding", outstanding));
  endtask

  function automatic void set_knobs(int valid, int rr, int br, int lr, int dmin, int dmax, int err);
    valid_pct = valid;
    rready_pct = rr;
    bready_pct = br;
    lreq_ready_pct = lr;
    delay_min = dmin;
    delay_max = dmax;
    err_pct = err;
  endfunction

  function automatic void compare_memory();
    int diffs;
    diffs = 0;
    foreach (line_mem[a]) begin
      if (ref_get(a) != line_mem[a]) begin
        diffs++;
      end
    end
    foreach (ref_mem[a]) begin
      if (mem_get(a) != ref_mem[a]) begin
        diffs++;
      end
    end
    check(diffs == 0, $sformatf("memory image differs from the reference in %0d bytes", diffs));
  endfunction

  string cover_names[] = '{
      "read wrap back into its first line",
      "write wrap back into its first line",
      "read wrap over lines",
      "write wrap over lines",
      "read wrap inside one line",
      "write wrap inside one line",
      "read narrow",
      "write narrow",
      "read unaligned start",
      "write unaligned start",
      "read crossing 4 KiB",
      "write crossing 4 KiB",
      "write carrying into address bit 41",
      "write carrying past address bit 16 on its first beat",
      "read over 64 lines",
      "write over 64 lines",
      "read error-only",
      "write error-only",
      "read line with error",
      "write acknowledged with error",
      "write line with empty mask",
      "atomic with R beat",
      "atomic without R beat",
      "atomic performed with R beat",
      "atomic performed",
      "atomic refused",
      "reset in traffic"
  };

  initial begin
    int start;
    cycle = 0;
    checks = 0;
    errors = 0;
    serial = 0;
    completed = 0;
    outstanding = 0;
    last_progress = 0;
    reset_cycles = 0;
    expect_ready_after_reset = 0;
    gen_budget = 0;
    gen_mode = 0;
    write_pct = 50;
    max_queued = 1000;
    lat_armed = 0;
    r_first = -1;
    req_first = -1;
    rst_n = 1'b0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    line_req.ready = 1'b0;
    line_rsp.valid = 1'b0;
    line_rsp.rsp = '0;
    set_knobs(100, 100, 100, 100, 1, 1, 0);
    repeat (4) step();
    rst_n <= 1'b1;
    step();

    // unloaded latency of one read
    lat_armed = 1;
    lat_ar_cycle = -1;
    lat_req_cycle = -1;
    lat_r_cycle = -1;
    lat_rsp_cycle = -1;
    gen_mode = 1;
    write_pct = 0;
    gen_budget = 1;
    set_knobs(100, 100, 100, 100, 3, 3, 0);
    drain(200);
    lat_armed = 0;
    $display("latency: AR accept to line request %0d cycles, AR accept to first R beat %0d cycles",
             lat_req_cycle - lat_ar_cycle, lat_r_cycle - lat_ar_cycle);
    check(lat_req_cycle - lat_ar_cycle <= 2, "AR accept to line request within 2 cycles");
    check(lat_r_cycle - lat_rsp_cycle == 1, "line response to first R beat in 1 cycle");

    // sustained single-line reads over many IDs
    r_beats = 0;
    r_first = -1;
    gen_mode = 1;
    write_pct = 0;
    gen_budget = 1000;
    max_queued = 64;
    set_knobs(100, 100, 100, 100, 20, 20, 0);
    drain(20000);
    $display("throughput: %0d R beats in %0d cycles", r_beats, r_last - r_first + 1);
    check(r_beats * 100 >= (r_last - r_first + 1) * 97,
          "one R beat per cycle on single-line reads");

    // a long read splits one line per cycle
    req_count  = 0;
    req_first  = -1;
    gen_mode   = 2;
    gen_budget = 1;
    set_knobs(100, 0, 100, 100, 40, 40, 0);
    repeat (60) step();
    $display("split: %0d line requests in %0d cycles", req_count, req_last - req_first + 1);
    check(req_count >= 48 && req_count == req_last - req_first + 1, "one line request per cycle");
    set_knobs(100, 100, 100, 100, 40, 40, 0);
    drain(2000);

    // random traffic with backpressure and errors
    gen_mode   = 0;
    write_pct  = 50;
    max_queued = 96;
    gen_budget = 1500;
    set_knobs(70, 70, 70, 80, 1, 40, 20);
    drain(200000);
    compare_memory();

    gen_budget = 1000;
    set_knobs(100, 30, 40, 50, 1, 80, 20);
    drain(200000);
    compare_memory();

    // atomics alone, back to back on many IDs
    gen_mode   = 3;
    write_pct  = 100;
    gen_budget = 400;
    set_knobs(100, 60, 60, 80, 1, 30, 10);
    drain(100000);
    compare_memory();
    gen_mode = 0;
    write_pct = 50;

    // reset in mid-traffic, twice, then traffic again
    for (int k = 0; k < 2; k++) begin
      gen_budget = 600;
      set_knobs(90, 80, 80, 90, 1, 30, 10);
      start = completed;
      while (completed - start < 150) begin
        step();
      end
      reset_cycles = 3 + k;
      count("reset in traffic");
      while (reset_cycles > 0) begin
        step();
      end
      gen_budget = 200;
      drain(100000);
      compare_memory();
    end

    // bursts across carries into the upper address bits, after the phases above so that their
    // stimulus stays as it was
    gen_mode   = 4;
    write_pct  = 70;
    gen_budget = 400;
    set_knobs(90, 80, 80, 90, 1, 30, 10);
    drain(200000);
    compare_memory();

    $display("%0d transactions completed, %0d cycles", completed, cycle);
    foreach (cover_count[what]) begin
      $display("  %6d  %s", cover_count[what], what);
    end
    foreach (cover_names[k]) begin
      check(cover_count.exists(cover_names[k]), {"scenario never completed: ", cover_names[k]});
    end
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
