interface idl_wbb_data_if;
  import idl_pkg::*;

  logic valid;
  wbb_data_t data;

  modport src(output valid, output data);
  modport dst(input valid, input data);
endinterface
