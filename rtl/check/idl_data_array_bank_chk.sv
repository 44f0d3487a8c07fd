module idl_data_array_bank_chk
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pop,
    input logic issue_want,
    input logic d_writes,
    input logic a_writes,
    input logic a_allowed,
    input logic d_atomic,
    input logic d_line_clean,
    input logic d_uncorrectable,
    input logic hazard,
    input logic head_cross_source,
    input logic head_dest_only,
    input logic xfer_busy,
    input logic xfer_valid,
    input logic xfer_take,
    input logic peer_xfer_valid,
    input logic peer_xfer_take,
    input logic ram_en,
    input logic ram_we,
    input logic r_valid,
    input logic r_swap_within,
    input logic e_valid,
    input logic swap_wait,
    input logic swap_write,
    input logic d_wbb_valid,
    input logic a_wbb_valid,

    // walk commands at the head of the queue
    input logic                       queue_pop,
    input logic                       queue_empty,
    input logic                       head_walk,
    input logic [RSV_ROW_ENTRIES-1:0] head_walk_mask,
    input logic [RSV_ROW_ENTRIES-1:0] own_ways,
    input logic [RSV_ROW_ENTRIES-1:0] walk_pick,
    input logic                       walk_last
);

  // A walk command leaves the queue with its bank's last line read, one line per issue, and
  // reaches only the banks that hold one of its dirty ways.
  walk_in_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !queue_empty && head_walk |-> (head_walk_mask & own_ways) != '0);

  walk_reads_own_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_walk |-> $onehot(walk_pick) && ((walk_pick & ~own_ways) == '0));

  walk_leaves_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> pop && (!head_walk || walk_last));

  walk_stays_until_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_walk && !walk_last |-> !queue_pop);

  // issue slot
  pop_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> issue_want);

  second_access_owns_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !d_writes);

  atomic_write_owns_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !a_writes);

  one_write_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(a_writes && d_writes));

  // an atomic in a clean line with a bad word is refetched, never written
  clean_bad_line_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_atomic && d_line_clean && d_uncorrectable |-> ##ATOMIC_LATENCY !a_allowed);

  // eviction data of the decode and an atomic's write-through never meet
  one_wbb_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(d_wbb_valid && a_wbb_valid));

  no_issue_over_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !hazard);

  read_reaches_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en && !ram_we && !r_swap_within |=> r_valid);

  // swaps own the port until their last write
  no_issue_during_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> !r_swap_within && !e_valid && !swap_wait);

  swap_ends_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) r_swap_within |=> ##1 e_valid);

  swap_write_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) swap_write |-> swap_wait && !d_writes);

  // move hand-over
  one_move_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pop && head_cross_source |-> !xfer_busy);

  hand_over_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_take |-> xfer_valid);

  held_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_valid |-> xfer_busy);

  take_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      peer_xfer_take |-> peer_xfer_valid && ((pop && head_dest_only) || swap_write));

  offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_valid && !xfer_take |=> xfer_valid);

endmodule

bind idl_data_array_bank idl_data_array_bank_chk u_data_array_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pop              (issue_fire),
    .issue_want       (issue_want),
    .d_writes         (d_writes),
    .a_writes         (a_writes),
    .a_allowed        (a_allowed[ATOMIC_LATENCY]),
    .d_atomic         (d_atomic),
    .d_line_clean     (d_cmd.line_clean),
    .d_uncorrectable  (|d_word_uncorrectable),
    .hazard           (hazard),
    .head_cross_source(head_cross_source),
    .head_dest_only   (head_dest_only),
    .xfer_busy        (xfer_busy),
    .xfer_valid       (xfer_valid),
    .xfer_take        (xfer_take),
    .peer_xfer_valid  (peer_xfer_valid),
    .peer_xfer_take   (peer_xfer_take),
    .ram_en           (ram_en),
    .ram_we           (ram_we),
    .r_valid          (r_valid),
    .r_swap_within    (r_swap_within),
    .e_valid          (e_valid),
    .swap_wait        (swap_wait),
    .swap_write       (swap_write),
    .d_wbb_valid      (d_wbb_valid),
    .a_wbb_valid      (a_wbb_valid),
    .queue_pop        (pop),
    .queue_empty      (queue_empty),
    .head_walk        (head_walk),
    .head_walk_mask   (head.cmd.walk_mask),
    .own_ways         (OwnWays),
    .walk_pick        (walk_pick),
    .walk_last        (walk_last)
);
