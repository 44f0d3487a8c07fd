module idl_reconfig_target
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_SLICES-1:0][USAGE_W-1:0] usage_last,
    input logic [NUM_SLICES-1:0]              in_service,
    input logic                               usage_update,

    // least used slice in service, ties to the lowest number
    output logic       target_valid,
    output slice_idx_t target_slice
);

  localparam int unsigned Levels = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned SettleW = $clog2(Levels + 2);

  // tournament tree, one register stage per level
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> level;
    logic [Nodes-1:0] valid;
    // the count of the root has no reader
    /* verilator lint_off UNUSEDSIGNAL */
    logic [USAGE_W-1:0] count[Nodes];
    /* verilator lint_on UNUSEDSIGNAL */
    slice_idx_t slice[Nodes];

    if (level == 0) begin : g_leaf
      for (genvar leaf = 0; leaf < Nodes; leaf++) begin : g_node
        if (leaf < NUM_SLICES) begin : g_used
          assign valid[leaf] = in_service[leaf];
          assign count[leaf] = usage_last[leaf];
          assign slice[leaf] = slice_idx_t'(leaf);
        end else begin : g_pad
          assign valid[leaf] = 1'b0;
          assign count[leaf] = '0;
          assign slice[leaf] = '0;
        end
      end
    end else begin : g_inner
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic left_valid;
        logic right_valid;
        logic take_right;
        logic [USAGE_W-1:0] left_count;
        logic [USAGE_W-1:0] right_count;

        assign left_valid  = g_level[level-1].valid[2*node];
        assign right_valid = g_level[level-1].valid[2*node+1];
        assign left_count  = g_level[level-1].count[2*node];
        assign right_count = g_level[level-1].count[2*node+1];
        assign take_right  = right_valid && (!left_valid || right_count < left_count);

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            valid[node] <= 1'b0;
            count[node] <= '0;
            slice[node] <= '0;
          end else begin
            valid[node] <= left_valid || right_valid;
            count[node] <= take_right ? right_count : left_count;
            slice[node] <= take_right ? g_level[level-1].slice[2*node+1] :
                g_level[level-1].slice[2*node];
          end
        end
      end
    end
  end

  // the answer is trusted once the tree has seen its inputs settle
  logic [NUM_SLICES-1:0] in_service_q;
  logic [SettleW-1:0] settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_service_q <= '0;
      settle <= SettleW'(Levels + 1);
    end else begin
      in_service_q <= in_service;
      if (usage_update || in_service != in_service_q) begin
        settle <= SettleW'(Levels + 1);
      end else if (settle != '0) begin
        settle <= settle - SettleW'(1);
      end
    end
  end

  // not in a cycle whose inputs the tree has yet to see
  assign target_valid = (settle == '0) && !usage_update && (in_service == in_service_q) &&
      g_level[Levels].valid[0];
  assign target_slice = g_level[Levels].slice[0];

endmodule
