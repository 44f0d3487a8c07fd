module idl_ingress_bresp_chk
  import idl_pkg::*;
#(
    localparam int unsigned PendingW = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [PendingW-1:0] pending[WR_TXNS],
    input logic [WR_TXNS-1:0] all_data,
    input logic line_issued,
    input wr_txn_t line_issued_txn,
    input logic data_done,
    input wr_txn_t data_done_txn,
    input logic ack_valid,
    input wr_txn_t ack_txn,
    input logic txn_retire,
    input wr_txn_t txn_retire_idx
);

  // an acknowledgement always belongs to an issued, unacknowledged line
  ack_has_line :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> pending[ack_txn] != '0);

  pending_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_issued |-> pending[line_issued_txn] != '1);

  issue_before_data_done :
  assert property (@(posedge clk) disable iff (!rst_n) line_issued |-> !all_data[line_issued_txn]);

  data_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) data_done |-> !all_data[data_done_txn]);

  retire_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    txn_retire |-> all_data[txn_retire_idx] && (pending[txn_retire_idx] == '0));

endmodule

bind idl_ingress_bresp idl_ingress_bresp_chk u_bresp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pending        (pending),
    .all_data       (all_data),
    .line_issued    (line_issued),
    .line_issued_txn(line_issued_txn),
    .data_done      (data_done),
    .data_done_txn  (data_done_txn),
    .ack_valid      (ack_valid),
    .ack_txn        (ack_txn),
    .txn_retire     (txn_retire),
    .txn_retire_idx (txn_retire_idx)
);
