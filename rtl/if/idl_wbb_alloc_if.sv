interface idl_wbb_alloc_if;
  import idl_pkg::*;

  logic valid;
  wbb_alloc_t alloc;
  wbb_idx_t alloc_idx;
  logic [WBB_IDX_W:0] free_count;
  line_status_t [WBB_ENTRIES-1:0] status;

  modport pipe(output valid, output alloc, input alloc_idx, input free_count, input status);
  modport wbb(input valid, input alloc, output alloc_idx, output free_count, output status);
  modport mon(input valid, input alloc, input alloc_idx, input free_count, input status);
endinterface
