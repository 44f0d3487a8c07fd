module idl_ingress_wr_gather_chk (
    input logic clk,
    input logic rst_n,
    input logic beat,
    input logic last_beat,
    input logic wlast,
    input logic atomic_push,
    input logic atomic_full,
    input logic line_done,
    input logic line_full,
    input logic aw_head_valid,
    input logic aw_queue_empty,
    input logic aw_pop,
    input logic started,
    input logic high_carry,
    input logic high_up_valid
);

  // the queue behind the head register holds only entries younger than the head
  head_before_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_queue_empty |-> aw_head_valid);

  pop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pop |-> aw_head_valid);

  wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> (wlast == last_beat));

  line_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_done |-> !line_full);

  // a beat that carries into the upper address bits of a started burst finds them incremented
  high_up_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat && started && high_carry |-> high_up_valid);

  atomic_room :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_push |-> !atomic_full);

endmodule

bind idl_ingress_wr_gather idl_ingress_wr_gather_chk u_wr_gather_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .beat          (beat),
    .last_beat     (last_beat),
    .wlast         (wlast),
    .atomic_push   (atomic_push),
    .atomic_full   (atomic_full),
    .line_done     (line_done),
    .line_full     (line_full),
    .aw_head_valid (aw_head_valid),
    .aw_queue_empty(aw_queue_empty),
    .aw_pop        (aw_pop),
    .started       (started),
    .high_carry    (high_carry),
    .high_up_valid (cur_high_up == cur_high_sum)
);
