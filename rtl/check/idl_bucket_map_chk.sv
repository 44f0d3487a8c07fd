module idl_bucket_map_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned INFLIGHT_W = 11,
    parameter int unsigned NUM_INC = NUM_PORTS + MAX_HOLD_QUEUES,
    parameter int unsigned INC_DELTA_W = 4,
    parameter int unsigned DEC_DELTA_W = 7
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic          [    NUM_INC-1:0]                  inc_valid,
    input bucket_t       [    NUM_INC-1:0]                  inc_bucket,
    input logic          [ NUM_SLICES-1:0]                  dec_valid,
    input retire_t       [ NUM_SLICES-1:0]                  dec_retire,
    input logic          [NUM_BUCKETS-1:0][INC_DELTA_W-1:0] inc_delta_q,
    input logic          [NUM_BUCKETS-1:0][DEC_DELTA_W-1:0] dec_delta_q,
    input logic          [NUM_BUCKETS-1:0][ INFLIGHT_W-1:0] inflight,
    input logic          [NUM_BUCKETS-1:0]                  inflight_zero,
    input logic          [NUM_BUCKETS-1:0]                  draining,
    input bucket_state_e                                    table_state  [NUM_BUCKETS],
    input slice_idx_t                                       table_slice  [NUM_BUCKETS]
);

  localparam int unsigned MaxInflight = (1 << INFLIGHT_W) - 1;

  // failed assertions, read by the unit testbenches
  int unsigned failures = 0;

  // counter range at the add stage
  logic underflow;
  logic overflow;

  always_comb begin
    underflow = 1'b0;
    overflow  = 1'b0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (int'(inflight[b]) + int'(inc_delta_q[b]) < int'(dec_delta_q[b])) begin
        underflow = 1'b1;
      end
      if (int'(inflight[b]) + int'(inc_delta_q[b]) - int'(dec_delta_q[b]) > int'(MaxInflight)) begin
        overflow = 1'b1;
      end
    end
  end

  no_counter_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !underflow)
  else begin
    failures++;
    $error("no counter underflow");
  end

  no_counter_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow)
  else begin
    failures++;
    $error("no counter overflow");
  end

  // Shadow counters take the raw input events two cycles late, so each one must equal its counter
  // in every cycle.
  logic [NUM_INC-1:0] inc_valid_d1;
  logic [NUM_INC-1:0] inc_valid_d2;
  bucket_t [NUM_INC-1:0] inc_bucket_d1;
  bucket_t [NUM_INC-1:0] inc_bucket_d2;
  logic [NUM_SLICES-1:0] dec_valid_d1;
  logic [NUM_SLICES-1:0] dec_valid_d2;
  retire_t [NUM_SLICES-1:0] dec_retire_d1;
  retire_t [NUM_SLICES-1:0] dec_retire_d2;
  int shadow[NUM_BUCKETS];
  int shadow_next[NUM_BUCKETS];
  logic shadow_mismatch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_valid_d1 <= '0;
      inc_valid_d2 <= '0;
      dec_valid_d1 <= '0;
      dec_valid_d2 <= '0;
    end else begin
      inc_valid_d1 <= inc_valid;
      inc_valid_d2 <= inc_valid_d1;
      dec_valid_d1 <= dec_valid;
      dec_valid_d2 <= dec_valid_d1;
    end
    inc_bucket_d1 <= inc_bucket;
    inc_bucket_d2 <= inc_bucket_d1;
    dec_retire_d1 <= dec_retire;
    dec_retire_d2 <= dec_retire_d1;
  end

  always_comb begin
    shadow_next = shadow;
    for (int i = 0; i < NUM_INC; i++) begin
      if (inc_valid_d2[i]) begin
        shadow_next[inc_bucket_d2[i]] = shadow_next[inc_bucket_d2[i]] + 1;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (dec_valid_d2[s]) begin
        shadow_next[dec_retire_d2[s].bucket] = shadow_next[dec_retire_d2[s].bucket] -
            int'(dec_retire_d2[s].count);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        shadow[b] <= 0;
      end
    end else begin
      shadow <= shadow_next;
    end
  end

  always_comb begin
    shadow_mismatch = 1'b0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (shadow[b] != int'(inflight[b])) begin
        shadow_mismatch = 1'b1;
      end
    end
  end

  counter_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !shadow_mismatch)
  else begin
    failures++;
    $error("counter exact");
  end

  // table and flags
  logic table_bad;
  logic flags_bad;

  always_comb begin
    table_bad = 1'b0;
    flags_bad = 1'b0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (!(table_state[b] inside {BKT_NORMAL, BKT_DRAINING, BKT_HELD})) begin
        table_bad = 1'b1;
      end
      if (int'(table_slice[b]) >= int'(NUM_SLICES)) begin
        table_bad = 1'b1;
      end
      if (draining[b] != (table_state[b] == BKT_DRAINING)) begin
        flags_bad = 1'b1;
      end
      if (inflight_zero[b] != (inflight[b] == '0)) begin
        flags_bad = 1'b1;
      end
    end
  end

  table_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !table_bad)
  else begin
    failures++;
    $error("table legal");
  end

  flags_match :
  assert property (@(posedge clk) disable iff (!rst_n) !flags_bad)
  else begin
    failures++;
    $error("flags match");
  end

endmodule

bind idl_bucket_map idl_bucket_map_chk #(
    .NUM_SLICES(NUM_SLICES),
    .INFLIGHT_W(INFLIGHT_W),
    .NUM_INC   (NumInc),
    .INC_DELTA_W(IncDeltaW),
    .DEC_DELTA_W(DecDeltaW)
) u_bucket_map_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .inc_valid    (inc_valid),
    .inc_bucket   (inc_bucket),
    .dec_valid    (dec_valid),
    .dec_retire   (dec_retire),
    .inc_delta_q  (inc_delta_q),
    .dec_delta_q  (dec_delta_q),
    .inflight     (inflight),
    .inflight_zero(inflight_zero),
    .draining     (draining),
    .table_state  (table_state),
    .table_slice  (table_slice)
);
