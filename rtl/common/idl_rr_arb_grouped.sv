// Round-robin arbiter whose requesters fall into groups, each of which may be closed in a cycle. The
// grant is that of idl_rr_arb over the requests of the open groups, but the group openings, which may
// arrive late in the cycle, pass through a few gates only: every group's first request at or after the
// pointer and its first request overall are found from the early inputs, with their order among the
// groups, and the openings then pick the winner among those candidates.
module idl_rr_arb_grouped #(
    parameter  int unsigned N    = 4,
    parameter  int unsigned G    = 2,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    // requests and their groups, early in the cycle; each requester belongs to one group
    input  logic [   N-1:0] request,
    input  logic [   N-1:0] member    [G],
    // groups that may be granted, late in the cycle
    input  logic [   G-1:0] group_open,
    input  logic            advance,
    output logic [   N-1:0] grant,
    output logic [IdxW-1:0] grant_idx,
    output logic            grant_valid
);

  // the positions above the lowest set bit
  function automatic logic [N-1:0] lower_any(input logic [N-1:0] bits);
    logic [N-1:0] spread;
    spread = bits << 1;
    for (int step = 1; step < N; step *= 2) begin
      spread |= spread << step;
    end
    return spread;
  endfunction

  function automatic logic [IdxW-1:0] index_of(input logic [N-1:0] onehot);
    logic [IdxW-1:0] index;
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot[i]) begin
        index |= IdxW'(i);
      end
    end
    return index;
  endfunction

  logic [N-1:0] priority_mask;

  // candidates of each group, from the early inputs: the first request at or after the pointer (high)
  // and the first request of all (low), with the positions above each and its index
  logic [N-1:0] high[G];
  logic [N-1:0] low[G];
  logic [N-1:0] high_above[G];
  logic [N-1:0] low_above[G];
  logic [IdxW-1:0] high_idx[G];
  logic [IdxW-1:0] low_idx[G];
  logic [G-1:0] high_any;
  logic [G-1:0] low_any;
  // high_before[g][h]: group h's high candidate lies below group g's
  logic [G-1:0] high_before[G];
  logic [G-1:0] low_before[G];

  always_comb begin
    for (int g = 0; g < G; g++) begin
      logic [N-1:0] mine;
      logic [N-1:0] masked;
      mine = request & member[g];
      masked = mine & priority_mask;
      high_any[g] = |masked;
      low_any[g] = |mine;
      high_above[g] = lower_any(masked);
      low_above[g] = lower_any(mine);
      high[g] = masked & ~high_above[g];
      low[g] = mine & ~low_above[g];
      high_idx[g] = index_of(high[g]);
      low_idx[g] = index_of(low[g]);
    end
    for (int g = 0; g < G; g++) begin
      for (int h = 0; h < G; h++) begin
        high_before[g][h] = (h != g) && ((high_above[h] & high[g]) != '0);
        low_before[g][h] = (h != g) && ((low_above[h] & low[g]) != '0);
      end
    end
  end

  // the openings choose among the candidates
  logic [G-1:0] high_ok;
  logic [G-1:0] low_ok;
  logic [G-1:0] high_win;
  logic [G-1:0] low_win;
  logic use_high;
  logic [N-1:0] next_mask;

  assign high_ok = group_open & high_any;
  assign low_ok = group_open & low_any;
  assign use_high = |high_ok;
  assign grant_valid = |low_ok;

  always_comb begin
    grant = '0;
    grant_idx = '0;
    next_mask = '0;
    for (int g = 0; g < G; g++) begin
      high_win[g] = high_ok[g] && ((high_ok & high_before[g]) == '0);
      low_win[g] = low_ok[g] && ((low_ok & low_before[g]) == '0);
      if (use_high ? high_win[g] : low_win[g]) begin
        grant |= use_high ? high[g] : low[g];
        grant_idx |= use_high ? high_idx[g] : low_idx[g];
        next_mask |= use_high ? high_above[g] : low_above[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= next_mask;
    end
  end

endmodule
