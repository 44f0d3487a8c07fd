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

  // The rules of each cycle share one assertion, and those of the pointer another, because the
  // simulator pays per assertion and instance for the many arbiters of the design. The messages
  // name the rules that failed.
  grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(grant) && (grant & ~request) == '0 && grant_valid == (|request) &&
      (!grant_valid || grant == (N'(1) << grant_idx)) &&
      (!(|(request & priority_mask)) || (grant & priority_mask) != '0))
  else
    $error(
        "arbiter:%s%s%s%s%s",
        $sampled($onehot0(grant)) ? "" : " grant not one-hot",
        $sampled((grant & ~request) == '0) ? "" : " grant without request",
        $sampled(grant_valid == (|request)) ? "" : " grant valid without request",
        $sampled(!grant_valid || grant == (N'(1) << grant_idx)) ? "" : " grant index mismatch",
        $sampled(!(|(request & priority_mask)) || (grant & priority_mask) != '0) ? "" :
            " requester at the pointer passed over"
    );

  // the pointer moves only on a used grant, and then just past the winner
  pointer_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ($past(advance && grant_valid) ?
                priority_mask == ~((N'(2) << $past(grant_idx)) - N'(1)) : $stable(priority_mask)))
  else $error("arbiter: pointer moved without a used grant, or not just past the winner");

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
