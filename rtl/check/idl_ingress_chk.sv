module idl_ingress_chk
  import idl_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    input logic arready,
    input logic awready,
    input logic wready,
    input logic rsp_ready,
    input logic rsp_valid,
    input lrsp_kind_e rsp_kind,
    input port_idx_t rsp_port,

    input logic rvalid,
    input logic rready,
    input axi_id_t rid,
    input logic [UP_DATA_W-1:0] rdata,
    input logic [AXI_RESP_W-1:0] rresp,
    input logic rlast,

    input logic bvalid,
    input logic bready,
    input axi_id_t bid,
    input logic [AXI_RESP_W-1:0] bresp,

    input logic req_valid,
    input logic req_ready,
    input line_req_t req,

    input logic skid_valid,
    input logic out_granted
);

  // nothing is accepted while in reset
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !arready && !awready && !wready && !rsp_ready);

  // Set at the first edge. Unlike design state it takes an initial value, because before that edge $past
  // has no sample and Verilator takes one from the random start state.
  /* verilator lint_off PROCASSINIT */
  logic past_exists = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    past_exists <= 1'b1;
  end

  no_valid_in_reset :
  assert property (@(posedge clk) past_exists && !rst_n && $past(!rst_n) |-> !rvalid && !bvalid && !req_valid);

  // responses always have a place
  rsp_always_ready :
  assert property (@(posedge clk) rst_n |-> rsp_ready);

  rsp_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> (rsp_kind == LRSP_READ) || (rsp_kind == LRSP_WRITE) || (rsp_kind == LRSP_ATOMIC));

  rsp_port_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid |-> rsp_port == port_idx_t'(PORT_INDEX));

  // channel stability under backpressure
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rid
  ) && $stable(
      rdata
  ) && $stable(
      rresp
  ) && $stable(
      rlast
  ));

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bid
  ) && $stable(
      bresp
  ));

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  req_port_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req.port == port_idx_t'(PORT_INDEX) && req.bucket == bucket_of(
      req.line
  ));

  req_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req.op == LREQ_READ) || (req.op == LREQ_WRITE) || (req.op == LREQ_ATOMIC));

  // fields that the operation does not use are driven to zero
  req_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req.op == LREQ_ATOMIC || req.atomic == '0) && (req.op == LREQ_READ ?
      (req.txn == '0 && req.mask == '0 && req.data == '0) : req.slot == '0));

  function automatic line_mask_t container_mask(logic [AXI_SIZE_W-1:0] size,
                                                logic [OFFSET_W-1:0] offset);
    line_mask_t mask;
    for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
      mask[byte_idx] = ((OFFSET_W'(byte_idx) ^ offset) >> size) == '0;
    end
    return mask;
  endfunction

  // a forwarded atomic is legal and carries exactly its container's bytes
  req_atomic_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req.op == LREQ_ATOMIC |-> req.atomic.atop != '0 && req.mask != '0 &&
      req.mask == container_mask(req.atomic.size, req.atomic.offset) && (req.atomic.atop == ATOP_COMPARE ?
      (req.atomic.size >= 3'd1 && req.atomic.size <= 3'd5) : req.atomic.size <= 3'd3));

  // the skid register fills only behind a stalled request and empties into the output first
  skid_behind_stall :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> req_valid);

  skid_blocks_grant :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> !out_granted);

  skid_moves_up :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid && req_ready |=> req_valid && !skid_valid);

endmodule

bind idl_ingress idl_ingress_chk #(
    .PORT_INDEX(PORT_INDEX)
) u_ingress_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .arready  (s_axi_arready),
    .awready  (s_axi_awready),
    .wready   (s_axi_wready),
    .rsp_ready(line_rsp.ready),
    .rsp_valid(line_rsp.valid),
    .rsp_kind (line_rsp.rsp.kind),
    .rsp_port (line_rsp.rsp.port),
    .rvalid   (s_axi_rvalid),
    .rready   (s_axi_rready),
    .rid      (s_axi_rid),
    .rdata    (s_axi_rdata),
    .rresp    (s_axi_rresp),
    .rlast    (s_axi_rlast),
    .bvalid   (s_axi_bvalid),
    .bready   (s_axi_bready),
    .bid      (s_axi_bid),
    .bresp    (s_axi_bresp),
    .req_valid(line_req.valid),
    .req_ready(line_req.ready),
    .req      (line_req.req),
    .skid_valid(skid_valid_q),
    .out_granted(out_granted)
);
