interface idl_line_req_if;
  import idl_pkg::*;

  logic valid;
  logic ready;
  line_req_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
  modport mon(input valid, input req, input ready);
endinterface
