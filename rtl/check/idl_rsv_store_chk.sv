module idl_rsv_store_chk
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      s3_valid,
    input rsv_mask_t s3_hit_vec,
    input logic      s3_forward,
    input logic      s3_group_written,

    input logic         s4_valid,
    // the properties read a few fields of each
    /* verilator lint_off UNUSEDSIGNAL */
    input rsv_request_t s4_request,
    input rsv_plan_t    s4_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         s4_commit,
    input logic         s4_stale,
    input logic         s4_hit,
    input rsv_mask_t    s4_free_vec,
    input rsv_mask_t    s4_dirty_vec,
    input logic         s4_place_valid,
    input rsv_mask_t    s4_new_dirty_vec,

    input logic s5_write
);

  // a line sits in at most one entry, and never in both storages
  hit_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> $onehot0(s3_hit_vec));

  // the forward select compared a stage ahead matches the write of the row at stage 5
  forward_select :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> s3_forward == s3_group_written);

  direct_or_indirect :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && ((s4_request.op == RSV_OP_LOOKUP) || (s4_request.op == RSV_OP_CLEAN)) &&
      !s4_stale |-> !(s4_request.normal_hit && s4_hit));


  commit_without_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && s4_commit |-> !s4_plan.replay);

  // placement takes a free entry, and an entry is freed only when none is
  place_in_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && (s4_plan.move == RSV_MOVE_PLACE) |-> !s4_place_valid && !s4_plan.evict_valid);

  evict_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && (s4_plan.move == RSV_MOVE_EVICT) |-> (s4_free_vec == '0) && s4_plan.evict_valid);

  // a request never moves a line itself
  request_moves_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && ((s4_request.op == RSV_OP_LOOKUP) || (s4_request.op == RSV_OP_CLEAN)) |->
      (s4_plan.move == RSV_MOVE_NONE));

  // nothing enters reserve storage while it is off or under the walk unit lock
  no_entry_while_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && ((s4_plan.move == RSV_MOVE_PLACE) || (s4_plan.move == RSV_MOVE_SWAP)) |->
      s4_request.enable && !s4_request.unit_locked && s4_request.victim_valid);

  no_place_over_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && (s4_request.op == RSV_OP_INSTALL) && s4_request.place_locked |->
      (s4_plan.move == RSV_MOVE_NONE));

  no_move_under_unit_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && s4_request.unit_locked |-> (s4_plan.move == RSV_MOVE_NONE));

  // a walker slot leaves every covered entry clean, and writes back exactly the dirty ones
  walk_cleans_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid && (s4_request.op == RSV_OP_WALK) && !s4_plan.replay |->
      ((s4_new_dirty_vec & ~s4_free_vec & s4_request.walk_covered) == '0) &&
      (s4_plan.walk_evict == (s4_dirty_vec & ~s4_free_vec & s4_request.walk_covered)));

  write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s5_write));

endmodule

bind idl_rsv_store idl_rsv_store_chk u_rsv_store_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s3_valid        (s3_valid),
    .s3_hit_vec      (s3_hit_vec),
    .s3_forward      (s3_forward),
    .s3_group_written(s5_write_q && (s5_group == s3_group)),
    .s4_valid        (s4_valid),
    .s4_request      (s4_request),
    .s4_plan         (s4_plan),
    .s4_commit       (s4_commit),
    .s4_stale        (s4_stale),
    .s4_hit          (s4_hit),
    .s4_free_vec     (s4_free_vec),
    .s4_dirty_vec    (s4_dirty_vec),
    .s4_place_valid  (s4_place_tag.valid),
    .s4_new_dirty_vec(s4_new_dirty_vec),
    .s5_write        (s5_write_q)
);
