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
  localparam int unsigned Slots = SOURCES + 1;

  typedef logic [NUM_BUCKETS-1:0][PENDING_W-1:0] pending_vec_t;

  // The shadow sums change only at the buckets of this cycle's events, and the check compares the
  // buckets without an event as whole vectors. The design's counters sit in one wide vector, so a
  // scan of every bucket in every cycle cost more than the rest of the checker.
  int shadow[NUM_BUCKETS];
  pending_vec_t shadow_low;
  int unsigned shadow_wide;
  logic mismatch;
  logic overflow;

  function automatic logic out_of_range(int value);
    return value < 0 || value > int'(MaxPending);
  endfunction

  // taken-in events and the report, as slots of one list
  logic [Slots-1:0] in_valid;
  bucket_t [Slots-1:0] in_bucket;
  int in_amount[Slots];

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      in_valid[s] = event_valid[s];
      in_bucket[s] = event_bucket[s];
      in_amount[s] = int'(event_count[s]);
    end
    in_valid[SOURCES] = out_valid;
    in_bucket[SOURCES] = out_retire.bucket;
    in_amount[SOURCES] = -int'(out_retire.count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        shadow[b] <= 0;
      end
      shadow_low  <= '0;
      shadow_wide <= 0;
    end else begin
      automatic int unsigned wide = shadow_wide;
      for (int k = 0; k < Slots; k++) begin
        automatic logic first = in_valid[k];
        automatic int next = shadow[in_bucket[k]];
        for (int j = 0; j < k; j++) begin
          if (in_valid[j] && in_bucket[j] == in_bucket[k]) begin
            first = 1'b0;
          end
        end
        if (first) begin
          for (int j = k; j < Slots; j++) begin
            if (in_valid[j] && in_bucket[j] == in_bucket[k]) begin
              next += in_amount[j];
            end
          end
          wide = wide - int'(out_of_range(shadow[in_bucket[k]])) + int'(out_of_range(next));
          shadow[in_bucket[k]] <= next;
          shadow_low[in_bucket[k]] <= PENDING_W'(next);
        end
      end
      shadow_wide <= wide;
    end
  end

  // pending, waiting and reported amounts against the shadow
  logic [Slots-1:0] held_valid;
  bucket_t [Slots-1:0] held_bucket;
  int held_amount[Slots];

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      held_valid[s] = event_valid_q[s];
      held_bucket[s] = event_bucket_q[s];
      held_amount[s] = int'(event_count_q[s]);
    end
    held_valid[SOURCES] = out_valid;
    held_bucket[SOURCES] = out_retire.bucket;
    held_amount[SOURCES] = int'(out_retire.count);
  end

  always_comb begin
    pending_vec_t seen;
    logic [NUM_BUCKETS-1:0][INC_W-1:0] other_increment;
    int unsigned touched_wide;
    seen = count;
    other_increment = increment;
    touched_wide = 0;
    mismatch = 1'b0;
    overflow = 1'b0;

    // buckets with an amount in flight: summed exactly, then taken out of the vector compare
    for (int k = 0; k < Slots; k++) begin
      automatic logic first = held_valid[k];
      automatic bucket_t b = held_bucket[k];
      automatic int held = int'(count[b]);
      for (int j = 0; j < k; j++) begin
        if (held_valid[j] && held_bucket[j] == b) begin
          first = 1'b0;
        end
      end
      if (first) begin
        for (int j = k; j < Slots; j++) begin
          if (held_valid[j] && held_bucket[j] == b) begin
            held += held_amount[j];
          end
        end
        if (held != shadow[b]) begin
          mismatch = 1'b1;
        end
        if (out_of_range(shadow[b])) begin
          touched_wide++;
        end
        seen[b] = shadow_low[b];
      end
    end

    // every other bucket holds exactly its shadow, which must then be in range
    if (seen != shadow_low || shadow_wide != touched_wide) begin
      mismatch = 1'b1;
    end

    // The increment goes only to buckets of the event register, so those are checked alone. An
    // increment anywhere else sends the check through every bucket.
    for (int s = 0; s < SOURCES; s++) begin
      if (event_valid_q[s]) begin
        other_increment[event_bucket_q[s]] = '0;
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (event_valid_q[s] &&
          int'(count[event_bucket_q[s]]) + int'(increment[event_bucket_q[s]]) > int'(MaxPending)) begin
        overflow = 1'b1;
      end
    end
    if (other_increment != '0) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        if (int'(count[b]) + int'(increment[b]) > int'(MaxPending)) begin
          overflow = 1'b1;
        end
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
