module idl_slice_retire_chk
  import idl_pkg::*;
#(
    parameter int unsigned SOURCES = 7,
    parameter int unsigned PENDING_W = 10,
    parameter int unsigned INC_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic    [SOURCES-1:0]                     event_valid,
    input bucket_t [SOURCES-1:0]                     event_bucket,
    input logic    [SOURCES-1:0][RETIRE_COUNT_W-1:0] event_count,

    input logic    [SOURCES-1:0]                     event_valid_q,
    input bucket_t [SOURCES-1:0]                     event_bucket_q,
    input logic    [SOURCES-1:0][RETIRE_COUNT_W-1:0] event_count_q,

    input logic [NUM_BUCKETS-1:0][PENDING_W-1:0] count,
    input logic [NUM_BUCKETS-1:0][    INC_W-1:0] increment,

    input logic    out_valid,
    input retire_t out_retire
);

  localparam int unsigned MaxPending = (1 << PENDING_W) - 1;

  // Every retirement taken in must be either waiting in the event register, pending in
  // its bucket, in the report register or already reported, once.
  int shadow[NUM_BUCKETS];
  int held[NUM_BUCKETS];
  logic mismatch;
  logic overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        shadow[b] <= 0;
      end
    end else begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        automatic int next = shadow[b];
        for (int s = 0; s < SOURCES; s++) begin
          if (event_valid[s] && event_bucket[s] == bucket_t'(b)) begin
            next += int'(event_count[s]);
          end
        end
        if (out_valid && out_retire.bucket == bucket_t'(b)) begin
          next -= int'(out_retire.count);
        end
        shadow[b] <= next;
      end
    end
  end

  always_comb begin
    mismatch = 1'b0;
    overflow = 1'b0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      held[b] = int'(count[b]);
      for (int s = 0; s < SOURCES; s++) begin
        if (event_valid_q[s] && event_bucket_q[s] == bucket_t'(b)) begin
          held[b] += int'(event_count_q[s]);
        end
      end
      if (out_valid && out_retire.bucket == bucket_t'(b)) begin
        held[b] += int'(out_retire.count);
      end
      if (held[b] != shadow[b]) begin
        mismatch = 1'b1;
      end
      if (int'(count[b]) + int'(increment[b]) > int'(MaxPending)) begin
        overflow = 1'b1;
      end
    end
  end

  retirement_reported_once :
  assert property (@(posedge clk) disable iff (!rst_n) !mismatch);

  pending_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  report_counts :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_retire.count != '0));

endmodule

bind idl_slice_retire idl_slice_retire_chk #(
    .SOURCES  (SOURCES),
    .PENDING_W(PENDING_W),
    .INC_W    (IncW)
) u_slice_retire_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .event_valid   (event_valid),
    .event_bucket  (event_bucket),
    .event_count   (event_count),
    .event_valid_q (event_valid_q),
    .event_bucket_q(event_bucket_q),
    .event_count_q (event_count_q),
    .count         (count),
    .increment     (increment),
    .out_valid     (out.valid),
    .out_retire    (out.retire)
);
