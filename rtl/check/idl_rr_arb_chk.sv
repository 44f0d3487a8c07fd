module idl_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic [   N-1:0] request,
    input logic            advance,
    input logic [   N-1:0] grant,
    input logic [IdxW-1:0] grant_idx,
    input logic            grant_valid,
    input logic [   N-1:0] priority_mask
);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  grant_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|request));

  grant_index_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> grant == (N'(1) << grant_idx));

  // the pointer moves only on a used grant, and then just past the winner
  pointer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !(advance && grant_valid) |=> $stable(
      priority_mask
  ));

  pointer_passes_winner :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance && grant_valid |=> priority_mask == ~((N'(2) << $past(
      grant_idx
  )) - N'(1)));

  // no requester at or above the pointer is passed over for one below it
  grant_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(request & priority_mask)) |-> (grant & priority_mask) != '0);

endmodule

bind idl_rr_arb idl_rr_arb_chk #(
    .N(N)
) u_rr_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .request      (request),
    .advance      (advance),
    .grant        (grant),
    .grant_idx    (grant_idx),
    .grant_valid  (grant_valid),
    .priority_mask(priority_mask)
);
