module idl_tag_pipe_decide
  import idl_pkg::*;
  import idl_tag_pipe_pkg::*;
  import idl_rsv_store_pkg::*;
#(
    parameter  int unsigned SETS = 1024,
    localparam int unsigned SetW = $clog2(SETS),
    localparam int unsigned TagW = LINE_ADDR_W - SetW,
    localparam int unsigned RowW = NUM_WAYS * (TagW + 2) + PLRU_W
) (
    input logic                    op_valid,
    // the fields of the earlier stages pass through unread
    /* verilator lint_off UNUSEDSIGNAL */
    input pipe_op_t                op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [RowW-1:0] row,
    input way_mask_t               hit_vec,
    input way_t                    hit_way,
    input fill_choice_t            choice,

    // hazards
    input logic order_block,
    input logic s5_block,
    input logic mshr_match,
    input mshr_idx_t mshr_idx,
    input logic mshr_read_ok,
    input logic mshr_write_ok,
    input logic batch_member,
    input logic wbb_match,
    input way_mask_t locked_ways,
    input way_mask_t waiting_ways,
    input logic lock_full,

    // walker slot: covered ways, dirty covered ways to write back, and its admission
    input way_mask_t walk_covered,
    input way_mask_t walk_evict,
    input logic      walk_room_ok,
    input logic      walk_set_busy,

    // reserve storage: the plan of its row, a reserve-row walker slot's admission, and room
    // for a swap op
    // the entry number and row write are for the reserve unit itself
    /* verilator lint_off UNUSEDSIGNAL */
    input rsv_plan_t rsv,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      rsv_walk_room_ok,
    input logic      rsv_walk_busy,
    input logic      swap_room,

    // configuration
    input way_mask_t alloc_mask,
    input logic      draining,
    input logic      entry_install,

    // resources
    input logic mshr_avail,
    input logic wbb_avail,
    input logic wbb_merge_ok,
    input wbb_idx_t wbb_merge_idx,
    input logic [DA_BANKS-1:0] bank_credit_ok,
    input logic read_credit_ok,
    input logic ack_credit_ok,

    output pipe_decision_t            decision,
    output logic           [RowW-1:0] new_row
);

  typedef struct packed {
    logic valid;
    logic dirty;
    logic [TagW-1:0] tag;
  } tag_entry_t;

  typedef struct packed {
    tag_entry_t [NUM_WAYS-1:0] way;
    logic [PLRU_W-1:0] plru;
  } tag_row_t;

  tag_row_t row_in;
  tag_row_t row_out;

  logic is_request;
  logic is_read;
  logic is_write;
  logic is_atomic;
  logic full_write;
  logic through_array;
  logic hit_any;
  logic hit_dirty;
  logic no_alloc;
  logic fetch;
  logic [TagW-1:0] op_tag;

  way_mask_t fill_allowed;
  logic fill_may_install;
  logic fill_install;
  logic fill_wait_lock;
  logic choice_stale;

  assign row_in = tag_row_t'(row);
  assign new_row = RowW'(row_out);
  assign op_tag = op.req.line[LINE_ADDR_W-1:SetW];

  assign is_request = (op.src == PSRC_NEW) || (op.src == PSRC_REPLAY);
  assign is_read = (op.req.op == LREQ_READ);
  assign is_write = (op.req.op == LREQ_WRITE);
  assign is_atomic = (op.req.op == LREQ_ATOMIC);
  assign full_write = (op.req.op == LREQ_WRITE) && (&op.req.mask);
  assign no_alloc = (alloc_mask == '0) || draining;
  assign fetch = is_read || !full_write;
  assign hit_any = |hit_vec;

  // the dirty bits are padded to a power of two, so any way number reads a defined bit
  logic [(1<<WAY_W)-1:0] dirty_bits;

  always_comb begin
    dirty_bits = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      dirty_bits[w] = row_in.way[w].dirty;
    end
  end

  assign hit_dirty = dirty_bits[hit_way];

  // an indirect hit is served where the line sits, from either bank
  logic rsv_bank;
  logic move_banks_ok;

  assign rsv_bank = rsv.entry_way[0];
  assign move_banks_ok = bank_credit_ok[choice.way[0]] && bank_credit_ok[rsv_bank];

  // location of a hit line, its normal way or its reserve entry
  logic loc_set_valid;
  set_idx_t loc_set;
  way_t loc_way;
  logic loc_dirty;
  logic loc_bank;

  assign loc_set_valid = !hit_any;
  assign loc_set = hit_any ? '0 : rsv.entry_set;
  assign loc_way = hit_any ? hit_way : rsv.entry_way;
  assign loc_dirty = hit_any ? hit_dirty : rsv.entry_dirty;
  assign loc_bank = hit_any ? hit_way[0] : rsv_bank;

  // a draining write to a dirty line sends the whole line, so the array supplies the rest
  assign through_array = loc_dirty && !full_write;

  // line read out of the array into the write-back buffer
  function automatic pipe_decision_t array_evict(pipe_decision_t d, logic set_valid, set_idx_t set,
                                                 way_t way);
    d.da_valid = 1'b1;
    d.da_op = DA_EVICT;
    d.da_set_valid = set_valid;
    d.da_set = set;
    d.da_way = way;
    d.take_bank_credit = 1'b1;
    return d;
  endfunction

  // whole-line write-back of a dirty line
  function automatic pipe_decision_t write_back(pipe_decision_t d, line_addr_t line,
                                                logic set_valid, set_idx_t set, way_t way);
    d = array_evict(d, set_valid, set, way);
    d.wbb_valid = 1'b1;
    d.wbb_writeback = 1'b1;
    d.wbb_line = line;
    d.wbb_strobe = '1;
    return d;
  endfunction

  // a draining write or atomic keeps the line it hit, in its normal way or its reserve entry
  function automatic pipe_decision_t keep_hit(pipe_decision_t d, logic normal);
    if (normal) begin
      d.event_hit = 1'b1;
      d.row_write = 1'b1;
    end else begin
      d.event_indirect = 1'b1;
      d.rsv_commit = 1'b1;
      d.swap_push = rsv.swap_wanted && swap_room;
    end
    return d;
  endfunction

  function automatic tag_row_t clean_way(tag_row_t r, logic normal, way_t way,
                                         logic [PLRU_W-1:0] plru);
    if (normal) begin
      r.plru = plru_touch(plru, way);
      r.way[way].dirty = 1'b0;
    end
    return r;
  endfunction

  // The victim was chosen at stage 3. A mask or lock change since then sends the
  // fill back to the MSHR, which presents it again.
  assign fill_allowed = alloc_mask & ~locked_ways;
  assign fill_may_install = entry_install && !draining && !op.fill_error;
  assign fill_install = fill_may_install && (fill_allowed != '0);

  // Every allowed way is locked. A lock that waits for its merge report ends on its
  // own, so the fill comes back for it. A lock that waits for a re-run may need this
  // very MSHR entry to free, so the fill gives up and leaves the line out.
  assign fill_wait_lock = fill_may_install && (fill_allowed == '0) &&
      ((alloc_mask & locked_ways & ~waiting_ways) != '0);
  assign choice_stale = (fill_allowed != choice.allowed);

  always_comb begin
    decision = '0;
    row_out  = row_in;

    priority case (1'b1)
      !op_valid: begin
      end

      // new requests and replays
      is_request: begin
        if (order_block || s5_block || rsv.replay) begin
          decision.replay = 1'b1;
        end else if (mshr_match && is_atomic) begin
          // An atomic joins only a reopened entry that waited for it and has no read yet, and
          // otherwise waits for the entry to finish.
          if (batch_member && mshr_write_ok) begin
            decision.pass = 1'b1;
            decision.mshr_valid = 1'b1;
            decision.mshr_idx = mshr_idx;
            decision.event_miss = 1'b1;
          end else begin
            decision.replay = 1'b1;
          end
        end else if (mshr_match) begin
          if (is_read ? mshr_read_ok : (mshr_write_ok && ack_credit_ok)) begin
            decision.pass = 1'b1;
            decision.mshr_valid = 1'b1;
            decision.mshr_idx = mshr_idx;
            decision.ack_valid = !is_read;
            decision.take_ack_credit = !is_read;
            decision.event_miss = 1'b1;
          end else begin
            decision.replay = 1'b1;
          end
        end else if ((hit_any || rsv.indirect_hit) && draining && is_write) begin
          // The line stays valid and becomes clean, and memory takes the write. A partial write to a
          // clean line keeps the ECC lock and retires at its result, so its write-through is not
          // counted; the invalidating walk cannot pass the locked set before it. A partial write
          // to a dirty line has the array send its merged line and retires once it is there.
          if (!bank_credit_ok[loc_bank] || !ack_credit_ok ||
              (full_write ? !(wbb_avail || wbb_merge_ok) :
                            (!wbb_avail || (!loc_dirty && lock_full)))) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision = keep_hit(decision, hit_any);
            row_out = clean_way(row_out, hit_any, hit_way, row_in.plru);
            decision.da_valid = 1'b1;
            decision.da_op = full_write ? DA_WRITE : DA_MERGE;
            decision.da_set_valid = loc_set_valid;
            decision.da_set = loc_set;
            decision.da_way = loc_way;
            decision.da_line_clean = !full_write && !loc_dirty;
            decision.da_through = through_array;
            decision.take_bank_credit = 1'b1;
            decision.lock_alloc = !full_write && !loc_dirty;
            decision.wbb_valid = 1'b1;
            decision.wbb_merge = full_write && wbb_merge_ok;
            decision.wbb_merge_idx = wbb_merge_idx;
            decision.wbb_data_valid = !through_array;
            decision.wbb_line = op.req.line;
            decision.wbb_strobe = op.req.mask;
            decision.wbb_retire_count = RETIRE_COUNT_W'(full_write);
            decision.ack_valid = 1'b1;
            decision.take_ack_credit = 1'b1;
            decision.ack_retire = through_array;
            decision.victim_line = op.req.line;
          end
        end else if ((hit_any || rsv.indirect_hit) && draining && is_atomic) begin
          // a draining atomic hit runs in the array, which then sends the changed line through
          if (!bank_credit_ok[loc_bank] || !read_credit_ok || !wbb_avail ||
              (!loc_dirty && lock_full)) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision = keep_hit(decision, hit_any);
            row_out = clean_way(row_out, hit_any, hit_way, row_in.plru);
            decision.da_valid = 1'b1;
            decision.da_op = DA_ATOMIC;
            decision.da_set_valid = loc_set_valid;
            decision.da_set = loc_set;
            decision.da_way = loc_way;
            decision.da_line_clean = !loc_dirty;
            decision.da_through = 1'b1;
            decision.take_bank_credit = 1'b1;
            decision.take_read_credit = 1'b1;
            decision.lock_alloc = !loc_dirty;
            decision.wbb_valid = 1'b1;
            decision.wbb_line = op.req.line;
            decision.wbb_strobe = '1;
            decision.victim_line = op.req.line;
          end
        end else if (hit_any && is_atomic) begin
          // an atomic on a clean line holds the line locked until its ECC result
          if (!bank_credit_ok[hit_way[0]] || !read_credit_ok || (!hit_dirty && lock_full)) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision.event_hit = 1'b1;
            decision.da_valid = 1'b1;
            decision.da_op = DA_ATOMIC;
            decision.da_way = hit_way;
            decision.da_line_clean = !hit_dirty;
            decision.take_bank_credit = 1'b1;
            decision.take_read_credit = 1'b1;
            decision.lock_alloc = !hit_dirty;
            decision.row_write = 1'b1;
            row_out.plru = plru_touch(row_in.plru, hit_way);
            row_out.way[hit_way].dirty = 1'b1;
          end
        end else if (hit_any) begin
          if (!bank_credit_ok[hit_way[0]] || (is_read ? !read_credit_ok : !ack_credit_ok) ||
              (!is_read && !full_write && !hit_dirty && lock_full)) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision.event_hit = 1'b1;
            decision.da_valid = 1'b1;
            decision.da_way = hit_way;
            decision.take_bank_credit = 1'b1;
            decision.row_write = 1'b1;
            row_out.plru = plru_touch(row_in.plru, hit_way);
            if (is_read) begin
              decision.da_op = DA_READ;
              decision.take_read_credit = 1'b1;
            end else begin
              decision.da_op = full_write ? DA_WRITE : DA_MERGE;
              decision.da_line_clean = !hit_dirty;
              decision.ack_valid = 1'b1;
              decision.take_ack_credit = 1'b1;
              decision.ack_retire = full_write || hit_dirty;
              decision.lock_alloc = !full_write && !hit_dirty;
              row_out.way[hit_way].dirty = 1'b1;
            end
          end
        end else if (rsv.indirect_hit && is_atomic) begin
          if (!bank_credit_ok[rsv_bank] || !read_credit_ok || (!rsv.entry_dirty && lock_full)) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision.event_indirect = 1'b1;
            decision.rsv_commit = 1'b1;
            decision.swap_push = rsv.swap_wanted && swap_room;
            decision.da_valid = 1'b1;
            decision.da_op = DA_ATOMIC;
            decision.da_set_valid = 1'b1;
            decision.da_set = rsv.entry_set;
            decision.da_way = rsv.entry_way;
            decision.da_line_clean = !rsv.entry_dirty;
            decision.take_bank_credit = 1'b1;
            decision.take_read_credit = 1'b1;
            decision.lock_alloc = !rsv.entry_dirty;
          end
        end else if (rsv.indirect_hit) begin
          if (!bank_credit_ok[rsv_bank] || (is_read ? !read_credit_ok : !ack_credit_ok) ||
              (!is_read && !full_write && !rsv.entry_dirty && lock_full)) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision.event_indirect = 1'b1;
            decision.rsv_commit = 1'b1;
            decision.swap_push = rsv.swap_wanted && swap_room;
            decision.da_valid = 1'b1;
            decision.da_set_valid = 1'b1;
            decision.da_set = rsv.entry_set;
            decision.da_way = rsv.entry_way;
            decision.take_bank_credit = 1'b1;
            if (is_read) begin
              decision.da_op = DA_READ;
              decision.take_read_credit = 1'b1;
            end else begin
              decision.da_op = full_write ? DA_WRITE : DA_MERGE;
              decision.da_line_clean = !rsv.entry_dirty;
              decision.ack_valid = 1'b1;
              decision.take_ack_credit = 1'b1;
              decision.ack_retire = full_write || rsv.entry_dirty;
              decision.lock_alloc = !full_write && !rsv.entry_dirty;
            end
          end
        end else if (no_alloc) begin
          if (is_read || is_atomic) begin
            if (wbb_match || !mshr_avail) begin
              decision.replay = 1'b1;
            end else begin
              decision.pass = 1'b1;
              decision.mshr_valid = 1'b1;
              decision.mshr_alloc = 1'b1;
              decision.event_miss = 1'b1;
            end
          end else if (!ack_credit_ok || !(wbb_avail || (wbb_merge_ok && is_write))) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision.wbb_valid = 1'b1;
            decision.wbb_merge = wbb_merge_ok && is_write;
            decision.wbb_merge_idx = wbb_merge_idx;
            decision.wbb_data_valid = 1'b1;
            decision.wbb_line = op.req.line;
            decision.wbb_strobe = op.req.mask;
            decision.wbb_retire_count = RETIRE_COUNT_W'(1);
            decision.ack_valid = 1'b1;
            decision.take_ack_credit = 1'b1;
            decision.event_miss = 1'b1;
          end
        end else if ((fetch && wbb_match) || !mshr_avail || (is_write && !ack_credit_ok)) begin
          decision.replay = 1'b1;
        end else begin
          decision.pass = 1'b1;
          decision.mshr_valid = 1'b1;
          decision.mshr_alloc = 1'b1;
          decision.mshr_install = 1'b1;
          decision.ack_valid = is_write;
          decision.take_ack_credit = is_write;
          decision.event_miss = 1'b1;
        end
        decision.line_effect = decision.replay || decision.lock_alloc || mshr_match || !hit_any ||
            decision.wbb_valid || decision.mshr_valid;
      end

      // A swap op moves the line of an earlier indirect hit into its normal set. It goes back
      // to its queue when it cannot run now, and does nothing once the line has left. Only a
      // move holds back the ops of its line behind it. A swap that went back or found nothing
      // to move changed no state, and holding them back as well let the queued swaps of one hot
      // line send each other back forever while the full queue kept every request out.
      op.src == PSRC_SWAP: begin
        decision.pass = 1'b1;
        if (order_block || s5_block || rsv.replay || choice_stale || !move_banks_ok) begin
          decision.swap_requeue = 1'b1;
        end else if ((rsv.move == RSV_MOVE_TO_INVALID) || (rsv.move == RSV_MOVE_SWAP)) begin
          decision.line_effect = 1'b1;
          decision.rsv_commit = 1'b1;
          decision.event_swap = 1'b1;
          decision.row_write = 1'b1;
          decision.da_valid = 1'b1;
          decision.take_bank_credit = 1'b1;
          decision.take_move_credit = 1'b1;
          decision.victim_valid = choice.valid;
          decision.victim_line = choice.line;
          row_out.way[choice.way].valid = 1'b1;
          row_out.way[choice.way].dirty = rsv.entry_dirty;
          row_out.way[choice.way].tag = op_tag;
          row_out.plru = choice.plru;
          if (rsv.move == RSV_MOVE_TO_INVALID) begin
            decision.da_op = DA_MOVE;
            decision.da_set_valid = 1'b1;
            decision.da_set = rsv.entry_set;
            decision.da_way = rsv.entry_way;
            decision.da_move_set = set_idx_t'(op.req.line[SetW-1:0]);
            decision.da_move_way = choice.way;
          end else begin
            decision.da_op = DA_SWAP;
            decision.da_way = choice.way;
            decision.da_move_set = rsv.entry_set;
            decision.da_move_way = rsv.entry_way;
          end
        end
      end

      // a merge that met an uncorrectable word in a clean line runs again as a miss
      op.src == PSRC_ECC: begin
        decision.pass = 1'b1;
        decision.lock_release = 1'b1;
        decision.line_effect = 1'b1;
        if (op.ecc_way < WAY_W'(NUM_WAYS)) begin
          decision.row_write = 1'b1;
          row_out.way[op.ecc_way[WAY_W-1:0]].valid = 1'b0;
        end else begin
          decision.rsv_commit = 1'b1;
        end
        if (no_alloc && !is_atomic) begin
          decision.wbb_valid = 1'b1;
          decision.wbb_data_valid = 1'b1;
          decision.wbb_line = op.req.line;
          decision.wbb_strobe = op.req.mask;
          decision.wbb_retire_count = RETIRE_COUNT_W'(1);
        end else begin
          decision.mshr_valid   = 1'b1;
          decision.mshr_alloc   = 1'b1;
          decision.mshr_install = !no_alloc;
        end
      end

      op.src == PSRC_FILL: begin
        decision.pass = 1'b1;
        decision.line_effect = 1'b1;
        if ((fill_install && (choice_stale || rsv.replay)) || fill_wait_lock) begin
          decision.fill_retry = 1'b1;
        end else if (fill_install && (rsv.move == RSV_MOVE_EVICT)) begin
          // a full reserve row frees its LRU entry, and the fill comes back
          decision.fill_retry = 1'b1;
          decision.rsv_commit = 1'b1;
          decision.victim_valid = 1'b1;
          decision.victim_line = rsv.evict_line;
          if (rsv.evict_dirty) begin
            decision = write_back(decision, rsv.evict_line, 1'b1, rsv.entry_set, rsv.entry_way);
          end
        end else if (fill_install && (rsv.move == RSV_MOVE_PLACE)) begin
          // the victim moves into a free reserve entry, and the fill comes back for its way
          decision.fill_retry = 1'b1;
          decision.rsv_commit = 1'b1;
          decision.row_write = 1'b1;
          decision.da_valid = 1'b1;
          decision.da_op = DA_MOVE;
          decision.da_way = choice.way;
          decision.da_move_set = rsv.entry_set;
          decision.da_move_way = rsv.entry_way;
          decision.take_bank_credit = 1'b1;
          decision.take_move_credit = 1'b1;
          decision.victim_valid = 1'b1;
          decision.victim_line = choice.line;
          decision.event_evict = 1'b1;
          decision.event_move = 1'b1;
          row_out.way[choice.way].valid = 1'b0;
          row_out.way[choice.way].dirty = 1'b0;
        end else if (fill_install) begin
          decision.fill_done = 1'b1;
          decision.fill_installed = 1'b1;
          decision.row_write = 1'b1;
          decision.da_valid = 1'b1;
          decision.da_way = choice.way;
          decision.take_bank_credit = 1'b1;
          decision.victim_valid = choice.valid;
          decision.victim_line = choice.line;
          decision.event_evict = choice.valid;
          if (choice.valid && choice.dirty) begin
            decision.da_op = DA_EVICT_WRITE;
            decision.wbb_valid = 1'b1;
            decision.wbb_writeback = 1'b1;
            decision.wbb_line = choice.line;
            decision.wbb_strobe = '1;
          end else begin
            decision.da_op = DA_WRITE;
          end
          row_out.way[choice.way].valid = 1'b1;
          row_out.way[choice.way].dirty = op.fill_dirty;
          row_out.way[choice.way].tag = op_tag;
          row_out.plru = choice.plru;
        end else begin
          decision.fill_done = 1'b1;
          // Rounds of a reopened entry write the line through again, so each one merges into the
          // line's waiting write-through where it can, because the memory port takes the writes of one
          // line a round trip apart.
          if (op.fill_error ? (op.req.mask != '0) : op.fill_dirty) begin
            decision.wbb_valid = 1'b1;
            decision.wbb_merge = wbb_merge_ok;
            decision.wbb_merge_idx = wbb_merge_idx;
            decision.wbb_data_valid = 1'b1;
            decision.wbb_line = op.req.line;
            decision.wbb_strobe = op.fill_error ? op.req.mask : '1;
            decision.wbb_retire_count = op.fill_writes;
          end
        end
      end

      // walker slots
      // A walker row write names no line, so younger ops of the set replay on it.
      default: begin
        if (op.walk.op == WALK_INIT) begin
          decision.pass = 1'b1;
          decision.rsv_commit = 1'b1;
          if (!op.walk.rsv_row) begin
            decision.row_write = 1'b1;
            decision.tag_change = 1'b1;
            row_out = '0;
          end
        end else if (op.walk.rsv_row) begin
          // A reserve-row slot replays while a covered entry of its row is locked, since the lock
          // may sit on any of the four sets whose reserve ways the row holds.
          if (rsv_walk_busy || !rsv_walk_room_ok || rsv.replay) begin
            decision.replay = 1'b1;
          end else begin
            decision.pass = 1'b1;
            decision.rsv_commit = 1'b1;
            decision.walk_evict = rsv.walk_evict;
            decision.da_valid = (rsv.walk_evict != '0);
            decision.da_op = DA_WALK;
          end
        end else if (walk_set_busy || !walk_room_ok) begin
          decision.replay = 1'b1;
        end else begin
          decision.pass = 1'b1;
          decision.row_write = 1'b1;
          decision.tag_change = 1'b1;
          decision.walk_evict = RSV_ROW_ENTRIES'(walk_evict);
          decision.da_valid = (walk_evict != '0);
          decision.da_op = DA_WALK;
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (walk_covered[w]) begin
              row_out.way[w].dirty = 1'b0;
              if (op.walk.op == WALK_CLEAN_INV) begin
                row_out.way[w].valid = 1'b0;
              end
            end
          end
        end
      end
    endcase
  end

endmodule
