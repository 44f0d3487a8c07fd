module idl_mem_chan_formal
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned LineBits = 2
) (
    input logic clk,

    // slice requests
    input logic     [NUM_SLICES-1:0] req_valid,
    input mreq_op_e [NUM_SLICES-1:0] req_op,
    input logic [NUM_SLICES-1:0][LineBits-1:0] req_line,
    input mshr_idx_t [NUM_SLICES-1:0] req_mshr,

    // drain share and fills
    input logic                  reserve_active,
    input logic [           3:0] share_limit,
    input logic [NUM_SLICES-1:0] slice_draining,
    input logic                  fill_take,

    // downstream port 0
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

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  // Data, strobes and poison are held at zero, because the properties read addresses and IDs only.
  // Lines come from a set of four, which keeps the solver within its time. The channel compares
  // lines only for equality, so traces still mix requests to one line with requests to others.
  mem_req_t req_data[NUM_SLICES];
  logic [NUM_SLICES-1:0] req_ready;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    always_comb begin
      req_data[s] = '0;
      req_data[s].op = req_op[s];
      req_data[s].line = line_addr_t'(req_line[s]);
      req_data[s].mshr = req_mshr[s];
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
      .NUM_SLICES(NUM_SLICES)
  ) u_chan (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req_data         (req_data),
      .req_ready        (req_ready),
      .reserve_active   (reserve_active),
      .share_limit      (share_limit),
      .slice_draining   (slice_draining),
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

  idl_mem_order_prop u_order_prop (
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

  // Memory answers only requests it holds, a write only once its data has arrived. The write data
  // follows the addresses in order, so a write response waits until every address sent has its data.
  logic [8:0] data_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_due <= '0;
    end else begin
      data_due <= data_due + 9'(m_axi_awvalid && awready) - 9'(m_axi_wvalid && wready);
    end
  end

  always_comb begin
    if (rvalid) begin
      assume (u_order_prop.read_busy[rid]);
    end
    if (bvalid) begin
      assume (u_order_prop.write_busy[bid] && data_due == '0);
    end
  end

  // a slice holds its request until it is taken
  logic [NUM_SLICES-1:0] held_valid;
  mem_req_t held_req[NUM_SLICES];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_stable
    always_ff @(posedge clk) begin
      held_valid[s] <= rst_n && req_valid[s] && !req_ready[s];
      held_req[s] <= req_data[s];
    end

    always_comb begin
      if (rst_n && held_valid[s]) begin
        assume (req_valid[s] && req_data[s] == held_req[s]);
      end
    end
  end

  // a second request of one line, issued after the first was answered
  logic [1:0] watched_issues;
  line_addr_t first_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_issues <= '0;
    end else if (m_axi_arvalid && arready || m_axi_awvalid && awready) begin
      if (watched_issues == '0) begin
        watched_issues <= 2'd1;
        first_line <= m_axi_arvalid && arready ? m_axi_araddr[ADDR_W-1:OFFSET_W] :
            m_axi_awaddr[ADDR_W-1:OFFSET_W];
      end else if (watched_issues == 2'd1 && m_axi_awvalid && awready &&
                   m_axi_awaddr[ADDR_W-1:OFFSET_W] == first_line) begin
        watched_issues <= 2'd2;
      end
    end
  end

  line_reissued :
  cover property (@(posedge clk) rst_n && watched_issues == 2'd2);

endmodule
