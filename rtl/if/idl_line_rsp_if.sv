interface idl_line_rsp_if;
  import idl_pkg::*;

  logic valid;
  logic ready;
  line_rsp_t rsp;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
  modport mon(input valid, input rsp, input ready);
endinterface
