module idl_slice_rsp_chk
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic out_ready,
    input line_rsp_t out_rsp,
    input logic da_valid,
    input logic read_full,
    input logic read_pop,
    input logic ack_valid,
    input logic ack_full,
    input logic ack_pop
);

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_rsp
  ));

  read_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) da_valid |-> (!read_full || read_pop));

  ack_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> (!ack_full || ack_pop));

endmodule

bind idl_slice_rsp idl_slice_rsp_chk u_slice_rsp_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_rsp  (out.rsp),
    .da_valid (da_rsp.valid),
    .read_full(read_full),
    .read_pop (read_pop),
    .ack_valid(ack_valid),
    .ack_full (ack_full),
    .ack_pop  (ack_pop)
);
