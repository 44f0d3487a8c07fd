module idl_reconfig_usage_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES
) (
    input logic clk,
    input logic rst_n,

    input logic [  PERIOD_W-1:0] remap_period,
    input logic                  remap_restart,
    input logic [  PERIOD_W-1:0] period_early,
    input logic [  PERIOD_W-1:0] period_count,
    input logic                  period_first,
    input logic                  period_last_cycle,
    input logic [NUM_SLICES-1:0] slice_last_cycle,
    input logic [   USAGE_W-1:0] total_current,
    input logic [   USAGE_W-1:0] total_next,

    input logic seq_busy,
    input logic policy_hold,
    input logic policy_valid
);

  // the hold covers the scan of every slice and the decision's own register stages
  localparam int unsigned HoldCycles = NUM_SLICES + 3;

  localparam logic [PERIOD_W-1:0] PeriodCap = PERIOD_W'(32'h0FFF_FFFF);

  // a slice counts at most one access per cycle, so the cap bounds the total below 2^32
  period_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) remap_period <= PeriodCap);

  limit_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) period_early < PeriodCap);

  total_never_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) total_next >= total_current);

  // the length changes only between periods
  limit_stable_in_period :
  assert property (@(posedge clk) disable iff (!rst_n) !period_first |=> $stable(period_early));

  // a restart begins a period in the next cycle
  restart_begins_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      remap_restart |=> period_first && (period_count == '0) && (total_current == '0));

  count_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) period_count <= period_early + 1'b1);

  // the registered last cycle and its per-slice copies
  last_cycle_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      period_last_cycle == (period_count == period_early + 1'b1));

  last_cycle_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_last_cycle == {NUM_SLICES{period_last_cycle}});

  // sequencer hold
  hold_only_while_free :
  assert property (@(posedge clk) disable iff (!rst_n) policy_hold |-> !seq_busy);

  hold_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      policy_hold
  ) |-> policy_hold [* HoldCycles] ##1 !policy_hold);

  decision_in_last_hold_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_valid |-> policy_hold ##1 !policy_hold);

endmodule

bind idl_reconfig_usage idl_reconfig_usage_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_reconfig_usage_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .remap_period     (remap_period),
    .remap_restart    (remap_restart),
    .period_early     (period_early),
    .period_count     (period_count),
    .period_first     (period_first),
    .period_last_cycle(period_last_cycle),
    .slice_last_cycle (slice_last_cycle),
    .total_current    (total_current),
    .total_next       (total_next),
    .seq_busy         (seq_busy),
    .policy_hold      (policy_hold),
    .policy_valid     (policy_valid)
);
