module idl_slice_chk
  import idl_pkg::*;
#(
    parameter int unsigned ENTRIES = MSHR_ENTRIES
) (
    input logic clk,
    input logic rst_n,
    input logic powered,
    input logic alive,
    input logic tags_ready,

    input logic line_req_ready,
    input logic line_rsp_valid,
    input logic retire_valid,
    // the count is checked, the bucket is not
    /* verilator lint_off UNUSEDSIGNAL */
    input retire_t retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_MEM_PORTS-1:0] mem_req_valid,
    input logic [NUM_EVENTS-1:0] event_pulse,
    input logic event_ecc_valid,

    // input queue into the pipe
    input logic      pipe_valid,
    input logic      pipe_ready,
    input line_req_t pipe_req,

    // memory data and the MSHR entry that waits for it
    input logic                         mem_rsp_valid,
    input mshr_idx_t                    mem_rsp_idx,
    input logic      [ENTRIES-1:0][2:0] mshr_state,
    input logic      [ENTRIES-1:0]      mshr_fetch_issued,
    input logic      [ENTRIES-1:0]      mshr_arrived,

    // control port
    input logic walk_start,
    input logic walk_busy,
    input logic walk_done,
    input logic idle,
    input logic mshr_marked_clear,
    input logic mshr_empty,

    // walker write-backs
    input logic                       da_walk_valid,
    input logic [RSV_ROW_ENTRIES-1:0] da_walk_mask,
    input walk_wbb_t                  da_walk_wbb,
    input logic                       wbb_walk_valid,
    input logic [RSV_ROW_ENTRIES-1:0] wbb_walk_mask,
    input walk_wbb_t                  wbb_walk_idx,
    input logic [WBB_IDX_W:0]         wbb_walk_count
);

  // entry state of an MSHR that gathers its targets and data
  localparam logic [2:0] MshrGather = 3'd1;

  // isolation: an unpowered slice, or one still in its reset, is quiet
  clamped_while_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      !alive |-> !line_rsp_valid && !retire_valid && (mem_req_valid == '0) &&
      (event_pulse == '0) && !event_ecc_valid && !line_req_ready && !tags_ready);

  no_ready_before_tags :
  assert property (@(posedge clk) disable iff (!rst_n) line_req_ready |-> tags_ready && powered);

  // handshake of the input queue into the pipe
  pipe_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !alive)
      pipe_valid && !pipe_ready |=> pipe_valid && $stable(
      pipe_req
  ));

  // boundary interfaces
  retire_counts :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> (retire.count != '0));

  // control port: one walk at a time, done inside it, and idle only when nothing is left
  walk_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !alive) walk_start |-> !walk_busy);

  walk_done_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> walk_busy);

  idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !walk_busy && mshr_empty && mshr_marked_clear && !line_rsp_valid &&
      (mem_req_valid == '0));

  // a walker slot's one walk command and its write-back entries go out together, and walker slots
  // never hold more than their cap of entries
  walk_command_with_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !alive)
      da_walk_valid == wbb_walk_valid && (!da_walk_valid || da_walk_mask == wbb_walk_mask));

  walk_command_names_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !alive)
      da_walk_valid |-> da_walk_wbb == wbb_walk_idx);

  walk_entries_capped :
  assert property (@(posedge clk) disable iff (!rst_n || !alive)
      wbb_walk_count <= (WBB_IDX_W + 1)'(WBB_WALK_CAP));

  mem_rsp_only_while_alive :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rsp_valid |-> alive);

  mem_rsp_for_waiting_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !alive)
      mem_rsp_valid |-> (mshr_state[mem_rsp_idx] == MshrGather) &&
      mshr_fetch_issued[mem_rsp_idx] && !mshr_arrived[mem_rsp_idx]);

endmodule

bind idl_slice idl_slice_chk u_slice_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .powered          (powered),
    .alive            (alive),
    .tags_ready       (tags_ready),
    .line_req_ready   (line_req.ready),
    .line_rsp_valid   (line_rsp.valid),
    .retire_valid     (retire_report.valid),
    .retire           (retire_report.retire),
    .mem_req_valid    (mem_req_valid),
    .event_pulse      (events.pulse),
    .event_ecc_valid  (events.ecc_valid),
    .pipe_valid       (pipe_req.valid),
    .pipe_ready       (pipe_req.ready),
    .pipe_req         (pipe_req.req),
    .mem_rsp_valid    (mem_rsp.valid),
    .mem_rsp_idx      (mem_rsp.rsp.mshr),
    .mshr_state       (u_mshr.state),
    .mshr_fetch_issued(u_mshr.fetch_issued),
    .mshr_arrived     (u_mshr.arrived),
    .walk_start       (ctl.walk_start),
    .walk_busy        (ctl.walk_busy),
    .walk_done        (ctl.walk_done),
    .idle             (ctl.idle),
    .mshr_marked_clear(ctl.mshr_marked_clear),
    .mshr_empty       (mshr_empty),
    .da_walk_valid    (da_cmd.valid && (da_cmd.cmd.op == idl_pkg::DA_WALK)),
    .da_walk_mask     (da_cmd.cmd.walk_mask),
    .da_walk_wbb      (da_cmd.cmd.walk_wbb),
    .wbb_walk_valid   (wbb_alloc.walk_valid),
    .wbb_walk_mask    (wbb_alloc.walk_mask),
    .wbb_walk_idx     (wbb_alloc.walk_idx),
    .wbb_walk_count   (wbb_alloc.walk_count)
);
