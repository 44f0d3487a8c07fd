module tb_mem_port;
  import idl_pkg::*;

  localparam int NumSlices = 16;
  localparam int NumPorts = NUM_MEM_PORTS;
  localparam int NumQueues = NumSlices * NumPorts;
  localparam int MshrCount = MSHR_ENTRIES;
  localparam int MinLatency = 150;
  localparam int MaxLatency = 300;
  localparam int MaxCycles = 200000;
  localparam int StallLimit = 4000;

  // request record kept from acceptance to the fill or write response
  typedef struct {
    mreq_op_e op;
    line_addr_t line;
    int slice;
    int port;
    int mshr;
    logic poison;
    line_mask_t strobe;
    line_data_t data;
    line_data_t expect_data;
  } record_t;

  // downstream transaction in a memory model
  typedef struct {
    int record;
    logic is_read;
    logic data_in;
    longint due;
    logic error;
    line_data_t data;
  } txn_t;

  logic clk;
  logic rst_n;

  // interfaces
  idl_mem_req_if req_if[NumQueues] ();
  idl_mem_rsp_if rsp_if[NumSlices] ();
  idl_cfg_if cfg_if ();

  logic [NumQueues-1:0] drv_valid;
  mem_req_t drv_req[NumQueues];

  // Requests of the directed cases are posted here and driven by the clocked process, which alone
  // writes drv_valid and drv_req. With a second writer in the initial process, Verilator set again
  // the valid of a request that the clocked process had just cleared on acceptance, so one request
  // was taken two or three times.
  logic post_valid[NumQueues];
  mem_req_t post_req[NumQueues];
  logic [NumQueues-1:0] drv_ready;
  logic [NumSlices-1:0] fill_valid;
  mem_rsp_t fill_rsp[NumSlices];

  for (genvar q = 0; q < NumQueues; q++) begin : g_req
    assign req_if[q].valid = drv_valid[q];
    assign req_if[q].req = drv_req[q];
    assign drv_ready[q] = req_if[q].ready;
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_rsp
    assign fill_valid[s] = rsp_if[s].valid;
    assign fill_rsp[s]   = rsp_if[s].rsp;
  end

  logic drain_share_enable;
  logic [3:0] drain_share;
  logic [MAX_SLICES-1:0] slice_draining;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_mask
    assign cfg_if.alloc_mask[p] = '1;
  end
  assign cfg_if.draining = '0;
  assign cfg_if.rsv_enable = '0;
  assign cfg_if.drain_share_enable = drain_share_enable;
  assign cfg_if.drain_share = drain_share;
  assign cfg_if.slice_draining = slice_draining;

  // downstream ports
  logic [NumPorts-1:0] awvalid;
  logic [NumPorts-1:0] awready;
  logic [NumPorts-1:0][MEM_ID_W-1:0] awid;
  logic [NumPorts-1:0][ADDR_W-1:0] awaddr;
  logic [NumPorts-1:0][AXI_LEN_W-1:0] awlen;
  logic [NumPorts-1:0][AXI_SIZE_W-1:0] awsize;
  logic [NumPorts-1:0][AXI_BURST_W-1:0] awburst;
  logic [NumPorts-1:0][3:0] awcache;
  logic [NumPorts-1:0][2:0] awprot;
  logic [NumPorts-1:0] awuser;
  logic [NumPorts-1:0] wvalid;
  logic [NumPorts-1:0] wready;
  logic [NumPorts-1:0][MEM_DATA_W-1:0] wdata;
  logic [NumPorts-1:0][MEM_STRB_W-1:0] wstrb;
  logic [NumPorts-1:0] wlast;
  logic [NumPorts-1:0] bvalid;
  logic [NumPorts-1:0] bready;
  logic [NumPorts-1:0][MEM_ID_W-1:0] bid;
  logic [NumPorts-1:0][AXI_RESP_W-1:0] bresp;
  logic [NumPorts-1:0] arvalid;
  logic [NumPorts-1:0] arready;
  logic [NumPorts-1:0][MEM_ID_W-1:0] arid;
  logic [NumPorts-1:0][ADDR_W-1:0] araddr;
  logic [NumPorts-1:0][AXI_LEN_W-1:0] arlen;
  logic [NumPorts-1:0][AXI_SIZE_W-1:0] arsize;
  logic [NumPorts-1:0][AXI_BURST_W-1:0] arburst;
  logic [NumPorts-1:0][3:0] arcache;
  logic [NumPorts-1:0][2:0] arprot;
  logic [NumPorts-1:0] rvalid;
  logic [NumPorts-1:0] rready;
  logic [NumPorts-1:0][MEM_ID_W-1:0] rid;
  logic [NumPorts-1:0][MEM_DATA_W-1:0] rdata;
  logic [NumPorts-1:0][AXI_RESP_W-1:0] rresp;
  logic [NumPorts-1:0] rlast;

  logic mem_write_error;
  logic mem_read_error;
  logic mem_error_valid;
  logic mem_error_read;
  line_addr_t mem_error_line;
  slice_idx_t mem_error_slice;
  mem_port_idx_t mem_error_port;

  idl_mem_port #(
      .NUM_SLICES(NumSlices)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_in         (req_if),
      .rsp_out        (rsp_if),
      .cfg            (cfg_if),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awuser   (awuser),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .mem_write_error(mem_write_error),
      .mem_read_error (mem_read_error),
      .mem_error_valid(mem_error_valid),
      .mem_error_read (mem_error_read),
      .mem_error_line (mem_error_line),
      .mem_error_slice(mem_error_slice),
      .mem_error_port (mem_error_port)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // testbench state

  longint cycle;
  int checks;
  int errors;

  record_t records[$];
  int line_order[line_addr_t][$];
  line_data_t ref_image[line_addr_t];
  line_data_t mem_image[line_addr_t];

  int mshr_record[NumSlices][MshrCount];
  logic mshr_busy[NumSlices][MshrCount];
  logic mshr_answered[NumSlices][MshrCount];
  logic mshr_error[NumSlices][MshrCount];

  txn_t txns[NumPorts][int];
  int aw_waiting[NumPorts][$];
  logic line_busy[NumPorts][line_addr_t];
  int rsp_txn_r[NumPorts];
  int rsp_txn_b[NumPorts];
  int ar_sent[line_addr_t];
  int aw_sent[line_addr_t];

  // traffic knobs
  int gen_rate;
  int write_percent;
  int line_pool;
  int ready_percent;
  int read_error_permille;
  int write_error_permille;
  logic traffic_on;

  // write data and read address stalls: held by a directed case, or random runs of stalled cycles
  logic [NumPorts-1:0] w_hold;
  int w_stall_permille;
  int w_stall_left[NumPorts];
  int w_stalls;
  int ar_stall_permille;
  int ar_stall_left[NumPorts];

  // counters
  int accepted;
  int issued;
  int fills;
  int write_acks;
  int injected_write_errors;
  int logged_write_errors;
  int injected_read_errors;
  int passes;
  int last_issued[NumSlices][NumPorts];
  int drain_grants[NumPorts];
  int total_grants[NumPorts];
  longint last_progress;
  logic [MEM_ID_W-1:0] pending_rid[NumPorts];

  // expected error report: a write error three cycles after its B handshake (B is registered on
  // input), a read error one cycle after its fill reaches the slice
  localparam int WriteReportDelay = 3;
  localparam int ReadReportDelay = 1;
  logic expect_werr[WriteReportDelay+1];
  line_addr_t expect_wline[WriteReportDelay+1];
  int expect_wslice[WriteReportDelay+1];
  int expect_wport[WriteReportDelay+1];
  logic expect_rerr[ReadReportDelay+1];
  line_addr_t expect_rline[ReadReportDelay+1];
  int expect_rslice[ReadReportDelay+1];
  int expect_rport[ReadReportDelay+1];
  int mshr_port[NumSlices][MSHR_ENTRIES];

  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t data;
    for (int w = 0; w < LINE_W / 64; w++) begin
      data[w*64+:64] = {22'(w), line} ^ 64'h5a5a_0000_0000_0000;
    end
    return data;
  endfunction

  function automatic line_data_t merge(line_data_t old, line_data_t data, line_mask_t strobe);
    line_data_t merged;
    merged = old;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strobe[b]) begin
        merged[b*8+:8] = data[b*8+:8];
      end
    end
    return merged;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int w = 0; w < LINE_W / 32; w++) begin
      data[w*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(logic ok, string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endfunction

  // line number pick of port p
  function automatic line_addr_t fixed_line(int p, int unsigned pick);
    line_addr_t line;
    line = '0;
    line[LINE_ADDR_W-1:12] = (LINE_ADDR_W - 12)'(pick * 32'h9e37);
    line[11:2] = 10'(pick);
    line[1:0] = 2'(p) ^ line[11:10];
    return line;
  endfunction

  // a line that maps to port p, from a pool of pool_size lines per port
  function automatic line_addr_t pick_line(int p, int pool_size);
    return fixed_line(p, $urandom_range(pool_size - 1));
  endfunction

  // a request issued ahead of an older one of its slice and port
  function automatic void note_issue(int idx);
    int s;
    int p;
    s = records[idx].slice;
    p = records[idx].port;
    if (idx < last_issued[s][p]) begin
      passes++;
    end else begin
      last_issued[s][p] = idx;
    end
  endfunction

  function automatic int free_mshr(int s);
    int first;
    int start;
    start = $urandom_range(MshrCount - 1);
    first = -1;
    for (int k = 0; k < MshrCount; k++) begin
      if (!mshr_busy[s][(start+k)%MshrCount]) begin
        return (start + k) % MshrCount;
      end
    end
    return first;
  endfunction

  // new request for queue q of slice s and port p
  function automatic void make_request(int q, int s, int p, line_addr_t line, logic is_write);
    mem_req_t req;
    int mshr;
    req = '0;
    req.line = line;
    if (is_write) begin
      req.op = MREQ_WRITE;
      req.data = random_line();
      req.strobe = ($urandom_range(3) == 0) ? line_mask_t'({$urandom, $urandom}) : '1;
      req.poison = ($urandom_range(15) == 0);
      req.mshr = mshr_idx_t'($urandom);
    end else begin
      mshr = free_mshr(s);
      if (mshr < 0) begin
        return;
      end
      mshr_busy[s][mshr] = 1'b1;
      mshr_answered[s][mshr] = 1'b0;
      mshr_record[s][mshr] = -1;
      req.op = MREQ_READ;
      req.mshr = mshr_idx_t'(mshr);
      req.data = random_line();
      req.strobe = line_mask_t'({$urandom, $urandom});
    end
    post_req[q]   = req;
    post_valid[q] = 1'b1;
  endfunction

  function automatic void reset_model();
    records.delete();
    line_order.delete();
    ref_image = mem_image;
    for (int s = 0; s < NumSlices; s++) begin
      for (int m = 0; m < MshrCount; m++) begin
        mshr_busy[s][m] = 1'b0;
        mshr_answered[s][m] = 1'b0;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      txns[p].delete();
      aw_waiting[p].delete();
      line_busy[p].delete();
      rsp_txn_r[p] = -1;
      rsp_txn_b[p] = -1;
      for (int s = 0; s < NumSlices; s++) begin
        last_issued[s][p] = -1;
      end
    end
    foreach (expect_werr[k]) begin
      expect_werr[k] = 1'b0;
    end
    foreach (expect_rerr[k]) begin
      expect_rerr[k] = 1'b0;
    end
  endfunction

  // one process: sample the handshakes of this edge, then drive the next cycle

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      drv_valid <= '0;
      for (int q = 0; q < NumQueues; q++) begin
        drv_req[q] <= '0;
      end
      drive_posts();
      awready <= '0;
      wready <= '0;
      arready <= '0;
      rvalid <= '0;
      bvalid <= '0;
    end else begin
      sample_requests();
      sample_downstream();
      sample_fills();
      check_error_report();
      drive_slices();
      drive_memories();
    end
  end

  // accepted slice requests, lower slice first within a port
  task automatic sample_requests();
    for (int q = 0; q < NumQueues; q++) begin
      if (drv_valid[q] && drv_ready[q]) begin
        record_t rec;
        int idx;
        rec.op = drv_req[q].op;
        rec.line = drv_req[q].line;
        rec.slice = q / NumPorts;
        rec.port = q % NumPorts;
        rec.mshr = int'(drv_req[q].mshr);
        rec.poison = drv_req[q].poison;
        rec.strobe = drv_req[q].strobe;
        rec.data = drv_req[q].data;
        if (!ref_image.exists(rec.line)) begin
          ref_image[rec.line] = initial_line(rec.line);
        end
        if (rec.op == MREQ_WRITE) begin
          ref_image[rec.line] = merge(ref_image[rec.line], rec.data, rec.strobe);
        end
        rec.expect_data = ref_image[rec.line];
        idx = records.size();
        records.push_back(rec);
        line_order[rec.line].push_back(idx);
        if (rec.op == MREQ_READ) begin
          mshr_record[rec.slice][rec.mshr] = idx;
        end
        accepted++;
        last_progress = cycle;
      end
    end
  endtask

  // downstream handshakes against the order of acceptance per line
  task automatic sample_downstream();
    logic werr_any;
    for (int k = 0; k < WriteReportDelay; k++) begin
      expect_werr[k]   = expect_werr[k+1];
      expect_wline[k]  = expect_wline[k+1];
      expect_wslice[k] = expect_wslice[k+1];
      expect_wport[k]  = expect_wport[k+1];
    end
    werr_any = 1'b0;

    for (int p = 0; p < NumPorts; p++) begin
      // read address
      if (arvalid[p] && arready[p]) begin
        line_addr_t line;
        int id;
        line = araddr[p][ADDR_W-1:OFFSET_W];
        id   = int'(arid[p]);
        check(
            araddr[p][OFFSET_W-1:0] == '0 && arlen[p] == '0 && arsize[p] == 3'd6 &&
                  arburst[p] == BURST_INCR && arcache[p] == 4'b0011 && arprot[p] == '0,
            "AR attributes");
        check(mem_port_of(line) == mem_port_idx_t'(p), $sformatf("AR line %h on port %0d", line, p
              ));
        check(!txns[p].exists(id), $sformatf("AR id %0d already in flight on port %0d", id, p));
        check(!line_busy[p].exists(line), $sformatf("AR line %h overtakes an older access", line));
        if (!line_order.exists(line) || line_order[line].size() == 0) begin
          fail($sformatf("AR line %h was never requested", line));
        end else begin
          int   idx;
          txn_t txn;
          idx = line_order[line][0];
          check(records[idx].op == MREQ_READ && records[idx].port == p, $sformatf(
                "AR line %h out of order (front is op %0d from slice %0d)",
                line,
                records[idx].op,
                records[idx].slice
                ));
          void'(line_order[line].pop_front());
          if (!mem_image.exists(line)) begin
            mem_image[line] = initial_line(line);
          end
          txn.record = idx;
          txn.is_read = 1'b1;
          txn.data_in = 1'b1;
          txn.due = cycle + longint'($urandom_range(MaxLatency, MinLatency));
          txn.error = ($urandom_range(999) < read_error_permille);
          txn.data = mem_image[line];
          txns[p][id] = txn;
          line_busy[p][line] = 1'b1;
          ar_sent[line] = ar_sent.exists(line) ? ar_sent[line] + 1 : 1;
          note_issue(idx);
          issued++;
          total_grants[p]++;
        end
        check(txns[p].size() <= MEM_TRACKERS, "more than 256 transactions in flight");
      end

      // write address
      if (awvalid[p] && awready[p]) begin
        line_addr_t line;
        int id;
        line = awaddr[p][ADDR_W-1:OFFSET_W];
        id   = int'(awid[p]);
        check(
            awaddr[p][OFFSET_W-1:0] == '0 && awlen[p] == '0 && awsize[p] == 3'd6 &&
                  awburst[p] == BURST_INCR && awcache[p] == 4'b0011 && awprot[p] == '0,
            "AW attributes");
        check(mem_port_of(line) == mem_port_idx_t'(p), $sformatf("AW line %h on port %0d", line, p
              ));
        check(!txns[p].exists(id), $sformatf("AW id %0d already in flight on port %0d", id, p));
        check(!line_busy[p].exists(line), $sformatf("AW line %h overtakes an older access", line));
        if (!line_order.exists(line) || line_order[line].size() == 0) begin
          fail($sformatf("AW line %h was never requested", line));
        end else begin
          int   idx;
          txn_t txn;
          idx = line_order[line][0];
          check(records[idx].op == MREQ_WRITE && records[idx].port == p, $sformatf(
                "AW line %h out of order (front is op %0d from slice %0d)",
                line,
                records[idx].op,
                records[idx].slice
                ));
          check(awuser[p] == records[idx].poison, "AWUSER poison");
          void'(line_order[line].pop_front());
          txn.record = idx;
          txn.is_read = 1'b0;
          txn.data_in = 1'b0;
          txn.due = 0;
          txn.error = ($urandom_range(999) < write_error_permille);
          txn.data = '0;
          txns[p][id] = txn;
          aw_waiting[p].push_back(id);
          line_busy[p][line] = 1'b1;
          aw_sent[line] = aw_sent.exists(line) ? aw_sent[line] + 1 : 1;
          note_issue(idx);
          issued++;
          total_grants[p]++;
          if (slice_draining[records[idx].slice] && drain_share_enable) begin
            drain_grants[p]++;
          end
        end
        check(txns[p].size() <= MEM_TRACKERS, "more than 256 transactions in flight");
      end

      // write data, in AW order and never ahead of its AW
      if (wvalid[p] && wready[p]) begin
        if (aw_waiting[p].size() == 0) begin
          fail($sformatf("W before its AW on port %0d", p));
        end else begin
          int id;
          int idx;
          id  = aw_waiting[p].pop_front();
          idx = txns[p][id].record;
          check(wdata[p] == records[idx].data && wstrb[p] == records[idx].strobe && wlast[p],
                $sformatf("W data of line %h", records[idx].line));
          if (!mem_image.exists(records[idx].line)) begin
            mem_image[records[idx].line] = initial_line(records[idx].line);
          end
          mem_image[records[idx].line] = merge(mem_image[records[idx].line], wdata[p], wstrb[p]);
          txns[p][id].data_in = 1'b1;
          txns[p][id].due = cycle + longint'($urandom_range(MaxLatency, MinLatency));
        end
      end

      // read data
      if (rvalid[p] && rready[p]) begin
        int id;
        int idx;
        id  = int'(rid[p]);
        idx = txns[p][id].record;
        line_busy[p].delete(records[idx].line);
        mshr_answered[records[idx].slice][records[idx].mshr] = 1'b1;
        mshr_error[records[idx].slice][records[idx].mshr] = txns[p][id].error;
        mshr_port[records[idx].slice][records[idx].mshr] = p;
        if (txns[p][id].error) begin
          injected_read_errors++;
        end
        txns[p].delete(id);
        rsp_txn_r[p]  = -1;
        last_progress = cycle;
      end
    end

    // write responses, lowest port logged first
    for (int p = 0; p < NumPorts; p++) begin
      if (bvalid[p] && bready[p]) begin
        int id;
        int idx;
        id  = int'(bid[p]);
        idx = txns[p][id].record;
        line_busy[p].delete(records[idx].line);
        if (txns[p][id].error) begin
          injected_write_errors++;
          if (!werr_any) begin
            expect_wline[WriteReportDelay]  = records[idx].line;
            expect_wslice[WriteReportDelay] = records[idx].slice;
            expect_wport[WriteReportDelay]  = p;
          end
          werr_any = 1'b1;
        end
        txns[p].delete(id);
        rsp_txn_b[p] = -1;
        write_acks++;
        last_progress = cycle;
      end
    end

    expect_werr[WriteReportDelay] = werr_any;
  endtask

  task automatic check_error_report();
    check(mem_write_error == expect_werr[0], "write error pulse");
    check(mem_read_error == expect_rerr[0], "read error pulse");
    check(mem_error_valid == (expect_werr[0] || expect_rerr[0]), "error report valid");
    if (expect_werr[0] && mem_write_error) begin
      logged_write_errors++;
    end
    if (expect_werr[0] && mem_error_valid) begin
      check(!mem_error_read && int'(mem_error_port) == expect_wport[0], $sformatf(
            "error report type %0d port %0d", mem_error_read, mem_error_port));
      check(mem_error_line == expect_wline[0] && int'(mem_error_slice) == expect_wslice[0],
            "error line and slice");
    end else if (expect_rerr[0] && mem_error_valid) begin
      check(mem_error_read && int'(mem_error_port) == expect_rport[0], $sformatf(
            "error report type %0d port %0d", mem_error_read, mem_error_port));
      check(mem_error_line == expect_rline[0] && int'(mem_error_slice) == expect_rslice[0],
            "error line and slice");
    end
  endtask

  // fills back to the slices
  task automatic sample_fills();
    for (int k = 0; k < ReadReportDelay; k++) begin
      expect_rerr[k]   = expect_rerr[k+1];
      expect_rline[k]  = expect_rline[k+1];
      expect_rslice[k] = expect_rslice[k+1];
      expect_rport[k]  = expect_rport[k+1];
    end
    expect_rerr[ReadReportDelay] = 1'b0;
    for (int s = 0; s < NumSlices; s++) begin
      if (fill_valid[s]) begin
        int m;
        m = int'(fill_rsp[s].mshr);
        if (!mshr_busy[s][m] || !mshr_answered[s][m]) begin
          fail($sformatf("fill to slice %0d mshr %0d that waits for nothing", s, m));
        end else begin
          int idx;
          idx = mshr_record[s][m];
          check(fill_rsp[s].error == mshr_error[s][m], $sformatf(
                "fill error flag slice %0d mshr %0d", s, m));
          // of read errors leaving together, the lowest port is logged
          if (mshr_error[s][m] && (!expect_rerr[ReadReportDelay] ||
                                   mshr_port[s][m] < expect_rport[ReadReportDelay])) begin
            expect_rerr[ReadReportDelay]   = 1'b1;
            expect_rline[ReadReportDelay]  = records[idx].line;
            expect_rslice[ReadReportDelay] = s;
            expect_rport[ReadReportDelay]  = mshr_port[s][m];
          end
          if (!mshr_error[s][m]) begin
            check(fill_rsp[s].data == records[idx].expect_data, $sformatf(
                  "fill data slice %0d mshr %0d line %h", s, m, records[idx].line));
          end
          mshr_busy[s][m] = 1'b0;
          fills++;
        end
        last_progress = cycle;
      end
    end
  endtask

  // slice request generators; a request is held until taken
  task automatic drive_slices();
    for (int q = 0; q < NumQueues; q++) begin
      int s;
      int p;
      s = q / NumPorts;
      p = q % NumPorts;
      if (drv_valid[q] && drv_ready[q]) begin
        drv_valid[q] <= 1'b0;
      end
      if ((!drv_valid[q] || drv_ready[q]) && !post_valid[q] && traffic_on &&
          ($urandom_range(99) < gen_rate)) begin
        make_request(q, s, p, pick_line(p, line_pool), slice_draining[s] || ($urandom_range(99
                     ) < write_percent));
      end
    end
    drive_posts();
  endtask

  // posted requests into free queue slots
  task automatic drive_posts();
    for (int q = 0; q < NumQueues; q++) begin
      if (post_valid[q] && (!rst_n || !drv_valid[q] || drv_ready[q])) begin
        drv_req[q]   <= post_req[q];
        drv_valid[q] <= 1'b1;
        post_valid[q] = 1'b0;
      end
    end
  endtask

  // memory models: random ready, random latency, responses in any order
  task automatic drive_memories();
    for (int p = 0; p < NumPorts; p++) begin
      if (w_stall_left[p] > 0) begin
        w_stall_left[p]--;
      end else if ($urandom_range(999) < w_stall_permille) begin
        w_stall_left[p] = $urandom_range(300, 20);
        w_stalls++;
      end
      if (ar_stall_left[p] > 0) begin
        ar_stall_left[p]--;
      end else if ($urandom_range(999) < ar_stall_permille) begin
        ar_stall_left[p] = $urandom_range(100, 10);
      end
      arready[p] <= (ar_stall_left[p] == 0) && ($urandom_range(99) < ready_percent);
      awready[p] <= ($urandom_range(99) < ready_percent);
      wready[p]  <= !w_hold[p] && (w_stall_left[p] == 0) && ($urandom_range(99) < ready_percent);

      // read data: hold until taken, else pick a due read at random
      if (rvalid[p] && rready[p]) begin
        rvalid[p] <= 1'b0;
      end
      if (!rvalid[p] || rready[p]) begin
        int due_ids[$];
        foreach (txns[p][id]) begin
          if (txns[p][id].is_read && txns[p][id].due <= cycle && id != rsp_txn_r[p]) begin
            due_ids.push_back(id);
          end
        end
        if (due_ids.size() > 0 && $urandom_range(99) < ready_percent) begin
          int id;
          id = due_ids[$urandom_range(due_ids.size()-1)];
          rvalid[p] <= 1'b1;
          rid[p] <= MEM_ID_W'(id);
          rdata[p] <= txns[p][id].data;
          rresp[p] <= txns[p][id].error ? RESP_SLVERR : RESP_OKAY;
          rlast[p] <= 1'b1;
          rsp_txn_r[p] = id;
        end
      end

      // write responses
      if (bvalid[p] && bready[p]) begin
        bvalid[p] <= 1'b0;
      end
      if (!bvalid[p] || bready[p]) begin
        int due_ids[$];
        foreach (txns[p][id]) begin
          if (!txns[p][id].is_read && txns[p][id].data_in && txns[p][id].due <= cycle &&
              id != rsp_txn_b[p]) begin
            due_ids.push_back(id);
          end
        end
        if (due_ids.size() > 0 && $urandom_range(99) < ready_percent) begin
          int id;
          id = due_ids[$urandom_range(due_ids.size()-1)];
          bvalid[p] <= 1'b1;
          bid[p] <= MEM_ID_W'(id);
          bresp[p] <= txns[p][id].error ? RESP_SLVERR : RESP_OKAY;
          rsp_txn_b[p] = id;
        end
      end
    end
  endtask

  // phases

  function automatic logic idle();
    logic busy;
    busy = (drv_valid != '0);
    foreach (post_valid[q]) begin
      busy |= post_valid[q];
    end
    foreach (line_order[line]) begin
      busy |= (line_order[line].size() != 0);
    end
    for (int p = 0; p < NumPorts; p++) begin
      busy |= (txns[p].size() != 0);
    end
    for (int s = 0; s < NumSlices; s++) begin
      for (int m = 0; m < MshrCount; m++) begin
        busy |= mshr_busy[s][m];
      end
    end
    return !busy;
  endfunction

  // memory against the image of every accepted write, in acceptance order per line
  function automatic void check_memory(string phase);
    int lines;
    lines = 0;
    foreach (ref_image[line]) begin
      line_data_t now;
      now = mem_image.exists(line) ? mem_image[line] : initial_line(line);
      check(now == ref_image[line], $sformatf("%s: memory of line %h", phase, line));
      lines++;
    end
    check(lines > 0, $sformatf("%s: no line to compare", phase));
  endfunction

  task automatic wait_idle(string phase);
    longint start;
    traffic_on = 1'b0;
    start = cycle;
    while (!idle()) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: traffic did not drain", phase));
        return;
      end
    end
    repeat (4) @(posedge clk);
    check_memory(phase);
  endtask

  task automatic run_traffic(int cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
  endtask

  // every slice sends one access to one line on one port in the same cycle
  task automatic same_line_burst(int p);
    line_addr_t line;
    line = pick_line(p, 1);
    @(negedge clk);
    for (int s = 0; s < NumSlices; s++) begin
      int q;
      q = s * NumPorts + p;
      if (!drv_valid[q] && !post_valid[q]) begin
        make_request(q, s, p, line, (s % 2) == 0);
      end
    end
  endtask

  task automatic wait_taken(int q);
    longint start;
    start = cycle;
    @(negedge clk);
    while ((drv_valid[q] || post_valid[q]) && (cycle - start < 1000)) begin
      @(negedge clk);
    end
    check(!drv_valid[q] && !post_valid[q], $sformatf("request of queue %0d not taken in 1,000 cycles", q));
  endtask

  // The holder sends a read of the busy line. Slice 1 then queues a write of that line, which
  // waits for the read's response, a read of another line, which must go down while the write
  // still waits, and a read of the busy line, which must follow the write. The holder is slice 0
  // or slice 1 itself.
  task automatic pass_waiting_head(int p, int holder);
    line_addr_t busy_line;
    line_addr_t other_line;
    line_addr_t line;
    int q_first;
    int q_second;
    logic passed;
    logic write_seen;
    logic reread_seen;
    longint start;
    busy_line = fixed_line(p, 1000 + 2 * holder);
    other_line = fixed_line(p, 1001 + 2 * holder);
    q_first = holder * NumPorts + p;
    q_second = NumPorts + p;
    passed = 1'b0;
    write_seen = 1'b0;
    reread_seen = 1'b0;

    @(negedge clk);
    make_request(q_first, holder, p, busy_line, 1'b0);
    start = cycle;
    while (!line_busy[p].exists(busy_line) && (cycle - start < 1000)) begin
      @(negedge clk);
    end
    check(line_busy[p].exists(busy_line), "pass: first read of the busy line was not sent");
    make_request(q_second, 1, p, busy_line, 1'b1);
    wait_taken(q_second);
    make_request(q_second, 1, p, other_line, 1'b0);
    wait_taken(q_second);
    make_request(q_second, 1, p, busy_line, 1'b0);

    start = cycle;
    while (!(passed && write_seen && reread_seen) && (cycle - start < 5000)) begin
      @(negedge clk);
      if (arvalid[p] && arready[p]) begin
        line = araddr[p][ADDR_W-1:OFFSET_W];
        if (line == other_line) begin
          check(line_busy[p].exists(busy_line) && !write_seen,
                "pass: the other line went down only after the wait ended");
          passed = 1'b1;
        end
        if (line == busy_line) begin
          check(write_seen, "pass: the second read of the busy line passed the waiting write");
          reread_seen = 1'b1;
        end
      end
      if (awvalid[p] && awready[p] && (awaddr[p][ADDR_W-1:OFFSET_W] == busy_line)) begin
        check(passed, "pass: the write went down before the other line");
        write_seen = 1'b1;
      end
    end
    check(passed && write_seen && reread_seen, "pass: not every request of the case was sent");
  endtask

  // write of one line with a given strobe
  function automatic void make_write(int q, line_addr_t line, line_mask_t strobe);
    mem_req_t req;
    req = '0;
    req.op = MREQ_WRITE;
    req.line = line;
    req.data = random_line();
    req.strobe = strobe;
    req.mshr = mshr_idx_t'($urandom);
    post_req[q]   = req;
    post_valid[q] = 1'b1;
  endfunction

  // Two write-backs of one line from one slice while the write channel is stalled: the
  // first has its AW taken and its data held. A read of another line and a read of the
  // written line follow. The other line goes down during the stall, the second write
  // only after the first one's response, and the read of the line after both.
  task automatic stalled_write_pair(int p);
    line_addr_t busy_line;
    line_addr_t other_line;
    line_mask_t partial;
    int q;
    longint start;
    busy_line = fixed_line(p, 2000);
    other_line = fixed_line(p, 2001);
    q = 3 * NumPorts + p;
    partial = '0;
    partial[23:16] = '1;
    ar_sent.delete();
    aw_sent.delete();

    @(negedge clk);
    w_hold[p] = 1'b1;
    make_write(q, busy_line, '1);
    wait_taken(q);
    make_write(q, busy_line, partial);
    wait_taken(q);
    make_request(q, 3, p, other_line, 1'b0);
    wait_taken(q);
    make_request(q, 3, p, busy_line, 1'b0);
    wait_taken(q);

    // stalled: one AW of the line and no data, while the other line goes down
    repeat (400) @(negedge clk);
    check(aw_sent.exists(busy_line) && aw_sent[busy_line] == 1,
          "stalled pair: not exactly one AW of the line during the stall");
    check(ar_sent.exists(other_line), "stalled pair: the other line waited for the write channel");
    check(!ar_sent.exists(busy_line), "stalled pair: the read of the line went down in the stall");
    check(line_busy[p].exists(busy_line) && aw_waiting[p].size() == 1,
          "stalled pair: the first write's data was not held");

    // Released, the second write and then the read follow in line order, which the
    // downstream checks hold against acceptance order.
    w_hold[p] = 1'b0;
    start = cycle;
    while (!ar_sent.exists(busy_line) && (cycle - start < 5000)) begin
      @(negedge clk);
    end
    check(ar_sent.exists(busy_line) && aw_sent[busy_line] == 2,
          "stalled pair: the second write or the read of the line was not sent");
  endtask

  // stall watchdog and cycle limit
  always @(posedge clk) begin
    if (cycle > MaxCycles) begin
      $error("cycle limit reached");
      $finish;
    end
    if (rst_n && !idle() && (cycle - last_progress > StallLimit)) begin
      $error("no progress for %0d cycles", StallLimit);
      $finish;
    end
  end

  initial begin
    int drain_total;
    int grant_total;
    cycle = 0;
    checks = 0;
    errors = 0;
    accepted = 0;
    issued = 0;
    fills = 0;
    write_acks = 0;
    injected_write_errors = 0;
    logged_write_errors = 0;
    injected_read_errors = 0;
    passes = 0;
    w_hold = '0;
    w_stall_permille = 0;
    w_stalls = 0;
    ar_stall_permille = 0;
    for (int p = 0; p < NumPorts; p++) begin
      w_stall_left[p]  = 0;
      ar_stall_left[p] = 0;
    end
    last_progress = 0;
    traffic_on = 1'b0;
    gen_rate = 30;
    write_percent = 50;
    line_pool = 16;
    ready_percent = 70;
    read_error_permille = 30;
    write_error_permille = 30;
    drain_share_enable = 1'b1;
    drain_share = 4'd4;
    slice_draining = '0;
    for (int q = 0; q < NumQueues; q++) begin
      post_valid[q] = 1'b0;
      post_req[q]   = '0;
    end
    awready = '0;
    wready = '0;
    arready = '0;
    rvalid = '0;
    bvalid = '0;
    rlast = '0;
    rid = '0;
    bid = '0;
    rresp = '0;
    bresp = '0;
    rdata = '0;
    reset_model();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // same-line collisions from all slices at once
    for (int p = 0; p < NumPorts; p++) begin
      same_line_burst(p);
    end
    wait_idle("same line");
    $display("same line: accepted %0d issued %0d fills %0d", accepted, issued, fills);

    // a request passes a waiting one of its slice to another line
    for (int p = 0; p < NumPorts; p++) begin
      for (int holder = 0; holder < 2; holder++) begin
        int passes_before;
        passes_before = passes;
        pass_waiting_head(p, holder);
        check(passes > passes_before, "pass: no request went ahead of an older one of its slice");
      end
    end
    wait_idle("pass");
    $display("pass: accepted %0d issued %0d passes %0d", accepted, issued, passes);

    // two write-backs of a line behind a stalled write channel
    for (int p = 0; p < NumPorts; p++) begin
      stalled_write_pair(p);
    end
    wait_idle("stalled pair");
    $display("stalled pair: accepted %0d issued %0d", accepted, issued);

    // random traffic on a small line pool, frequent collisions
    run_traffic(4000);
    wait_idle("collisions");
    $display("collisions: accepted %0d issued %0d fills %0d", accepted, issued, fills);

    // a few lines per port at a high rate, so most slices queue behind a busy line
    begin
      int passes_before;
      passes_before = passes;
      gen_rate = 70;
      line_pool = 6;
      run_traffic(4000);
      wait_idle("slice collisions");
      $display("slice collisions: accepted %0d issued %0d passes %0d", accepted, issued,
               passes - passes_before);
      check(passes > passes_before, "slice collisions: no request passed a waiting one");
      gen_rate = 30;
      line_pool = 16;
    end

    // same-line collisions with runs of stalled write data and read addresses
    begin
      int passes_before;
      passes_before = passes;
      gen_rate = 60;
      line_pool = 4;
      write_percent = 60;
      w_stall_permille = 20;
      ar_stall_permille = 20;
      run_traffic(6000);
      w_stall_permille = 0;
      ar_stall_permille = 0;
      wait_idle("write stalls");
      $display("write stalls: accepted %0d issued %0d passes %0d stalls %0d", accepted, issued,
               passes - passes_before, w_stalls);
      check(passes > passes_before, "write stalls: no request passed a waiting one");
      check(w_stalls > 10, "write stalls: too few stalls");
      gen_rate = 30;
      line_pool = 16;
      write_percent = 50;
    end

    // heavy traffic over many lines, slice 5 draining, with runs of stalled read addresses that
    // fill the output queues
    gen_rate = 90;
    line_pool = 1 << 20;
    ready_percent = 90;
    ar_stall_permille = 5;
    slice_draining = 16'h0020;
    for (int p = 0; p < NumPorts; p++) begin
      drain_grants[p] = 0;
      total_grants[p] = 0;
    end
    run_traffic(6000);
    drain_total = 0;
    grant_total = 0;
    for (int p = 0; p < NumPorts; p++) begin
      drain_total += drain_grants[p];
      grant_total += total_grants[p];
    end
    $display("drain share: %0d of %0d grants to the draining slice", drain_total, grant_total);
    check(drain_total * 5 >= grant_total, "draining slice got less than one grant in five");
    slice_draining = '0;
    ar_stall_permille = 0;
    wait_idle("heavy");

    // reset in mid-traffic, then an access in the first cycle after it
    gen_rate = 40;
    line_pool = 64;
    ready_percent = 70;
    run_traffic(700);
    traffic_on = 1'b1;
    repeat (37) @(posedge clk);
    rst_n <= 1'b0;
    traffic_on = 1'b0;
    @(posedge clk);
    reset_model();
    // posted in reset, so that the edge that ends the reset drives the burst into the first cycle
    same_line_burst(2);
    @(posedge clk);
    rst_n <= 1'b1;
    run_traffic(2000);
    wait_idle("after reset");

    $display("accepted %0d issued %0d fills %0d write acks %0d", accepted, issued, fills,
             write_acks);
    $display("read errors %0d write errors %0d logged %0d", injected_read_errors,
             injected_write_errors, logged_write_errors);
    check(injected_write_errors > 0 && logged_write_errors > 0, "no write error was logged");
    check(injected_read_errors > 0, "no read error was injected");
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
