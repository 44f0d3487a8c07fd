module idl_mem_order_prop
  import idl_pkg::*;
#(
    parameter int unsigned WRITES = MEM_TRACKERS,
    // read IDs that can occur, fewer in a proof with fewer trackers
    parameter int unsigned READS = 1 << MEM_ID_W,
    localparam int unsigned ReadW = (READS > 1) ? $clog2(READS) : 1,
    localparam int unsigned SeqW = $clog2(WRITES) + 2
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

  // A read is outstanding from its address handshake to its data, a write from its address to its
  // B, which belongs to the oldest outstanding write of its ID. Same-line order as memory sees it:
  // no read of a line goes while a write of it is outstanding, no write while a read of it is, and
  // every write of a line carries the line's ID. A response in the cycle of a request has already
  // been answered, so it orders nothing.
  logic [READS-1:0] read_busy;
  line_addr_t read_line[READS];
  logic [ReadW-1:0] ar_slot;
  logic [ReadW-1:0] r_slot;
  logic read_ids_known;
  logic [WRITES-1:0] write_busy;
  line_addr_t write_line[WRITES];
  logic [MEM_ID_W-1:0] write_id[WRITES];
  logic [SeqW-1:0] write_seq[WRITES];
  logic [SeqW-1:0] next_seq;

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
  assign ar_slot = ReadW'(m_axi_arid);
  assign r_slot = ReadW'(m_axi_rid);
  assign read_ids_known = !ar_fire || (32'(m_axi_arid) < READS);

  // oldest outstanding write of the B's ID, and a free record for a new write
  logic b_known;
  logic [$clog2(WRITES)-1:0] b_slot;
  logic aw_room;
  logic [$clog2(WRITES)-1:0] aw_slot;
  logic ar_line_clash;
  logic aw_line_clash;
  logic ar_id_clash;
  logic same_cycle_clash;

  always_comb begin
    b_known = 1'b0;
    b_slot = '0;
    aw_room = 1'b0;
    aw_slot = '0;
    for (int i = WRITES - 1; i >= 0; i--) begin
      if (!write_busy[i]) begin
        aw_room = 1'b1;
        aw_slot = $clog2(WRITES)'(i);
      end
    end
    for (int i = 0; i < WRITES; i++) begin
      if (write_busy[i] && write_id[i] == m_axi_bid &&
          (!b_known || (write_seq[i] - write_seq[b_slot]) >= SeqW'(1 << (SeqW - 1)))) begin
        b_known = 1'b1;
        b_slot = $clog2(WRITES)'(i);
      end
    end
  end

  always_comb begin
    ar_line_clash = 1'b0;
    aw_line_clash = 1'b0;
    if (ar_fire || aw_fire) begin
      for (int i = 0; i < WRITES; i++) begin
        if (write_busy[i] && !(b_fire && b_known && b_slot == $clog2(WRITES)'(i)) &&
            write_line[i] == ar_line) begin
          ar_line_clash = 1'b1;
        end
      end
      for (int i = 0; i < READS; i++) begin
        if (read_busy[i] && !(r_fire && r_slot == ReadW'(i)) && read_line[i] == aw_line) begin
          aw_line_clash = 1'b1;
        end
      end
    end
    ar_id_clash = read_busy[ar_slot] && !(r_fire && r_slot == ar_slot);
    same_cycle_clash = ar_fire && aw_fire && (ar_line == aw_line);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= '0;
      write_busy <= '0;
      next_seq <= '0;
    end else begin
      if (r_fire) begin
        read_busy[r_slot] <= 1'b0;
      end
      if (b_fire && b_known) begin
        write_busy[b_slot] <= 1'b0;
      end
      if (ar_fire) begin
        read_busy[ar_slot] <= 1'b1;
      end
      if (aw_fire && aw_room) begin
        write_busy[aw_slot] <= 1'b1;
        next_seq <= next_seq + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      read_line[ar_slot] <= ar_line;
    end
    if (aw_fire && aw_room) begin
      write_line[aw_slot] <= aw_line;
      write_id[aw_slot] <= m_axi_awid;
      write_seq[aw_slot] <= next_seq;
    end
  end

`ifdef FORMAL
  read_waits_for_writes :
  assert property (@(posedge clk) !rst_n || !ar_fire || !ar_line_clash);

  write_waits_for_reads :
  assert property (@(posedge clk) !rst_n || !aw_fire || !aw_line_clash);

  read_id_free :
  assert property (@(posedge clk) !rst_n || !ar_fire || !ar_id_clash);

  read_id_in_range :
  assert property (@(posedge clk) !rst_n || read_ids_known);

  write_id_of_line :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
      m_axi_awid == mem_write_id(aw_line));

  write_response_known :
  assert property (@(posedge clk) !rst_n || !b_fire || b_known);

  write_record_room :
  assert property (@(posedge clk) !rst_n || !aw_fire || aw_room);

  read_line_aligned :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid || m_axi_araddr[OFFSET_W-1:0] == '0);

  write_line_aligned :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid || m_axi_awaddr[OFFSET_W-1:0] == '0);

  one_kind_per_line :
  assert property (@(posedge clk) !rst_n || !same_cycle_clash);
`else
  read_waits_for_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_line_clash);

  write_waits_for_reads :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_line_clash);

  read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_id_clash);

  read_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_ids_known);

  write_id_of_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == mem_write_id(aw_line));

  write_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_known);

  write_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> aw_room);

  read_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_araddr[OFFSET_W-1:0] == '0);

  write_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr[OFFSET_W-1:0] == '0);

  one_kind_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !same_cycle_clash);
`endif

endmodule
