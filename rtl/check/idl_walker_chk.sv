module idl_walker_chk
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       slot_valid,
    input logic       slot_ready,
    input walk_slot_t slot,
    input logic       start,
    input walk_op_e   op,
    input logic       busy,
    input logic       done,
    input logic       tags_ready,
    input logic       result_valid
);

  slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && !slot_ready |=> slot_valid && $stable(
      slot
  ));

  no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // tag initialization slots only while the tags are not ready, maintenance slots after
  init_slots_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid |-> (slot.op == WALK_INIT) == !tags_ready);

  tags_stay_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      tags_ready && !(start && op == WALK_INIT) |=> tags_ready);

  // a maintenance slot is presented again only after the outcome of the last one
  one_slot_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && slot_ready && (slot.op != WALK_INIT) |=> !slot_valid until result_valid);

  result_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> busy);
  done_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

endmodule

bind idl_walker idl_walker_chk u_walker_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_valid(slot_if.valid),
    .slot_ready(slot_if.ready),
    .slot      (slot_if.slot),
    .start     (ctl_if.start),
    .op        (ctl_if.op),
    .busy      (ctl_if.busy),
    .done      (ctl_if.done),
    .tags_ready(tags_ready),
    .result_valid(result_valid)
);
