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
    logic drain;
    line_mask_t strobe;
    line_data_t data;
    line_data_t expect_data;
    logic issued;
    logic done;
    longint done_cycle;
  } record_t;

  // downstream transaction in a memory model
  typedef struct {
    int record;
    int id;
    logic data_in;
    longint due;
    logic error;
    line_data_t data;
  } txn_t;

  logic clk;
  logic rst_n;

  // interfaces, reads at queues 0 to NumQueues - 1 and writes after them
  localparam int NumDrivers = 2 * NumQueues;

  idl_mem_req_if rd_if[NumQueues] ();
  idl_mem_req_if wr_if[NumQueues] ();
  idl_mem_rsp_if rsp_if[NumSlices] ();
  idl_cfg_if cfg_if ();

  logic [NumDrivers-1:0] drv_valid;
  mem_req_t drv_req[NumDrivers];

  // Requests are posted here and driven by the clocked process, which alone writes drv_valid and
  // drv_req. Verilator applies a nonblocking write of one bit from a second, suspended process as a
  // write of the whole vector, which set again the valid of a request just taken.
  logic post_valid[NumDrivers];
  mem_req_t post_req[NumDrivers];
  logic [NumDrivers-1:0] drv_ready;
  logic [NumSlices-1:0] fill_valid;
  mem_rsp_t fill_rsp[NumSlices];

  for (genvar q = 0; q < NumQueues; q++) begin : g_req
    assign rd_if[q].valid = drv_valid[q];
    assign rd_if[q].req = drv_req[q];
    assign drv_ready[q] = rd_if[q].ready;
    assign wr_if[q].valid = drv_valid[NumQueues+q];
    assign wr_if[q].req = drv_req[NumQueues+q];
    assign drv_ready[NumQueues+q] = wr_if[q].ready;
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_rsp
    assign fill_valid[s] = rsp_if[s].valid;
    assign fill_rsp[s]   = rsp_if[s].rsp;
  end

  logic drain_share_enable;
  logic [3:0] drain_share;
  logic [7:0] drain_reserve;
  logic [MAX_SLICES-1:0] slice_draining;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_mask
    assign cfg_if.alloc_mask[p] = '1;
  end
  assign cfg_if.draining = '0;
  assign cfg_if.rsv_enable = '0;
  assign cfg_if.drain_share_enable = drain_share_enable;
  assign cfg_if.drain_share = drain_share;
  assign cfg_if.drain_reserve = drain_reserve;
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
      .rd_in          (rd_if),
      .wr_in          (wr_if),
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

  // memory model: reads by ID, writes in AW order
  txn_t reads_out[NumPorts][int];
  txn_t writes_out[NumPorts][$];
  int w_waiting[NumPorts];
  int rsp_read[NumPorts];
  int ar_sent[line_addr_t];
  int aw_sent[line_addr_t];
  longint last_b[line_addr_t];
  longint last_r[line_addr_t];

  // traffic knobs
  int gen_rate;
  int write_percent;
  int line_pool;
  int ready_percent;
  int read_error_permille;
  int write_error_permille;
  logic traffic_on;

  // stalls: held by a directed case, or random runs of stalled cycles
  logic [NumPorts-1:0] w_hold;
  logic [NumPorts-1:0] b_hold;
  logic [NumPorts-1:0] r_hold;
  line_addr_t b_hold_line[NumPorts];
  logic [NumPorts-1:0] b_hold_one;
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
  int same_id_overlaps;
  int injected_write_errors;
  int logged_write_errors;
  int injected_read_errors;
  int drain_grants[NumPorts];
  int total_grants[NumPorts];
  int normal_writes_open[NumPorts];
  int drain_writes_open[NumPorts];
  longint last_progress;

  // expected error report: a write error three cycles after its B handshake (B is registered on
  // input), a read error one cycle after its fill reaches the slice
  localparam int WriteReportDelay = 4;
  localparam int ReadReportDelay = 1;
  logic expect_werr[WriteReportDelay+1];
  line_addr_t expect_wline[WriteReportDelay+1];
  int expect_wslice[WriteReportDelay+1];
  int expect_wport[WriteReportDelay+1];
  logic expect_rerr[ReadReportDelay+1];
  line_addr_t expect_rline[ReadReportDelay+1];
  int expect_rslice[ReadReportDelay+1];
  int expect_rport[ReadReportDelay+1];
  // Reads of one line between the same writes are alike, and the port may send them in any order,
  // so data is matched to fills per line: a line's responses all cross one port, in order.
  typedef struct {
    logic error;
    int port;
  } answer_t;

  answer_t answers[line_addr_t][$];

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

  // the write ID of a line, written out from the specification
  function automatic int expected_awid(line_addr_t line);
    logic [ADDR_W-1:0] addr;
    logic [7:0] id;
    addr = {line, 6'b0};
    id = addr[15:8] ^ addr[23:16] ^ addr[31:24] ^ addr[39:32] ^ addr[47:40];
    return int'(id);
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

  function automatic line_addr_t fixed_line(int p, int unsigned pick);
    line_addr_t line;
    line = '0;
    line[LINE_ADDR_W-1:12] = (LINE_ADDR_W - 12)'(pick * 32'h9e37);
    line[11:2] = 10'(pick);
    line[1:0] = 2'(p) ^ line[13:12];
    return line;
  endfunction

  function automatic line_addr_t pick_line(int p, int pool_size);
    return fixed_line(p, $urandom_range(pool_size - 1));
  endfunction

  function automatic int read_queue(int s, int p);
    return s * NumPorts + p;
  endfunction

  function automatic int write_queue(int s, int p);
    return NumQueues + s * NumPorts + p;
  endfunction

  function automatic int free_mshr(int s);
    int start;
    start = $urandom_range(MshrCount - 1);
    for (int k = 0; k < MshrCount; k++) begin
      if (!mshr_busy[s][(start+k)%MshrCount]) begin
        return (start + k) % MshrCount;
      end
    end
    return -1;
  endfunction

  // new request of slice s for port p on its read or write queue; returns the queue
  function automatic int make_request(int s, int p, line_addr_t line, logic is_write,
                                      line_mask_t strobe = '1, logic random_strobe = 1'b1);
    mem_req_t req;
    int mshr;
    int q;
    req = '0;
    req.line = line;
    if (is_write) begin
      q = write_queue(s, p);
      req.op = MREQ_WRITE;
      req.data = random_line();
      req.strobe = !random_strobe ? strobe :
          (($urandom_range(3) == 0) ? line_mask_t'({$urandom, $urandom}) : '1);
      req.poison = ($urandom_range(15) == 0);
      req.mshr = mshr_idx_t'($urandom);
    end else begin
      q = read_queue(s, p);
      mshr = free_mshr(s);
      if (mshr < 0) begin
        return -1;
      end
      mshr_busy[s][mshr] = 1'b1;
      mshr_record[s][mshr] = -1;
      req.op = MREQ_READ;
      req.mshr = mshr_idx_t'(mshr);
      req.data = random_line();
      req.strobe = line_mask_t'({$urandom, $urandom});
    end
    post_req[q]   = req;
    post_valid[q] = 1'b1;
    return q;
  endfunction

  function automatic void reset_model();
    records.delete();
    line_order.delete();
    answers.delete();
    ref_image = mem_image;
    for (int s = 0; s < NumSlices; s++) begin
      for (int m = 0; m < MshrCount; m++) begin
        mshr_busy[s][m] = 1'b0;
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      reads_out[p].delete();
      writes_out[p].delete();
      w_waiting[p] = 0;
      rsp_read[p] = -1;
      normal_writes_open[p] = 0;
      drain_writes_open[p] = 0;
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

  // Accepted requests in the order the port takes them: a write accepted in the cycle of a read
  // of its line is the older one.
  task automatic sample_requests();
    for (int k = 0; k < NumDrivers; k++) begin
      int q;
      q = (k + NumQueues) % NumDrivers;
      if (drv_valid[q] && drv_ready[q]) begin
        record_t rec;
        int idx;
        int local_q;
        local_q = q % NumQueues;
        rec.op = drv_req[q].op;
        check((q >= NumQueues) == (rec.op == MREQ_WRITE), "request on the queue of the other kind");
        rec.line = drv_req[q].line;
        rec.slice = local_q / NumPorts;
        rec.port = local_q % NumPorts;
        rec.mshr = int'(drv_req[q].mshr);
        rec.poison = drv_req[q].poison;
        rec.drain = slice_draining[rec.slice] && drain_share_enable;
        rec.strobe = drv_req[q].strobe;
        rec.data = drv_req[q].data;
        rec.issued = 1'b0;
        rec.done = 1'b0;
        if (!ref_image.exists(rec.line)) begin
          ref_image[rec.line] = initial_line(rec.line);
        end
        if (rec.op == MREQ_WRITE) begin
          ref_image[rec.line] = merge(ref_image[rec.line], rec.data, rec.strobe);
          if (rec.drain) begin
            drain_writes_open[rec.port]++;
          end else begin
            normal_writes_open[rec.port]++;
          end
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

  function automatic void prune(line_addr_t line);
    while (line_order[line].size() > 0 && records[line_order[line][0]].done) begin
      void'(line_order[line].pop_front());
    end
  endfunction

  // Same-line rules against the order of acceptance: a read goes only after every older write of
  // its line has its B, a write only after every older read of its line has its data and every
  // older write of its line has gone.
  function automatic int issue_read(int p, line_addr_t line);
    for (int k = 0; k < line_order[line].size(); k++) begin
      int idx;
      idx = line_order[line][k];
      if (records[idx].op == MREQ_READ && !records[idx].issued) begin
        for (int j = 0; j < k; j++) begin
          int older;
          older = line_order[line][j];
          check(records[older].op == MREQ_READ || records[older].done, $sformatf(
                "AR line %h before the B of an older write", line));
        end
        check(records[idx].port == p, "AR on the wrong port");
        records[idx].issued = 1'b1;
        return idx;
      end
    end
    fail($sformatf("AR line %h was never requested", line));
    return -1;
  endfunction

  function automatic int issue_write(int p, line_addr_t line);
    for (int k = 0; k < line_order[line].size(); k++) begin
      int idx;
      idx = line_order[line][k];
      if (records[idx].op == MREQ_WRITE && !records[idx].issued) begin
        for (int j = 0; j < k; j++) begin
          int older;
          older = line_order[line][j];
          check(records[older].op == MREQ_WRITE ? records[older].issued : records[older].done,
                $sformatf("AW line %h before the data of an older read", line));
        end
        check(records[idx].port == p, "AW on the wrong port");
        records[idx].issued = 1'b1;
        return idx;
      end
    end
    fail($sformatf("AW line %h was never requested", line));
    return -1;
  endfunction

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
      // write address first: an AW and an AR of one line in one cycle would break a rule either way
      if (awvalid[p] && awready[p]) begin
        line_addr_t line;
        int idx;
        line = awaddr[p][ADDR_W-1:OFFSET_W];
        check(
            awaddr[p][OFFSET_W-1:0] == '0 && awlen[p] == '0 && awsize[p] == 3'd6 &&
                  awburst[p] == BURST_INCR && awcache[p] == 4'b0011 && awprot[p] == '0,
            "AW attributes");
        check(mem_port_of(line) == mem_port_idx_t'(p), $sformatf("AW line %h on port %0d", line, p));
        check(int'(awid[p]) == expected_awid(line), $sformatf("AWID of line %h", line));
        idx = issue_write(p, line);
        if (idx >= 0) begin
          txn_t txn;
          check(awuser[p] == records[idx].poison, "AWUSER poison");
          for (int k = 0; k < writes_out[p].size(); k++) begin
            if (writes_out[p][k].id == int'(awid[p])) begin
              same_id_overlaps++;
              break;
            end
          end
          txn.record = idx;
          txn.id = int'(awid[p]);
          txn.data_in = 1'b0;
          txn.due = 0;
          txn.error = ($urandom_range(999) < write_error_permille);
          txn.data = '0;
          writes_out[p].push_back(txn);
          aw_sent[line] = aw_sent.exists(line) ? aw_sent[line] + 1 : 1;
          issued++;
          total_grants[p]++;
          if (records[idx].drain) begin
            drain_grants[p]++;
          end
        end
      end

      if (arvalid[p] && arready[p]) begin
        line_addr_t line;
        int id;
        int idx;
        line = araddr[p][ADDR_W-1:OFFSET_W];
        id   = int'(arid[p]);
        check(
            araddr[p][OFFSET_W-1:0] == '0 && arlen[p] == '0 && arsize[p] == 3'd6 &&
                  arburst[p] == BURST_INCR && arcache[p] == 4'b0011 && arprot[p] == '0,
            "AR attributes");
        check(mem_port_of(line) == mem_port_idx_t'(p), $sformatf("AR line %h on port %0d", line, p));
        check(!reads_out[p].exists(id), $sformatf("AR id %0d already in flight on port %0d", id, p));
        idx = issue_read(p, line);
        if (idx >= 0) begin
          txn_t txn;
          if (!mem_image.exists(line)) begin
            mem_image[line] = initial_line(line);
          end
          txn.record = idx;
          txn.id = id;
          txn.data_in = 1'b1;
          txn.due = cycle + longint'($urandom_range(MaxLatency, MinLatency));
          txn.error = ($urandom_range(999) < read_error_permille);
          txn.data = mem_image[line];
          reads_out[p][id] = txn;
          ar_sent[line] = ar_sent.exists(line) ? ar_sent[line] + 1 : 1;
          issued++;
        end
        check(reads_out[p].size() <= MEM_TRACKERS, "more than 256 reads in flight");
      end

      // write data, in AW order and never ahead of its AW
      if (wvalid[p] && wready[p]) begin
        if (w_waiting[p] >= writes_out[p].size()) begin
          fail($sformatf("W before its AW on port %0d", p));
        end else begin
          int idx;
          int k;
          k = w_waiting[p];
          idx = writes_out[p][k].record;
          check(wdata[p] == records[idx].data && wstrb[p] == records[idx].strobe && wlast[p],
                $sformatf("W data of line %h", records[idx].line));
          if (!mem_image.exists(records[idx].line)) begin
            mem_image[records[idx].line] = initial_line(records[idx].line);
          end
          mem_image[records[idx].line] = merge(mem_image[records[idx].line], wdata[p], wstrb[p]);
          writes_out[p][k].data_in = 1'b1;
          writes_out[p][k].due = cycle + longint'($urandom_range(MaxLatency, MinLatency));
          w_waiting[p]++;
        end
      end

      // read data
      if (rvalid[p] && rready[p]) begin
        int id;
        int idx;
        id  = int'(rid[p]);
        idx = reads_out[p][id].record;
        records[idx].done = 1'b1;
        records[idx].done_cycle = cycle;
        last_r[records[idx].line] = cycle;
        prune(records[idx].line);
        begin
          answer_t answer;
          answer.error = reads_out[p][id].error;
          answer.port = p;
          answers[records[idx].line].push_back(answer);
        end
        if (reads_out[p][id].error) begin
          injected_read_errors++;
        end
        reads_out[p].delete(id);
        rsp_read[p] = -1;
        last_progress = cycle;
      end
    end

    // write responses, lowest port logged first
    for (int p = 0; p < NumPorts; p++) begin
      if (bvalid[p] && bready[p]) begin
        int k;
        int idx;
        k = -1;
        for (int j = 0; j < writes_out[p].size(); j++) begin
          if (writes_out[p][j].id == int'(bid[p])) begin
            k = j;
            break;
          end
        end
        idx = writes_out[p][k].record;
        records[idx].done = 1'b1;
        records[idx].done_cycle = cycle;
        last_b[records[idx].line] = cycle;
        prune(records[idx].line);
        if (records[idx].drain) begin
          drain_writes_open[p]--;
        end else begin
          normal_writes_open[p]--;
        end
        if (writes_out[p][k].error) begin
          injected_write_errors++;
          if (!werr_any) begin
            expect_wline[WriteReportDelay]  = records[idx].line;
            expect_wslice[WriteReportDelay] = records[idx].slice;
            expect_wport[WriteReportDelay]  = p;
          end
          werr_any = 1'b1;
        end
        writes_out[p].delete(k);
        w_waiting[p]--;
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
        if (!mshr_busy[s][m] || mshr_record[s][m] < 0 ||
            !answers.exists(records[mshr_record[s][m]].line) ||
            answers[records[mshr_record[s][m]].line].size() == 0) begin
          fail($sformatf("fill to slice %0d mshr %0d that waits for nothing", s, m));
        end else begin
          int idx;
          answer_t answer;
          idx = mshr_record[s][m];
          answer = answers[records[idx].line].pop_front();
          check(fill_rsp[s].error == answer.error, $sformatf(
                "fill error flag slice %0d mshr %0d", s, m));
          // of read errors leaving together, the lowest port is logged
          if (answer.error && (!expect_rerr[ReadReportDelay] ||
                               answer.port < expect_rport[ReadReportDelay])) begin
            expect_rerr[ReadReportDelay]   = 1'b1;
            expect_rline[ReadReportDelay]  = records[idx].line;
            expect_rslice[ReadReportDelay] = s;
            expect_rport[ReadReportDelay]  = answer.port;
          end
          if (!answer.error) begin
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
    for (int q = 0; q < NumDrivers; q++) begin
      int s;
      int p;
      logic is_write;
      is_write = (q >= NumQueues);
      s = (q % NumQueues) / NumPorts;
      p = q % NumPorts;
      if (drv_valid[q] && drv_ready[q]) begin
        drv_valid[q] <= 1'b0;
      end
      if ((!drv_valid[q] || drv_ready[q]) && !post_valid[q] && traffic_on &&
          ($urandom_range(99) < (is_write ? write_percent : 100 - write_percent) * gen_rate / 50) &&
          (is_write || !slice_draining[s])) begin
        void'(make_request(s, p, pick_line(p, line_pool), is_write));
      end
    end
    drive_posts();
  endtask

  // posted requests into free queue slots
  task automatic drive_posts();
    for (int q = 0; q < NumDrivers; q++) begin
      if (post_valid[q] && (!rst_n || !drv_valid[q] || drv_ready[q])) begin
        drv_req[q]   <= post_req[q];
        drv_valid[q] <= 1'b1;
        post_valid[q] = 1'b0;
      end
    end
  endtask

  // memory models: random ready, random latency, reads answered in any order, writes in order
  // per ID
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

      if (rvalid[p] && rready[p]) begin
        rvalid[p] <= 1'b0;
      end
      if ((!rvalid[p] || rready[p]) && !r_hold[p]) begin
        int due_ids[$];
        int id;
        if (reads_out[p].first(id)) begin
          do begin
            if (reads_out[p][id].due <= cycle && id != rsp_read[p]) begin
              due_ids.push_back(id);
            end
          end while (reads_out[p].next(id));
        end
        if (due_ids.size() > 0 && $urandom_range(99) < ready_percent) begin
          id = due_ids[$urandom_range(due_ids.size()-1)];
          rvalid[p] <= 1'b1;
          rid[p] <= MEM_ID_W'(id);
          rdata[p] <= reads_out[p][id].data;
          rresp[p] <= reads_out[p][id].error ? RESP_SLVERR : RESP_OKAY;
          rlast[p] <= 1'b1;
          rsp_read[p] = id;
        end
      end

      // a B goes for the oldest write of its ID only
      if (bvalid[p] && bready[p]) begin
        bvalid[p] <= 1'b0;
      end
      if ((!bvalid[p] || bready[p]) && !b_hold[p]) begin
        int due[$];
        int seen[int];
        for (int k = 0; k < writes_out[p].size(); k++) begin
          int id;
          id = writes_out[p][k].id;
          if (!seen.exists(id)) begin
            seen[id] = 1;
            if (writes_out[p][k].data_in && writes_out[p][k].due <= cycle &&
                !(bvalid[p] && !bready[p]) &&
                !(b_hold_one[p] && records[writes_out[p][k].record].line == b_hold_line[p]) &&
                !(bvalid[p] && int'(bid[p]) == id)) begin
              due.push_back(k);
            end
          end
        end
        if (due.size() > 0 && $urandom_range(99) < ready_percent) begin
          int k;
          k = due[$urandom_range(due.size()-1)];
          bvalid[p] <= 1'b1;
          bid[p] <= MEM_ID_W'(writes_out[p][k].id);
          bresp[p] <= writes_out[p][k].error ? RESP_SLVERR : RESP_OKAY;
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
      busy |= (reads_out[p].size() != 0) || (writes_out[p].size() != 0);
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

  task automatic wait_taken(int q);
    longint start;
    start = cycle;
    @(negedge clk);
    while ((drv_valid[q] || post_valid[q]) && (cycle - start < 1000)) begin
      @(negedge clk);
    end
    check(!drv_valid[q] && !post_valid[q], $sformatf("request of queue %0d not taken in 1,000 cycles", q));
  endtask

  task automatic send(int s, int p, line_addr_t line, logic is_write,
                      line_mask_t strobe = '1);
    int q;
    @(negedge clk);
    q = make_request(s, p, line, is_write, strobe, 1'b0);
    check(q >= 0, "directed request without a free miss entry");
    wait_taken(q);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // every slice sends one access to one line on one port in the same cycle
  task automatic same_line_burst(int p);
    line_addr_t line;
    line = pick_line(p, 1);
    @(negedge clk);
    for (int s = 0; s < NumSlices; s++) begin
      void'(make_request(s, p, line, (s % 2) == 0));
    end
  endtask

  // A read of a line behind a write whose B is held waits for it, while the same slice's read and
  // write of other lines and another slice's read go down.
  task automatic read_after_write(int p);
    line_addr_t line;
    line_addr_t other;
    line_addr_t third;
    line_addr_t fourth;
    line = fixed_line(p, 3000);
    other = fixed_line(p, 3001);
    third = fixed_line(p, 3002);
    fourth = fixed_line(p, 3003);
    b_hold_line[p] = line;
    b_hold_one[p] = 1'b1;
    send(2, p, line, 1'b1);
    send(3, p, line, 1'b0);
    send(3, p, other, 1'b0);
    send(3, p, third, 1'b1);
    send(4, p, fourth, 1'b0);
    wait_cycles(400);
    check(aw_sent.exists(line) && !ar_sent.exists(line), "read after write: the read did not wait");
    check(ar_sent.exists(other) && aw_sent.exists(third) && ar_sent.exists(fourth),
          "read after write: a request to another line waited behind the read");
    b_hold_one[p] = 1'b0;
    wait_idle("read after write");
    check(ar_sent.exists(line) && last_b[line] < last_r[line], "read after write: order");
  endtask

  // A write behind a read whose data is held waits for it, while a write of another line from the
  // same slice goes down.
  task automatic write_after_read(int p);
    line_addr_t line;
    line_addr_t other;
    line = fixed_line(p, 3100);
    other = fixed_line(p, 3101);
    r_hold[p] = 1'b1;
    send(2, p, line, 1'b0);
    send(5, p, line, 1'b1);
    send(5, p, other, 1'b1);
    wait_cycles(400);
    check(ar_sent.exists(line) && !aw_sent.exists(line), "write after read: the write did not wait");
    check(aw_sent.exists(other), "write after read: a write of another line waited");
    r_hold[p] = 1'b0;
    wait_idle("write after read");
    check(aw_sent.exists(line), "write after read: the write was not sent");
  endtask

  // Writes of one line go down at once on one ID while the first one's B is held.
  task automatic write_after_write(int p);
    line_addr_t line;
    int overlaps_before;
    line = fixed_line(p, 3200);
    overlaps_before = same_id_overlaps;
    b_hold_line[p] = line;
    b_hold_one[p] = 1'b1;
    send(6, p, line, 1'b1);
    send(7, p, line, 1'b1);
    send(6, p, line, 1'b1, 64'h0000_0000_00FF_0000);
    wait_cycles(400);
    check(aw_sent.exists(line) && aw_sent[line] == 3, "write after write: not all writes went down");
    check(same_id_overlaps >= overlaps_before + 2, "write after write: the writes did not overlap");
    b_hold_one[p] = 1'b0;
    wait_idle("write after write");
  endtask

  // Two write-backs of one line from one slice while the write channel is stalled, the second
  // partial, then a read of another line and a read of the written line. Both writes reach
  // memory in order, the read of the line follows their B and returns the merged line.
  task automatic stalled_write_pair(int p);
    line_addr_t busy_line;
    line_addr_t other_line;
    line_mask_t partial;
    busy_line = fixed_line(p, 2000);
    other_line = fixed_line(p, 2001);
    partial = '0;
    partial[23:16] = '1;

    w_hold[p] = 1'b1;
    send(3, p, busy_line, 1'b1);
    send(3, p, busy_line, 1'b1, partial);
    send(3, p, other_line, 1'b0);
    send(3, p, busy_line, 1'b0);
    wait_cycles(400);
    check(ar_sent.exists(other_line), "stalled pair: the other line waited for the write channel");
    check(!ar_sent.exists(busy_line), "stalled pair: the read of the line went down in the stall");
    check(aw_sent.exists(busy_line), "stalled pair: no write of the line went down");
    w_hold[p] = 1'b0;
    wait_idle("stalled pair");
    check(ar_sent.exists(busy_line) && aw_sent[busy_line] == 2,
          "stalled pair: the second write or the read of the line was not sent");
  endtask

  // With every B of a port held, other slices' writes fill the trackers up to the reservation,
  // and the draining slice's writes still find trackers.
  task automatic drain_reservation(int p, int reserve);
    int pick;
    drain_reserve = 8'(reserve);
    slice_draining = 16'h0020;
    b_hold[p] = 1'b1;
    wait_cycles(4);
    pick = 0;
    for (int round = 0; round < 80; round++) begin
      @(negedge clk);
      for (int s = 0; s < NumSlices; s++) begin
        if (!drv_valid[write_queue(s, p)] && !post_valid[write_queue(s, p)] &&
            (s != 5 || round % 4 == 0)) begin
          void'(make_request(s, p, fixed_line(p, 5000 + pick), 1'b1));
          pick++;
        end
      end
      wait_cycles(4);
    end
    wait_cycles(200);
    $display("drain reserve %0d: normal writes open %0d, draining writes open %0d", reserve,
             normal_writes_open[p], drain_writes_open[p]);
    check(normal_writes_open[p] == MEM_TRACKERS - (reserve > 192 ? 192 : reserve),
          "drain reserve: other slices did not stop at the reservation");
    check(drain_writes_open[p] >= 10, "drain reserve: the draining slice found no tracker");
    b_hold[p] = 1'b0;
    wait_idle("drain reserve");
    slice_draining = '0;
  endtask

  // With no draining slice, or with the drain share off, no tracker is kept back and the writes of
  // every slice fill all of them.
  task automatic no_reservation(int p, logic enable, logic [MAX_SLICES-1:0] draining, int base);
    int pick;
    drain_share_enable = enable;
    drain_reserve = 8'd96;
    slice_draining = draining;
    b_hold[p] = 1'b1;
    wait_cycles(4);
    pick = 0;
    for (int round = 0; round < 80; round++) begin
      @(negedge clk);
      for (int s = 0; s < NumSlices; s++) begin
        if (!drv_valid[write_queue(s, p)] && !post_valid[write_queue(s, p)]) begin
          void'(make_request(s, p, fixed_line(p, base + pick), 1'b1));
          pick++;
        end
      end
      wait_cycles(4);
    end
    wait_cycles(200);
    $display("no reservation, share enable %0d: normal writes open %0d, draining writes open %0d",
             enable, normal_writes_open[p], drain_writes_open[p]);
    check(normal_writes_open[p] == MEM_TRACKERS && drain_writes_open[p] == 0,
          "no reservation: the writes did not fill every tracker");
    b_hold[p] = 1'b0;
    wait_idle("no reservation");
    slice_draining = '0;
    drain_share_enable = 1'b1;
  endtask

  // stall watchdog and cycle limit
  always @(posedge clk) begin
    if (cycle > MaxCycles) begin
      $error("cycle limit reached");
      $finish;
    end
    if (rst_n && !idle() && (b_hold == '0) && (r_hold == '0) && (b_hold_one == '0) &&
        (w_hold == '0) && (cycle - last_progress > StallLimit)) begin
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
    same_id_overlaps = 0;
    injected_write_errors = 0;
    logged_write_errors = 0;
    foreach (post_valid[q]) begin
      post_valid[q] = 1'b0;
    end
    injected_read_errors = 0;
    w_hold = '0;
    b_hold = '0;
    r_hold = '0;
    b_hold_one = '0;
    w_stall_permille = 0;
    w_stalls = 0;
    ar_stall_permille = 0;
    for (int p = 0; p < NumPorts; p++) begin
      w_stall_left[p]  = 0;
      ar_stall_left[p] = 0;
      b_hold_line[p] = '0;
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
    drain_share = 4'd3;
    drain_reserve = 8'd96;
    slice_draining = '0;
    for (int q = 0; q < NumDrivers; q++) begin
      drv_req[q] = '0;
    end
    drv_valid = '0;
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

    // directed same-line rules, each with requests to other lines passing the waiting one
    read_error_permille = 0;
    write_error_permille = 0;
    for (int p = 0; p < NumPorts; p++) begin
      read_after_write(p);
      write_after_read(p);
      write_after_write(p);
      stalled_write_pair(p);
    end
    $display("directed: accepted %0d issued %0d same-ID overlaps %0d", accepted, issued,
             same_id_overlaps);

    // drain reservation, the default and one above the cap
    drain_reservation(1, 96);
    drain_reservation(2, 250);
    no_reservation(3, 1'b1, '0, 7000);
    no_reservation(0, 1'b0, 16'h0020, 9000);
    read_error_permille = 30;
    write_error_permille = 30;

    // random traffic on a small line pool, frequent collisions
    run_traffic(4000);
    wait_idle("collisions");
    $display("collisions: accepted %0d issued %0d fills %0d overlaps %0d", accepted, issued, fills,
             same_id_overlaps);

    // same-line collisions with runs of stalled write data and read addresses
    gen_rate = 60;
    line_pool = 4;
    write_percent = 60;
    w_stall_permille = 20;
    ar_stall_permille = 20;
    run_traffic(6000);
    w_stall_permille = 0;
    ar_stall_permille = 0;
    wait_idle("write stalls");
    $display("write stalls: accepted %0d issued %0d stalls %0d", accepted, issued, w_stalls);
    check(w_stalls > 10, "write stalls: too few stalls");
    gen_rate = 30;
    line_pool = 16;
    write_percent = 50;

    // heavy traffic over many lines, slice 5 draining, with runs of stalled read addresses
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
    $display("drain share: %0d of %0d write grants to the draining slice", drain_total, grant_total);
    check(drain_total * 3 >= grant_total - 3 * NumPorts,
          "draining slice got less than one write grant in three");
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
    @(posedge clk);
    reset_model();
    rst_n <= 1'b1;
    same_line_burst(2);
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
