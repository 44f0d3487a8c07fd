interface idl_wbb_alloc_if;
  import idl_pkg::*;

  logic valid;
  wbb_alloc_t alloc;
  wbb_idx_t alloc_idx;
  logic [WBB_IDX_W:0] free_count;
  line_status_t [WBB_ENTRIES-1:0] status;
  logic merge;
  wbb_idx_t merge_idx;
  logic [WBB_ENTRIES-1:0] open;
  logic [WBB_ENTRIES-1:0] claim;

  // write-backs of a walker slot, all taken in one cycle
  logic walk_valid;
  logic [RSV_ROW_ENTRIES-1:0] walk_mask;
  line_addr_t [RSV_ROW_ENTRIES-1:0] walk_lines;
  walk_wbb_t walk_idx;
  logic [WBB_IDX_W:0] walk_count;

  modport pipe(
      output valid,
      output alloc,
      input alloc_idx,
      input free_count,
      input status,
      output merge,
      output merge_idx,
      input open,
      output claim,
      output walk_valid,
      output walk_mask,
      output walk_lines,
      input walk_idx,
      input walk_count
  );
  modport wbb(
      input valid,
      input alloc,
      output alloc_idx,
      output free_count,
      output status,
      input merge,
      input merge_idx,
      output open,
      input claim,
      input walk_valid,
      input walk_mask,
      input walk_lines,
      output walk_idx,
      output walk_count
  );
  modport mon(
      input valid,
      input alloc,
      input alloc_idx,
      input free_count,
      input status,
      input merge,
      input merge_idx,
      input open,
      input claim,
      input walk_valid,
      input walk_mask,
      input walk_lines,
      input walk_idx,
      input walk_count
  );
endinterface
