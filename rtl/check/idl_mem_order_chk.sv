module idl_mem_order_chk
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_MEM_PORTS-1:0]               m_axi_awvalid,
    input logic [NUM_MEM_PORTS-1:0]               m_axi_awready,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_awid,
    input logic [NUM_MEM_PORTS-1:0][  ADDR_W-1:0] m_axi_awaddr,
    input logic [NUM_MEM_PORTS-1:0]               m_axi_bvalid,
    input logic [NUM_MEM_PORTS-1:0]               m_axi_bready,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_bid,
    input logic [NUM_MEM_PORTS-1:0]               m_axi_arvalid,
    input logic [NUM_MEM_PORTS-1:0]               m_axi_arready,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_arid,
    input logic [NUM_MEM_PORTS-1:0][  ADDR_W-1:0] m_axi_araddr,
    input logic [NUM_MEM_PORTS-1:0]               m_axi_rvalid,
    input logic [NUM_MEM_PORTS-1:0]               m_axi_rready,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_W-1:0] m_axi_rid
);

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    idl_mem_order_prop u_order_prop (
        .clk          (clk),
        .rst_n        (rst_n),
        .m_axi_awvalid(m_axi_awvalid[p]),
        .m_axi_awready(m_axi_awready[p]),
        .m_axi_awid   (m_axi_awid[p]),
        .m_axi_awaddr (m_axi_awaddr[p]),
        .m_axi_bvalid (m_axi_bvalid[p]),
        .m_axi_bready (m_axi_bready[p]),
        .m_axi_bid    (m_axi_bid[p]),
        .m_axi_arvalid(m_axi_arvalid[p]),
        .m_axi_arready(m_axi_arready[p]),
        .m_axi_arid   (m_axi_arid[p]),
        .m_axi_araddr (m_axi_araddr[p]),
        .m_axi_rvalid (m_axi_rvalid[p]),
        .m_axi_rready (m_axi_rready[p]),
        .m_axi_rid    (m_axi_rid[p])
    );
  end

endmodule

bind idl_mem_port idl_mem_order_chk u_mem_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid)
);
