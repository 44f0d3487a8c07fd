package idl_rsv_store_pkg;
  import idl_pkg::*;

  localparam int unsigned RSV_ENTRY_W = $clog2(RSV_ROW_ENTRIES);
  localparam int unsigned MEMBER_W = $clog2(GROUP_SETS);

  typedef logic [RSV_ENTRY_W-1:0] rsv_entry_t;
  typedef logic [RSV_ROW_ENTRIES-1:0] rsv_mask_t;

  // what the op in stage 4 asks of its group's reserve row
  typedef enum logic [2:0] {
    RSV_OP_NONE    = 3'd0,
    RSV_OP_LOOKUP  = 3'd1,
    RSV_OP_INSTALL = 3'd2,
    RSV_OP_WALK    = 3'd3,
    RSV_OP_INIT    = 3'd4,
    RSV_OP_SWAP    = 3'd5,
    RSV_OP_DROP    = 3'd6,
    RSV_OP_CLEAN   = 3'd7
  } rsv_op_e;

  // line movement between the normal set and the reserve row
  typedef enum logic [2:0] {
    RSV_MOVE_NONE       = 3'd0,
    RSV_MOVE_TO_INVALID = 3'd1,
    RSV_MOVE_SWAP       = 3'd2,
    RSV_MOVE_PLACE      = 3'd3,
    RSV_MOVE_EVICT      = 3'd4
  } rsv_move_e;

  // normal-storage facts of the op in stage 4
  typedef struct packed {
    rsv_op_e op;
    logic write;
    logic normal_hit;
    logic alloc_ok;
    logic victim_ok;
    logic victim_valid;
    logic victim_dirty;
    line_addr_t victim_line;
    logic enable;
    logic unit_locked;
    logic place_locked;
    logic walk_invalidate;
    rsv_mask_t walk_covered;
  } rsv_request_t;

  // reserve outcome of the op in stage 4
  typedef struct packed {
    logic replay;
    logic indirect_hit;
    rsv_entry_t entry;
    set_idx_t entry_set;
    way_t entry_way;
    logic entry_dirty;
    logic swap_wanted;
    rsv_move_e move;
    logic evict_valid;
    logic evict_dirty;
    line_addr_t evict_line;
    rsv_mask_t walk_evict;
    logic row_write;
  } rsv_plan_t;

  // 15-bit tree over 16 entries: node n has children 2n + 1 and 2n + 2, a bit of 0 points left
  function automatic logic [RSV_PLRU_W-1:0] rsv_plru_touch(logic [RSV_PLRU_W-1:0] bits,
                                                           rsv_entry_t entry);
    logic [RSV_PLRU_W-1:0] next;
    int unsigned node;
    next = bits;
    node = 0;
    for (int level = RSV_ENTRY_W - 1; level >= 0; level--) begin
      next[node] = !entry[level];
      node = 2 * node + 1 + int'(entry[level]);
    end
    return next;
  endfunction

  function automatic rsv_entry_t rsv_plru_victim(logic [RSV_PLRU_W-1:0] bits);
    rsv_entry_t entry;
    int unsigned node;
    node = 0;
    for (int level = RSV_ENTRY_W - 1; level >= 0; level--) begin
      entry[level] = bits[node];
      node = 2 * node + 1 + int'(bits[node]);
    end
    return entry;
  endfunction

endpackage
