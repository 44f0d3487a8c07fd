module idl_ingress_rd_split
  import idl_pkg::*;
#(
    parameter int unsigned SPLIT_QUEUE_DEPTH = 8,
    localparam int unsigned WrapOffsW = 9,
    localparam int unsigned WrapLinesW = WrapOffsW - OFFSET_W
) (
    input logic clk,
    input logic rst_n,

    // read address channel
    input  logic                      arvalid,
    output logic                      arready,
    input  axi_id_t                   arid,
    input  logic    [     ADDR_W-1:0] araddr,
    input  logic    [  AXI_LEN_W-1:0] arlen,
    input  logic    [ AXI_SIZE_W-1:0] arsize,
    input  logic    [AXI_BURST_W-1:0] arburst,
    input  part_t                     aruser,

    // transaction record allocation
    input  logic                   txn_free_any,
    input  logic    [RD_TXN_W-1:0] txn_alloc_idx,
    output logic                   txn_alloc,
    output axi_id_t                txn_alloc_id,

    // beat state of the new transaction, to the read data buffer
    output logic                  init_valid,
    output logic [  RD_TXN_W-1:0] init_txn,
    output logic [ WrapOffsW-1:0] init_offset,
    output logic [AXI_SIZE_W-1:0] init_size,
    output logic [ WrapOffsW-1:0] init_wrap_mask,
    output logic [ AXI_LEN_W-1:0] init_len,
    output logic                  init_error,
    output logic                  init_keep_first,

    // read line requests in split order
    input  logic                      slot_free_any,
    output logic                      req_valid,
    input  logic                      req_grant,
    output line_addr_t                req_line,
    output part_t                     req_part,
    output logic       [RD_TXN_W-1:0] req_txn,
    output logic                      req_first
);

  typedef struct packed {
    logic [RD_TXN_W-1:0] txn;
    line_addr_t first_line;
    logic [AXI_LEN_W-1:0] last_idx;
    logic wrap;
    logic [WrapLinesW-1:0] wrap_lines;
    part_t part;
  } split_entry_t;

  localparam int unsigned EntryW = $bits(split_entry_t);

  logic accept;
  logic dec_error;
  logic dec_wrap;
  logic [WrapOffsW-1:0] dec_wrap_mask;
  logic dec_keep_first;
  logic [AXI_LEN_W-1:0] dec_line_count;
  logic [WrapLinesW-1:0] dec_wrap_lines;

  split_entry_t push_entry;
  split_entry_t head;
  logic [EntryW-1:0] head_bits;
  logic queue_full;
  logic queue_empty;
  logic pop;
  // queue occupancy is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SPLIT_QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AXI_LEN_W-1:0] line_idx;
  line_addr_t run_line;
  line_addr_t step_line;
  logic [WrapLinesW-1:0] wrap_low;

  idl_ingress_decode u_decode (
      .offset    (araddr[OFFSET_W-1:0]),
      .len       (arlen),
      .size      (arsize),
      .burst     (arburst),
      .error     (dec_error),
      .wrap      (dec_wrap),
      .wrap_mask (dec_wrap_mask),
      .keep_first(dec_keep_first),
      .line_count(dec_line_count),
      .wrap_lines(dec_wrap_lines)
  );

  // address acceptance
  assign arready = rst_n && txn_free_any && !queue_full;
  assign accept = arvalid && arready;

  assign txn_alloc = accept;
  assign txn_alloc_id = arid;

  assign init_valid = accept;
  assign init_txn = txn_alloc_idx;
  assign init_offset = araddr[WrapOffsW-1:0];
  assign init_size = arsize;
  assign init_wrap_mask = dec_wrap_mask;
  assign init_len = arlen;
  assign init_error = dec_error;
  assign init_keep_first = dec_keep_first;

  // error-only reads never reach the split queue
  always_comb begin
    push_entry.txn = txn_alloc_idx;
    push_entry.first_line = araddr[ADDR_W-1:OFFSET_W];
    push_entry.last_idx = dec_line_count;
    push_entry.wrap = dec_wrap;
    push_entry.wrap_lines = dec_wrap_lines;
    push_entry.part = aruser;
  end

  idl_fifo #(
      .WIDTH(EntryW),
      .DEPTH(SPLIT_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept && !dec_error),
      .push_data(push_entry),
      .full     (queue_full),
      .pop      (pop),
      .pop_data (head_bits),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign head = split_entry_t'(head_bits);

  // line walk of the head transaction
  // The line after the first comes from a register that steps once per request, so the line
  // address reaches the bucket hash without an adder in front of it.
  assign req_valid = !queue_empty && slot_free_any;
  assign req_line = (line_idx == '0) ? head.first_line : run_line;
  assign req_part = head.part;
  assign req_txn = head.txn;
  assign req_first = (line_idx == '0);

  assign wrap_low = (req_line[WrapLinesW-1:0] & ~head.wrap_lines)
                  | ((req_line[WrapLinesW-1:0] + 1'b1) & head.wrap_lines);
  assign step_line = head.wrap ? {req_line[LINE_ADDR_W-1:WrapLinesW], wrap_low} : req_line + 1'b1;

  assign pop = req_grant && (line_idx == head.last_idx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_idx <= '0;
    end else if (req_grant) begin
      line_idx <= pop ? '0 : line_idx + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (req_grant) begin
      run_line <= step_line;
    end
  end

endmodule
