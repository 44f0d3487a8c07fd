module idl_ingress
  import idl_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0,
    localparam int unsigned AxiCacheW = 4,
    localparam int unsigned AxiProtW = 3,
    localparam int unsigned AxiQosW = 4
) (
    input logic clk,
    input logic rst_n,

    // write address
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [   AXI_ID_W-1:0] s_axi_awid,
    input  logic [     ADDR_W-1:0] s_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_awsize,
    input  logic [AXI_BURST_W-1:0] s_axi_awburst,
    // exclusives run as normal accesses; cache, protection and QoS attributes change nothing here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_awlock,
    input  logic [  AxiCacheW-1:0] s_axi_awcache,
    input  logic [   AxiProtW-1:0] s_axi_awprot,
    input  logic [    AxiQosW-1:0] s_axi_awqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     PART_W-1:0] s_axi_awuser,
    input  logic [ AXI_ATOP_W-1:0] s_axi_awatop,

    // write data
    input  logic                 s_axi_wvalid,
    output logic                 s_axi_wready,
    input  logic [UP_DATA_W-1:0] s_axi_wdata,
    input  logic [UP_STRB_W-1:0] s_axi_wstrb,
    input  logic                 s_axi_wlast,

    // write response
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [AXI_RESP_W-1:0] s_axi_bresp,

    // read address
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic [   AXI_ID_W-1:0] s_axi_arid,
    input  logic [     ADDR_W-1:0] s_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] s_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] s_axi_arsize,
    input  logic [AXI_BURST_W-1:0] s_axi_arburst,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_arlock,
    input  logic [  AxiCacheW-1:0] s_axi_arcache,
    input  logic [   AxiProtW-1:0] s_axi_arprot,
    input  logic [    AxiQosW-1:0] s_axi_arqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     PART_W-1:0] s_axi_aruser,

    // read data
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [ UP_DATA_W-1:0] s_axi_rdata,
    output logic [AXI_RESP_W-1:0] s_axi_rresp,
    output logic                  s_axi_rlast,

    // line requests toward the request crossbar
    idl_line_req_if.src line_req,

    // line responses from the response crossbar
    idl_line_rsp_if.dst line_rsp
);

  localparam int unsigned WrapOffsW = 9;

  // read transactions
  logic rd_free_any;
  logic [RD_TXN_W-1:0] rd_alloc_idx;
  logic rd_alloc;
  axi_id_t rd_alloc_id;
  logic rd_retire;
  logic [RD_TXN_W-1:0] rd_retire_idx;
  logic [RD_TXNS-1:0] rd_head;
  axi_id_t rd_id[RD_TXNS];

  logic rd_init_valid;
  logic [RD_TXN_W-1:0] rd_init_txn;
  logic [WrapOffsW-1:0] rd_init_offset;
  logic [AXI_SIZE_W-1:0] rd_init_size;
  logic [WrapOffsW-1:0] rd_init_wrap_mask;
  logic [AXI_LEN_W-1:0] rd_init_len;
  logic rd_init_error;
  logic rd_init_keep_first;

  logic slot_free_any;
  rdb_slot_t slot_alloc_idx;
  logic rd_req_valid;
  logic rd_req_grant;
  line_addr_t rd_req_line;
  part_t rd_req_part;
  logic [RD_TXN_W-1:0] rd_req_txn;
  logic rd_req_first;

  // write transactions
  logic wr_free_any;
  wr_txn_t wr_alloc_idx;
  logic wr_alloc;
  axi_id_t wr_alloc_id;
  logic wr_retire;
  wr_txn_t wr_retire_idx;
  logic [WR_TXNS-1:0] wr_head;
  axi_id_t wr_id[WR_TXNS];

  logic line_issued;
  wr_txn_t line_issued_txn;
  logic data_done;
  wr_txn_t data_done_txn;
  logic data_done_error;
  logic atomic_reserve;
  logic atomic_push;
  axi_id_t atomic_id;
  logic atomic_full;
  logic atomic_done;
  logic [WR_TXNS-1:0] atomic_reply;
  logic [WR_TXNS-1:0] atomic_half;

  logic wr_req_valid;
  logic wr_req_grant;
  logic wr_req_atomic;
  atomic_desc_t wr_req_desc;
  line_addr_t wr_req_line;
  part_t wr_req_part;
  wr_txn_t wr_req_txn;
  line_mask_t wr_req_mask;
  line_data_t wr_req_data;

  // responses
  logic fill_valid;
  logic ack_valid;

  // request output stage
  logic out_valid_q;
  line_req_t out_req_q;
  logic skid_valid_q;
  line_req_t skid_req_q;
  line_req_t next_req;
  logic out_load;
  logic out_take;
  logic out_granted;
  logic prefer_write_q;
  logic pick_write;

  // the crossbar routes by port, so the port field is checked only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  port_idx_t rsp_port;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_port = line_rsp.rsp.port;

  // request and response channels are idle in reset
  assign line_rsp.ready = rst_n;
  assign fill_valid = line_rsp.valid && rst_n && (line_rsp.rsp.kind == LRSP_READ);
  assign ack_valid = line_rsp.valid && rst_n &&
      ((line_rsp.rsp.kind == LRSP_WRITE) || (line_rsp.rsp.kind == LRSP_ATOMIC));

  // an atomic answer also carries the read beat of a load, swap or compare
  assign atomic_done = line_rsp.valid && rst_n && (line_rsp.rsp.kind == LRSP_ATOMIC) &&
      atomic_reply[line_rsp.rsp.txn];

  always_ff @(posedge clk) begin
    if (wr_alloc) begin
      atomic_reply[wr_alloc_idx] <= (s_axi_awatop[AXI_ATOP_W-1-:$bits(ATOP_LOAD)] == ATOP_LOAD) ||
          (s_axi_awatop == ATOP_SWAP) || (s_axi_awatop == ATOP_COMPARE);
      atomic_half[wr_alloc_idx] <= s_axi_awaddr[OFFSET_W-1];
    end
  end

  // read side
  idl_ingress_order #(
      .ENTRIES(RD_TXNS)
  ) u_rd_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (rd_alloc),
      .alloc_id  (rd_alloc_id),
      .free_any  (rd_free_any),
      .alloc_idx (rd_alloc_idx),
      .retire    (rd_retire),
      .retire_idx(rd_retire_idx),
      .head      (rd_head),
      .entry_id  (rd_id)
  );

  idl_ingress_rd_split u_rd_split (
      .clk            (clk),
      .rst_n          (rst_n),
      .arvalid        (s_axi_arvalid),
      .arready        (s_axi_arready),
      .arid           (s_axi_arid),
      .araddr         (s_axi_araddr),
      .arlen          (s_axi_arlen),
      .arsize         (s_axi_arsize),
      .arburst        (s_axi_arburst),
      .aruser         (s_axi_aruser),
      .txn_free_any   (rd_free_any),
      .txn_alloc_idx  (rd_alloc_idx),
      .txn_alloc      (rd_alloc),
      .txn_alloc_id   (rd_alloc_id),
      .init_valid     (rd_init_valid),
      .init_txn       (rd_init_txn),
      .init_offset    (rd_init_offset),
      .init_size      (rd_init_size),
      .init_wrap_mask (rd_init_wrap_mask),
      .init_len       (rd_init_len),
      .init_error     (rd_init_error),
      .init_keep_first(rd_init_keep_first),
      .slot_free_any  (slot_free_any),
      .req_valid      (rd_req_valid),
      .req_grant      (rd_req_grant),
      .req_line       (rd_req_line),
      .req_part       (rd_req_part),
      .req_txn        (rd_req_txn),
      .req_first      (rd_req_first)
  );

  idl_ingress_rdb u_rdb (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid     (rd_init_valid),
      .init_txn       (rd_init_txn),
      .init_offset    (rd_init_offset),
      .init_size      (rd_init_size),
      .init_wrap_mask (rd_init_wrap_mask),
      .init_len       (rd_init_len),
      .init_error     (rd_init_error),
      .init_keep_first(rd_init_keep_first),
      .txn_head       (rd_head),
      .txn_id         (rd_id),
      .txn_retire     (rd_retire),
      .txn_retire_idx (rd_retire_idx),
      .slot_free_any  (slot_free_any),
      .slot_alloc_idx (slot_alloc_idx),
      .split_alloc    (rd_req_grant),
      .split_txn      (rd_req_txn),
      .split_first    (rd_req_first),
      .fill_valid     (fill_valid),
      .fill_slot      (line_rsp.rsp.slot),
      .fill_error     (line_rsp.rsp.error),
      .fill_data      (line_rsp.rsp.data),
      .atomic_reserve (atomic_reserve),
      .atomic_push    (atomic_push),
      .atomic_id      (atomic_id),
      .atomic_full    (atomic_full),
      .atomic_done      (atomic_done),
      .atomic_done_id   (wr_id[line_rsp.rsp.txn]),
      .atomic_done_error(line_rsp.rsp.error),
      .atomic_done_data (atomic_half[line_rsp.rsp.txn] ? line_rsp.rsp.data[LINE_W-1:UP_DATA_W]
                                                       : line_rsp.rsp.data[UP_DATA_W-1:0]),
      .rvalid         (s_axi_rvalid),
      .rready         (s_axi_rready),
      .rid            (s_axi_rid),
      .rdata          (s_axi_rdata),
      .rresp          (s_axi_rresp),
      .rlast          (s_axi_rlast)
  );

  // write side
  idl_ingress_order #(
      .ENTRIES(WR_TXNS)
  ) u_wr_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (wr_alloc),
      .alloc_id  (wr_alloc_id),
      .free_any  (wr_free_any),
      .alloc_idx (wr_alloc_idx),
      .retire    (wr_retire),
      .retire_idx(wr_retire_idx),
      .head      (wr_head),
      .entry_id  (wr_id)
  );

  idl_ingress_wr_gather u_wr_gather (
      .clk            (clk),
      .rst_n          (rst_n),
      .awvalid        (s_axi_awvalid),
      .awready        (s_axi_awready),
      .awid           (s_axi_awid),
      .awaddr         (s_axi_awaddr),
      .awlen          (s_axi_awlen),
      .awsize         (s_axi_awsize),
      .awburst        (s_axi_awburst),
      .awuser         (s_axi_awuser),
      .awatop         (s_axi_awatop),
      .wvalid         (s_axi_wvalid),
      .wready         (s_axi_wready),
      .wdata          (s_axi_wdata),
      .wstrb          (s_axi_wstrb),
      .wlast          (s_axi_wlast),
      .txn_free_any   (wr_free_any),
      .txn_alloc_idx  (wr_alloc_idx),
      .txn_alloc      (wr_alloc),
      .txn_alloc_id   (wr_alloc_id),
      .line_issued    (line_issued),
      .line_issued_txn(line_issued_txn),
      .data_done      (data_done),
      .data_done_txn  (data_done_txn),
      .data_done_error(data_done_error),
      .atomic_reserve (atomic_reserve),
      .atomic_push    (atomic_push),
      .atomic_id      (atomic_id),
      .atomic_full    (atomic_full),
      .req_valid      (wr_req_valid),
      .req_grant      (wr_req_grant),
      .req_atomic     (wr_req_atomic),
      .req_desc       (wr_req_desc),
      .req_line       (wr_req_line),
      .req_part       (wr_req_part),
      .req_txn        (wr_req_txn),
      .req_mask       (wr_req_mask),
      .req_data       (wr_req_data)
  );

  idl_ingress_bresp u_bresp (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_valid     (wr_alloc),
      .init_txn       (wr_alloc_idx),
      .line_issued    (line_issued),
      .line_issued_txn(line_issued_txn),
      .data_done      (data_done),
      .data_done_txn  (data_done_txn),
      .data_done_error(data_done_error),
      .ack_valid      (ack_valid),
      .ack_txn        (line_rsp.rsp.txn),
      .ack_error      (line_rsp.rsp.error),
      .txn_head       (wr_head),
      .txn_id         (wr_id),
      .txn_retire     (wr_retire),
      .txn_retire_idx (wr_retire_idx),
      .bvalid         (s_axi_bvalid),
      .bready         (s_axi_bready),
      .bid            (s_axi_bid),
      .bresp          (s_axi_bresp)
  );

  // read and write lines take turns when both wait
  // The crossbar's ready depends on the request it is offered and arrives late, so it only steers the
  // output register and its skid register. The grants see whether the skid register is free, which is
  // known at the start of the cycle.
  assign out_load = !skid_valid_q;
  assign out_take = !out_valid_q || line_req.ready;
  assign pick_write = wr_req_valid && (!rd_req_valid || prefer_write_q);
  assign rd_req_grant = out_load && rd_req_valid && !pick_write;
  assign wr_req_grant = out_load && pick_write;
  assign out_granted = rd_req_grant || wr_req_grant;

  always_comb begin
    next_req = '0;
    next_req.port = port_idx_t'(PORT_INDEX);
    if (pick_write) begin
      next_req.op     = wr_req_atomic ? LREQ_ATOMIC : LREQ_WRITE;
      next_req.atomic = wr_req_desc;
      next_req.line   = wr_req_line;
      next_req.txn  = wr_req_txn;
      next_req.part = wr_req_part;
      next_req.mask = wr_req_mask;
      next_req.data = wr_req_data;
    end else begin
      next_req.op   = LREQ_READ;
      next_req.line = rd_req_line;
      next_req.slot = slot_alloc_idx;
      next_req.part = rd_req_part;
    end
    next_req.bucket = bucket_of(next_req.line);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      prefer_write_q <= 1'b0;
    end else begin
      if (out_take) begin
        out_valid_q  <= skid_valid_q || out_granted;
        skid_valid_q <= 1'b0;
      end else if (out_granted) begin
        skid_valid_q <= 1'b1;
      end
      if (out_granted) begin
        prefer_write_q <= !pick_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      out_req_q <= skid_valid_q ? skid_req_q : next_req;
    end
  end

  always_ff @(posedge clk) begin
    if (!out_take && out_granted) begin
      skid_req_q <= next_req;
    end
  end

  assign line_req.valid = out_valid_q;
  assign line_req.req   = out_req_q;

endmodule
