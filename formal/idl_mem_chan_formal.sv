module idl_mem_chan_formal
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned TRACKERS = 2,
    parameter int unsigned LineBits = 2
) (
    input logic clk,

    // slice reads and writes
    input logic      [NUM_SLICES-1:0]               rd_valid,
    input logic      [NUM_SLICES-1:0][LineBits-1:0] rd_line,
    input mshr_idx_t [NUM_SLICES-1:0]               rd_mshr,
    input logic      [NUM_SLICES-1:0]               wr_valid,
    input logic      [NUM_SLICES-1:0][LineBits-1:0] wr_line,

    // drain share, reservation and fills
    input logic                  reserve_active,
    input logic [           3:0] share_limit,
    input logic [NUM_SLICES-1:0] slice_draining,
    input logic [           1:0] reserve_level,
    input logic                  fill_take,

    // downstream port
    input logic                  awready,
    input logic                  wready,
    input logic                  bvalid,
    input logic [  MEM_ID_W-1:0] bid,
    input logic [AXI_RESP_W-1:0] bresp,
    input logic                  arready,
    input logic                  rvalid,
    input logic [  MEM_ID_W-1:0] rid,
    input logic [AXI_RESP_W-1:0] rresp
);

  localparam int unsigned CountW = $clog2(TRACKERS + 1);
  localparam int unsigned Lines = 1 << LineBits;

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  // Data, strobes and poison are zero, because the properties read addresses and IDs only. Line
  // bit 0 stays bit 0 and line bit 1 goes to bit 2, so lines 0 and 1 share a write ID and lines
  // 4 and 5 share another: the traces mix one line's writes with another's on one ID.
  function automatic line_addr_t line_of(input logic [LineBits-1:0] pick);
    line_addr_t line;
    line = '0;
    line[0] = pick[0];
    line[2] = pick[1];
    return line;
  endfunction

  function automatic logic [LineBits-1:0] pick_of(input line_addr_t line);
    return {line[2], line[0]};
  endfunction

  mem_req_t rd_data[NUM_SLICES];
  mem_req_t wr_data[NUM_SLICES];
  logic [NUM_SLICES-1:0] rd_ready;
  logic [NUM_SLICES-1:0] wr_ready;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    always_comb begin
      rd_data[s] = '0;
      rd_data[s].op = MREQ_READ;
      rd_data[s].line = line_of(rd_line[s]);
      rd_data[s].mshr = rd_mshr[s];
      wr_data[s] = '0;
      wr_data[s].op = MREQ_WRITE;
      wr_data[s].line = line_of(wr_line[s]);
    end
  end

  logic m_axi_awvalid;
  logic [MEM_ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic m_axi_arvalid;
  logic [MEM_ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic m_axi_rready;

  idl_mem_port_chan #(
      .NUM_SLICES(NUM_SLICES),
      .TRACKERS  (TRACKERS),
      .WRITE_IDS (2)
  ) u_chan (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_valid         (rd_valid),
      .rd_data          (rd_data),
      .rd_ready         (rd_ready),
      .wr_valid         (wr_valid),
      .wr_data          (wr_data),
      .wr_ready         (wr_ready),
      .reserve_active   (reserve_active),
      .share_limit      (share_limit),
      .slice_draining   (slice_draining),
      .reserve_level    (CountW'(reserve_level)),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (),
      .m_axi_awsize     (),
      .m_axi_awburst    (),
      .m_axi_awcache    (),
      .m_axi_awprot     (),
      .m_axi_awuser     (),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (wready),
      .m_axi_wdata      (),
      .m_axi_wstrb      (),
      .m_axi_wlast      (),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (),
      .m_axi_arsize     (),
      .m_axi_arburst    (),
      .m_axi_arcache    (),
      .m_axi_arprot     (),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (rid),
      .m_axi_rdata      ('0),
      .m_axi_rresp      (rresp),
      .m_axi_rlast      (1'b1),
      .fill_valid       (),
      .fill_slice       (),
      .fill_rsp         (),
      .fill_take        (fill_take),
      .write_error      (),
      .write_error_line (),
      .write_error_slice(),
      .read_error       (),
      .read_error_line  (),
      .read_error_slice ()
  );

  idl_mem_order_prop #(
      .WRITES(TRACKERS),
      .READS (TRACKERS)
  ) u_order_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (bid),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (rid)
  );

  // Memory answers only requests it holds, a write only once its data has arrived and only as the
  // oldest write of its ID. The write data follows the addresses in order, so a write response
  // waits until every address sent has its data.
  logic [3:0] data_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_due <= '0;
    end else begin
      data_due <= data_due + 4'(m_axi_awvalid && awready) - 4'(m_axi_wvalid && wready);
    end
  end

  always_comb begin
    if (rvalid) begin
      assume (32'(rid) < TRACKERS && u_order_prop.read_busy[rid]);
    end
    if (bvalid) begin
      assume (u_order_prop.b_known && data_due == '0);
    end
    assume (reserve_level < 2'd2);
  end

  // a slice holds its request until it is taken
  logic [NUM_SLICES-1:0] rd_held;
  logic [NUM_SLICES-1:0] wr_held;
  mem_req_t rd_held_req[NUM_SLICES];
  mem_req_t wr_held_req[NUM_SLICES];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_stable
    always_ff @(posedge clk) begin
      rd_held[s] <= rst_n && rd_valid[s] && !rd_ready[s];
      wr_held[s] <= rst_n && wr_valid[s] && !wr_ready[s];
      rd_held_req[s] <= rd_data[s];
      wr_held_req[s] <= wr_data[s];
    end

    always_comb begin
      if (rst_n && rd_held[s]) begin
        assume (rd_valid[s] && rd_data[s] == rd_held_req[s]);
      end
      if (rst_n && wr_held[s]) begin
        assume (wr_valid[s] && wr_data[s] == wr_held_req[s]);
      end
    end
  end

  // Nothing is lost or made up: per line, memory never sees more reads or writes than the slices
  // handed over, and every request handed over is either in a tracker or has gone down.
  logic [3:0] rd_taken[Lines];
  logic [3:0] wr_taken[Lines];
  logic [3:0] rd_sent[Lines];
  logic [3:0] wr_sent[Lines];
  logic [3:0] rd_answered;
  logic [3:0] wr_answered;
  logic [3:0] rd_handed;
  logic [3:0] wr_handed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < Lines; l++) begin
        rd_taken[l] <= '0;
        wr_taken[l] <= '0;
        rd_sent[l]  <= '0;
        wr_sent[l]  <= '0;
      end
      rd_handed <= '0;
      wr_handed <= '0;
      rd_answered <= '0;
      wr_answered <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (rd_valid[s] && rd_ready[s]) begin
          rd_taken[rd_line[s]] <= rd_taken[rd_line[s]] + 1'b1;
        end
        if (wr_valid[s] && wr_ready[s]) begin
          wr_taken[wr_line[s]] <= wr_taken[wr_line[s]] + 1'b1;
        end
      end
      if (m_axi_arvalid && arready) begin
        rd_sent[pick_of(m_axi_araddr[ADDR_W-1:OFFSET_W])] <=
            rd_sent[pick_of(m_axi_araddr[ADDR_W-1:OFFSET_W])] + 1'b1;
      end
      if (m_axi_awvalid && awready) begin
        wr_sent[pick_of(m_axi_awaddr[ADDR_W-1:OFFSET_W])] <=
            wr_sent[pick_of(m_axi_awaddr[ADDR_W-1:OFFSET_W])] + 1'b1;
      end
      rd_handed <= rd_handed + 4'(u_chan.rd_take);
      wr_handed <= wr_handed + 4'(u_chan.wr_take);
      rd_answered <= rd_answered + 4'(u_chan.rd_done);
      wr_answered <= wr_answered + 4'(u_chan.wr_done);
    end
  end

  // the counters stay in range over the proof's depth
  logic [3:0] rd_live;
  logic [3:0] wr_live;

  assign rd_live = 4'(TRACKERS) - 4'(u_chan.rd_free_count);
  assign wr_live = 4'(TRACKERS) - 4'(u_chan.wr_free_count);

  for (genvar l = 0; l < Lines; l++) begin : g_line
    always_comb begin
      if (rst_n) begin
        reads_not_made_up : assert (rd_sent[l] <= rd_taken[l]);
        writes_not_made_up : assert (wr_sent[l] <= wr_taken[l]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      reads_kept : assert (rd_live == rd_handed - rd_answered);
      writes_kept : assert (wr_live == wr_handed - wr_answered);
    end
  end

  // the two lines of each write ID are all the channel keeps lists for
  always_comb begin
    if (rst_n && m_axi_awvalid) begin
      write_id_in_range : assert (m_axi_awid < 8'd2);
    end
  end

  // a write of a line goes down while an older write of its line is still without its B
  logic [1:0] same_line_writes;
  line_addr_t first_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      same_line_writes <= '0;
    end else if (m_axi_awvalid && awready) begin
      if (same_line_writes == '0) begin
        same_line_writes <= 2'd1;
        first_line <= m_axi_awaddr[ADDR_W-1:OFFSET_W];
      end else if (same_line_writes == 2'd1 && m_axi_awaddr[ADDR_W-1:OFFSET_W] == first_line &&
                   u_order_prop.write_busy != '0) begin
        same_line_writes <= 2'd2;
      end
    end
  end

  write_joins_write :
  cover property (@(posedge clk) rst_n && same_line_writes == 2'd2);

  // a read of one line goes down while a write of another line waits for its line
  read_passes_waiting_write :
  cover property (@(posedge clk) rst_n && m_axi_arvalid && arready &&
      (|(u_chan.u_track.live[2*TRACKERS-1:TRACKERS] & ~u_chan.u_track.go[2*TRACKERS-1:TRACKERS])));

endmodule
