module idl_ingress_order_chk #(
    parameter int unsigned ENTRIES = 64,
    localparam int unsigned IdxW = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic alloc,
    input logic free_any,
    input logic [IdxW-1:0] alloc_idx,
    input logic retire,
    input logic [IdxW-1:0] retire_idx,
    input logic [ENTRIES-1:0] live,
    input logic [ENTRIES-1:0] head,
    input logic [ENTRIES-1:0] match
);

  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_any && !live[alloc_idx]);

  retire_live_head :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> live[retire_idx] && head[retire_idx]);

  one_predecessor :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> $onehot0(match));

  head_is_live :
  assert property (@(posedge clk) disable iff (!rst_n) (head & ~live) == '0);

endmodule

bind idl_ingress_order idl_ingress_order_chk #(
    .ENTRIES(ENTRIES)
) u_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .alloc     (alloc),
    .free_any  (free_any),
    .alloc_idx (alloc_idx),
    .retire    (retire),
    .retire_idx(retire_idx),
    .live      (live),
    .head      (head),
    .match     (match)
);
