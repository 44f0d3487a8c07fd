module idl_ingress_rd_split_chk
  import idl_pkg::*;
#(
    localparam int unsigned WrapOffsW  = 9,
    localparam int unsigned WrapLinesW = WrapOffsW - OFFSET_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        arvalid,
    input logic                        arready,
    input logic                        txn_free_any,
    input logic                        txn_alloc,
    input logic                        init_valid,
    input logic                        queue_full,
    input logic                        queue_empty,
    input logic                        slot_free_any,
    input logic                        req_valid,
    input logic                        req_grant,
    input line_addr_t                  req_line,
    input logic       [  RD_TXN_W-1:0] req_txn,
    input logic                        req_first,
    input logic                        pop,
    input logic       [ AXI_LEN_W-1:0] line_idx,
    input logic                        head_wrap,
    input line_addr_t                  head_first_line,
    input logic       [ AXI_LEN_W-1:0] head_last_idx,
    input logic       [WrapLinesW-1:0] head_wrap_lines
);

  // address acceptance
  accept_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) arready |-> txn_free_any && !queue_full);

  alloc_per_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      txn_alloc == (arvalid && arready) && init_valid == txn_alloc);

  // line requests
  request_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !queue_empty && slot_free_any);

  grant_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_grant |-> req_valid);

  pop_on_last_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop == (req_grant && line_idx == head_last_idx));

  line_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_empty |-> line_idx <= head_last_idx);

  first_line_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_first |-> line_idx == '0 && req_line == head_first_line);

  // the next line of the same read follows the previous one, inside the wrap container for WRAP
  next_line_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_grant && !pop |=> !req_first && req_txn == $past(
      req_txn
  ) && (head_wrap ? (req_line[LINE_ADDR_W-1:WrapLinesW] == $past(
      req_line[LINE_ADDR_W-1:WrapLinesW]
  ) && ((req_line[WrapLinesW-1:0] & head_wrap_lines) == (($past(
      req_line[WrapLinesW-1:0]
  ) + 1'b1) & head_wrap_lines))) : (req_line == $past(
      req_line
  ) + 1'b1)));

endmodule

bind idl_ingress_rd_split idl_ingress_rd_split_chk u_rd_split_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .arvalid        (arvalid),
    .arready        (arready),
    .txn_free_any   (txn_free_any),
    .txn_alloc      (txn_alloc),
    .init_valid     (init_valid),
    .queue_full     (queue_full),
    .queue_empty    (queue_empty),
    .slot_free_any  (slot_free_any),
    .req_valid      (req_valid),
    .req_grant      (req_grant),
    .req_line       (req_line),
    .req_txn        (req_txn),
    .req_first      (req_first),
    .pop            (pop),
    .line_idx       (line_idx),
    .head_wrap      (head.wrap),
    .head_first_line(head.first_line),
    .head_last_idx  (head.last_idx),
    .head_wrap_lines(head.wrap_lines)
);
