module idl_slice_retire_chk
  import idl_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [SOURCES-1:0] event_valid,
    input logic [SOURCES-1:0] event_ready,
    input logic out_valid,
    input logic [RETIRE_COUNT_W-1:0] out_count
);

  // a source without backpressure relies on the queue depth
  no_lost_retirement :
  assert property (@(posedge clk) disable iff (!rst_n) (event_valid & ~event_ready) == '0);

  report_counts :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_count != '0));

endmodule

bind idl_slice_retire idl_slice_retire_chk #(
    .SOURCES(SOURCES)
) u_slice_retire_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .event_valid(event_valid),
    .event_ready(event_ready),
    .out_valid  (out.valid),
    .out_count  (out.retire.count)
);
