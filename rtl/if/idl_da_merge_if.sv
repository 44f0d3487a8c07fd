interface idl_da_merge_if;
  import idl_pkg::*;

  logic valid;
  da_merge_done_t done;

  modport array(output valid, output done);
  modport pipe(input valid, input done);
endinterface
