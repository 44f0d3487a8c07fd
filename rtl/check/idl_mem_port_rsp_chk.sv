module idl_mem_port_rsp_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic          [NUM_MEM_PORTS-1:0] fill_valid,
    input slice_idx_t                        fill_slice [NUM_MEM_PORTS],
    input mem_rsp_t                          fill_rsp   [NUM_MEM_PORTS],
    input logic          [NUM_MEM_PORTS-1:0] fill_take,
    input logic          [   NUM_SLICES-1:0] rsp_valid,
    input mem_rsp_t                          rsp        [   NUM_SLICES],
    input logic          [NUM_MEM_PORTS-1:0] grant      [   NUM_SLICES],
    input mem_port_idx_t                     grant_idx  [   NUM_SLICES],
    input logic          [   NUM_SLICES-1:0] grant_valid
);

  localparam int unsigned WaitW = $clog2(NUM_MEM_PORTS + 1);
  localparam int unsigned SliceW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    slice_idx_t slice;
    mem_rsp_t held;
    logic [WaitW-1:0] waited;

    assign slice = fill_slice[p];
    assign held  = fill_rsp[p];

    take_valid_fill :
    assert property (@(posedge clk) disable iff (!rst_n) fill_take[p] |-> fill_valid[p]);

    take_for_own_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_take[p] |-> int'(slice) < int'(NUM_SLICES) && grant[slice[SliceW-1:0]][p]);

    // The values of the cycle before are kept in registers here, as below, because Verilator's
    // $stable and $past in a generate loop of a bound checker compared against other cycles.
    logic held_before;
    slice_idx_t slice_before;
    mem_rsp_t fill_before;

    always_ff @(posedge clk) begin
      held_before  <= rst_n && fill_valid[p] && !fill_take[p];
      slice_before <= slice;
      fill_before  <= held;
    end

    fill_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        held_before |-> fill_valid[p] && slice == slice_before && held == fill_before);

    // a held fill waits at most for the other ports of its slice, once each
    always_ff @(posedge clk) begin
      if (!rst_n || !fill_valid[p] || fill_take[p]) begin
        waited <= '0;
      end else begin
        waited <= waited + 1'b1;
      end
    end

    fill_taken_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n) int'(waited) < int'(NUM_MEM_PORTS));
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    mem_rsp_t out;
    mem_rsp_t granted_fill;
    mem_port_idx_t idx;

    assign out = rsp[s];
    assign idx = grant_idx[s];
    assign granted_fill = fill_rsp[idx];

    grant_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[s]));

    grant_for_slice :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_valid[s] |-> fill_valid[idx] && fill_slice[idx] == slice_idx_t'(s));

    // one fill per slice per cycle, the one granted in the cycle before
    logic ran_before;
    logic granted_before;
    mem_rsp_t grant_fill_before;

    always_ff @(posedge clk) begin
      ran_before <= rst_n;
      granted_before <= grant_valid[s];
      grant_fill_before <= granted_fill;
    end

    rsp_follows_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        ran_before |-> rsp_valid[s] == granted_before && (!rsp_valid[s] || out == grant_fill_before));
  end

endmodule

bind idl_mem_port_rsp idl_mem_port_rsp_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_mem_port_rsp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .fill_valid (fill_valid),
    .fill_slice (fill_slice),
    .fill_rsp   (fill_rsp),
    .fill_take  (fill_take),
    .rsp_valid  (rsp_valid),
    .rsp        (rsp),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid)
);
