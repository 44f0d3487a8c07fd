interface idl_retire_if;
  import idl_pkg::*;

  logic valid;
  retire_t retire;

  modport src(output valid, output retire);
  modport dst(input valid, input retire);
endinterface
