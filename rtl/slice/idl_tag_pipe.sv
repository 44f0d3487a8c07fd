module idl_tag_pipe
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    parameter int unsigned REPLAY_ENTRIES = 8,
    parameter int unsigned LOCK_ENTRIES = 4,
    parameter int unsigned REPLAY_DELAY = 4,
    parameter int unsigned READ_CREDITS = 8,
    parameter int unsigned ACK_CREDITS = 4,
    parameter int unsigned NEW_SHARE = 8,
    parameter int unsigned SWAP_ENTRIES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic powered,
    input logic rsv_enable,

    idl_line_req_if.dst   req_in,
    idl_fill_if.pipe      fill,
    idl_walk_slot_if.pipe walk,
    idl_da_cmd_if.pipe    da_cmd,
    idl_da_merge_if.pipe  da_merge,
    idl_mshr_cmd_if.pipe  mshr_cmd,
    idl_wbb_alloc_if.pipe wbb_alloc,
    idl_cfg_if.dst        cfg,

    // filter of the running walk, and the outcome of each walker slot
    input  line_addr_t                   walk_base,
    input  line_addr_t                   walk_limit,
    input  logic       [NUM_BUCKETS-1:0] walk_buckets,
    output logic                         walk_result_valid,
    output logic                         walk_result_replay,
    output logic                         walk_evicting,

    // write targets of the presented fill, and a fill sent back to be presented again
    input  logic [RETIRE_COUNT_W-1:0] fill_writes,
    output logic                      fill_retry,

    // requests that wait for a miss entry whose fill left the line out
    output logic [(1<<MSHR_IDX_W)-1:0] batch_open,
    input  logic [(1<<MSHR_IDX_W)-1:0] batch_ready,
    input  logic [(1<<MSHR_IDX_W)-1:0] batch_drop,
    output logic                       batch_close,
    output mshr_idx_t                  batch_close_idx,

    // write acknowledgements into the response arbiter
    output logic       ack_valid,
    output slice_rsp_t ack,
    input  logic       read_credit_return,
    input  logic       ack_credit_return,

    // partial writes to clean lines retire when their merge has passed
    output logic    merge_retire_valid,
    output bucket_t merge_retire_bucket,

    output logic [NUM_EVENTS-1:0] event_pulse,
    output logic                  busy
);

  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned TagW = LINE_ADDR_W - SetW;
  localparam int unsigned RowW = NUM_WAYS * (TagW + 2) + PLRU_W;
  localparam int unsigned TableCountW = $clog2(REPLAY_ENTRIES + 1);
  localparam int unsigned BankCreditW = $clog2(DA_QUEUE_DEPTH + 1);
  localparam int unsigned ReadCreditW = $clog2(READ_CREDITS + 1);
  localparam int unsigned AckCreditW = $clog2(ACK_CREDITS + 1);
  localparam int unsigned ShareW = $clog2(NEW_SHARE + 1);
  localparam int unsigned InflightW = 3;
  localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1);
  localparam int unsigned WayEvictW = $clog2(NUM_WAYS + 1);
  localparam int unsigned WalkBubbles = 4;

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [TagW-1:0] tag;
  } tag_entry_t;

  typedef struct packed {
    tag_entry_t [NUM_WAYS-1:0] way;
    logic [PLRU_W-1:0] plru;
  } tag_row_t;

  typedef struct packed {
    line_req_t req;
    way_t way;
    logic [LOCK_IDX_W-1:0] lock_idx;
  } ecc_entry_t;

  // stage registers
  logic s2_valid;
  pipe_op_t s2_op;
  set_idx_t s2_set;
  logic s2_override;
  tag_row_t s2_override_row;

  logic s3_valid;
  pipe_op_t s3_op;
  set_idx_t s3_set;
  tag_row_t s3_row;
  way_mask_t s3_alloc_mask;

  logic s4_valid;
  pipe_op_t s4_op;
  set_idx_t s4_set;
  tag_row_t s4_row;
  way_mask_t s4_hit_vec;
  way_t s4_hit_way;
  fill_choice_t s4_choice;
  logic s4_order_block;
  logic s4_older_block;
  logic s4_s5_block;
  logic s4_mshr_match;
  mshr_idx_t s4_mshr_idx;
  logic s4_mshr_read_ok;
  logic s4_mshr_write_ok;
  logic s4_wbb_match;
  logic [WBB_ENTRIES-1:0] s4_wbb_hit;
  logic s4_wbb_fresh;

  logic s5_valid;
  set_idx_t s5_set;
  // stage 5 reads only the fields that it issues
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_op_t s5_op;
  pipe_decision_t s5_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_row_t s5_row;
  logic s5_first;
  rsv_mask_t s5_evict_mask;
  logic [EvictCountW-1:0] s5_evict_count;
  logic s5_hold;

  logic s5_row_write;

  // resource counters
  logic [BankCreditW-1:0] bank_credit[DA_BANKS];
  logic [ReadCreditW-1:0] read_credit;
  logic [AckCreditW-1:0] ack_credit;
  logic [ShareW-1:0] new_wait;
  logic [(1<<MSHR_IDX_W)-1:0] install_flag;

  // in-flight counts for admission
  logic [InflightW-1:0] inflight_s2_s4;
  logic [InflightW-1:0] inflight_s2_s5;
  logic [InflightW-1:0] new_s2_s4;

  assign s5_row_write = s5_valid && s5_dec.row_write;

  // A walker slot stays in stage 5 while it issues its write-backs, one per cycle.
  assign s5_hold = s5_valid && (s5_evict_count > EvictCountW'(1));

  // walker bubbles
  // Nothing may reach stage 5 while a walker slot still issues write-backs there. The
  // count is known at stage 4 only, so the cycles behind a slot stay empty until then.
  logic s2_walk;
  logic s3_walk;
  logic s4_walk;
  logic walk_block;
  logic [WBB_IDX_W:0] evict_extra;

  assign s2_walk = s2_valid && (s2_op.src == PSRC_WALK) && (s2_op.walk.op != WALK_INIT);
  assign s3_walk = s3_valid && (s3_op.src == PSRC_WALK) && (s3_op.walk.op != WALK_INIT);
  assign s4_walk = s4_valid && (s4_op.src == PSRC_WALK) && (s4_op.walk.op != WALK_INIT);
  assign walk_block = s2_walk || s3_walk || s4_walk ||
      (s5_valid && (s5_evict_count > EvictCountW'(WalkBubbles)));
  assign evict_extra = s5_hold ? (WBB_IDX_W + 1)'(s5_evict_count - 1'b1) : '0;

  always_comb begin
    inflight_s2_s4 = InflightW'(s2_valid) + InflightW'(s3_valid) + InflightW'(s4_valid);
    inflight_s2_s5 = inflight_s2_s4 + InflightW'(s5_valid);
    new_s2_s4 = InflightW'(s2_valid && (s2_op.src == PSRC_NEW)) +
        InflightW'(s3_valid && (s3_op.src == PSRC_NEW)) +
        InflightW'(s4_valid && (s4_op.src == PSRC_NEW));
  end

  // failed merges waiting to run again
  ecc_entry_t ecc_head;
  ecc_entry_t ecc_push_data;
  logic ecc_empty;
  logic ecc_push;
  logic ecc_pop;
  // the lock table bounds the queue, which the checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  logic ecc_full;
  logic [$clog2(LOCK_ENTRIES+1)-1:0] ecc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lock_merge_match;
  logic [LOCK_IDX_W-1:0] lock_merge_idx;

  assign ecc_push = lock_merge_match && da_merge.done.replay;

  // an atomic sent back by its ECC result gets no array answer, so its read credit comes home here
  logic atomic_credit_return;

  assign atomic_credit_return = ecc_push && (da_merge.done.req.op == LREQ_ATOMIC);
  assign ecc_push_data = '{
          req: da_merge.done.req,
          way: da_merge.done.way,
          lock_idx: lock_merge_idx
      };

  idl_fifo #(
      .WIDTH($bits(ecc_entry_t)),
      .DEPTH(LOCK_ENTRIES)
  ) u_ecc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ecc_push),
      .push_data(ecc_push_data),
      .full     (ecc_full),
      .pop      (ecc_pop),
      .pop_data (ecc_head),
      .empty    (ecc_empty),
      .count    (ecc_count)
  );

  // replay table
  logic table_issue_valid;
  line_req_t table_issue_req;
  logic [REPLAY_IDX_W-1:0] table_issue_idx;
  logic [TableCountW-1:0] table_count;
  logic table_empty;
  logic table_search_hit;
  logic table_s3_first;
  logic table_s4_first;
  logic table_requeue_member;
  mshr_idx_t table_requeue_batch;
  pipe_decision_t s4_dec;
  tag_row_t s4_new_row;

  logic grant_ecc;
  logic grant_fill;
  logic grant_swap;
  logic grant_table;
  logic grant_walk;
  logic grant_new;

  // A request that replayed on the op just ahead of it returns after one cycle, because that
  // op has settled by the time it is back at stage 4. The one cycle keeps it pending while a
  // younger entry of its line, issued just behind it, searches the table at stage 3.
  idl_tag_pipe_replay #(
      .ENTRIES(REPLAY_ENTRIES),
      .DELAY  (REPLAY_DELAY)
  ) u_replay (
      .clk              (clk),
      .rst_n            (rst_n),
      .search_line      (s3_op.req.line),
      .search_from_table(s3_op.src == PSRC_REPLAY),
      .search_idx       (s3_op.replay_idx),
      .search_hit       (table_search_hit),
      .ahead_idx        (s5_op.replay_idx),
      .s3_idx           (s3_op.replay_idx),
      .s4_idx           (s4_op.replay_idx),
      .s3_before_ahead  (table_s3_first),
      .s4_before_ahead  (table_s4_first),
      .insert           (s4_valid && s4_dec.replay && (s4_op.src == PSRC_NEW)),
      .insert_req       (s4_op.req),
      .requeue          (s4_valid && s4_dec.replay && (s4_op.src == PSRC_REPLAY)),
      .requeue_idx      (s4_op.replay_idx),
      .requeue_now      (s4_older_block || s4_s5_block),
      .release_entry    (s4_valid && s4_dec.pass && (s4_op.src == PSRC_REPLAY)),
      .release_idx      (s4_op.replay_idx),
      .requeue_member   (table_requeue_member),
      .requeue_batch    (table_requeue_batch),
      .batch_mark       (s4_valid && (s4_op.src == PSRC_FILL) && s4_dec.fill_done &&
                         !s4_dec.fill_installed),
      .batch_mark_idx   (s4_op.fill_idx),
      .batch_drop       (batch_drop),
      .batch_ready      (batch_ready),
      .batch_open       (batch_open),
      .issue_valid      (table_issue_valid),
      .issue_req        (table_issue_req),
      .issue_idx        (table_issue_idx),
      .issue_take       (grant_table),
      .count            (table_count),
      .empty            (table_empty)
  );

  // lock table, also asked about the reserve location of a fill's victim
  set_idx_t s3_place_set;
  way_t s3_place_way;
  logic s3_place_locked;
  logic lock_search_hit;
  way_mask_t lock_ways;
  way_mask_t s3_lock_ways;
  way_mask_t lock_waiting;
  logic lock_full;
  logic lock_empty;

  idl_tag_pipe_lock #(
      .ENTRIES(LOCK_ENTRIES)
  ) u_lock (
      .clk              (clk),
      .rst_n            (rst_n),
      .search_line      (s3_op.req.line),
      .search_hit       (lock_search_hit),
      .early_set        (s3_set),
      .early_locked_ways(s3_lock_ways),
      .filter_set       (s4_set),
      .locked_ways      (lock_ways),
      .waiting_ways     (lock_waiting),
      .full             (lock_full),
      .empty            (lock_empty),
      .alloc            (s4_valid && s4_dec.lock_alloc),
      .alloc_line       (s4_op.req.line),
      .alloc_set        (s4_dec.da_set_valid ? s4_dec.da_set : s4_set),
      .alloc_way        (s4_dec.da_way),
      .place_set        (s3_place_set),
      .place_way        (s3_place_way),
      .place_locked     (s3_place_locked),
      .merge_valid      (da_merge.valid),
      .merge_line       (da_merge.done.req.line),
      .merge_set        (da_merge.done.set),
      .merge_way        (da_merge.done.way),
      .merge_replay     (da_merge.done.replay),
      .merge_match      (lock_merge_match),
      .merge_idx        (lock_merge_idx),
      .release_entry    (s4_valid && s4_dec.lock_release),
      .release_idx      (s4_op.lock_idx)
  );

  // swap ops behind indirect hits
  logic swap_push;
  logic swap_valid;
  line_addr_t swap_line;
  part_t swap_part;
  bucket_t swap_bucket;
  logic swap_room;
  logic [1:0] swap_in_pipe;

  assign swap_push = s5_valid && (s5_dec.swap_push || s5_dec.swap_requeue);
  assign swap_in_pipe = 2'(s2_valid && (s2_op.src == PSRC_SWAP)) +
      2'(s3_valid && (s3_op.src == PSRC_SWAP)) + 2'(s4_valid && (s4_op.src == PSRC_SWAP));

  // fellow group of a set
  // a build of four sets or fewer has one group
  localparam int unsigned GroupW = (SetW > 2) ? SetW - 2 : 1;

  // only the group bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GroupW-1:0] group_of(set_idx_t set);
    return (SetW > 2) ? GroupW'(set[GroupW-1:0]) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 1: admission and arbitration
  logic ecc_ok;
  logic fill_ok;
  logic fill_line_busy;
  logic fill_set_busy;
  logic swap_set_busy;
  logic new_ok;
  logic lower_open;
  logic new_first;
  logic issue;
  pipe_op_t s1_op;
  set_idx_t s1_set;

  // A fill waits while an op on its line is in stages 3 to 5, because that op may
  // still merge into the entry after the fill has copied the fill buffer.
  assign fill_line_busy = (s3_valid && (s3_op.req.line == fill.fill.line)) ||
      (s4_valid && (s4_op.req.line == fill.fill.line)) ||
      (s5_valid && (s5_op.req.line == fill.fill.line));

  // A fill chooses its victim at stage 3, so it enters only when the op ahead of it
  // cannot write the same set at stage 5 while the fill is at stage 4. A fill whose reserve
  // row was written meanwhile is sent back. An ECC re-run that drops a reserve entry cannot
  // be sent back, so it waits while the op ahead is in its group.
  logic ecc_group_busy;

  assign fill_set_busy = s2_valid && (s2_set == set_idx_t'(fill.fill.line[SetW-1:0]));

  // A swap op chooses its victim at stage 3 too, and takes the victim's dirty bit from that
  // choice, so it waits behind an op of its set in the same way as a fill.
  assign swap_set_busy = s2_valid && (s2_set == set_idx_t'(swap_line[SetW-1:0]));

  assign ecc_group_busy = s2_valid && (ecc_head.way >= WAY_W'(NUM_WAYS)) &&
      (group_of(s2_set) == group_of(set_idx_t'(ecc_head.req.line)));

  // ECC re-runs and fills never replay, so they enter only when every op ahead of
  // them could take its share of the write-back buffer, MSHRs and bank queues.
  // While one waits, the lower sources stay out so that the pipe drains for it.
  always_comb begin
    ecc_ok = !ecc_empty && !ecc_group_busy &&
        (mshr_cmd.free_count > (MSHR_IDX_W + 1)'(inflight_s2_s5)) &&
        (wbb_alloc.free_count > (WBB_IDX_W + 1)'(inflight_s2_s5) + evict_extra);
    fill_ok = fill.valid && !fill_line_busy && !fill_set_busy &&
        (wbb_alloc.free_count > (WBB_IDX_W + 1)'(inflight_s2_s5) + evict_extra);
    for (int b = 0; b < DA_BANKS; b++) begin
      if (bank_credit[b] <= BankCreditW'(inflight_s2_s4)) begin
        fill_ok = 1'b0;
      end
    end
  end

  assign new_ok = req_in.valid &&
      ((TableCountW + 1)'(table_count) + (TableCountW + 1)'(new_s2_s4) <
       (TableCountW + 1)'(REPLAY_ENTRIES));
  assign new_first = (new_wait >= ShareW'(NEW_SHARE - 1));

  always_comb begin
    grant_ecc = ecc_ok && !walk_block;
    grant_fill = !grant_ecc && fill_ok && !walk_block;
    lower_open = !walk_block && !grant_ecc && !grant_fill && !fill.valid && ecc_empty;
    grant_new = lower_open && new_ok && (new_first || (!table_issue_valid && !walk.valid));
    grant_table = lower_open && !grant_new && table_issue_valid;
    grant_walk = lower_open && !grant_new && !table_issue_valid && walk.valid;
    // swap ops only fill idle slots, so a swap that waits for the walk unit lock never holds
    // back the walker
    grant_swap = lower_open && !req_in.valid && !table_issue_valid && !walk.valid && swap_valid &&
        !swap_set_busy;
    issue = grant_ecc || grant_fill || grant_swap || grant_table || grant_walk || grant_new;
  end

  assign ecc_pop = grant_ecc;
  assign fill.ready = grant_fill;
  assign walk.ready = grant_walk;
  assign req_in.ready = grant_new;

  always_comb begin
    s1_op = '0;
    if (grant_ecc) begin
      s1_op.src = PSRC_ECC;
      s1_op.req = ecc_head.req;
      s1_op.ecc_way = ecc_head.way;
      s1_op.lock_idx = ecc_head.lock_idx;
    end else if (grant_fill) begin
      s1_op.src = PSRC_FILL;
      s1_op.req.op = LREQ_WRITE;
      s1_op.req.line = fill.fill.line;
      s1_op.req.part = fill.fill.part;
      s1_op.req.bucket = fill.fill.bucket;
      s1_op.req.mask = fill.fill.mask;
      s1_op.req.data = fill.fill.data;
      s1_op.fill_idx = fill.fill.idx;
      s1_op.fill_writes = fill_writes;
      s1_op.fill_dirty = fill.fill.dirty;
      s1_op.fill_error = fill.fill.error;
    end else if (grant_swap) begin
      s1_op.src = PSRC_SWAP;
      s1_op.req.op = LREQ_READ;
      s1_op.req.line = swap_line;
      s1_op.req.part = swap_part;
      s1_op.req.bucket = swap_bucket;
    end else if (grant_table) begin
      s1_op.src = PSRC_REPLAY;
      s1_op.req = table_issue_req;
      s1_op.replay_idx = table_issue_idx;
    end else if (grant_walk) begin
      s1_op.src = PSRC_WALK;
      s1_op.walk = walk.slot;
      s1_op.req.line = LINE_ADDR_W'(walk.slot.set);
    end else begin
      s1_op.src = PSRC_NEW;
      s1_op.req = req_in.req;
    end
    s1_set = set_idx_t'(s1_op.req.line[SetW-1:0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_wait <= '0;
    end else if (grant_new || !req_in.valid) begin
      new_wait <= '0;
    end else if (!new_first) begin
      new_wait <= new_wait + 1'b1;
    end
  end

  // normal tag rows
  logic [RowW-1:0] ram_rdata;

  idl_ram_1r1w #(
      .WIDTH(RowW),
      .DEPTH(SETS)
  ) u_tag_ram (
      .clk    (clk),
      .powered(powered),
      .ren    (issue),
      .raddr  (s1_set[SetW-1:0]),
      .rdata  (ram_rdata),
      .wen    (s5_row_write),
      .waddr  (s5_set[SetW-1:0]),
      .wdata  (RowW'(s5_row))
  );

  // stage 2: tag row read
  // the reserve tag row of the group is read here too once reserve storage exists
  tag_row_t s2_row;

  assign s2_row = s2_override ? s2_override_row : tag_row_t'(ram_rdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s2_valid <= issue;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid || s5_hold;
    end
  end

  // the RAM returns the old row for a read in the cycle of its write
  always_ff @(posedge clk) begin
    s2_op <= s1_op;
    s2_set <= s1_set;
    s2_override <= s5_row_write && (s5_set == s1_set);
    s2_override_row <= s5_row;
  end

  // The victim choice takes the partition mask a cycle early. Stage 4 reads the mask
  // again, and a fill whose choice no longer matches goes back to the MSHR.
  always_ff @(posedge clk) begin
    s3_op <= s2_op;
    s3_set <= s2_set;
    s3_alloc_mask <= cfg.alloc_mask[s2_op.req.part];
    s3_row <= (s5_row_write && (s5_set == s2_set)) ? s5_row : s2_row;
  end

  // stage 3: compare and hazard check
  // the reserve row compare (16 entries, tag and member) sits beside the normal one
  tag_row_t s3_row_fwd;
  way_mask_t s3_hit_vec;
  logic s3_mshr_match;
  mshr_idx_t s3_mshr_idx;
  logic s3_mshr_read_ok;
  logic s3_mshr_write_ok;
  logic s3_wbb_match;
  logic [WBB_ENTRIES-1:0] s3_wbb_hit;
  logic s3_wbb_fresh;
  logic s3_older_block;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic s3_mshr_multi;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s3_row_fwd = (s5_row_write && (s5_set == s3_set)) ? s5_row : s3_row;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      s3_hit_vec[w] = s3_row_fwd.way[w].valid &&
          (s3_row_fwd.way[w].tag == s3_op.req.line[LINE_ADDR_W-1:SetW]);
    end
  end

  idl_tag_pipe_hazard u_hazard (
      .line         (s3_op.req.line),
      .mshr_status  (mshr_cmd.status),
      .wbb_status   (wbb_alloc.status),
      .mshr_match   (s3_mshr_match),
      .mshr_idx     (s3_mshr_idx),
      .mshr_read_ok (s3_mshr_read_ok),
      .mshr_write_ok(s3_mshr_write_ok),
      .wbb_match    (s3_wbb_match),
      .wbb_hit      (s3_wbb_hit),
      .mshr_multi   (s3_mshr_multi)
  );

  // an allocation in stage 5 this cycle is not in the status vector yet
  assign s3_wbb_fresh = wbb_alloc.valid && !wbb_alloc.merge &&
      (wbb_alloc.alloc.line == s3_op.req.line);

  // A request that replayed changed nothing but the replay table. A table entry behind it in
  // the pipe that is older, which every entry is against a new request, does not replay on it.
  logic s5_request_replay;
  logic s3_passes_s5;
  logic s4_passes_s5;

  assign s5_request_replay = s5_valid && s5_dec.replay &&
      ((s5_op.src == PSRC_NEW) || (s5_op.src == PSRC_REPLAY));
  assign s3_passes_s5 = s5_request_replay && (s3_op.src == PSRC_REPLAY) &&
      ((s5_op.src == PSRC_NEW) || table_s3_first);
  assign s4_passes_s5 = s5_request_replay && (s4_op.src == PSRC_REPLAY) &&
      ((s5_op.src == PSRC_NEW) || table_s4_first);

  // the op in stage 5 has issued, but the status vectors show it only next cycle
  assign s3_older_block = s5_valid &&
      ((s5_dec.line_effect && !s3_passes_s5 && (s5_op.req.line == s3_op.req.line)) ||
       (s5_dec.victim_valid && (s5_dec.victim_line == s3_op.req.line)));

  // victim of a fill and way of a hit
  way_mask_t s3_invalid_allowed;
  way_t s3_hit_way;
  fill_choice_t s3_choice;

  always_comb begin
    s3_hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (s3_hit_vec[w]) begin
        s3_hit_way = WAY_W'(w);
      end
    end
  end

  always_comb begin
    s3_choice.allowed = s3_alloc_mask & ~s3_lock_ways;
    for (int w = 0; w < NUM_WAYS; w++) begin
      s3_invalid_allowed[w] = s3_choice.allowed[w] && !s3_row_fwd.way[w].valid;
    end
    s3_choice.way = WAY_W'(plru_victim(s3_row_fwd.plru, s3_choice.allowed));
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (s3_invalid_allowed[w]) begin
        s3_choice.way = WAY_W'(w);
      end
    end
    s3_choice.valid = s3_row_fwd.way[s3_choice.way].valid;
    s3_choice.dirty = s3_row_fwd.way[s3_choice.way].dirty;
    s3_choice.line  = LINE_ADDR_W'({s3_row_fwd.way[s3_choice.way].tag, s3_set[SetW-1:0]});
    s3_choice.plru  = plru_touch(s3_row_fwd.plru, s3_choice.way);
  end

  always_ff @(posedge clk) begin
    s4_op <= s3_op;
    s4_set <= s3_set;
    s4_row <= s3_row_fwd;
    s4_hit_vec <= s3_hit_vec;
    s4_hit_way <= s3_hit_way;
    s4_choice <= s3_choice;
    s4_order_block <= table_search_hit || lock_search_hit || s3_older_block;
    s4_older_block <= s3_older_block;
    s4_mshr_match <= s3_mshr_match;
    s4_mshr_idx <= s3_mshr_idx;
    s4_mshr_read_ok <= s3_mshr_read_ok;
    s4_mshr_write_ok <= s3_mshr_write_ok;
    // A walker slot's last write-back leaves stage 5 as the op behind it reaches stage 4,
    // so the op sees that entry only as a fresh allocation at stage 3.
    s4_wbb_match <= s3_wbb_match || s3_wbb_fresh;
    s4_wbb_hit <= s3_wbb_hit;
    s4_wbb_fresh <= s3_wbb_fresh;
  end

  // stage 4: decide and reserve
  tag_row_t s4_row_fwd;
  logic [DA_BANKS-1:0] bank_credit_ok;
  logic [RowW-1:0] s4_new_row_bits;

  assign s4_row_fwd = (s5_row_write && (s5_set == s4_set)) ? s5_row : s4_row;

  // An op in stage 5 changed tags that this op compared in stage 3. A fill or a
  // re-run changes only its own line and its victim, but a walker slot rewrites the
  // whole row, so the op replays rather than acting on a stale hit.
  assign s4_s5_block = s5_valid &&
      ((s5_dec.tag_change && (s5_set == s4_set)) ||
       (s5_dec.line_effect && !s4_passes_s5 && (s5_op.req.line == s4_op.req.line)) ||
       (s5_dec.victim_valid && (s5_dec.victim_line == s4_op.req.line)));

  always_comb begin
    for (int b = 0; b < DA_BANKS; b++) begin
      bank_credit_ok[b] = (bank_credit[b] != '0);
    end
  end

  // write-back buffer room, with the entries that a waiting walker slot has claimed
  logic [WBB_IDX_W:0] wbb_room;
  logic [WBB_IDX_W:0] walk_need;
  logic [WBB_IDX_W:0] walk_held;
  logic [WBB_IDX_W:0] walk_held_new;

  assign wbb_room = wbb_alloc.free_count -
      (WBB_IDX_W + 1)'(s5_valid && s5_dec.wbb_valid && !s5_dec.wbb_merge);

  // A walker slot may still be issuing write-backs at stage 5 while this op is at stages 3
  // and 4, so an allocation of its line in either cycle counts as a match too.
  logic s4_wbb_now;

  assign s4_wbb_now = wbb_alloc.valid && !wbb_alloc.merge && (wbb_alloc.alloc.line == s4_op.req.line);

  // A write-through merges into the open entry of its line, which is the line's youngest
  // and not yet read out. The entries matching the op are claimed so that none of them
  // starts to be read out meanwhile.
  logic [WBB_ENTRIES-1:0] s4_wbb_open;
  logic s4_wbb_merge_ok;
  wbb_idx_t s4_wbb_merge_idx;

  assign s4_wbb_open = s4_wbb_hit & wbb_alloc.open;
  assign wbb_alloc.claim = s4_valid ? s4_wbb_hit : '0;

  always_comb begin
    s4_wbb_merge_idx = '0;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (s4_wbb_open[i]) begin
        s4_wbb_merge_idx = WBB_IDX_W'(i);
      end
    end
    s4_wbb_merge_ok = (s4_wbb_open != '0) && ((s4_wbb_open & (s4_wbb_open - 1'b1)) == '0) &&
        !s4_wbb_fresh && !s4_wbb_now;
  end

  // walker slots: filter, write-backs, admission and the walk unit lock
  way_mask_t s4_walk_covered;
  way_mask_t s4_walk_evict;
  logic [WayEvictW-1:0] s4_way_evict_count;
  logic [DA_BANKS-1:0][WayEvictW-1:0] s4_way_evict_bank;
  logic [EvictCountW-1:0] s4_evict_count;
  logic [DA_BANKS-1:0][EvictCountW-1:0] s4_evict_bank;
  logic s4_walk_room_ok;
  logic s4_walk_mshr_busy;
  logic s4_walk_stale;
  logic unit_locked;

  // Only an install changes a tag, so a walker slot right behind an install into its set
  // replays rather than filter on the old tags.
  assign s4_walk_stale = s5_valid && s5_dec.fill_installed && (s5_set == s4_set);

  idl_tag_pipe_walk #(
      .SETS(SETS)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .walk_base      (walk_base),
      .walk_limit     (walk_limit),
      .walk_buckets   (walk_buckets),
      .s3_ways        (s3_row_fwd.way),
      .s3_set         (s3_set[SetW-1:0]),
      .s3_filter      (s3_op.walk.filter),
      .mshr_status    (mshr_cmd.status),
      .install_flag   (install_flag[MSHR_ENTRIES-1:0]),
      .s4_ways        (s4_row_fwd.way),
      .s4_set         (s4_set[SetW-1:0]),
      .s4_walk        (s4_walk),
      .s4_rsv_row     (s4_op.walk.rsv_row),
      .s4_pass        (s4_dec.pass),
      .s4_replay      (s4_dec.replay),
      .wbb_room       (wbb_room),
      .bank_credit    (bank_credit),
      .request_take   (s4_valid && (s4_op.src == PSRC_REPLAY) && s4_dec.pass && s4_dec.wbb_valid &&
                       !s4_dec.wbb_merge),
      .request_replay (s4_valid && !s4_walk && s4_dec.replay && (wbb_room <= walk_held_new)),
      .covered        (s4_walk_covered),
      .evict          (s4_walk_evict),
      .evict_count    (s4_way_evict_count),
      .evict_bank     (s4_way_evict_bank),
      .room_ok        (s4_walk_room_ok),
      .mshr_busy      (s4_walk_mshr_busy),
      .need           (walk_need),
      .held           (walk_held),
      .held_new       (walk_held_new),
      .unit_locked    (unit_locked)
  );

  // reserve storage
  // The reserve row of the set's group is read beside the normal row, and the reserve
  // unit plans at stage 4 what the op does to it.
  rsv_plan_t rsv_plan;
  logic rsv_room_ok;
  line_addr_t rsv_s5_lines[RSV_ROW_ENTRIES];
  set_idx_t rsv_s5_sets[RSV_ROW_ENTRIES];
  way_t rsv_s5_ways[RSV_ROW_ENTRIES];

  idl_tag_pipe_rsv #(
      .SETS        (SETS),
      .SWAP_ENTRIES(SWAP_ENTRIES)
  ) u_rsv (
      .clk               (clk),
      .rst_n             (rst_n),
      .powered           (powered),
      .enable            (rsv_enable),
      .swap_push         (swap_push),
      .swap_push_req     (s5_op.req),
      .swap_in_pipe      (swap_in_pipe),
      .swap_pop          (grant_swap),
      .swap_valid        (swap_valid),
      .swap_line         (swap_line),
      .swap_part         (swap_part),
      .swap_bucket       (swap_bucket),
      .swap_room         (swap_room),
      .read_en           (issue),
      .read_set          (s1_set),
      .s3_op             (s3_op),
      .s3_place_locked   (s3_place_locked),
      .s3_place_set      (s3_place_set),
      .s3_place_way      (s3_place_way),
      .s4_valid          (s4_valid),
      .s4_op             (s4_op),
      .s4_draining       (cfg.draining[s4_op.req.bucket]),
      .s4_alloc_ok       (cfg.alloc_mask[s4_op.req.part] != '0),
      .s4_normal_hit     (s4_hit_vec != '0),
      .s4_choice         (s4_choice),
      .unit_locked       (unit_locked),
      .s4_commit         (s4_dec.rsv_commit),
      .s4_plan           (rsv_plan),
      .walk_base         (walk_base),
      .walk_limit        (walk_limit),
      .walk_buckets      (walk_buckets),
      .wbb_room          (wbb_room),
      .bank_credit       (bank_credit),
      .s4_way_evict_count(s4_way_evict_count),
      .s4_way_evict_bank (s4_way_evict_bank),
      .s4_evict_count    (s4_evict_count),
      .s4_evict_bank     (s4_evict_bank),
      .walk_room_ok      (rsv_room_ok),
      .s5_hold           (s5_hold),
      .s5_lines          (rsv_s5_lines),
      .s5_sets           (rsv_s5_sets),
      .s5_ways           (rsv_s5_ways)
  );

  idl_tag_pipe_decide #(
      .SETS(SETS)
  ) u_decide (
      .op_valid(s4_valid),
      .op(s4_op),
      .row(RowW'(s4_row_fwd)),
      .hit_vec(s4_hit_vec),
      .hit_way(s4_hit_way),
      .choice(s4_choice),
      .order_block(s4_order_block),
      .s5_block(s4_s5_block),
      .mshr_match(s4_mshr_match),
      .mshr_idx(s4_mshr_idx),
      .mshr_read_ok(s4_mshr_read_ok),
      .mshr_write_ok(s4_mshr_write_ok),
      .batch_member((s4_op.src == PSRC_REPLAY) && table_requeue_member),
      .wbb_match(s4_wbb_match || s4_wbb_now),
      .locked_ways(lock_ways),
      .waiting_ways(lock_waiting),
      .lock_full(lock_full),
      .walk_covered(s4_walk_covered),
      .rsv(rsv_plan),
      .rsv_walk_room_ok(rsv_room_ok),
      .rsv_walk_busy(!lock_empty),
      .swap_room(swap_room),
      .walk_evict(s4_walk_evict),
      .walk_room_ok(s4_walk_room_ok),
      .walk_set_busy((lock_ways != '0) || s4_walk_mshr_busy || s4_walk_stale),
      .alloc_mask(cfg.alloc_mask[s4_op.req.part]),
      .draining(cfg.draining[s4_op.req.bucket]),
      .entry_install(install_flag[s4_op.fill_idx]),
      .mshr_avail    (mshr_cmd.free_count >
                      (MSHR_IDX_W + 1)'(s5_valid && s5_dec.mshr_valid && s5_dec.mshr_alloc)),
      .wbb_avail(wbb_room > ((s4_op.src == PSRC_REPLAY) ? walk_held : walk_held_new)),
      .wbb_merge_ok(s4_wbb_merge_ok),
      .wbb_merge_idx(s4_wbb_merge_idx),
      .bank_credit_ok(bank_credit_ok),
      .read_credit_ok(read_credit != '0),
      .ack_credit_ok(ack_credit != '0),
      .decision(s4_dec),
      .new_row(s4_new_row_bits)
  );

  assign s4_new_row = tag_row_t'(s4_new_row_bits);

  // A batch member that its entry refuses closes the round and waits for the next one. One that
  // replays on a same-line op ahead of it tries again in the same round, because new requests to a
  // hot line pass through the pipe all the time and would otherwise end every round after one target.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_close <= 1'b0;
    end else begin
      batch_close <= s4_valid && s4_dec.replay && (s4_op.src == PSRC_REPLAY) && table_requeue_member &&
          !s4_order_block && !s4_s5_block;
    end
  end

  always_ff @(posedge clk) begin
    batch_close_idx <= table_requeue_batch;
  end

  // credits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < DA_BANKS; b++) begin
        bank_credit[b] <= BankCreditW'(DA_QUEUE_DEPTH);
      end
      read_credit <= ReadCreditW'(READ_CREDITS);
      ack_credit  <= AckCreditW'(ACK_CREDITS);
    end else begin
      for (int b = 0; b < DA_BANKS; b++) begin
        bank_credit[b] <= bank_credit[b] + BankCreditW'(da_cmd.credit[b]) -
            BankCreditW'(s4_valid && s4_dec.take_bank_credit && (s4_dec.da_way[0] == 1'(b))) -
            BankCreditW'(s4_valid && s4_dec.take_move_credit && (s4_dec.da_move_way[0] == 1'(b)) &&
                         (s4_dec.da_way[0] != s4_dec.da_move_way[0])) -
            ((s4_valid && s4_walk && s4_dec.pass) ? BankCreditW'(s4_evict_bank[b]) : '0);
      end
      read_credit <= read_credit + ReadCreditW'(read_credit_return) + ReadCreditW'(atomic_credit_return) -
          ReadCreditW'(s4_valid && s4_dec.take_read_credit);
      ack_credit <= ack_credit + AckCreditW'(ack_credit_return) -
          AckCreditW'(s4_valid && s4_dec.take_ack_credit);
    end
  end

  rsv_mask_t s5_evict_next;
  rsv_mask_t s5_evict_pick;
  logic [EvictCountW-1:0] s4_pass_evicts;

  assign s5_evict_pick = s5_evict_mask & ~(s5_evict_mask - 1'b1);
  assign s5_evict_next = s5_evict_mask & ~s5_evict_pick;
  assign s4_pass_evicts = (s4_valid && s4_dec.pass) ? s4_evict_count : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_evict_count <= '0;
      s5_first <= 1'b0;
    end else if (s5_hold) begin
      s5_evict_count <= s5_evict_count - 1'b1;
      s5_first <= 1'b0;
    end else begin
      s5_evict_count <= (s4_valid && s4_walk) ? s4_pass_evicts : '0;
      s5_first <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_hold) begin
      s5_evict_mask <= s5_evict_next;
      s5_dec.row_write <= 1'b0;
      s5_dec.tag_change <= 1'b0;
    end else begin
      s5_op <= s4_op;
      s5_set <= s4_set;
      s5_dec <= s4_dec;
      s5_row <= s4_new_row;
      s5_evict_mask <= s4_dec.walk_evict;
    end
  end

  // line of the walker write-back in stage 5
  line_addr_t s5_evict_line;
  set_idx_t s5_evict_set;
  way_t s5_evict_way;

  always_comb begin
    s5_evict_line = '0;
    s5_evict_set  = s5_set;
    s5_evict_way  = '0;
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      if (s5_evict_pick[e]) begin
        if (s5_op.walk.rsv_row) begin
          s5_evict_line = rsv_s5_lines[e];
          s5_evict_set  = rsv_s5_sets[e];
          s5_evict_way  = rsv_s5_ways[e];
        end else if (e < NUM_WAYS) begin
          s5_evict_line = LINE_ADDR_W'({s5_row.way[e].tag, s5_set[SetW-1:0]});
          s5_evict_way  = WAY_W'(e);
        end
      end
    end
  end

  assign walk_result_valid = s5_valid && s5_first && (s5_op.src == PSRC_WALK);
  assign walk_result_replay = s5_dec.replay;
  assign walk_evicting = s5_valid && (s5_evict_count != '0);

  // stage 5: write the row and issue
  always_comb begin
    da_cmd.valid = s5_valid && s5_dec.da_valid;
    da_cmd.cmd = '0;
    da_cmd.cmd.op = s5_dec.da_op;
    da_cmd.cmd.set = s5_dec.da_set_valid ? s5_dec.da_set : s5_set;
    da_cmd.cmd.way = s5_dec.da_way;
    da_cmd.cmd.move_set = s5_dec.da_move_set;
    da_cmd.cmd.move_way = s5_dec.da_move_way;
    da_cmd.cmd.line_clean = s5_dec.da_line_clean;
    da_cmd.cmd.wbb = wbb_alloc.alloc_idx;
    da_cmd.cmd.evict_line = s5_dec.victim_line;
    da_cmd.cmd.req = s5_op.req;
    if (walk_evicting) begin
      da_cmd.cmd.set = s5_evict_set;
      da_cmd.cmd.way = s5_evict_way;
      da_cmd.cmd.evict_line = s5_evict_line;
    end

    mshr_cmd.valid = s5_valid && s5_dec.mshr_valid;
    mshr_cmd.cmd.alloc = s5_dec.mshr_alloc;
    mshr_cmd.cmd.idx = s5_dec.mshr_alloc ? mshr_cmd.alloc_idx : s5_dec.mshr_idx;
    mshr_cmd.cmd.install = s5_dec.mshr_install;
    mshr_cmd.cmd.req = s5_op.req;

    wbb_alloc.valid = s5_valid && s5_dec.wbb_valid;
    wbb_alloc.alloc.line = s5_dec.wbb_line;
    wbb_alloc.alloc.data_valid = s5_dec.wbb_data_valid;
    wbb_alloc.alloc.poison = 1'b0;
    wbb_alloc.alloc.writeback = s5_dec.wbb_writeback;
    wbb_alloc.alloc.bucket = s5_op.req.bucket;
    wbb_alloc.alloc.retire_count = s5_dec.wbb_retire_count;
    wbb_alloc.alloc.strobe = s5_dec.wbb_strobe;
    wbb_alloc.alloc.data = s5_op.req.data;
    wbb_alloc.overlay = s5_dec.wbb_overlay;
    wbb_alloc.merge = s5_dec.wbb_merge;
    wbb_alloc.merge_idx = s5_dec.wbb_merge_idx;
    if (walk_evicting) begin
      wbb_alloc.alloc.line   = s5_evict_line;
      wbb_alloc.alloc.bucket = bucket_of(s5_evict_line);
    end

    fill.done_valid = s5_valid && s5_dec.fill_done;
    fill_retry = s5_valid && s5_dec.fill_retry;
    fill.done_idx = s5_op.fill_idx;
    fill.done_installed = s5_dec.fill_installed;

    ack_valid = s5_valid && s5_dec.ack_valid;
    ack = '0;
    ack.rsp.kind = LRSP_WRITE;
    ack.rsp.port = s5_op.req.port;
    ack.rsp.txn = s5_op.req.txn;
    ack.bucket = s5_op.req.bucket;
    ack.retire = s5_dec.ack_retire;

    event_pulse = '0;
    event_pulse[EVT_DIRECT_HIT] = s5_valid && s5_dec.event_hit;
    event_pulse[EVT_MISS] = s5_valid && s5_dec.event_miss;
    event_pulse[EVT_EVICT] = s5_valid && s5_dec.event_evict;
    event_pulse[EVT_INDIRECT_HIT] = s5_valid && s5_dec.event_indirect;
    event_pulse[EVT_SWAP] = s5_valid && s5_dec.event_swap;
    event_pulse[EVT_MOVE] = s5_valid && s5_dec.event_move;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_retire_valid <= 1'b0;
    end else begin
      // an atomic retires with its answer instead
      merge_retire_valid <= lock_merge_match && !da_merge.done.replay &&
          (da_merge.done.req.op != LREQ_ATOMIC);
    end
  end

  always_ff @(posedge clk) begin
    merge_retire_bucket <= da_merge.done.req.bucket;
  end

  // install flag of every MSHR entry, kept from its allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_flag <= '0;
    end else if (mshr_cmd.valid && s5_dec.mshr_alloc) begin
      install_flag[mshr_cmd.alloc_idx] <= s5_dec.mshr_install;
    end
  end

  // busy until every credit is home, so that the array and the response path are empty too
  logic credits_home;

  always_comb begin
    credits_home = (read_credit == ReadCreditW'(READ_CREDITS)) &&
        (ack_credit == AckCreditW'(ACK_CREDITS));
    for (int b = 0; b < DA_BANKS; b++) begin
      if (bank_credit[b] != BankCreditW'(DA_QUEUE_DEPTH)) begin
        credits_home = 1'b0;
      end
    end
  end

  assign busy = s2_valid || s3_valid || s4_valid || s5_valid || !table_empty || !ecc_empty ||
      swap_valid || !lock_empty || !credits_home;

endmodule
