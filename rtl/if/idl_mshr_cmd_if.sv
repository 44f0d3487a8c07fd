interface idl_mshr_cmd_if;
  import idl_pkg::*;

  logic valid;
  mshr_cmd_t cmd;
  mshr_idx_t alloc_idx;
  logic [MSHR_IDX_W:0] free_count;
  mshr_status_t [MSHR_ENTRIES-1:0] status;

  modport pipe(output valid, output cmd, input alloc_idx, input free_count, input status);
  modport mshr(input valid, input cmd, output alloc_idx, output free_count, output status);
endinterface
