module idl_hold_queue_chk
  import idl_pkg::*;
#(
    parameter int unsigned DEPTH   = HOLD_QUEUE_DEPTH,
    parameter int unsigned COUNT_W = 5
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push_take,
    input line_req_t               push_req,
    input logic                    pop_valid,
    input logic                    pop_ready,
    input line_req_t               pop_req,
    input logic                    next_valid,
    input line_req_t               next_req,
    input logic                    flipped,
    input logic                    empty,
    input logic                    full,
    input logic      [COUNT_W-1:0] count,
    input logic                    head_valid,
    input logic                    read_valid,
    input logic                    any_valid,
    input logic                    both_valid
);

  // failed assertions, read by the unit testbenches
  int unsigned failures = 0;

  // the pointers wrap by overflow
  initial begin
    depth_power_of_two : assert ((DEPTH & (DEPTH - 1)) == 0);
  end

  // requests in push order
  line_req_t expected[$];
  logic order_bad;
  logic next_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      order_bad <= 1'b0;
      next_bad  <= 1'b0;
    end else begin
      order_bad <= 1'b0;
      next_bad  <= next_valid && (expected.size() < 2 || expected[1] != next_req);
      if (pop_valid && pop_ready) begin
        if (expected.size() == 0 || expected[0] != pop_req) begin
          order_bad <= 1'b1;
        end
        if (expected.size() > 0) begin
          void'(expected.pop_front());
        end
      end
      if (push_take) begin
        expected.push_back(push_req);
      end
    end
  end

  queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad)
  else begin
    failures++;
    $error("queue order");
  end

  // the entry behind the head, which the crossbar takes in the cycle it pops the head
  next_order :
  assert property (@(posedge clk) disable iff (!rst_n) !next_bad && (!next_valid || pop_valid))
  else begin
    failures++;
    $error("next order");
  end

  queue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == expected.size() && empty == (count == '0) && full == (count == COUNT_W'(DEPTH)))
  else begin
    failures++;
    $error("queue count");
  end

  leaves_after_flip :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> flipped && !empty)
  else begin
    failures++;
    $error("leaves after flip");
  end

  // the head comes out of the read port one cycle after its entry is written
  waits_for_flip :
  assert property (@(posedge clk) disable iff (!rst_n) flipped && !empty |-> ##[0:1] pop_valid)
  else begin
    failures++;
    $error("waits for flip");
  end

  pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && pop_req == $past(
      pop_req
  ))
  else begin
    failures++;
    $error("pop stable");
  end

  // the output valids are copies of the two entry valids
  valid_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_valid == (head_valid || read_valid) && both_valid == (head_valid && read_valid))
  else begin
    failures++;
    $error("valid copies");
  end

endmodule

bind idl_hold_queue idl_hold_queue_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(CountW)
) u_hold_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_take (push_take),
    .push_req  (push.req),
    .pop_valid (pop.valid),
    .pop_ready (pop.ready),
    .pop_req   (pop.req),
    .next_valid(next_valid),
    .next_req  (next_req),
    .flipped   (flipped),
    .empty     (empty),
    .full      (full),
    .count     (count),
    .head_valid(head_valid),
    .read_valid(read_valid),
    .any_valid (any_valid),
    .both_valid(both_valid)
);
