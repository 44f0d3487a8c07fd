interface idl_slice_rsp_if;
  import idl_pkg::*;

  logic valid;
  logic ready;
  slice_rsp_t rsp;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
endinterface
