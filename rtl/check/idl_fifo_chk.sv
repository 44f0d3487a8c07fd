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

  // The two handshake rules share one assertion, because the simulator pays per assertion and
  // instance for the many FIFOs of the design. The message names the rule that failed.
  fifo_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (!push || !full || pop) && (!pop || !empty))
  else
    $error(
        "fifo:%s%s",
        $sampled(push && full && !pop) ? " overflow" : "",
        $sampled(pop && empty) ? " underflow" : ""
    );

  // compared at 32 bits, as at a depth of 2^n - 1 the count cannot pass the bound in its own width
  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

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
