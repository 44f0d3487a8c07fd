module idl_slice_memmux_chk
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_valid,
    input logic out_ready,
    input mem_req_t out_req,
    input logic fetch_ready,
    input logic write_ready
);

  out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_req
  ));

  one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(fetch_ready && write_ready));

endmodule

bind idl_slice_memmux idl_slice_memmux_chk u_slice_memmux_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_req    (out.req),
    .fetch_ready(fetch.ready),
    .write_ready(write.ready)
);
