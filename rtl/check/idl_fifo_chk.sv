module idl_fifo_chk #(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              full,
    input logic              pop,
    input logic              empty,
    input logic [CountW-1:0] count
);

  // The three rules share one assertion, because the simulator pays per assertion and instance
  // for the many FIFOs of the design. The message names the rule that failed. The count is
  // compared at 32 bits, as at a depth of 2^n - 1 it cannot pass the bound in its own width.
  fifo_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!push || !full || pop) && (!pop || !empty) && 32'(count) <= DEPTH)
  else
    $error(
        "fifo:%s%s%s",
        $sampled(push && full && !pop) ? " overflow" : "",
        $sampled(pop && empty) ? " underflow" : "",
        $sampled(32'(count) > DEPTH) ? " count above depth" : ""
    );

endmodule

bind idl_fifo idl_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
