module idl_bucket_map_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned INFLIGHT_W = 11,
    parameter int unsigned NUM_INC = NUM_PORTS + MAX_HOLD_QUEUES,
    parameter int unsigned INC_DELTA_W = 4,
    parameter int unsigned DEC_DELTA_W = 7,
    parameter int unsigned BOUND_W = 5,
    parameter int unsigned BOUND_INC_W = 4
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic          [        NUM_INC-1:0]                  inc_valid,
    input bucket_t       [        NUM_INC-1:0]                  inc_bucket,
    input logic          [     NUM_SLICES-1:0]                  dec_valid,
    input retire_t       [     NUM_SLICES-1:0]                  dec_retire,
    input logic          [    NUM_BUCKETS-1:0][INC_DELTA_W-1:0] inc_delta_q,
    input logic          [    NUM_BUCKETS-1:0][DEC_DELTA_W-1:0] dec_delta_q,
    input logic          [    NUM_BUCKETS-1:0][ INFLIGHT_W-1:0] inflight,
    input logic          [    NUM_BUCKETS-1:0]                  inflight_zero,
    input logic          [    NUM_BUCKETS-1:0]                  draining,
    input bucket_state_e [    NUM_BUCKETS-1:0]                  table_state,
    input slice_idx_t    [    NUM_BUCKETS-1:0]                  table_slice,
    input logic                                                 cmd_take,
    input bucket_cmd_e                                          cmd_op,
    input bucket_t                                              cmd_bucket,
    input slice_idx_t                                           cmd_slice,
    input logic                                                 flip_valid,
    input bucket_t                                              flip_bucket,
    input logic          [MAX_HOLD_QUEUES-1:0]                  queue_busy,
    input logic          [MAX_HOLD_QUEUES-1:0]                  queue_flipped,
    input bucket_t       [MAX_HOLD_QUEUES-1:0]                  queue_bucket,
    input slice_idx_t    [MAX_HOLD_QUEUES-1:0]                  queue_target,
    input logic          [MAX_HOLD_QUEUES-1:0][    BOUND_W-1:0] queue_bound,
    input logic          [MAX_HOLD_QUEUES-1:0][BOUND_INC_W-1:0] bound_inc,
    input logic          [MAX_HOLD_QUEUES-1:0]                  hold_arrive,
    input logic          [MAX_HOLD_QUEUES-1:0]                  hold_empty,
    input logic          [MAX_HOLD_QUEUES-1:0]                  leave
);

  localparam int unsigned MaxInflight = (1 << INFLIGHT_W) - 1;
  localparam int unsigned MaxBound = (1 << BOUND_W) - 1;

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

  // In-flight count of the flipping bucket as of now, from its shadow count and the two cycles of
  // events that the shadow has not taken yet. Only the one bucket is summed, because a count per
  // bucket over every event source made the simulation model too large to compile.
  function automatic int events_of(input bucket_t bucket, input logic [NUM_INC-1:0] valid,
                                   input bucket_t [NUM_INC-1:0] buckets,
                                   input logic [NUM_SLICES-1:0] retire_valid,
                                   input retire_t [NUM_SLICES-1:0] retires);
    int sum;
    sum = 0;
    for (int i = 0; i < NUM_INC; i++) begin
      if (valid[i] && buckets[i] == bucket) begin
        sum++;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (retire_valid[s] && retires[s].bucket == bucket) begin
        sum -= int'(retires[s].count);
      end
    end
    return sum;
  endfunction

  int flip_raw;
  int flip_raw_next;

  always_comb begin
    flip_raw = shadow[flip_bucket] +
        events_of(flip_bucket, inc_valid_d2, inc_bucket_d2, dec_valid_d2, dec_retire_d2) +
        events_of(flip_bucket, inc_valid_d1, inc_bucket_d1, dec_valid_d1, dec_retire_d1);
    flip_raw_next = flip_raw +
        events_of(flip_bucket, inc_valid, inc_bucket, dec_valid, dec_retire);
  end

  // the mask follows the state, and a HELD bucket owns exactly one queue
  logic mask_bad;
  logic queue_bad;

  always_comb begin
    int   owners;
    logic unflipped;
    mask_bad  = 1'b0;
    queue_bad = 1'b0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      owners = 0;
      unflipped = 1'b0;
      for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
        if (queue_busy[h] && queue_bucket[h] == bucket_t'(b)) begin
          owners++;
          unflipped = !queue_flipped[h];
        end
      end
      if (owners != ((table_state[b] == BKT_HELD) ? 1 : 0)) begin
        queue_bad = 1'b1;
      end
      if (draining[b] != (table_state[b] == BKT_DRAINING ||
                          (table_state[b] == BKT_HELD && unflipped))) begin
        mask_bad = 1'b1;
      end
    end
  end

  mask_until_flip :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_bad)
  else begin
    failures++;
    $error("mask until flip");
  end

  held_owns_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_bad)
  else begin
    failures++;
    $error("held owns queue");
  end

  // commands the table allows
  drain_of_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_op == BCMD_DRAIN |-> table_state[cmd_bucket] == BKT_NORMAL)
  else begin
    failures++;
    $error("drain of normal");
  end

  hold_of_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_op == BCMD_HOLD |-> table_state[cmd_bucket] == BKT_DRAINING)
  else begin
    failures++;
    $error("hold of draining");
  end

  command_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take |-> cmd_op inside {BCMD_DRAIN, BCMD_DRAIN_SLICE, BCMD_HOLD})
  else begin
    failures++;
    $error("command known");
  end

  command_slice_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_op != BCMD_DRAIN |-> int'(cmd_slice) < int'(NUM_SLICES))
  else begin
    failures++;
    $error("command slice in range");
  end

  // hold before flip: only a HELD bucket flips, with nothing of it in flight
  logic flip_bad;
  slice_idx_t flip_target;

  always_comb begin
    flip_bad = 1'b0;
    flip_target = '0;
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      if (queue_busy[h] && queue_bucket[h] == flip_bucket) begin
        flip_target = queue_target[h];
      end
    end
    if (flip_valid) begin
      if (table_state[flip_bucket] != BKT_HELD || flip_raw != 0 || flip_raw_next != 0) begin
        flip_bad = 1'b1;
      end
      for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
        if (queue_busy[h] && queue_bucket[h] == flip_bucket && queue_flipped[h]) begin
          flip_bad = 1'b1;
        end
      end
    end
  end

  flip_with_nothing_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !flip_bad)
  else begin
    failures++;
    $error("flip with nothing in flight");
  end

  flip_takes_target :
  assert property (@(posedge clk) disable iff (!rst_n) flip_valid |=> table_slice[$past(
      flip_bucket
  )] == $past(
      flip_target
  ))
  else begin
    failures++;
    $error("flip takes target");
  end

  // hold-bound counts and the return to NORMAL
  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_queue
    bound_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(queue_bound[h]) + int'(bound_inc[h]) >= int'(hold_arrive[h]))
    else begin
      failures++;
      $error("bound no underflow");
    end

    bound_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(queue_bound[h]) + int'(bound_inc[h]) - int'(hold_arrive[h]) <= int'(MaxBound))
    else begin
      failures++;
      $error("bound no overflow");
    end

    bound_only_while_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !queue_busy[h] |-> queue_bound[h] == '0 && bound_inc[h] == '0 && hold_empty[h])
    else begin
      failures++;
      $error("bound only while held");
    end

    return_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        leave[h] |-> queue_flipped[h] && hold_empty[h] && queue_bound[h] == '0 &&
        bound_inc[h] == '0)
    else begin
      failures++;
      $error("return when empty");
    end
  end

endmodule

bind idl_bucket_map idl_bucket_map_chk #(
    .NUM_SLICES (NUM_SLICES),
    .INFLIGHT_W (INFLIGHT_W),
    .NUM_INC    (NumInc),
    .INC_DELTA_W(IncDeltaW),
    .DEC_DELTA_W(DecDeltaW),
    .BOUND_W    (BoundW),
    .BOUND_INC_W(BoundIncW)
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
    .table_slice  (table_slice),
    .cmd_take     (cmd_take),
    .cmd_op       (ctl.cmd_op),
    .cmd_bucket   (ctl.cmd_bucket),
    .cmd_slice    (ctl.cmd_slice),
    .flip_valid   (ctl.flip_valid),
    .flip_bucket  (ctl.flip_bucket),
    .queue_busy   (queue_busy),
    .queue_flipped(queue_flipped),
    .queue_bucket (queue_bucket),
    .queue_target (queue_target),
    .queue_bound  (queue_bound),
    .bound_inc    (bound_inc),
    .hold_arrive  (hold_arrive),
    .hold_empty   (hold_empty),
    .leave        (leave)
);
