interface idl_fill_if;
  import idl_pkg::*;

  logic valid;
  logic ready;
  fill_t fill;
  logic done_valid;
  mshr_idx_t done_idx;
  logic done_installed;

  modport mshr(output valid, output fill, input ready, input done_valid, input done_idx, input done_installed);
  modport pipe(input valid, input fill, output ready, output done_valid, output done_idx, output done_installed);
endinterface
