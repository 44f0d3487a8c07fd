module idl_xbar_rsp_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned QUEUE_DEPTH = 2
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic      [NUM_SLICES-1:0]                 in_valid,
    input logic      [NUM_SLICES-1:0]                 in_ready,
    input logic      [NUM_SLICES-1:0][ NUM_PORTS-1:0] room,
    input line_rsp_t                                  in_rsp     [NUM_SLICES],
    input logic      [ NUM_PORTS-1:0]                 out_valid,
    input logic      [ NUM_PORTS-1:0]                 out_ready,
    input line_rsp_t                                  out_rsp    [ NUM_PORTS],
    input logic      [NUM_SLICES-1:0][ NUM_PORTS-1:0] queue_empty,
    input logic      [NUM_SLICES-1:0][ NUM_PORTS-1:0] queue_full,
    input logic      [NUM_SLICES-1:0][ NUM_PORTS-1:0] arrived,
    input logic      [NUM_SLICES-1:0][ NUM_PORTS-1:0] head_valid,
    input logic      [ NUM_PORTS-1:0]                 load,
    input logic      [ NUM_PORTS-1:0][NUM_SLICES-1:0] grant
);

  localparam int unsigned WaitW = $clog2(NUM_SLICES + 1);

  // failed assertions, read by the unit testbenches
  int unsigned failures = 0;

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> (rst_n || in_ready == '0))
  else begin
    failures++;
    $error("no ready in reset");
  end

  // The previous response of each scope is kept in a register of that scope, because under Verilator
  // $past and $stable of a name declared in a generate block sample only the first scope.

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    line_rsp_t rsp;
    line_rsp_t last_rsp;

    assign rsp = in_rsp[s];

    always_ff @(posedge clk) begin
      last_rsp <= rsp;
    end

    // ready never depends on the offered response, and room follows the queue counts, the
    // response registered in the last cycle and the port of the response offered now
    logic [NUM_PORTS-1:0] offer;
    logic [NUM_PORTS-1:0] two_held;
    logic [NUM_PORTS-1:0] none_held;

    assign offer = in_valid[s] ? (NUM_PORTS'(1) << rsp.port) : '0;
    assign two_held = queue_full[s] | (arrived[s] & ~queue_empty[s]);
    assign none_held = queue_empty[s] & ~arrived[s];

    slice_ready_always :
    assert property (@(posedge clk) disable iff (!rst_n) in_ready[s])
    else begin
      failures++;
      $error("slice ready always");
    end

    slice_room_from_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        (room[s] & queue_full[s]) == '0 &&
        (QUEUE_DEPTH != 2 || room[s] == (none_held | (~two_held & ~offer))))
    else begin
      failures++;
      $error("slice room from counts");
    end

    // a slice offers a response only to a queue with a place for it
    slice_rsp_to_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[s] |-> !queue_full[s][rsp.port] && (QUEUE_DEPTH != 2 || !two_held[rsp.port]))
    else begin
      failures++;
      $error("slice rsp to room");
    end

    slice_rsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[s] && !in_ready[s] |=> in_valid[s] && rsp === last_rsp)
    else begin
      failures++;
      $error("slice rsp stable");
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    line_rsp_t rsp;
    line_rsp_t last_rsp;

    assign rsp = out_rsp[p];

    always_ff @(posedge clk) begin
      last_rsp <= rsp;
    end

    port_rsp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[p] && !out_ready[p] |=> out_valid[p] && rsp === last_rsp)
    else begin
      failures++;
      $error("port rsp stable");
    end

    port_rsp_destination :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[p] |-> rsp.port == port_idx_t'(p))
    else begin
      failures++;
      $error("port rsp destination");
    end

    grant_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[p]))
    else begin
      failures++;
      $error("grant one hot");
    end

    // a waiting slice sees at most one response of each other slice go first
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_wait
      logic [WaitW-1:0] passed;

      always_ff @(posedge clk) begin
        if (!rst_n || !head_valid[s][p]) begin
          passed <= '0;
        end else if (load[p] && grant[p][s]) begin
          passed <= '0;
        end else if (load[p] && grant[p] != '0) begin
          passed <= passed + 1'b1;
        end
      end

      grant_to_requester :
      assert property (@(posedge clk) disable iff (!rst_n) grant[p][s] |-> head_valid[s][p])
      else begin
        failures++;
        $error("grant to requester");
      end

      grant_fair :
      assert property (@(posedge clk) disable iff (!rst_n) int'(passed) < int'(NUM_SLICES))
      else begin
        failures++;
        $error("grant fair");
      end
    end
  end

endmodule

bind idl_xbar_rsp idl_xbar_rsp_chk #(
    .NUM_SLICES (NUM_SLICES),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_xbar_rsp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .room       (room),
    .in_rsp     (in_rsp),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_rsp    (out_rsp),
    .queue_empty(queue_empty),
    .queue_full (queue_full),
    .arrived    (arrived),
    .head_valid (head_valid),
    .load       (load),
    .grant      (grant)
);
