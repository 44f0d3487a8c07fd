package idl_tag_pipe_pkg;
  import idl_pkg::*;

  localparam int unsigned REPLAY_IDX_W = 3;

  // one operation travelling down the tag pipeline
  typedef struct packed {
    pipe_src_e src;
    logic [REPLAY_IDX_W-1:0] replay_idx;
    logic [LOCK_IDX_W-1:0] lock_idx;
    way_t ecc_way;
    mshr_idx_t fill_idx;
    logic [RETIRE_COUNT_W-1:0] fill_writes;
    logic fill_dirty;
    logic fill_error;
    walk_slot_t walk;
    line_req_t req;
  } pipe_op_t;

  // victim of a fill, chosen at stage 3 under the masks of that cycle
  typedef struct packed {
    way_mask_t allowed;
    way_t way;
    logic valid;
    logic dirty;
    line_addr_t line;
    logic [PLRU_W-1:0] plru;
  } fill_choice_t;

  // outcome of stage 4, carried in the stage 5 register
  typedef struct packed {
    logic pass;
    logic replay;
    logic row_write;
    logic da_valid;
    da_op_e da_op;
    logic da_set_valid;
    set_idx_t da_set;
    way_t da_way;
    set_idx_t da_move_set;
    way_t da_move_way;
    logic take_move_credit;
    logic da_line_clean;
    logic da_through;
    logic mshr_valid;
    logic mshr_alloc;
    mshr_idx_t mshr_idx;
    logic mshr_install;
    logic wbb_valid;
    logic wbb_data_valid;
    logic wbb_writeback;
    logic wbb_merge;
    wbb_idx_t wbb_merge_idx;
    line_addr_t wbb_line;
    line_mask_t wbb_strobe;
    logic [RETIRE_COUNT_W-1:0] wbb_retire_count;
    logic ack_valid;
    logic ack_retire;
    logic fill_done;
    logic fill_installed;
    logic fill_retry;
    logic lock_alloc;
    logic lock_release;
    logic event_hit;
    logic event_miss;
    logic event_evict;
    logic event_indirect;
    logic event_swap;
    logic event_move;
    logic rsv_commit;
    logic swap_push;
    logic swap_requeue;
    logic line_effect;
    logic tag_change;
    logic victim_valid;
    line_addr_t victim_line;
    logic take_read_credit;
    logic take_ack_credit;
    logic take_bank_credit;
    logic [RSV_ROW_ENTRIES-1:0] walk_evict;
  } pipe_decision_t;

endpackage
