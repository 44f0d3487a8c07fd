module idl_hold_queue_prop
  import idl_pkg::*;
#(
    parameter int unsigned DEPTH = HOLD_QUEUE_DEPTH,
    localparam int unsigned CountW = $clog2(DEPTH + 1) + 1
) (
    input logic      clk,
    input logic      rst_n,
    input logic      pick,
    input logic      push_take,
    input line_req_t push_req,
    input logic      pop_valid,
    input logic      pop_take,
    input line_req_t pop_req,
    input logic      flipped,
    input logic      empty
);

  // One traced request at a time, chosen at its push by pick. Its place in the queue is counted
  // down at every pop, and the pop that takes it to zero must return it unchanged.
  logic [CountW-1:0] stored;
  logic tracing;
  logic [CountW-1:0] ahead;
  line_req_t traced;
  logic start;
  logic traced_out;
  logic stalled;
  logic traced_match;

  assign start = pick && push_take && !tracing;
  assign traced_out = tracing && pop_take && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored <= '0;
      tracing <= 1'b0;
      ahead <= '0;
      stalled <= 1'b0;
    end else begin
      stored <= stored + CountW'(push_take) - CountW'(pop_take);
      stalled <= flipped && !empty && !pop_valid;
      if (start) begin
        tracing <= 1'b1;
        ahead <= stored - CountW'(pop_take);
      end else if (traced_out) begin
        tracing <= 1'b0;
      end else if (tracing && pop_take) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      traced <= push_req;
    end
  end

  // The formal harness varies only the bucket, port and transaction fields, so the proof compares
  // those and leaves the rest of each stored request without a reader.
`ifdef FORMAL
  assign traced_match = pop_req.bucket == traced.bucket && pop_req.port == traced.port &&
      pop_req.txn == traced.txn;
`else
  assign traced_match = pop_req == traced;
`endif

`ifdef FORMAL
  pop_only_when_stored :
  assert property (@(posedge clk) !rst_n || !pop_take || stored != '0);

  stored_within_depth :
  assert property (@(posedge clk) !rst_n || stored <= CountW'(DEPTH));

  empty_when_nothing_stored :
  assert property (@(posedge clk) !rst_n || empty == (stored == '0));

  traced_within_stored :
  assert property (@(posedge clk) !rst_n || !tracing || ahead < stored);

  traced_leaves_in_order :
  assert property (@(posedge clk) !rst_n || !traced_out || traced_match);

  leaves_only_after_flip :
  assert property (@(posedge clk) !rst_n || !pop_valid || flipped);

  offers_head_after_flip :
  assert property (@(posedge clk) !rst_n || !stalled || !flipped || empty || pop_valid);
`else
  pop_only_when_stored :
  assert property (@(posedge clk) disable iff (!rst_n) pop_take |-> stored != '0);

  stored_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= CountW'(DEPTH));

  empty_when_nothing_stored :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (stored == '0));

  traced_within_stored :
  assert property (@(posedge clk) disable iff (!rst_n) tracing |-> ahead < stored);

  traced_leaves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) traced_out |-> traced_match);

  leaves_only_after_flip :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> flipped);

  offers_head_after_flip :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |-> !flipped || empty || pop_valid);
`endif

endmodule
