module idl_slice_rsp
  import idl_pkg::*;
#(
    parameter int unsigned READ_DEPTH = 8,
    parameter int unsigned ACK_DEPTH  = 4
) (
    input logic clk,
    input logic rst_n,

    // array reads, with a place reserved by the tag pipe
    idl_slice_rsp_if.dst da_rsp,

    // write acks of the tag pipe, also reserved
    input logic       ack_valid,
    input slice_rsp_t ack,

    // MSHR answers
    idl_slice_rsp_if.dst mshr_rsp,

    idl_line_rsp_if.src out,

    output logic read_credit_return,
    output logic ack_credit_return,

    output logic    retire_valid,
    output bucket_t retire_bucket
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SrcRead = 0;
  localparam int unsigned SrcAck = 1;
  localparam int unsigned SrcMshr = 2;
  localparam int unsigned SrcW = $clog2(SOURCES);

  slice_rsp_t read_head;
  slice_rsp_t ack_head;
  logic read_empty;
  logic ack_empty;
  logic read_pop;
  logic ack_pop;
  // the reservations keep both queues from filling, which the checker confirms
  /* verilator lint_off UNUSEDSIGNAL */
  logic read_full;
  logic ack_full;
  logic [$clog2(READ_DEPTH+1)-1:0] read_count;
  logic [$clog2(ACK_DEPTH+1)-1:0] ack_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign da_rsp.ready = 1'b1;

  idl_fifo #(
      .WIDTH($bits(slice_rsp_t)),
      .DEPTH(READ_DEPTH)
  ) u_read_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (da_rsp.valid),
      .push_data(da_rsp.rsp),
      .full     (read_full),
      .pop      (read_pop),
      .pop_data (read_head),
      .empty    (read_empty),
      .count    (read_count)
  );

  idl_fifo #(
      .WIDTH($bits(slice_rsp_t)),
      .DEPTH(ACK_DEPTH)
  ) u_ack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ack_valid),
      .push_data(ack),
      .full     (ack_full),
      .pop      (ack_pop),
      .pop_data (ack_head),
      .empty    (ack_empty),
      .count    (ack_count)
  );

  // round-robin over the three heads, held while the output stalls
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] arb_request;
  logic [SOURCES-1:0] grant;
  logic [SrcW-1:0] grant_idx;
  logic grant_valid;
  logic held;
  logic [SrcW-1:0] held_idx;
  logic fire;
  slice_rsp_t chosen;

  always_comb begin
    request[SrcRead] = !read_empty;
    request[SrcAck] = !ack_empty;
    request[SrcMshr] = mshr_rsp.valid;
    arb_request = held ? (SOURCES'(1) << held_idx) : request;
  end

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

  always_comb begin
    unique case (grant_idx)
      SrcW'(SrcRead): chosen = read_head;
      SrcW'(SrcAck):  chosen = ack_head;
      default:        chosen = mshr_rsp.rsp;
    endcase
  end

  assign out.valid = grant_valid;
  assign out.rsp = chosen.rsp;
  assign fire = out.valid && out.ready;

  assign read_pop = fire && grant[SrcRead];
  assign ack_pop = fire && grant[SrcAck];
  assign mshr_rsp.ready = fire && grant[SrcMshr];

  assign read_credit_return = read_pop;
  assign ack_credit_return = ack_pop;
  assign retire_valid = fire && chosen.retire;
  assign retire_bucket = chosen.bucket;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_idx <= '0;
    end else begin
      held <= out.valid && !out.ready;
      held_idx <= grant_idx;
    end
  end

endmodule
