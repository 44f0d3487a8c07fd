module idl_slice_memmux
  import idl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    idl_mem_req_if.dst fetch,
    idl_mem_req_if.dst write,
    idl_mem_req_if.src out
);

  localparam int unsigned SOURCES = 2;
  localparam int unsigned SrcFetch = 0;
  localparam int unsigned SrcWrite = 1;

  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] arb_request;
  logic [SOURCES-1:0] grant;
  logic grant_idx;
  logic grant_valid;
  logic held;
  logic held_idx;
  logic fire;

  assign request = {write.valid, fetch.valid};
  assign arb_request = held ? (SOURCES'(1) << held_idx) : request;

  idl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .advance    (fire),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  assign out.valid = grant_valid;
  assign out.req = grant[SrcWrite] ? write.req : fetch.req;
  assign fire = out.valid && out.ready;
  assign fetch.ready = fire && grant[SrcFetch];
  assign write.ready = fire && grant[SrcWrite];

  // a stalled grant stays put so the output holds still
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_idx <= 1'b0;
    end else begin
      held <= out.valid && !out.ready;
      held_idx <= grant_idx;
    end
  end

endmodule
