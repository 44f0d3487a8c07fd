module idl_mem_port
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    localparam int unsigned AxiCacheW = 4,
    localparam int unsigned AxiProtW = 3,
    localparam int unsigned ShareW = 4,
    localparam int unsigned CountW = $clog2(MEM_TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    // slice side, reads and writes of slice s for port p at index s * NUM_MEM_PORTS + p
    idl_mem_req_if.dst rd_in  [NUM_SLICES*NUM_MEM_PORTS],
    idl_mem_req_if.dst wr_in  [NUM_SLICES*NUM_MEM_PORTS],
    idl_mem_rsp_if.src rsp_out[              NUM_SLICES],
    idl_cfg_if.dst     cfg,

    // downstream write address
    output logic [NUM_MEM_PORTS-1:0]                  m_axi_awvalid,
    input  logic [NUM_MEM_PORTS-1:0]                  m_axi_awready,
    output logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_awid,
    output logic [NUM_MEM_PORTS-1:0][     ADDR_W-1:0] m_axi_awaddr,
    output logic [NUM_MEM_PORTS-1:0][  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [NUM_MEM_PORTS-1:0][ AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [NUM_MEM_PORTS-1:0][AXI_BURST_W-1:0] m_axi_awburst,
    output logic [NUM_MEM_PORTS-1:0][  AxiCacheW-1:0] m_axi_awcache,
    output logic [NUM_MEM_PORTS-1:0][   AxiProtW-1:0] m_axi_awprot,
    output logic [NUM_MEM_PORTS-1:0]                  m_axi_awuser,

    // write data
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_wvalid,
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_wready,
    output logic [NUM_MEM_PORTS-1:0][MEM_DATA_W-1:0] m_axi_wdata,
    output logic [NUM_MEM_PORTS-1:0][MEM_STRB_W-1:0] m_axi_wstrb,
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_wlast,

    // write response
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_bvalid,
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_bready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_W-1:0] m_axi_bid,
    input  logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] m_axi_bresp,

    // read address
    output logic [NUM_MEM_PORTS-1:0]                  m_axi_arvalid,
    input  logic [NUM_MEM_PORTS-1:0]                  m_axi_arready,
    output logic [NUM_MEM_PORTS-1:0][   MEM_ID_W-1:0] m_axi_arid,
    output logic [NUM_MEM_PORTS-1:0][     ADDR_W-1:0] m_axi_araddr,
    output logic [NUM_MEM_PORTS-1:0][  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [NUM_MEM_PORTS-1:0][ AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [NUM_MEM_PORTS-1:0][AXI_BURST_W-1:0] m_axi_arburst,
    output logic [NUM_MEM_PORTS-1:0][  AxiCacheW-1:0] m_axi_arcache,
    output logic [NUM_MEM_PORTS-1:0][   AxiProtW-1:0] m_axi_arprot,

    // read data
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_rvalid,
    output logic [NUM_MEM_PORTS-1:0]                 m_axi_rready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_W-1:0] m_axi_rid,
    input  logic [NUM_MEM_PORTS-1:0][MEM_DATA_W-1:0] m_axi_rdata,
    input  logic [NUM_MEM_PORTS-1:0][AXI_RESP_W-1:0] m_axi_rresp,
    input  logic [NUM_MEM_PORTS-1:0]                 m_axi_rlast,

    // error log toward the registers
    output logic          mem_write_error,
    output logic          mem_read_error,
    output logic          mem_error_valid,
    output logic          mem_error_read,
    output line_addr_t    mem_error_line,
    output slice_idx_t    mem_error_slice,
    output mem_port_idx_t mem_error_port
);

  // per-port views of the slice interfaces
  logic [NUM_SLICES-1:0] rd_valid[NUM_MEM_PORTS];
  mem_req_t rd_data[NUM_MEM_PORTS][NUM_SLICES];
  logic [NUM_SLICES-1:0] rd_ready[NUM_MEM_PORTS];
  logic [NUM_SLICES-1:0] wr_valid[NUM_MEM_PORTS];
  mem_req_t wr_data[NUM_MEM_PORTS][NUM_SLICES];
  logic [NUM_SLICES-1:0] wr_ready[NUM_MEM_PORTS];

  // read data per port
  logic [NUM_MEM_PORTS-1:0] fill_valid;
  slice_idx_t fill_slice[NUM_MEM_PORTS];
  mem_rsp_t fill_rsp[NUM_MEM_PORTS];
  logic [NUM_MEM_PORTS-1:0] fill_take;
  logic [NUM_SLICES-1:0] rsp_valid;
  mem_rsp_t rsp[NUM_SLICES];

  // errors per port
  logic [NUM_MEM_PORTS-1:0] write_error;
  line_addr_t write_error_line[NUM_MEM_PORTS];
  slice_idx_t write_error_slice[NUM_MEM_PORTS];
  logic [NUM_MEM_PORTS-1:0] read_error;
  line_addr_t read_error_line[NUM_MEM_PORTS];
  slice_idx_t read_error_slice[NUM_MEM_PORTS];

  // drain configuration
  // It is registered here, so the channels' arbitration starts from flops and not from the
  // register block or the reconfiguration controller.
  logic reserve_active;
  logic [ShareW-1:0] share_limit;
  logic [NUM_SLICES-1:0] slice_draining;
  logic [CountW-1:0] reserve_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_active <= 1'b0;
      share_limit    <= '0;
      slice_draining <= '0;
      reserve_level  <= '0;
    end else begin
      reserve_active <= cfg.drain_share_enable && (|cfg.slice_draining[NUM_SLICES-1:0]);
      share_limit    <= (cfg.drain_share == '0) ? '0 : cfg.drain_share - 1'b1;
      slice_draining <= cfg.slice_draining[NUM_SLICES-1:0];
      reserve_level  <= (cfg.drain_reserve > 8'(MEM_RSV_TRACKERS_MAX)) ?
          CountW'(MEM_RSV_TRACKERS_MAX) : CountW'(cfg.drain_reserve);
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
      assign rd_valid[p][s] = rd_in[s*NUM_MEM_PORTS+p].valid;
      assign rd_data[p][s] = rd_in[s*NUM_MEM_PORTS+p].req;
      assign rd_in[s*NUM_MEM_PORTS+p].ready = rd_ready[p][s];
      assign wr_valid[p][s] = wr_in[s*NUM_MEM_PORTS+p].valid;
      assign wr_data[p][s] = wr_in[s*NUM_MEM_PORTS+p].req;
      assign wr_in[s*NUM_MEM_PORTS+p].ready = wr_ready[p][s];
    end

    assign rsp_out[s].valid = rsp_valid[s];
    assign rsp_out[s].rsp   = rsp[s];
  end

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    idl_mem_port_chan #(
        .NUM_SLICES(NUM_SLICES)
    ) u_chan (
        .clk              (clk),
        .rst_n            (rst_n),
        .rd_valid         (rd_valid[p]),
        .rd_data          (rd_data[p]),
        .rd_ready         (rd_ready[p]),
        .wr_valid         (wr_valid[p]),
        .wr_data          (wr_data[p]),
        .wr_ready         (wr_ready[p]),
        .reserve_active   (reserve_active),
        .share_limit      (share_limit),
        .slice_draining   (slice_draining),
        .reserve_level    (reserve_level),
        .m_axi_awvalid    (m_axi_awvalid[p]),
        .m_axi_awready    (m_axi_awready[p]),
        .m_axi_awid       (m_axi_awid[p]),
        .m_axi_awaddr     (m_axi_awaddr[p]),
        .m_axi_awlen      (m_axi_awlen[p]),
        .m_axi_awsize     (m_axi_awsize[p]),
        .m_axi_awburst    (m_axi_awburst[p]),
        .m_axi_awcache    (m_axi_awcache[p]),
        .m_axi_awprot     (m_axi_awprot[p]),
        .m_axi_awuser     (m_axi_awuser[p]),
        .m_axi_wvalid     (m_axi_wvalid[p]),
        .m_axi_wready     (m_axi_wready[p]),
        .m_axi_wdata      (m_axi_wdata[p]),
        .m_axi_wstrb      (m_axi_wstrb[p]),
        .m_axi_wlast      (m_axi_wlast[p]),
        .m_axi_bvalid     (m_axi_bvalid[p]),
        .m_axi_bready     (m_axi_bready[p]),
        .m_axi_bid        (m_axi_bid[p]),
        .m_axi_bresp      (m_axi_bresp[p]),
        .m_axi_arvalid    (m_axi_arvalid[p]),
        .m_axi_arready    (m_axi_arready[p]),
        .m_axi_arid       (m_axi_arid[p]),
        .m_axi_araddr     (m_axi_araddr[p]),
        .m_axi_arlen      (m_axi_arlen[p]),
        .m_axi_arsize     (m_axi_arsize[p]),
        .m_axi_arburst    (m_axi_arburst[p]),
        .m_axi_arcache    (m_axi_arcache[p]),
        .m_axi_arprot     (m_axi_arprot[p]),
        .m_axi_rvalid     (m_axi_rvalid[p]),
        .m_axi_rready     (m_axi_rready[p]),
        .m_axi_rid        (m_axi_rid[p]),
        .m_axi_rdata      (m_axi_rdata[p]),
        .m_axi_rresp      (m_axi_rresp[p]),
        .m_axi_rlast      (m_axi_rlast[p]),
        .fill_valid       (fill_valid[p]),
        .fill_slice       (fill_slice[p]),
        .fill_rsp         (fill_rsp[p]),
        .fill_take        (fill_take[p]),
        .write_error      (write_error[p]),
        .write_error_line (write_error_line[p]),
        .write_error_slice(write_error_slice[p]),
        .read_error       (read_error[p]),
        .read_error_line  (read_error_line[p]),
        .read_error_slice (read_error_slice[p])
    );
  end

  idl_mem_port_rsp #(
      .NUM_SLICES(NUM_SLICES)
  ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_valid(fill_valid),
      .fill_slice(fill_slice),
      .fill_rsp  (fill_rsp),
      .fill_take (fill_take),
      .rsp_valid (rsp_valid),
      .rsp       (rsp)
  );

  // error report
  // Write errors of the lowest port go first, then read errors; the others
  // in the same cycle only reach the status bits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_write_error <= 1'b0;
      mem_read_error  <= 1'b0;
      mem_error_valid <= 1'b0;
    end else begin
      mem_write_error <= |write_error;
      mem_read_error  <= |read_error;
      mem_error_valid <= (|write_error) || (|read_error);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = NUM_MEM_PORTS - 1; p >= 0; p--) begin
      if (read_error[p] && !(|write_error)) begin
        mem_error_read  <= 1'b1;
        mem_error_line  <= read_error_line[p];
        mem_error_slice <= read_error_slice[p];
        mem_error_port  <= mem_port_idx_t'(p);
      end
    end
    for (int p = NUM_MEM_PORTS - 1; p >= 0; p--) begin
      if (write_error[p]) begin
        mem_error_read  <= 1'b0;
        mem_error_line  <= write_error_line[p];
        mem_error_slice <= write_error_slice[p];
        mem_error_port  <= mem_port_idx_t'(p);
      end
    end
  end

endmodule
