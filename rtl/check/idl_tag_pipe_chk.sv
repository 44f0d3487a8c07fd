module idl_tag_pipe_chk
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
#(
    parameter int unsigned REPLAY_ENTRIES = 8,
    parameter int unsigned SWAP_REQUEUE_BOUND = 256,
    localparam int unsigned TableCountW = $clog2(REPLAY_ENTRIES + 1),
    localparam int unsigned RequeueW = $clog2(SWAP_REQUEUE_BOUND + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic s4_valid,
    input set_idx_t s4_set,
    input logic s5_row_write,
    input set_idx_t s5_set,
    // the properties read a few fields of the op and its outcome
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t s4_op,
    input pipe_decision_t s4_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TableCountW-1:0] table_count,
    input logic lock_full,
    input logic ecc_push,
    input logic ecc_full,
    input logic ecc_pop,
    input logic [DA_BANKS-1:0] bank_credit_ok,
    input logic s3_valid,
    input logic s3_mshr_multi,
    input logic fill_valid,
    input logic fill_ready,
    input logic req_valid,
    input logic req_ready,
    input logic walk_valid,
    input logic walk_ready,

    // walker slots in stage 5, their write-back entries and the walk unit lock
    input logic s5_valid,
    input logic walk_evicting,
    input logic walk_command,
    input logic [WBB_IDX_W:0] walk_held_count,
    input logic [WBB_IDX_W:0] walk_room,
    input logic [WBB_IDX_W:0] wbb_room,
    input logic [WBB_IDX_W:0] walk_need,
    input logic [WBB_IDX_W:0] walk_held,
    input logic unit_locked,
    input logic swap_room
);

  // fills and re-runs are admitted with their resources reserved
  only_requests_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && s4_dec.replay) |-> ((s4_op.src == PSRC_NEW) || (s4_op.src == PSRC_REPLAY) ||
    ((s4_op.src == PSRC_WALK) && (s4_op.walk.op != WALK_INIT))));

  // a walker slot sends one walk command, and takes its write-back entries, in one cycle
  walk_evicting_in_stage5 :
  assert property (@(posedge clk) disable iff (!rst_n) walk_evicting |-> s5_valid);

  walk_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) walk_evicting == walk_command);

  walk_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_evicting |=> !walk_evicting);

  // walker slots never hold more than their cap of write-back entries
  walk_entries_capped :
  assert property (@(posedge clk) disable iff (!rst_n) walk_held_count <= (WBB_IDX_W + 1)'(WBB_WALK_CAP));

  walk_room_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) walk_room <= wbb_room);

  walk_claim_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) walk_need <= (WBB_IDX_W + 1)'(RSV_ROW_ENTRIES));

  // entries held for a waiting slot never exceed what it lacks
  walk_held_within_need :
  assert property (@(posedge clk) disable iff (!rst_n) walk_held <= walk_need);

  // no line moves between the normal sets and the reserve row of a unit being walked
  no_move_in_walked_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && s4_dec.da_valid && (s4_dec.da_op == DA_MOVE)) |-> !unit_locked);

  // the victim chosen at stage 3 stands only if no row write of its set slips in between
  fill_row_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && (s4_op.src == PSRC_FILL)) |-> !(s5_row_write && (s5_set == s4_set)));

  swap_row_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && (s4_op.src == PSRC_SWAP)) |-> !(s5_row_write && (s5_set == s4_set)));

  // Swap progress. Every swap op that goes back to its queue counts, except one sent back by the walk
  // unit lock, whose end the walker's steal rate sets, and a swap op that passes stage 4 without going
  // back clears the count. A bounded count means the queued swaps cannot send each other back forever
  // while a full queue holds back every request.
  logic [RequeueW-1:0] swap_requeues;
  logic swap_back;
  logic swap_through;

  assign swap_back = s4_valid && (s4_op.src == PSRC_SWAP) && s4_dec.swap_requeue && !unit_locked;
  assign swap_through = s4_valid && (s4_op.src == PSRC_SWAP) && !s4_dec.swap_requeue;

  always_ff @(posedge clk) begin
    if (!rst_n || swap_through) begin
      swap_requeues <= '0;
    end else if (swap_back && (swap_requeues <= RequeueW'(SWAP_REQUEUE_BOUND))) begin
      swap_requeues <= swap_requeues + 1'b1;
    end
  end

  swap_requeues_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) swap_requeues <= RequeueW'(SWAP_REQUEUE_BOUND));

  // the swap of every indirect hit is queued
  swap_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && ((s4_op.src == PSRC_NEW) || (s4_op.src == PSRC_REPLAY))) |-> swap_room);

  table_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && s4_dec.replay && (s4_op.src == PSRC_NEW)) |->
    (table_count < TableCountW'(REPLAY_ENTRIES)));

  lock_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && s4_dec.lock_alloc) |-> !lock_full);

  // The data array reports the outcome of a merge or atomic on a clean line and ends the lock that
  // its command names, so exactly those commands take a lock.
  lock_with_clean_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && s4_dec.pass) |-> (s4_dec.lock_alloc == (s4_dec.da_valid && s4_dec.da_line_clean &&
                                                        ((s4_dec.da_op == DA_MERGE) ||
                                                         (s4_dec.da_op == DA_ATOMIC)))));

  ecc_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_push |-> (!ecc_full || ecc_pop));

  bank_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (s4_valid && s4_dec.take_bank_credit) |-> bank_credit_ok[s4_dec.da_way[0]]);

  pass_or_replay :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> (s4_dec.pass != s4_dec.replay));

  one_mshr_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> !s3_mshr_multi);

  no_grant_without_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!fill_valid |-> !fill_ready) and (!req_valid |-> !req_ready) and (!walk_valid |-> !walk_ready));

endmodule

bind idl_tag_pipe idl_tag_pipe_chk #(
    .REPLAY_ENTRIES(REPLAY_ENTRIES)
) u_tag_pipe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s4_valid      (s4_valid),
    .s4_set        (s4_set),
    .s5_row_write  (s5_row_write),
    .s5_set        (s5_set),
    .s4_op         (s4_op),
    .s4_dec        (s4_dec),
    .table_count   (table_count),
    .lock_full     (lock_full),
    .ecc_push      (ecc_push),
    .ecc_full      (ecc_full),
    .ecc_pop       (ecc_pop),
    .bank_credit_ok(bank_credit_ok),
    .s3_valid      (s3_valid),
    .s3_mshr_multi (s3_mshr_multi),
    .fill_valid    (fill.valid),
    .fill_ready    (fill.ready),
    .req_valid     (req_in.valid),
    .req_ready     (req_in.ready),
    .walk_valid    (walk.valid),
    .walk_ready    (walk.ready),
    .s5_valid      (s5_valid),
    .walk_evicting (walk_evicting),
    .walk_command  (da_cmd.valid && (da_cmd.cmd.op == idl_pkg::DA_WALK)),
    .walk_held_count(walk_held_count),
    .walk_room     (walk_room),
    .wbb_room      (wbb_room),
    .walk_need     (walk_need),
    .walk_held     (walk_held),
    .unit_locked   (unit_locked),
    .swap_room     (swap_room)
);
