module idl_ingress
  import idl_pkg::*;
  import idl_place_formal_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0,
    localparam int unsigned AxiCacheW = 4,
    localparam int unsigned AxiProtW = 3,
    localparam int unsigned AxiQosW = 4
) (
    input logic clk,
    input logic rst_n,

    // write address
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [   AXI_ID_W-1:0] s_axi_awid,
    input  logic [     ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    // exclusives run as normal accesses; cache, protection and QoS attributes change nothing here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_awlock,
    input  logic [  AxiCacheW-1:0] s_axi_awcache,
    input  logic [   AxiProtW-1:0] s_axi_awprot,
    input  logic [    AxiQosW-1:0] s_axi_awqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     PART_W-1:0] s_axi_awuser,
    input  logic [ AXI_ATOP_W-1:0] s_axi_awatop,

    // write data
    input  logic                 s_axi_wvalid,
    output logic                 s_axi_wready,
    input  logic [UP_DATA_W-1:0] s_axi_wdata,
    input  logic [UP_STRB_W-1:0] s_axi_wstrb,
    input  logic                 s_axi_wlast,

    // write response
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [AXI_RESP_W-1:0] s_axi_bresp,

    // read address
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [     ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_arlock,
    input  logic [  AxiCacheW-1:0] s_axi_arcache,
    input  logic [   AxiProtW-1:0] s_axi_arprot,
    input  logic [    AxiQosW-1:0] s_axi_arqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     PART_W-1:0] s_axi_aruser,

    // read data
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [ UP_DATA_W-1:0] s_axi_rdata,
    output logic [AXI_RESP_W-1:0] s_axi_rresp,
    output logic                  s_axi_rlast,

    // line requests toward the request crossbar
    idl_line_req_if.src line_req,

    // line responses from the response crossbar
    idl_line_rsp_if.dst line_rsp
);

  // Requests come from free values and stay offered until taken. A request is a read, or a write of
  // a full line or of one byte, to a line of the small range. Data are zero, because neither property
  // of the placement harness reads them.
  logic free_valid;
  logic free_write;
  logic free_full;
  logic [LINE_BITS-1:0] free_line;
  logic free_rsp_ready;
  line_req_t offer;
  line_req_t held_req;
  logic held_valid;

  always_comb begin
    offer = '0;
    offer.op = free_write ? LREQ_WRITE : LREQ_READ;
    offer.line = line_addr_t'(free_line);
    offer.port = port_idx_t'(PORT_INDEX);
    offer.bucket = bucket_of(line_addr_t'(free_line));
    offer.mask = free_full ? '1 : line_mask_t'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= line_req.valid && !line_req.ready;
    end
    held_req <= line_req.req;
  end

  if (PORT_INDEX < ACTIVE_PORTS) begin : g_active
    assign line_req.valid = free_valid || held_valid;
  end else begin : g_idle
    assign line_req.valid = 1'b0;
  end

  // the held copy's data are dropped as well, so that no register downstream holds a free word
  always_comb begin
    line_req.req = held_valid ? held_req : offer;
    line_req.req.data = '0;
  end
  assign line_rsp.ready = free_rsp_ready;

  // the AXI side is not modelled
  assign s_axi_awready = 1'b0;
  assign s_axi_wready = 1'b0;
  assign s_axi_bvalid = 1'b0;
  assign s_axi_bid = '0;
  assign s_axi_bresp = '0;
  assign s_axi_arready = 1'b0;
  assign s_axi_rvalid = 1'b0;
  assign s_axi_rid = '0;
  assign s_axi_rdata = '0;
  assign s_axi_rresp = '0;
  assign s_axi_rlast = 1'b0;

endmodule
