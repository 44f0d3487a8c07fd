module idl_bucket_map
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned INFLIGHT_W = 11,
    localparam int unsigned NumInc = NUM_PORTS + MAX_HOLD_QUEUES,
    localparam int unsigned HoldIdxW = $clog2(MAX_HOLD_QUEUES)
) (
    input logic clk,
    input logic rst_n,

    // handoff commands and table readback
    idl_bucket_ctl_if.map ctl,

    // route lookup, one per upstream port
    input  bucket_t    [NUM_PORTS-1:0]               lookup_bucket,
    output slice_idx_t [NUM_PORTS-1:0]               lookup_slice,
    output logic       [NUM_PORTS-1:0]               lookup_held,
    output logic       [NUM_PORTS-1:0][HoldIdxW-1:0] lookup_queue,
    output logic       [NUM_PORTS-1:0]               lookup_wait,

    // requests routed to a slice
    input logic    [NUM_PORTS-1:0] port_inc_valid,
    input bucket_t [NUM_PORTS-1:0] port_inc_bucket,

    // requests sent toward a hold queue
    input logic [NUM_PORTS-1:0]               bound_valid,
    input logic [NUM_PORTS-1:0][HoldIdxW-1:0] bound_queue,

    // hold queue traffic and control
    input  logic       [MAX_HOLD_QUEUES-1:0] hold_depart,
    input  logic       [MAX_HOLD_QUEUES-1:0] hold_arrive,
    input  logic       [MAX_HOLD_QUEUES-1:0] hold_empty,
    output logic       [MAX_HOLD_QUEUES-1:0] hold_flipped,
    output slice_idx_t [MAX_HOLD_QUEUES-1:0] hold_slice,

    // in-flight decrements, one report per slice per cycle
    idl_retire_if.dst slice_retire[NUM_SLICES]
);

  localparam int unsigned IncDeltaW = $clog2(NumInc + 1);
  localparam int unsigned MaxRetireCount = (1 << RETIRE_COUNT_W) - 1;
  localparam int unsigned DecDeltaW = $clog2(NUM_SLICES * MaxRetireCount + 1);
  localparam int unsigned GroupSize = 4;
  localparam int unsigned IncGroups = (NumInc + GroupSize - 1) / GroupSize;
  localparam int unsigned DecGroups = (NUM_SLICES + GroupSize - 1) / GroupSize;
  localparam int unsigned BoundW = $clog2(2 * NUM_PORTS + HOLD_QUEUE_DEPTH + 2);
  localparam int unsigned BoundIncW = $clog2(NUM_PORTS + 1);
  // The age of a hold counts from its first HELD cycle. A lookup is answered one cycle after it is
  // made, so a request can still be routed to the old slice in the first HELD cycle. Its increment
  // shows in the counter three cycles later and the flip reads the zero flag one cycle after that.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned AgeW = $clog2(SettleCycles + 1);

  // bucket table
  slice_idx_t [NUM_BUCKETS-1:0] table_slice;
  bucket_state_e [NUM_BUCKETS-1:0] table_state;
  logic [NUM_BUCKETS-1:0] draining;

  // in-flight counts
  logic [NUM_BUCKETS-1:0] inflight_zero;
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight;

  // hold queue ownership
  logic [MAX_HOLD_QUEUES-1:0] queue_busy;
  logic [MAX_HOLD_QUEUES-1:0] queue_flipped;
  logic [MAX_HOLD_QUEUES-1:0] queue_flip_old;
  bucket_t [MAX_HOLD_QUEUES-1:0] queue_bucket;
  slice_idx_t [MAX_HOLD_QUEUES-1:0] queue_target;
  logic [MAX_HOLD_QUEUES-1:0][AgeW-1:0] queue_age;
  logic [MAX_HOLD_QUEUES-1:0] queue_zero;
  logic [MAX_HOLD_QUEUES-1:0][BoundW-1:0] queue_bound;
  logic [MAX_HOLD_QUEUES-1:0][BoundIncW-1:0] bound_inc;
  logic [MAX_HOLD_QUEUES-1:0] queue_settled;
  logic [MAX_HOLD_QUEUES-1:0] flip_ready;
  logic [MAX_HOLD_QUEUES-1:0] flip_pick;
  logic [MAX_HOLD_QUEUES-1:0] leave;
  logic [HoldIdxW-1:0] flip_idx;
  logic [HoldIdxW-1:0] free_idx;
  logic any_free;

  // commands
  logic cmd_take;
  logic take_drain;
  logic take_drain_slice;
  logic take_hold;

  assign ctl.cmd_ready = rst_n && (ctl.cmd_op != BCMD_HOLD || any_free);
  assign cmd_take = ctl.cmd_valid && ctl.cmd_ready;
  assign take_drain = cmd_take && (ctl.cmd_op == BCMD_DRAIN);
  assign take_drain_slice = cmd_take && (ctl.cmd_op == BCMD_DRAIN_SLICE);
  assign take_hold = cmd_take && (ctl.cmd_op == BCMD_HOLD);

  always_comb begin
    any_free = 1'b0;
    free_idx = '0;
    for (int h = MAX_HOLD_QUEUES - 1; h >= 0; h--) begin
      if (!queue_busy[h]) begin
        any_free = 1'b1;
        free_idx = HoldIdxW'(h);
      end
    end
  end

  // flip, one bucket per cycle, lowest queue first
  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_flip_ready
    assign queue_settled[h] = (queue_age[h] == AgeW'(SettleCycles));
    assign flip_ready[h] = queue_busy[h] && !queue_flipped[h] && queue_settled[h] && queue_zero[h];
  end

  always_comb begin
    flip_idx = '0;
    for (int h = MAX_HOLD_QUEUES - 1; h >= 0; h--) begin
      if (flip_ready[h]) begin
        flip_idx = HoldIdxW'(h);
      end
    end
  end

  assign flip_pick = (|flip_ready) ? (MAX_HOLD_QUEUES'(1) << flip_idx) : '0;
  assign ctl.flip_valid = |flip_ready;
  assign ctl.flip_bucket = queue_bucket[flip_idx];

  // hold-bound counts
  // A count is kept per queue rather than per bucket: only a HELD bucket can have one, and it
  // keeps its queue until the count is zero. The bound requests are counted one cycle after the
  // crossbar reports them. The last one is reported in the cycle after the flip, because it was
  // looked up in the flip cycle, so a queue leaves no earlier than two cycles after its flip.
  logic [NUM_PORTS-1:0] bound_valid_q;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] bound_queue_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_valid_q <= '0;
    end else begin
      bound_valid_q <= bound_valid;
    end
  end

  always_ff @(posedge clk) begin
    bound_queue_q <= bound_queue;
  end

  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_bound
    always_comb begin
      bound_inc[h] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bound_valid_q[p] && bound_queue_q[p] == HoldIdxW'(h)) begin
          bound_inc[h] = bound_inc[h] + 1'b1;
        end
      end
    end

    assign leave[h] = queue_busy[h] && queue_flip_old[h] && hold_empty[h] &&
        queue_bound[h] == '0 && bound_inc[h] == '0;
  end

  // hold queue state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_busy <= '0;
      queue_flipped <= '0;
      queue_flip_old <= '0;
      queue_age <= '0;
      queue_zero <= '0;
      queue_bound <= '0;
    end else begin
      for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
        queue_zero[h]  <= inflight_zero[queue_bucket[h]];
        queue_bound[h] <= queue_bound[h] + BoundW'(bound_inc[h]) - BoundW'(hold_arrive[h]);
        if (take_hold && free_idx == HoldIdxW'(h)) begin
          queue_busy[h] <= 1'b1;
          queue_flipped[h] <= 1'b0;
          queue_flip_old[h] <= 1'b0;
          queue_age[h] <= '0;
        end else begin
          queue_flip_old[h] <= queue_flipped[h];
          if (leave[h]) begin
            queue_busy[h] <= 1'b0;
          end
          if (flip_pick[h]) begin
            queue_flipped[h] <= 1'b1;
          end
          if (!queue_settled[h]) begin
            queue_age[h] <= queue_age[h] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_bucket <= '0;
      queue_target <= '0;
    end else if (take_hold) begin
      queue_bucket[free_idx] <= ctl.cmd_bucket;
      queue_target[free_idx] <= ctl.cmd_slice;
    end
  end

  assign hold_flipped = queue_flipped;
  assign hold_slice   = queue_target;

  // bucket table
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_table
    logic drain_hit;
    logic hold_hit;
    logic flip_hit;
    logic leave_hit;

    assign drain_hit = table_state[b] == BKT_NORMAL &&
        ((take_drain && ctl.cmd_bucket == bucket_t'(b)) ||
         (take_drain_slice && table_slice[b] == ctl.cmd_slice));
    assign hold_hit = take_hold && ctl.cmd_bucket == bucket_t'(b) && table_state[b] == BKT_DRAINING;
    assign flip_hit = ctl.flip_valid && ctl.flip_bucket == bucket_t'(b);

    always_comb begin
      leave_hit = 1'b0;
      for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
        if (leave[h] && queue_bucket[h] == bucket_t'(b)) begin
          leave_hit = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_slice[b] <= SLICE_W'(b % NUM_SLICES);
        table_state[b] <= BKT_NORMAL;
        draining[b] <= 1'b0;
      end else begin
        if (leave_hit) begin
          table_state[b] <= BKT_NORMAL;
        end else if (hold_hit) begin
          table_state[b] <= BKT_HELD;
        end else if (drain_hit) begin
          table_state[b] <= BKT_DRAINING;
        end
        if (flip_hit) begin
          table_slice[b] <= queue_target[flip_idx];
        end
        if (drain_hit) begin
          draining[b] <= 1'b1;
        end else if (flip_hit) begin
          draining[b] <= 1'b0;
        end
      end
    end
  end

  assign ctl.slice = table_slice;
  assign ctl.state = table_state;
  assign ctl.draining = draining;

  // route lookup
  // The answer is registered, so it leaves for the crossbar in the next cycle and shows the table
  // as it was in the cycle of the lookup. A flipped bucket sends no more requests to its queue.
  // They wait at the lookup until the bucket is NORMAL, so steady traffic cannot keep the queue
  // from emptying.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lookup
    logic [MAX_HOLD_QUEUES-1:0] match;
    logic [HoldIdxW-1:0] queue;

    always_comb begin
      queue = '0;
      for (int h = MAX_HOLD_QUEUES - 1; h >= 0; h--) begin
        match[h] = queue_busy[h] && queue_bucket[h] == lookup_bucket[p];
        if (match[h]) begin
          queue = HoldIdxW'(h);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lookup_held[p] <= 1'b0;
        lookup_wait[p] <= 1'b0;
      end else begin
        lookup_held[p] <= |(match & ~queue_flipped);
        lookup_wait[p] <= |(match & queue_flipped);
      end
    end

    always_ff @(posedge clk) begin
      lookup_slice[p] <= table_slice[lookup_bucket[p]];
      lookup_queue[p] <= queue;
    end
  end

  // An increment or retirement presented in cycle t shows in inflight from cycle t + 3, so a flip
  // decision must wait three cycles after the last increment that its bucket can take.

  // stage 1: register every source
  logic [NumInc-1:0] inc_valid;
  bucket_t [NumInc-1:0] inc_bucket;
  logic [NUM_SLICES-1:0] dec_valid;
  retire_t [NUM_SLICES-1:0] dec_retire;
  logic [NumInc-1:0] inc_valid_q;
  bucket_t [NumInc-1:0] inc_bucket_q;
  logic [NUM_SLICES-1:0] dec_valid_q;
  retire_t [NUM_SLICES-1:0] dec_retire_q;

  assign inc_valid  = {hold_depart, port_inc_valid};
  assign inc_bucket = {queue_bucket, port_inc_bucket};

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_retire
    assign dec_valid[s]  = slice_retire[s].valid;
    assign dec_retire[s] = slice_retire[s].retire;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_valid_q <= '0;
      dec_valid_q <= '0;
    end else begin
      inc_valid_q <= inc_valid;
      dec_valid_q <= dec_valid;
    end
  end

  always_ff @(posedge clk) begin
    inc_bucket_q <= inc_bucket;
    dec_retire_q <= dec_retire;
  end

  // stage 2: per-bucket sum of increments and decrements
  logic [NumInc-1:0][NUM_BUCKETS-1:0] inc_hit;
  logic [NUM_SLICES-1:0][NUM_BUCKETS-1:0] dec_hit;
  logic [NUM_BUCKETS-1:0][IncDeltaW-1:0] inc_delta;
  logic [NUM_BUCKETS-1:0][DecDeltaW-1:0] dec_delta;
  logic [NUM_BUCKETS-1:0][IncDeltaW-1:0] inc_delta_q;
  logic [NUM_BUCKETS-1:0][DecDeltaW-1:0] dec_delta_q;

  for (genvar i = 0; i < NumInc; i++) begin : g_inc_decode
    assign inc_hit[i] = inc_valid_q[i] ? (NUM_BUCKETS'(1) << inc_bucket_q[i]) : '0;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_dec_decode
    assign dec_hit[s] = dec_valid_q[s] ? (NUM_BUCKETS'(1) << dec_retire_q[s].bucket) : '0;
  end

  // sums are formed in groups of four to keep the adder chains short
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_delta
    logic [IncGroups-1:0][IncDeltaW-1:0] inc_group;
    logic [DecGroups-1:0][DecDeltaW-1:0] dec_group;

    always_comb begin
      inc_group = '0;
      for (int i = 0; i < NumInc; i++) begin
        inc_group[i/GroupSize] = inc_group[i/GroupSize] + IncDeltaW'(inc_hit[i][b]);
      end
      inc_delta[b] = '0;
      for (int g = 0; g < IncGroups; g++) begin
        inc_delta[b] = inc_delta[b] + inc_group[g];
      end
    end

    always_comb begin
      dec_group = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (dec_hit[s][b]) begin
          dec_group[s/GroupSize] = dec_group[s/GroupSize] + DecDeltaW'(dec_retire_q[s].count);
        end
      end
      dec_delta[b] = '0;
      for (int g = 0; g < DecGroups; g++) begin
        dec_delta[b] = dec_delta[b] + dec_group[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_delta_q <= '0;
      dec_delta_q <= '0;
    end else begin
      inc_delta_q <= inc_delta;
      dec_delta_q <= dec_delta;
    end
  end

  // stage 3: one add per counter
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] count_next;

  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_count
    assign count_next[b] = inflight[b] + INFLIGHT_W'(inc_delta_q[b]) - INFLIGHT_W'(dec_delta_q[b]);
    assign inflight_zero[b] = (inflight[b] == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= count_next;
    end
  end

endmodule
