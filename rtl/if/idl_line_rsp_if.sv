interface idl_line_rsp_if;
  import idl_pkg::*;

  logic valid;
  logic ready;
  line_rsp_t rsp;

  // room per port in the response crossbar, between a slice and the crossbar only: the port's queue
  // holds fewer lines than its depth with the line offered in this cycle counted, so a line offered
  // for the port in the next cycle finds a place
  logic [NUM_PORTS-1:0] room;

  modport src(output valid, output rsp, input ready);
  modport dst(input valid, input rsp, output ready);
  modport mon(input valid, input rsp, input ready);
  modport slice_src(output valid, output rsp, input ready, input room);
  modport slice_dst(input valid, input rsp, output ready, output room);
endinterface
