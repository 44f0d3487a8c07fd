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
    output logic      [(1<<MSHR_IDX_W)-1:0] batch_open,
    input  logic      [(1<<MSHR_IDX_W)-1:0] batch_ready,
    input  logic      [(1<<MSHR_IDX_W)-1:0] batch_drop,
    output logic                            batch_close,
    output mshr_idx_t                       batch_close_idx,

    // write acknowledgements into the response arbiter
    output logic       ack_valid,
    output slice_rsp_t ack,
    input  logic       read_credit_return,
    input  logic       ack_credit_return,

    // reads and atomics toward the response slots, atomics that give their slot back, and the ports
    // with a slot for one more
    output logic                 read_take,
    output port_idx_t            read_take_port,
    output logic                 read_cancel,
    output port_idx_t            read_cancel_port,
    input  logic [NUM_PORTS-1:0] read_room,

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
  localparam int unsigned EvictCountW = $clog2(RSV_ROW_ENTRIES + 1);
  localparam int unsigned WayEvictW = $clog2(NUM_WAYS + 1);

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

  // stage 1
  logic grant_ecc;
  logic grant_fill;
  logic grant_swap;
  logic grant_table;
  logic grant_walk;
  logic grant_new;
  logic issue;
  pipe_op_t s1_op;
  set_idx_t s1_set;
  logic s4_walk;

  // stages 2 and 3
  logic s2_valid;
  pipe_op_t s2_op;
  set_idx_t s2_set;
  logic s3_valid;
  pipe_op_t s3_op;
  set_idx_t s3_set;
  // the walk filter reads the ways of the row, not its tree bits, and the bound checker
  // alone reads the multiple match
  /* verilator lint_off UNUSEDSIGNAL */
  tag_row_t s3_row_fwd;
  logic s3_mshr_multi;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 4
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

  // stage 5
  logic s5_valid;
  set_idx_t s5_set;
  // stage 5 reads only the fields that it issues
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_op_t s5_op;
  pipe_decision_t s5_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  tag_row_t s5_row;
  logic [EvictCountW-1:0] s5_evict_count;
  logic s5_row_write;

  // resource counters
  logic [BankCreditW-1:0] bank_credit[DA_BANKS];
  logic [ReadCreditW-1:0] read_credit;
  logic [AckCreditW-1:0] ack_credit;
  logic [(1<<MSHR_IDX_W)-1:0] install_flag;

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

  assign ecc_push = da_merge.valid && da_merge.done.replay;

  // an atomic sent back by its ECC result gets no array answer, so its read credit comes home here
  logic atomic_credit_return;

  assign atomic_credit_return = ecc_push && (da_merge.done.req.op == LREQ_ATOMIC);
  assign ecc_push_data = '{
          req: da_merge.done.req,
          way: da_merge.done.way,
          lock_idx: da_merge.done.lock_idx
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

  // a walker slot's write-backs entering the buffer, seen from stage 3
  logic walk_fresh_s3;

  // write-back buffer room, the room left to walker slots under their cap, and the entries
  // held for a waiting walker slot
  logic [WBB_IDX_W:0] wbb_room;
  logic [WBB_IDX_W:0] walk_room;
  logic [WBB_IDX_W:0] walk_share;
  logic [WBB_IDX_W:0] walk_need;
  logic [WBB_IDX_W:0] walk_held;
  logic [WBB_IDX_W:0] walk_held_new;
  logic walk_keep_oldest;
  logic table_wbb_waiting;
  logic table_s4_wbb_first;
  logic s4_wbb_first;
  logic [WBB_IDX_W:0] s4_wbb_held;

  // entries the op in stage 4 must leave to the walker slot and to older waiting requests
  assign s4_wbb_first = (s4_op.src == PSRC_REPLAY) && table_s4_wbb_first;
  assign s4_wbb_held = ((s4_op.src == PSRC_REPLAY) ? walk_held : walk_held_new) +
      (WBB_IDX_W + 1)'(walk_keep_oldest && !s4_wbb_first);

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

  // The bucket's draining bit and the partition's mask that stage 4 decides on are taken from the
  // configuration at stage 3, so the 256-way bucket select lies between stages and not on the stage
  // 4 decision. A change reaches stage 4 a cycle later: one of the register stages that the draining
  // mask may pass on its way to the slices, and the mask of the cycle in which the op's tags are
  // compared.
  // The slice's reserve enable is taken the same way.
  logic s4_draining;
  way_mask_t s4_alloc_mask;
  logic s4_rsv_enable;

  always_ff @(posedge clk) begin
    s4_draining   <= cfg.draining[s3_op.req.bucket];
    s4_alloc_mask <= cfg.alloc_mask[s3_op.req.part];
    s4_rsv_enable <= rsv_enable;
  end

  // A request that replayed on the op just ahead of it returns after one cycle, because that
  // op has settled by the time it is back at stage 4. The one cycle keeps it pending while a
  // younger entry of its line, issued just behind it, searches the table at stage 3.
  idl_tag_pipe_replay #(
      .ENTRIES(REPLAY_ENTRIES),
      .DELAY  (REPLAY_DELAY)
  ) u_replay (
      .clk(clk),
      .rst_n(rst_n),
      .search_line(s3_op.req.line),
      .search_from_table(s3_op.src == PSRC_REPLAY),
      .search_idx(s3_op.replay_idx),
      .search_hit(table_search_hit),
      .ahead_idx(s5_op.replay_idx),
      .s3_idx(s3_op.replay_idx),
      .s4_idx(s4_op.replay_idx),
      .s3_before_ahead(table_s3_first),
      .s4_before_ahead(table_s4_first),
      .insert_offer(s4_valid && (s4_op.src == PSRC_NEW)),
      .insert(s4_valid && s4_dec.replay && (s4_op.src == PSRC_NEW)),
      .insert_req(s4_op.req),
      .requeue(s4_valid && s4_dec.replay && (s4_op.src == PSRC_REPLAY)),
      .requeue_idx(s4_op.replay_idx),
      .requeue_now(s4_older_block || s4_s5_block),
      .release_entry(s4_valid && s4_dec.pass && (s4_op.src == PSRC_REPLAY)),
      .release_idx(s4_op.replay_idx),
      .requeue_member(table_requeue_member),
      .requeue_batch(table_requeue_batch),
      .insert_wbb_wait(wbb_room <= s4_wbb_held),
      .requeue_wbb_wait(wbb_room <= s4_wbb_held),
      .wbb_waiting(table_wbb_waiting),
      .s4_wbb_first(table_s4_wbb_first),
      .batch_mark       (s4_valid && (s4_op.src == PSRC_FILL) && s4_dec.fill_done &&
                         !s4_dec.fill_installed),
      .batch_mark_idx(s4_op.fill_idx),
      .batch_join(s4_mshr_match && !s4_mshr_read_ok &&
                  (s4_draining || (s4_alloc_mask == '0))),
      .batch_join_idx(s4_mshr_idx),
      .batch_drop(batch_drop),
      .batch_ready(batch_ready),
      .batch_open(batch_open),
      .issue_valid(table_issue_valid),
      .issue_req(table_issue_req),
      .issue_idx(table_issue_idx),
      .issue_take(grant_table),
      .count(table_count),
      .empty(table_empty)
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
  rsv_mask_t lock_rsv_entries;
  logic [LOCK_IDX_W-1:0] lock_alloc_idx;

  idl_tag_pipe_lock #(
      .ENTRIES(LOCK_ENTRIES),
      .SETS   (SETS)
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
      .rsv_locked       (lock_rsv_entries),
      .alloc            (s4_valid && s4_dec.lock_alloc),
      .alloc_line       (s4_op.req.line),
      .alloc_set        (s4_dec.da_set_valid ? s4_dec.da_set : s4_set),
      .alloc_way        (s4_dec.da_way),
      .alloc_idx        (lock_alloc_idx),
      .place_set        (s3_place_set),
      .place_way        (s3_place_way),
      .place_locked     (s3_place_locked),
      .merge_valid      (da_merge.valid),
      .merge_idx        (da_merge.done.lock_idx),
      .merge_replay     (da_merge.done.replay),
      .merge_line       (da_merge.done.req.line),
      .merge_set        (da_merge.done.set),
      .merge_way        (da_merge.done.way),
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
  logic swap_request_ok;
  logic [1:0] swap_in_pipe;
  logic [1:0] request_in_pipe;

  assign swap_push = s5_valid && (s5_dec.swap_push || s5_dec.swap_requeue);

  // stage 1: admission and arbitration
  idl_tag_pipe_arb #(
      .SETS          (SETS),
      .REPLAY_ENTRIES(REPLAY_ENTRIES),
      .NEW_SHARE     (NEW_SHARE)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .ecc_valid      (!ecc_empty),
      .ecc_req        (ecc_head.req),
      .ecc_way        (ecc_head.way),
      .ecc_lock_idx   (ecc_head.lock_idx),
      .fill_valid     (fill.valid),
      .fill           (fill.fill),
      .fill_writes    (fill_writes),
      .swap_valid     (swap_valid),
      .swap_line      (swap_line),
      .swap_part      (swap_part),
      .swap_bucket    (swap_bucket),
      .swap_request_ok(swap_request_ok),
      .table_valid    (table_issue_valid),
      .table_req      (table_issue_req),
      .table_idx      (table_issue_idx),
      .table_count    (table_count),
      .walk_valid     (walk.valid),
      .walk_slot      (walk.slot),
      .req_valid      (req_in.valid),
      .req            (req_in.req),
      .s2_valid       (s2_valid),
      .s2_op          (s2_op),
      .s2_set         (s2_set),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s4_valid       (s4_valid),
      .s4_op          (s4_op),
      .s5_valid       (s5_valid),
      .s5_line        (s5_op.req.line),
      .s5_evict_count (s5_evict_count),
      .walk_share     (walk_share),
      .mshr_free      (mshr_cmd.free_count),
      .wbb_free       (wbb_alloc.free_count),
      .bank_credit    (bank_credit),
      .grant_ecc      (grant_ecc),
      .grant_fill     (grant_fill),
      .grant_swap     (grant_swap),
      .grant_table    (grant_table),
      .grant_walk     (grant_walk),
      .grant_new      (grant_new),
      .issue          (issue),
      .s1_op          (s1_op),
      .s1_set         (s1_set),
      .s4_walk        (s4_walk),
      .swap_in_pipe   (swap_in_pipe),
      .request_in_pipe(request_in_pipe)
  );

  assign ecc_pop = grant_ecc;
  assign fill.ready = grant_fill;
  assign walk.ready = grant_walk;
  assign req_in.ready = grant_new;

  // stages 2 and 3: tag row read, compare and hazard check
  // A request that replayed changed nothing but the replay table. A table entry behind it in
  // the pipe that is older, which every entry is against a new request, does not replay on it.
  logic s5_request_replay;
  logic s4_passes_s5;

  assign s5_request_replay = s5_valid && s5_dec.replay &&
      ((s5_op.src == PSRC_NEW) || (s5_op.src == PSRC_REPLAY));
  assign s4_passes_s5 = s5_request_replay && (s4_op.src == PSRC_REPLAY) &&
      ((s5_op.src == PSRC_NEW) || table_s4_first);

  idl_tag_pipe_lookup #(
      .SETS(SETS)
  ) u_lookup (
      .clk              (clk),
      .rst_n            (rst_n),
      .powered          (powered),
      .issue            (issue),
      .s1_op            (s1_op),
      .s1_set           (s1_set),
      .alloc_mask       (cfg.alloc_mask),
      .s3_set           (s3_set),
      .s3_lock_ways     (s3_lock_ways),
      .s5_row_write     (s5_row_write),
      .s5_set           (s5_set),
      .s5_row           (RowW'(s5_row)),
      .s5_valid         (s5_valid),
      .s5_line          (s5_op.req.line),
      .s5_line_effect   (s5_dec.line_effect),
      .s5_victim_valid  (s5_dec.victim_valid),
      .s5_victim_line   (s5_dec.victim_line),
      .s5_request_replay(s5_request_replay),
      .s5_from_new      (s5_op.src == PSRC_NEW),
      .mshr_status      (mshr_cmd.status),
      .wbb_status       (wbb_alloc.status),
      .wbb_fresh_valid  (wbb_alloc.valid && !wbb_alloc.merge),
      .wbb_fresh_line   (wbb_alloc.alloc.line),
      .wbb_fresh_walk   (walk_fresh_s3),
      .table_search_hit (table_search_hit),
      .table_s3_first   (table_s3_first),
      .lock_search_hit  (lock_search_hit),
      .s2_valid         (s2_valid),
      .s2_op            (s2_op),
      .s2_set           (s2_set),
      .s3_valid         (s3_valid),
      .s3_op            (s3_op),
      .s3_row_fwd       (s3_row_fwd),
      .s3_mshr_multi    (s3_mshr_multi),
      .s4_valid         (s4_valid),
      .s4_op            (s4_op),
      .s4_set           (s4_set),
      .s4_row           (s4_row),
      .s4_hit_vec       (s4_hit_vec),
      .s4_hit_way       (s4_hit_way),
      .s4_choice        (s4_choice),
      .s4_order_block   (s4_order_block),
      .s4_older_block   (s4_older_block),
      .s4_mshr_match    (s4_mshr_match),
      .s4_mshr_idx      (s4_mshr_idx),
      .s4_mshr_read_ok  (s4_mshr_read_ok),
      .s4_mshr_write_ok (s4_mshr_write_ok),
      .s4_wbb_match     (s4_wbb_match),
      .s4_wbb_hit       (s4_wbb_hit),
      .s4_wbb_fresh     (s4_wbb_fresh)
  );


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

  // write-back buffer room, after the allocations of the op in stage 5
  logic [WBB_IDX_W:0] walk_held_count;
  logic [WBB_IDX_W:0] walk_cap_left;

  assign wbb_room = wbb_alloc.free_count -
      (WBB_IDX_W + 1)'(s5_valid && s5_dec.wbb_valid && !s5_dec.wbb_merge) -
      (WBB_IDX_W + 1)'(s5_evict_count);

  // Walker slots hold at most WBB_WALK_CAP entries at once, so that evictions and write-throughs
  // always find one.
  assign walk_held_count = wbb_alloc.walk_count + (WBB_IDX_W + 1)'(s5_evict_count);
  assign walk_cap_left = (walk_held_count < (WBB_IDX_W + 1)'(WBB_WALK_CAP)) ?
      (WBB_IDX_W + 1)'(WBB_WALK_CAP) - walk_held_count : '0;
  assign walk_room = (walk_cap_left < wbb_room) ? walk_cap_left : wbb_room;
  assign walk_share = (walk_cap_left < (WBB_IDX_W + 1)'(RSV_ROW_ENTRIES)) ? walk_cap_left :
      (WBB_IDX_W + 1)'(RSV_ROW_ENTRIES);

  // An allocation at stage 5 is not in the status vector until the next cycle, so an op at
  // stage 3 or 4 matches it here. A walker slot's write-backs are matched by their set, or by
  // their group for a reserve row, because they are lines of that set or group.
  localparam int unsigned FreshGroupW = (SetW > 2) ? SetW - 2 : 1;

  // only the group bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic walk_covers(set_idx_t set, set_idx_t walk_set, logic rsv_row);
    if (rsv_row) begin
      return (SetW > 2) ? (set[FreshGroupW-1:0] == walk_set[FreshGroupW-1:0]) : 1'b1;
    end
    return set[SetW-1:0] == walk_set[SetW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic s4_wbb_now;

  assign walk_fresh_s3 = wbb_alloc.walk_valid && walk_covers(s3_set, s5_set, s5_op.walk.rsv_row);
  assign s4_wbb_now = (wbb_alloc.valid && !wbb_alloc.merge && (wbb_alloc.alloc.line == s4_op.req.line)) ||
      (wbb_alloc.walk_valid && walk_covers(s4_set, s5_set, s5_op.walk.rsv_row));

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
      .clk(clk),
      .rst_n(rst_n),
      .walk_base(walk_base),
      .walk_limit(walk_limit),
      .walk_buckets(walk_buckets),
      .s3_ways(s3_row_fwd.way),
      .s3_set(s3_set[SetW-1:0]),
      .s3_filter(s3_op.walk.filter),
      .mshr_status(mshr_cmd.status),
      .install_flag(install_flag[MSHR_ENTRIES-1:0]),
      .s4_ways(s4_row_fwd.way),
      .s4_set(s4_set[SetW-1:0]),
      .s4_walk(s4_walk),
      .s4_rsv_row(s4_op.walk.rsv_row),
      .s4_pass(s4_dec.pass),
      .s4_replay(s4_dec.replay),
      .wbb_room(walk_room),
      .bank_credit(bank_credit),
      .slot_evict_count(s4_evict_count),
      .requests_waiting(table_wbb_waiting),
      .request_first(s4_valid && s4_wbb_first),
      .request_take   (s4_valid && s4_wbb_first && s4_dec.pass && s4_dec.wbb_valid && !s4_dec.wbb_merge),
      .covered(s4_walk_covered),
      .evict(s4_walk_evict),
      .evict_count(s4_way_evict_count),
      .evict_bank(s4_way_evict_bank),
      .room_ok(s4_walk_room_ok),
      .mshr_busy(s4_walk_mshr_busy),
      .need(walk_need),
      .held(walk_held),
      .held_new(walk_held_new),
      .keep_oldest(walk_keep_oldest),
      .unit_locked(unit_locked)
  );

  // reserve storage
  // The reserve row of the set's group is read beside the normal row, and the reserve
  // unit plans at stage 4 what the op does to it.
  rsv_plan_t rsv_plan;
  logic rsv_room_ok;
  rsv_mask_t rsv_walk_covered;
  line_addr_t rsv_s5_lines[RSV_ROW_ENTRIES];

  idl_tag_pipe_rsv #(
      .SETS        (SETS),
      .SWAP_ENTRIES(SWAP_ENTRIES)
  ) u_rsv (
      .clk               (clk),
      .rst_n             (rst_n),
      .powered           (powered),
      .enable            (s4_rsv_enable),
      .swap_push         (swap_push),
      .swap_push_req     (s5_op.req),
      .swap_in_pipe      (swap_in_pipe),
      .request_in_pipe   (request_in_pipe),
      .swap_pop          (grant_swap),
      .swap_valid        (swap_valid),
      .swap_line         (swap_line),
      .swap_part         (swap_part),
      .swap_bucket       (swap_bucket),
      .swap_room         (swap_room),
      .swap_request_ok   (swap_request_ok),
      .read_en           (issue),
      .read_set          (s1_set),
      .s3_op             (s3_op),
      .s3_place_locked   (s3_place_locked),
      .s3_place_set      (s3_place_set),
      .s3_place_way      (s3_place_way),
      .s4_valid          (s4_valid),
      .s4_op             (s4_op),
      .s4_draining       (s4_draining),
      .s4_alloc_ok       (s4_alloc_mask != '0),
      .s4_normal_hit     (s4_hit_vec != '0),
      .s4_choice         (s4_choice),
      .unit_locked       (unit_locked),
      .s4_commit         (s4_dec.rsv_commit),
      .s4_plan           (rsv_plan),
      .walk_base         (walk_base),
      .walk_limit        (walk_limit),
      .walk_buckets      (walk_buckets),
      .wbb_room          (walk_room),
      .bank_credit       (bank_credit),
      .s4_way_evict_count(s4_way_evict_count),
      .s4_way_evict_bank (s4_way_evict_bank),
      .s4_evict_count    (s4_evict_count),
      .s4_evict_bank     (s4_evict_bank),
      .walk_room_ok      (rsv_room_ok),
      .walk_covered      (rsv_walk_covered),
      .s5_lines          (rsv_s5_lines)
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
      .rsv_walk_busy((lock_rsv_entries & rsv_walk_covered) != '0),
      .swap_room(swap_room),
      .walk_evict(s4_walk_evict),
      .walk_room_ok(s4_walk_room_ok),
      .walk_set_busy(((lock_ways & s4_walk_covered) != '0) || s4_walk_mshr_busy || s4_walk_stale),
      .alloc_mask(s4_alloc_mask),
      .draining(s4_draining),
      .entry_install(install_flag[s4_op.fill_idx]),
      .mshr_avail    (mshr_cmd.free_count >
                      (MSHR_IDX_W + 1)'(s5_valid && s5_dec.mshr_valid && s5_dec.mshr_alloc)),
      .wbb_avail(wbb_room > s4_wbb_held),
      .wbb_merge_ok(s4_wbb_merge_ok),
      .wbb_merge_idx(s4_wbb_merge_idx),
      .bank_credit_ok(bank_credit_ok),
      .read_credit_ok((read_credit != '0) && read_room[s4_op.req.port]),
      .ack_credit_ok(ack_credit != '0),
      .decision(s4_dec),
      .new_row(s4_new_row_bits)
  );

  // A batch member that its entry refuses closes the round and waits for the next one. One that
  // replays on a same-line op ahead of it tries again in the same round, because new requests to a
  // hot line pass through the pipe all the time and would otherwise end every round after one target.
  // A table request that is no member closes a reopened round that refuses it as well, because the
  // members younger than it wait for it by line order and would never reach the entry. The entry
  // must have been gathering with room at stage 3 too, so that a refusal on a status that changed
  // since does not end a round that has only just reopened.
  logic s4_round_refused;

  assign s4_round_refused = s4_mshr_match && s4_mshr_read_ok && batch_ready[s4_mshr_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_close <= 1'b0;
    end else begin
      batch_close <= s4_valid && s4_dec.replay && (s4_op.src == PSRC_REPLAY) &&
          (table_requeue_member || s4_round_refused) && !s4_order_block && !s4_s5_block;
    end
  end

  always_ff @(posedge clk) begin
    batch_close_idx <= table_requeue_member ? table_requeue_batch : s4_mshr_idx;
  end

  // credits
  assign read_take = s4_valid && s4_dec.take_read_credit;
  assign read_take_port = s4_op.req.port;
  assign read_cancel = atomic_credit_return;
  assign read_cancel_port = da_merge.done.req.port;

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
            BankCreditW'(s4_valid && s4_walk && s4_dec.pass && (s4_evict_bank[b] != '0));
      end
      read_credit <= read_credit + ReadCreditW'(read_credit_return) + ReadCreditW'(atomic_credit_return) -
          ReadCreditW'(s4_valid && s4_dec.take_read_credit);
      ack_credit <= ack_credit + AckCreditW'(ack_credit_return) -
          AckCreditW'(s4_valid && s4_dec.take_ack_credit);
    end
  end

  // stage 5: write the row and issue
  logic [RowW-1:0] s5_row_bits;

  assign s5_row = tag_row_t'(s5_row_bits);

  idl_tag_pipe_issue #(
      .SETS(SETS)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .s4_valid           (s4_valid),
      .s4_op              (s4_op),
      .s4_set             (s4_set),
      .s4_dec             (s4_dec),
      .s4_new_row         (s4_new_row_bits),
      .s4_walk            (s4_walk),
      .s4_evict_count     (s4_evict_count),
      .s4_lock_idx        (lock_alloc_idx),
      .rsv_lines          (rsv_s5_lines),
      .mshr_alloc_idx     (mshr_cmd.alloc_idx),
      .wbb_alloc_idx      (wbb_alloc.alloc_idx),
      .wbb_walk_idx       (wbb_alloc.walk_idx),
      .s5_valid           (s5_valid),
      .s5_op              (s5_op),
      .s5_set             (s5_set),
      .s5_dec             (s5_dec),
      .s5_row             (s5_row_bits),
      .s5_row_write       (s5_row_write),
      .s5_evict_count     (s5_evict_count),
      .walk_result_valid  (walk_result_valid),
      .walk_result_replay (walk_result_replay),
      .walk_evicting      (walk_evicting),
      .da_valid           (da_cmd.valid),
      .da_cmd             (da_cmd.cmd),
      .mshr_valid         (mshr_cmd.valid),
      .mshr_cmd           (mshr_cmd.cmd),
      .wbb_valid          (wbb_alloc.valid),
      .wbb_alloc          (wbb_alloc.alloc),
      .wbb_merge          (wbb_alloc.merge),
      .wbb_merge_idx      (wbb_alloc.merge_idx),
      .wbb_walk_valid     (wbb_alloc.walk_valid),
      .wbb_walk_mask      (wbb_alloc.walk_mask),
      .wbb_walk_lines     (wbb_alloc.walk_lines),
      .fill_done_valid    (fill.done_valid),
      .fill_done_idx      (fill.done_idx),
      .fill_done_installed(fill.done_installed),
      .fill_retry         (fill_retry),
      .ack_valid          (ack_valid),
      .ack                (ack),
      .event_pulse        (event_pulse)
  );


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_retire_valid <= 1'b0;
    end else begin
      // an atomic retires with its answer instead
      merge_retire_valid <= da_merge.valid && !da_merge.done.replay &&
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
