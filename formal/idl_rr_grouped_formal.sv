// The grouped round-robin arbiter at the size of the slice's response slots against the plain
// arbiter over the requests of the open groups, with every input free but the group of each
// requester, which is one of the groups.
module idl_rr_grouped_formal #(
    parameter  int unsigned N    = 28,
    parameter  int unsigned G    = 8,
    localparam int unsigned IdxW = $clog2(N),
    localparam int unsigned GW   = $clog2(G)
) (
    input logic            clk,
    input logic [   N-1:0] request,
    input logic [  GW-1:0] group_of[N],
    input logic [   G-1:0] group_open,
    input logic            advance
);

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  logic [N-1:0] member[G];
  logic [N-1:0] eligible;

  always_comb begin
    eligible = '0;
    for (int g = 0; g < G; g++) begin
      for (int i = 0; i < N; i++) begin
        member[g][i] = (group_of[i] == GW'(g));
      end
      if (group_open[g]) begin
        eligible |= request & member[g];
      end
    end
  end

  logic [N-1:0] grant;
  logic [IdxW-1:0] grant_idx;
  logic grant_valid;
  logic [N-1:0] ref_grant;
  logic [IdxW-1:0] ref_grant_idx;
  logic ref_grant_valid;

  idl_rr_arb_grouped #(
      .N(N),
      .G(G)
  ) u_grouped (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .member     (member),
      .group_open (group_open),
      .advance    (advance),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  idl_rr_arb #(
      .N(N)
  ) u_plain (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (advance),
      .grant      (ref_grant),
      .grant_idx  (ref_grant_idx),
      .grant_valid(ref_grant_valid)
  );

  // a requester's group is one of the G groups
  always_comb begin
    for (int i = 0; i < N; i++) begin
      assume (32'(group_of[i]) < G);
    end
  end

  always_comb begin
    if (rst_n) begin
      same_grant : assert (grant == ref_grant && grant_valid == ref_grant_valid &&
                           (!grant_valid || grant_idx == ref_grant_idx));
      same_pointer : assert (u_grouped.priority_mask == u_plain.priority_mask);
    end
  end

endmodule
