module idl_reconfig_counter_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADD_W = 1,
    parameter int unsigned SEGMENT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                       clear,
    input logic [          ADD_W-1:0] add,
    input logic [          WIDTH-1:0] count,
    input logic [          WIDTH-1:0] count_next,
    input logic [WIDTH/SEGMENT_W-1:1] segment_ones
);

  // the flags follow the segments they stand for
  for (genvar k = 1; k < WIDTH / SEGMENT_W; k++) begin : g_segment
    segment_flag_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
        segment_ones[k] == (&count[k*SEGMENT_W+:SEGMENT_W]));
  end

  // the sum over the whole width, as a plain adder gives it
  next_is_sum :
  assert property (@(posedge clk) disable iff (!rst_n) count_next == count + WIDTH'(add));

  // from the second cycle out of reset
  counts_on :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == ($past(
      clear
  ) ? '0 : $past(
      count_next
  )));

endmodule

bind idl_reconfig_counter idl_reconfig_counter_chk #(
    .WIDTH    (WIDTH),
    .ADD_W    (ADD_W),
    .SEGMENT_W(SEGMENT_W)
) u_reconfig_counter_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .add         (add),
    .count       (count),
    .count_next  (count_next),
    .segment_ones(segment_ones)
);
