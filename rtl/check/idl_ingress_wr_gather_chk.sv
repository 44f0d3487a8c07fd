module idl_ingress_wr_gather_chk #(
    parameter int unsigned SEGMENT_W = 8,
    parameter int unsigned FLAGS     = 4
) (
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
    input logic [FLAGS*SEGMENT_W-1:0] head_segments,
    input logic [FLAGS-1:0] head_ones,
    input logic [FLAGS*SEGMENT_W-1:0] cur_segments,
    input logic [FLAGS-1:0] cur_ones
);

  logic [FLAGS-1:0] head_ones_expected;
  logic [FLAGS-1:0] cur_ones_expected;

  for (genvar segment = 0; segment < FLAGS; segment++) begin : g_segment
    assign head_ones_expected[segment] =
        (head_segments[segment*SEGMENT_W+:SEGMENT_W] == {SEGMENT_W{1'b1}});
    assign cur_ones_expected[segment] =
        (cur_segments[segment*SEGMENT_W+:SEGMENT_W] == {SEGMENT_W{1'b1}});
  end

  // the queue behind the head register holds only entries younger than the head
  head_before_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_queue_empty |-> aw_head_valid);

  pop_only_head :
  assert property (@(posedge clk) disable iff (!rst_n) aw_pop |-> aw_head_valid);

  wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> (wlast == last_beat));

  line_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_done |-> !line_full);

  // the carry flags of the upper address segments match the addresses that they go with
  head_ones_match :
  assert property (@(posedge clk) disable iff (!rst_n) aw_head_valid |-> head_ones == head_ones_expected);

  cur_ones_match :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> cur_ones == cur_ones_expected);

  atomic_room :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_push |-> !atomic_full);

endmodule

bind idl_ingress_wr_gather idl_ingress_wr_gather_chk #(
    .SEGMENT_W(HighSegmentW),
    .FLAGS    (HighFlagsW)
) u_wr_gather_chk (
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
    .head_segments (aw_head.addr[WrapOffsW+:HighFlagsW*HighSegmentW]),
    .head_ones     (head_ones),
    .cur_segments  (cur_addr[WrapOffsW+:HighFlagsW*HighSegmentW]),
    .cur_ones      (cur_ones)
);
