interface idl_mem_rsp_if;
  import idl_pkg::*;

  logic valid;
  mem_rsp_t rsp;

  modport src(output valid, output rsp);
  modport dst(input valid, input rsp);
endinterface
