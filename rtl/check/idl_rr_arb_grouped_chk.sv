module idl_rr_arb_grouped_chk #(
    parameter  int unsigned N    = 4,
    parameter  int unsigned G    = 2,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic [   N-1:0] request,
    input logic [   N-1:0] member       [G],
    input logic [   G-1:0] group_open,
    input logic            advance,
    input logic [   N-1:0] grant,
    input logic [IdxW-1:0] grant_idx,
    input logic            grant_valid,
    input logic [   N-1:0] priority_mask
);

  // The grant must be the one of a plain round-robin arbiter over the requests of the open groups:
  // the lowest such request at or after the pointer, else the lowest of all.
  logic [N-1:0] eligible;
  logic [N-1:0] pick_from;
  logic [N-1:0] expected;
  logic one_group_each;

  always_comb begin
    eligible = '0;
    one_group_each = 1'b1;
    for (int i = 0; i < N; i++) begin
      int unsigned groups;
      groups = 0;
      for (int g = 0; g < G; g++) begin
        if (member[g][i]) begin
          groups++;
          if (group_open[g]) begin
            eligible[i] = request[i];
          end
        end
      end
      if (request[i] && groups != 1) begin
        one_group_each = 1'b0;
      end
    end
    pick_from = ((eligible & priority_mask) != '0) ? (eligible & priority_mask) : eligible;
    expected  = pick_from & ~(pick_from - N'(1));
  end

  requester_in_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) one_group_each)
  else $error("grouped arbiter: a requester is in no group or in more than one");

  grant_is_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant == expected && grant_valid == (eligible != '0) &&
      (!grant_valid || grant == (N'(1) << grant_idx)))
  else $error("grouped arbiter: grant %b index %0d valid %b, a round-robin over the open groups gives %b",
              $sampled(grant), $sampled(grant_idx), $sampled(grant_valid), $sampled(expected));

  pointer_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ($past(advance && grant_valid) ?
                priority_mask == ~((N'(2) << $past(grant_idx)) - N'(1)) : $stable(priority_mask)))
  else $error("grouped arbiter: pointer moved without a used grant, or not just past the winner");

endmodule

bind idl_rr_arb_grouped idl_rr_arb_grouped_chk #(
    .N(N),
    .G(G)
) u_rr_arb_grouped_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .request      (request),
    .member       (member),
    .group_open   (group_open),
    .advance      (advance),
    .grant        (grant),
    .grant_idx    (grant_idx),
    .grant_valid  (grant_valid),
    .priority_mask(priority_mask)
);
