module idl_replay_free_formal
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
(
    input logic clk,

    // stage 3 search
    input line_addr_t                    search_line,
    input logic                          search_from_table,
    input logic       [REPLAY_IDX_W-1:0] search_idx,
    input logic       [REPLAY_IDX_W-1:0] ahead_idx,
    input logic       [REPLAY_IDX_W-1:0] s3_idx,
    input logic       [REPLAY_IDX_W-1:0] s4_idx,

    // stage 4 outcome
    input logic                         insert_offer,
    input logic                         insert,
    input line_req_t                    insert_req,
    input logic                         requeue,
    input logic      [REPLAY_IDX_W-1:0] requeue_idx,
    input logic                         requeue_now,
    input logic                         release_entry,
    input logic      [REPLAY_IDX_W-1:0] release_idx,
    input logic                         insert_wbb_wait,
    input logic                         requeue_wbb_wait,

    // batches and issue
    input logic                            batch_mark,
    input mshr_idx_t                       batch_mark_idx,
    input logic      [(1<<MSHR_IDX_W)-1:0] batch_drop,
    input logic      [(1<<MSHR_IDX_W)-1:0] batch_ready,
    input logic                            issue_take
);

  localparam int unsigned Entries = 8;

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  logic search_hit;
  logic s3_before_ahead;
  logic s4_before_ahead;
  logic requeue_member;
  mshr_idx_t requeue_batch;
  logic wbb_waiting;
  logic s4_wbb_first;
  logic [(1<<MSHR_IDX_W)-1:0] batch_open;
  logic issue_valid;
  line_req_t issue_req;
  logic [REPLAY_IDX_W-1:0] issue_idx;
  logic [$clog2(Entries+1)-1:0] count;
  logic empty;

  idl_tag_pipe_replay #(
      .ENTRIES(Entries),
      .DELAY  (4)
  ) u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .search_line      (search_line),
      .search_from_table(search_from_table),
      .search_idx       (search_idx),
      .search_hit       (search_hit),
      .ahead_idx        (ahead_idx),
      .s3_idx           (s3_idx),
      .s4_idx           (s4_idx),
      .s3_before_ahead  (s3_before_ahead),
      .s4_before_ahead  (s4_before_ahead),
      .insert_offer     (insert_offer),
      .insert           (insert),
      .insert_req       (insert_req),
      .requeue          (requeue),
      .requeue_idx      (requeue_idx),
      .requeue_now      (requeue_now),
      .release_entry    (release_entry),
      .release_idx      (release_idx),
      .requeue_member   (requeue_member),
      .requeue_batch    (requeue_batch),
      .insert_wbb_wait  (insert_wbb_wait),
      .requeue_wbb_wait (requeue_wbb_wait),
      .wbb_waiting      (wbb_waiting),
      .s4_wbb_first     (s4_wbb_first),
      .batch_mark       (batch_mark),
      .batch_mark_idx   (batch_mark_idx),
      .batch_drop       (batch_drop),
      .batch_ready      (batch_ready),
      .batch_open       (batch_open),
      .issue_valid      (issue_valid),
      .issue_req        (issue_req),
      .issue_idx        (issue_idx),
      .issue_take       (issue_take),
      .count            (count),
      .empty            (empty)
  );

  // the tag pipeline inserts only a request that it offers
  insert_is_offered :
  assume property (@(posedge clk) !insert || insert_offer);

  // The free index keeps its default only while every entry is valid. These hold in any state of
  // the table, so a write that took the default would name a valid entry and fail them.
  insert_names_free_entry :
  assert property (@(posedge clk) !(u_replay.insert && u_replay.free_any) ||
      !u_replay.valid[u_replay.free_idx]);

  ram_write_names_free_entry :
  assert property (@(posedge clk) !u_replay.u_req_ram.wen || !u_replay.valid[u_replay.u_req_ram.waddr]);

endmodule
