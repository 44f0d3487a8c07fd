module idl_mem_port_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned TRACKERS = MEM_TRACKERS,
    localparam int unsigned CountW = $clog2(TRACKERS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic     [NUM_SLICES-1:0] rd_valid,
    input mem_req_t                  rd_data  [NUM_SLICES],
    input logic     [NUM_SLICES-1:0] rd_ready,
    input logic     [NUM_SLICES-1:0] wr_valid,
    input mem_req_t                  wr_data  [NUM_SLICES],
    input logic     [NUM_SLICES-1:0] wr_ready,

    input logic              rd_take,
    input logic              wr_take,
    input logic              rd_done,
    input logic              wr_done,
    input logic [CountW-1:0] rd_free_count,
    input logic [CountW-1:0] wr_free_count,
    input logic              b_valid,
    input logic              b_id_busy,
    input logic              aw_push,
    input logic              aw_full,
    input logic              w_full,
    input logic              rd_pick,
    input logic              ar_full,

    input logic                  m_axi_awvalid,
    input line_addr_t            aw_line,
    input logic [MEM_ID_W-1:0]   m_axi_awid
);

  // slice handshakes
  // A slice holds its request until it is taken, and is given ready only while it offers one.
  // The held request is kept in a register of the checker and not read through $stable, whose
  // sampling under Verilator compared a request with its value two cycles back and failed on
  // requests that the slices held correctly.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    mem_req_t rd_now;
    mem_req_t wr_now;
    mem_req_t rd_before;
    mem_req_t wr_before;
    logic rd_waited;
    logic wr_waited;

    assign rd_now = rd_data[s];
    assign wr_now = wr_data[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_waited <= 1'b0;
        wr_waited <= 1'b0;
      end else begin
        rd_waited <= rd_valid[s] && !rd_ready[s];
        wr_waited <= wr_valid[s] && !wr_ready[s];
      end
      rd_before <= rd_now;
      wr_before <= wr_now;
    end

    read_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_waited |-> rd_valid[s] && rd_now == rd_before);

    write_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_waited |-> wr_valid[s] && wr_now == wr_before);

    read_ready_answered :
    assert property (@(posedge clk) disable iff (!rst_n) rd_ready[s] |-> rd_valid[s]);

    write_ready_answered :
    assert property (@(posedge clk) disable iff (!rst_n) wr_ready[s] |-> wr_valid[s]);
  end

  // tracker counts
  read_tracker_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_free_count <= CountW'(TRACKERS) && !(rd_take && rd_free_count == '0 && !rd_done));

  write_tracker_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_free_count <= CountW'(TRACKERS) && !(wr_take && wr_free_count == '0 && !wr_done));

  // a B always finds a write of its ID in flight
  write_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_id_busy);

  // output queues never overflow
  write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> !aw_full && !w_full);

  read_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_pick |-> !ar_full);

  // the write ID is the line's
  write_id_of_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == mem_write_id(aw_line));

endmodule

bind idl_mem_port_chan idl_mem_port_chk #(
    .NUM_SLICES(NUM_SLICES),
    .TRACKERS  (TRACKERS)
) u_mem_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_valid     (rd_valid),
    .rd_data      (rd_data),
    .rd_ready     (rd_ready),
    .wr_valid     (wr_valid),
    .wr_data      (wr_data),
    .wr_ready     (wr_ready),
    .rd_take      (rd_take),
    .wr_take      (wr_take),
    .rd_done      (rd_done),
    .wr_done      (wr_done),
    .rd_free_count(rd_free_count),
    .wr_free_count(wr_free_count),
    .b_valid      (b_valid_q),
    .b_id_busy    (id_busy[b_lookup_slot]),
    .aw_push      (aw_push),
    .aw_full      (aw_full),
    .w_full       (w_full),
    .rd_pick      (rd_out_valid),
    .ar_full      (ar_full),
    .m_axi_awvalid(m_axi_awvalid),
    .aw_line      (aw_head.line),
    .m_axi_awid   (m_axi_awid)
);
