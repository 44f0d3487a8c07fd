module idl_tag_pipe_arb
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    parameter int unsigned REPLAY_ENTRIES = 8,
    parameter int unsigned NEW_SHARE = 8,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned TableCountW = $clog2(REPLAY_ENTRIES + 1),
    localparam int unsigned BankCreditW = $clog2(DA_QUEUE_DEPTH + 1),
    localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // sources, highest priority first
    input logic                            ecc_valid,
    input line_req_t                       ecc_req,
    input way_t                            ecc_way,
    input logic       [    LOCK_IDX_W-1:0] ecc_lock_idx,
    input logic                            fill_valid,
    input fill_t                           fill,
    input logic       [RETIRE_COUNT_W-1:0] fill_writes,
    input logic                            swap_valid,
    input line_addr_t                      swap_line,
    input part_t                           swap_part,
    input bucket_t                         swap_bucket,
    input logic                            swap_request_ok,
    input logic                            table_valid,
    input line_req_t                       table_req,
    input logic       [  REPLAY_IDX_W-1:0] table_idx,
    input logic       [   TableCountW-1:0] table_count,
    input logic                            walk_valid,
    input walk_slot_t                      walk_slot,
    input logic                            req_valid,
    input line_req_t                       req,

    // ops ahead in stages 2 to 5
    // only the source, the line and the walk op of each are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         s2_valid,
    input pipe_op_t                     s2_op,
    input set_idx_t                     s2_set,
    input logic                         s3_valid,
    input pipe_op_t                     s3_op,
    input logic                         s4_valid,
    input pipe_op_t                     s4_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         s5_valid,
    input line_addr_t                   s5_line,
    input logic       [EvictCountW-1:0] s5_evict_count,
    // entries that a walker slot may still take at stage 4
    input logic       [    WBB_IDX_W:0] walk_share,

    // resources
    input logic [   MSHR_IDX_W:0] mshr_free,
    input logic [    WBB_IDX_W:0] wbb_free,
    input logic [BankCreditW-1:0] bank_credit[DA_BANKS],

    output logic     grant_ecc,
    output logic     grant_fill,
    output logic     grant_swap,
    output logic     grant_table,
    output logic     grant_walk,
    output logic     grant_new,
    output logic     issue,
    output pipe_op_t s1_op,
    output set_idx_t s1_set,

    // walker slots in stages 2 to 4, and ops that may queue a swap
    output logic       s4_walk,
    output logic [1:0] swap_in_pipe,
    output logic [1:0] request_in_pipe
);

  localparam int unsigned ShareW = $clog2(NEW_SHARE + 1);
  localparam int unsigned InflightW = 3;
  // a build of four sets or fewer has one group
  localparam int unsigned GroupW = (SetW > 2) ? SetW - 2 : 1;

  // only the group bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GroupW-1:0] group_of(set_idx_t set);
    return (SetW > 2) ? GroupW'(set[GroupW-1:0]) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // in-flight counts for admission
  logic [InflightW-1:0] inflight_s2_s4;
  logic [InflightW-1:0] inflight_s2_s5;
  logic [InflightW-1:0] new_s2_s4;

  always_comb begin
    inflight_s2_s4 = InflightW'(s2_valid) + InflightW'(s3_valid) + InflightW'(s4_valid);
    inflight_s2_s5 = inflight_s2_s4 + InflightW'(s5_valid);
    new_s2_s4 = InflightW'(s2_valid && (s2_op.src == PSRC_NEW)) +
        InflightW'(s3_valid && (s3_op.src == PSRC_NEW)) +
        InflightW'(s4_valid && (s4_op.src == PSRC_NEW));
  end

  assign swap_in_pipe = 2'(s2_valid && (s2_op.src == PSRC_SWAP)) +
      2'(s3_valid && (s3_op.src == PSRC_SWAP)) + 2'(s4_valid && (s4_op.src == PSRC_SWAP));
  assign request_in_pipe = 2'(s2_valid && ((s2_op.src == PSRC_NEW) || (s2_op.src == PSRC_REPLAY))) +
      2'(s3_valid && ((s3_op.src == PSRC_NEW) || (s3_op.src == PSRC_REPLAY))) +
      2'(s4_valid && ((s4_op.src == PSRC_NEW) || (s4_op.src == PSRC_REPLAY)));

  // write-back entries of a walker slot beyond the one counted for every op ahead
  // A slot ahead in stages 2 to 4 may take up to its share at stage 4, and a slot in stage 5
  // is taking its count now. The walker has one slot in the pipe at a time.
  logic s2_walk;
  logic s3_walk;
  logic [WBB_IDX_W:0] evict_extra;

  assign s2_walk = s2_valid && (s2_op.src == PSRC_WALK) && (s2_op.walk.op != WALK_INIT);
  assign s3_walk = s3_valid && (s3_op.src == PSRC_WALK) && (s3_op.walk.op != WALK_INIT);
  assign s4_walk = s4_valid && (s4_op.src == PSRC_WALK) && (s4_op.walk.op != WALK_INIT);

  always_comb begin
    evict_extra = '0;
    if (s2_walk || s3_walk || s4_walk) begin
      evict_extra = (walk_share != '0) ? walk_share - 1'b1 : '0;
    end else if (s5_valid && (s5_evict_count != '0)) begin
      evict_extra = (WBB_IDX_W + 1)'(s5_evict_count - 1'b1);
    end
  end

  // admission
  logic ecc_ok;
  logic fill_ok;
  logic fill_line_busy;
  logic fill_set_busy;
  logic swap_set_busy;
  logic ecc_group_busy;
  logic table_group_busy;
  logic new_ok;
  logic lower_open;
  logic new_first;
  logic [ShareW-1:0] new_wait;

  // A fill waits while an op on its line is in stages 3 to 5, because that op may
  // still merge into the entry after the fill has copied the fill buffer.
  assign fill_line_busy = (s3_valid && (s3_op.req.line == fill.line)) ||
      (s4_valid && (s4_op.req.line == fill.line)) || (s5_valid && (s5_line == fill.line));

  // A fill chooses its victim at stage 3, so it enters only when the op ahead of it
  // cannot write the same set at stage 5 while the fill is at stage 4. A fill whose reserve
  // row was written meanwhile is sent back. An ECC re-run that drops a reserve entry cannot
  // be sent back, so it waits while the op ahead is in its group.
  assign fill_set_busy = s2_valid && (s2_set == set_idx_t'(fill.line[SetW-1:0]));

  // A swap op chooses its victim at stage 3 too, and takes the victim's dirty bit from that
  // choice, so it waits behind an op of its set in the same way as a fill.
  assign swap_set_busy = s2_valid && (s2_set == set_idx_t'(swap_line[SetW-1:0]));

  assign ecc_group_busy = s2_valid && (ecc_way >= WAY_W'(NUM_WAYS)) && (group_of(
      s2_set
  ) == group_of(
      set_idx_t'(ecc_req.line)
  ));

  // ECC re-runs and fills never replay, so they enter only when every op ahead of
  // them could take its share of the write-back buffer, MSHRs and bank queues.
  // While one waits, the lower sources stay out so that the pipe drains for it.
  always_comb begin
    ecc_ok = ecc_valid && !ecc_group_busy && (mshr_free > (MSHR_IDX_W + 1)'(inflight_s2_s5)) &&
        (wbb_free > (WBB_IDX_W + 1)'(inflight_s2_s5) + evict_extra);
    fill_ok = fill_valid && !fill_line_busy && !fill_set_busy &&
        (wbb_free > (WBB_IDX_W + 1)'(inflight_s2_s5) + evict_extra);
    for (int b = 0; b < DA_BANKS; b++) begin
      if (bank_credit[b] <= BankCreditW'(inflight_s2_s4)) begin
        fill_ok = 1'b0;
      end
    end
  end

  // A fill that reaches stage 5 may write its group's reserve row, and a request right behind it
  // at stage 4 then replays on the stale row. Fills of a busy set come back after each pass, so a
  // replayed request of the group that always took the slot behind one could starve.
  assign table_group_busy = s2_valid && (s2_op.src == PSRC_FILL) &&
      (group_of(s2_set) == group_of(set_idx_t'(table_req.line)));

  assign new_ok = req_valid &&
      ((TableCountW + 1)'(table_count) + (TableCountW + 1)'(new_s2_s4) <
       (TableCountW + 1)'(REPLAY_ENTRIES));
  assign new_first = (new_wait >= ShareW'(NEW_SHARE - 1));

  // arbitration
  always_comb begin
    grant_ecc = ecc_ok;
    grant_fill = !grant_ecc && fill_ok;
    lower_open = !grant_ecc && !grant_fill && !fill_valid && !ecc_valid;
    grant_new = lower_open && swap_request_ok && new_ok &&
        (new_first || (!table_valid && !walk_valid));
    grant_table = lower_open && swap_request_ok && !grant_new && table_valid && !table_group_busy;
    grant_walk = lower_open && !grant_new && !grant_table && walk_valid;
    // Swap ops fill idle slots, and go ahead of requests only while the queue holds back the
    // requests. The walker stays ahead of them, so a swap that waits for the walk unit lock
    // never holds back the walk.
    grant_swap = lower_open && !grant_walk && swap_valid && !swap_set_busy &&
        (!swap_request_ok || (!req_valid && !table_valid));
    issue = grant_ecc || grant_fill || grant_swap || grant_table || grant_walk || grant_new;
  end

  // op of the granted source
  always_comb begin
    s1_op = '0;
    if (grant_ecc) begin
      s1_op.src = PSRC_ECC;
      s1_op.req = ecc_req;
      s1_op.ecc_way = ecc_way;
      s1_op.lock_idx = ecc_lock_idx;
    end else if (grant_fill) begin
      s1_op.src = PSRC_FILL;
      s1_op.req.op = LREQ_WRITE;
      s1_op.req.line = fill.line;
      s1_op.req.part = fill.part;
      s1_op.req.bucket = fill.bucket;
      s1_op.req.mask = fill.mask;
      s1_op.req.data = fill.data;
      s1_op.fill_idx = fill.idx;
      s1_op.fill_writes = fill_writes;
      s1_op.fill_dirty = fill.dirty;
      s1_op.fill_error = fill.error;
    end else if (grant_swap) begin
      s1_op.src = PSRC_SWAP;
      s1_op.req.op = LREQ_READ;
      s1_op.req.line = swap_line;
      s1_op.req.part = swap_part;
      s1_op.req.bucket = swap_bucket;
    end else if (grant_table) begin
      s1_op.src = PSRC_REPLAY;
      s1_op.req = table_req;
      s1_op.replay_idx = table_idx;
    end else if (grant_walk) begin
      s1_op.src = PSRC_WALK;
      s1_op.walk = walk_slot;
      s1_op.req.line = LINE_ADDR_W'(walk_slot.set);
    end else begin
      s1_op.src = PSRC_NEW;
      s1_op.req = req;
    end
    s1_set = set_idx_t'(s1_op.req.line[SetW-1:0]);
  end

  // share of new requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_wait <= '0;
    end else if (grant_new || !req_valid) begin
      new_wait <= '0;
    end else if (!new_first) begin
      new_wait <= new_wait + 1'b1;
    end
  end

endmodule
