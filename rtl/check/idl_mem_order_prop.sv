module idl_mem_order_prop
  import idl_pkg::*;
#(
    localparam int unsigned Ids = 1 << MEM_ID_W
) (
    input logic clk,
    input logic rst_n,

    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [MEM_ID_W-1:0] m_axi_awid,
    input logic [  ADDR_W-1:0] m_axi_awaddr,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [MEM_ID_W-1:0] m_axi_bid,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [MEM_ID_W-1:0] m_axi_arid,
    input logic [  ADDR_W-1:0] m_axi_araddr,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic [MEM_ID_W-1:0] m_axi_rid
);

  // One record per ID: a request is outstanding from its address handshake until its response
  // handshake. A response in the cycle of a new request has already been answered, so it orders
  // nothing.
  logic [Ids-1:0] read_busy;
  logic [Ids-1:0] write_busy;

  logic ar_fire;
  logic aw_fire;
  logic r_fire;
  logic b_fire;
  line_addr_t ar_line;
  line_addr_t aw_line;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_line = m_axi_araddr[ADDR_W-1:OFFSET_W];
  assign aw_line = m_axi_awaddr[ADDR_W-1:OFFSET_W];

  logic [Ids-1:0] still_busy;
  logic ar_id_clash;
  logic aw_id_clash;
  logic ar_line_clash;
  logic aw_line_clash;
  logic same_cycle_clash;

  always_comb begin
    still_busy = read_busy | write_busy;
    if (r_fire) begin
      still_busy[m_axi_rid] = 1'b0;
    end
    if (b_fire) begin
      still_busy[m_axi_bid] = 1'b0;
    end
    ar_id_clash = still_busy[m_axi_arid];
    aw_id_clash = still_busy[m_axi_awid];
    same_cycle_clash = ar_fire && aw_fire && (ar_line == aw_line || m_axi_arid == m_axi_awid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= '0;
      write_busy <= '0;
    end else begin
      if (r_fire) begin
        read_busy[m_axi_rid] <= 1'b0;
      end
      if (b_fire) begin
        write_busy[m_axi_bid] <= 1'b0;
      end
      if (ar_fire) begin
        read_busy[m_axi_arid] <= 1'b1;
      end
      if (aw_fire) begin
        write_busy[m_axi_awid] <= 1'b1;
      end
    end
  end

  line_addr_t id_line[Ids];

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      id_line[m_axi_arid] <= ar_line;
    end
    if (aw_fire) begin
      id_line[m_axi_awid] <= aw_line;
    end
  end

  // the search runs only in a cycle with an address handshake, to keep the simulation fast
  always_comb begin
    ar_line_clash = 1'b0;
    aw_line_clash = 1'b0;
    if (ar_fire || aw_fire) begin
      for (int i = 0; i < Ids; i++) begin
        if (still_busy[i] && id_line[i] == ar_line) begin
          ar_line_clash = 1'b1;
        end
        if (still_busy[i] && id_line[i] == aw_line) begin
          aw_line_clash = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  read_waits_for_line :
  assert property (@(posedge clk) !rst_n || !ar_fire || !ar_line_clash);

  write_waits_for_line :
  assert property (@(posedge clk) !rst_n || !aw_fire || !aw_line_clash);

  read_id_free :
  assert property (@(posedge clk) !rst_n || !ar_fire || !ar_id_clash);

  read_line_aligned :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid || m_axi_araddr[OFFSET_W-1:0] == '0);

  write_line_aligned :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid || m_axi_awaddr[OFFSET_W-1:0] == '0);

  write_id_free :
  assert property (@(posedge clk) !rst_n || !aw_fire || !aw_id_clash);

  one_request_per_line_and_id :
  assert property (@(posedge clk) !rst_n || !same_cycle_clash);
`else
  read_waits_for_line :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_line_clash);

  write_waits_for_line :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_line_clash);

  read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_id_clash);

  read_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_araddr[OFFSET_W-1:0] == '0);

  write_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr[OFFSET_W-1:0] == '0);

  write_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_id_clash);

  one_request_per_line_and_id :
  assert property (@(posedge clk) disable iff (!rst_n) !same_cycle_clash);
`endif

endmodule
