module idl_mshr_chk
  import idl_pkg::*;
#(
    parameter  int unsigned ENTRIES = MSHR_ENTRIES,
    localparam int unsigned CountW  = $clog2(MSHR_TARGETS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                     cmd_valid,
    // the install flag is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_cmd_t                cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input mshr_idx_t                alloc_idx,
    input logic      [MSHR_IDX_W:0] free_count,
    input logic      [MSHR_IDX_W:0] released,

    input logic [ENTRIES-1:0][2:0] state,
    input logic [ENTRIES-1:0][CountW-1:0] target_count,
    input line_addr_t [ENTRIES-1:0] entry_line,
    input logic [ENTRIES-1:0] free_vec,
    input logic [ENTRIES-1:0] has_read,
    input logic [ENTRIES-1:0] fetch_issued,
    input logic [ENTRIES-1:0] arrived,
    input logic [ENTRIES-1:0] reopened,
    input logic               present_read,
    input mshr_idx_t          present_idx,

    input logic      mem_rsp_valid,
    input mshr_idx_t mem_rsp_idx,

    input logic      fill_valid,
    input logic      fill_ready,
    input fill_t     fill,
    input logic      done_valid,
    input logic      fill_retry,
    input mshr_idx_t done_idx,

    input logic       rsp_valid,
    input logic       rsp_ready,
    input slice_rsp_t rsp,

    input logic [NUM_MEM_PORTS-1:0] req_valid,
    input logic [NUM_MEM_PORTS-1:0] req_ready,
    input mem_req_t [NUM_MEM_PORTS-1:0] req,

    input logic      final_read,
    input mshr_idx_t final_idx,
    input logic      merge_write,
    input mshr_idx_t merge_idx,

    // entry indices that read the per-entry arrays
    input logic      fetch_grant_valid,
    input mshr_idx_t fetch_grant_idx,
    input logic      present_capture,
    input mshr_idx_t capture_idx,
    input logic      done_pending,
    input mshr_idx_t answer_head,

    // retirement marks
    input logic               mark,
    input logic [ENTRIES-1:0] marked,
    input logic [ENTRIES-1:0] release_sel,
    input logic               marked_clear
);

  // entry states as coded in the unit
  localparam logic [2:0] EntFree = 3'd0;
  localparam logic [2:0] EntGather = 3'd1;
  localparam logic [2:0] EntSettle = 3'd2;
  localparam logic [2:0] EntPipe = 3'd5;

  logic cmd_write;
  logic [2:0] cmd_state;

  assign cmd_write = (cmd.req.op == LREQ_WRITE);
  assign cmd_state = state[cmd.idx];

  // allocation
  alloc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.alloc |-> free_count != '0 && cmd.idx == alloc_idx);

  alloc_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.alloc |-> state[alloc_idx] == EntFree);

  // an entry freed at the last edge is counted from the next
  free_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_count) + 32'(released) == $countones(free_vec));

  released_exact :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(released) == $countones($past(release_sel)));

  // an atomic opens its own entry, or joins a reopened one before any read
  atomic_allocates :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.req.op == LREQ_ATOMIC && !cmd.alloc |-> reopened[cmd.idx] &&
      !has_read[cmd.idx]);

  // a round that took no target frees its entry instead of presenting a fill
  present_has_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      present_read |-> target_count[present_idx] != '0);

  // merge rule
  merge_entry_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.alloc |-> (cmd_state == EntGather || cmd_state == EntSettle) &&
      entry_line[cmd.idx] == cmd.req.line);

  merge_target_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.alloc |-> target_count[cmd.idx] < CountW'(MSHR_TARGETS));

  write_merge_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.alloc && cmd_write |-> !has_read[cmd.idx]);

  // memory and pipe handshakes
  memory_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rsp_valid |-> state[mem_rsp_idx] == EntGather && fetch_issued[mem_rsp_idx] &&
      !arrived[mem_rsp_idx]);

  done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> state[done_idx] == EntPipe);

  retry_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_retry |-> !done_valid && state[done_idx] == EntPipe);

  fill_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill
  ));

  rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] && !req_ready[p] |=> req_valid[p] && $stable(
        req[p]
    ));

    req_on_its_port :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[p] |-> mem_port_of(
        req[p].line
    ) == mem_port_idx_t'(p) && req[p].op == MREQ_READ);
  end

  // the buffer read of a sealed entry never meets a late merge
  final_read_after_merges :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_read && merge_write |-> final_idx != merge_idx);

  // The arrays hold ENTRIES entries and a 6-bit index could pass their end, so every
  // index that reads them names a live entry.
  indices_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fetch_grant_valid || (32'(fetch_grant_idx) < ENTRIES)) &&
      (!present_capture || (32'(capture_idx) < ENTRIES)) &&
      (!done_pending || (32'(answer_head) < ENTRIES)) &&
      (!(done_valid || fill_retry) || (32'(done_idx) < ENTRIES)) &&
      (!mem_rsp_valid || (32'(mem_rsp_idx) < ENTRIES)) &&
      (!cmd_valid || cmd.alloc || (32'(cmd.idx) < ENTRIES)));

  // a mark covers live entries only, and clears only when every one of them has retired
  marked_entries_live :
  assert property (@(posedge clk) disable iff (!rst_n) (marked & free_vec) == '0);

  mark_takes_live_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark && ((~free_vec & ~release_sel) != '0) |=> !marked_clear);

  marked_clear_exact :
  assert property (@(posedge clk) disable iff (!rst_n) marked_clear == (marked == '0));

  target_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd.alloc |=> target_count[$past(
      cmd.idx
  )] <= CountW'(MSHR_TARGETS));

endmodule

bind idl_mshr idl_mshr_chk #(
    .ENTRIES(ENTRIES)
) u_mshr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmd_valid    (cmd_if.valid),
    .cmd          (cmd_if.cmd),
    .alloc_idx    (alloc_idx),
    .free_count   (free_count),
    .released     (released),
    .state        (state),
    .target_count (target_count),
    .entry_line   (entry_line),
    .free_vec     (free_vec),
    .has_read     (has_read),
    .fetch_issued (fetch_issued),
    .arrived      (arrived),
    .reopened     (reopened),
    .present_read (present_read),
    .present_idx  (present_idx),
    .mem_rsp_valid(mem_rsp_if.valid),
    .mem_rsp_idx  (mem_rsp_if.rsp.mshr),
    .fill_valid   (fill_if.valid),
    .fill_ready   (fill_if.ready),
    .fill         (fill_if.fill),
    .done_valid   (fill_if.done_valid),
    .fill_retry   (fill_retry),
    .done_idx     (fill_if.done_idx),
    .rsp_valid    (rsp_if.valid),
    .rsp_ready    (rsp_if.ready),
    .rsp          (rsp_if.rsp),
    .req_valid    (out_valid),
    .req_ready    (out_ready),
    .req          (out_req),
    .final_read   (final_read),
    .final_idx    (final_idx),
    .merge_write  (m2_valid),
    .merge_idx    (m2_idx),
    .fetch_grant_valid(fetch_grant_valid),
    .fetch_grant_idx(mshr_idx_t'(fetch_grant_idx)),
    .present_capture(present_capture),
    .capture_idx  (capture_idx),
    .done_pending (!done_empty),
    .answer_head  (answer_head),
    .mark         (mark),
    .marked       (marked),
    .release_sel  (release_sel),
    .marked_clear (marked_clear)
);
