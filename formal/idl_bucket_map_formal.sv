module idl_bucket_map_formal
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned INFLIGHT_W = 11,
    parameter bucket_t WATCH = '0,
    localparam int unsigned HoldIdxW = $clog2(MAX_HOLD_QUEUES),
    localparam int unsigned CountW = INFLIGHT_W + 2
) (
    input logic clk,

    // handoff commands
    input logic        cmd_valid,
    input bucket_cmd_e cmd_op,
    input bucket_t     cmd_bucket,
    input slice_idx_t  cmd_slice,

    // crossbar side
    input logic    [NUM_PORTS-1:0]               port_inc_valid,
    input bucket_t [NUM_PORTS-1:0]               port_inc_bucket,
    input logic    [NUM_PORTS-1:0]               bound_valid,
    input logic    [NUM_PORTS-1:0][HoldIdxW-1:0] bound_queue,
    input logic    [MAX_HOLD_QUEUES-1:0]         hold_depart,
    input logic    [MAX_HOLD_QUEUES-1:0]         hold_arrive,
    input logic    [MAX_HOLD_QUEUES-1:0]         hold_empty,

    // slices
    input logic    [NUM_SLICES-1:0] retire_valid,
    input retire_t [NUM_SLICES-1:0] retire
);

  typedef logic signed [CountW-1:0] count_t;

  // reset in the first cycle only
  logic rst_n;
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  assign rst_n = !first;

  // the watched bucket
  bucket_t watch;

  assign watch = WATCH;

  idl_bucket_ctl_if ctl ();
  idl_retire_if slice_retire[NUM_SLICES] ();

  assign ctl.cmd_valid = cmd_valid;
  assign ctl.cmd_op = cmd_op;
  assign ctl.cmd_bucket = cmd_bucket;
  assign ctl.cmd_slice = cmd_slice;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign slice_retire[s].valid = retire_valid[s];
    assign slice_retire[s].retire = retire[s];
  end

  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  logic [NUM_PORTS-1:0] lookup_held;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] lookup_queue;
  logic [MAX_HOLD_QUEUES-1:0] hold_flipped;
  slice_idx_t [MAX_HOLD_QUEUES-1:0] hold_slice;
  logic [NUM_BUCKETS-1:0] inflight_zero;
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight;

  assign lookup_bucket = '0;

  idl_bucket_map #(
      .NUM_SLICES(NUM_SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_bucket_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl            (ctl),
      .lookup_bucket  (lookup_bucket),
      .lookup_slice   (lookup_slice),
      .lookup_held    (lookup_held),
      .lookup_queue   (lookup_queue),
      .port_inc_valid (port_inc_valid),
      .port_inc_bucket(port_inc_bucket),
      .bound_valid    (bound_valid),
      .bound_queue    (bound_queue),
      .hold_depart    (hold_depart),
      .hold_arrive    (hold_arrive),
      .hold_empty     (hold_empty),
      .hold_flipped   (hold_flipped),
      .hold_slice     (hold_slice),
      .slice_retire   (slice_retire)
  );

  // the counts are internal to the map and read through the hierarchy
  assign inflight = u_bucket_map.inflight;
  assign inflight_zero = u_bucket_map.inflight_zero;

  // events of the watched bucket, counted the moment they happen
  count_t added;
  count_t retired;

  always_comb begin
    added = '0;
    retired = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_inc_valid[p] && port_inc_bucket[p] == watch) begin
        added = added + 1'b1;
      end
    end
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      if (hold_depart[h] && u_bucket_map.queue_bucket[h] == watch) begin
        added = added + 1'b1;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (retire_valid[s] && retire[s].bucket == watch) begin
        retired = retired + count_t'(retire[s].count);
      end
    end
  end

  count_t raw;
  count_t raw_d1;
  count_t raw_d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw <= '0;
      raw_d1 <= '0;
      raw_d2 <= '0;
    end else begin
      raw <= raw + added - retired;
      raw_d1 <= raw;
      raw_d2 <= raw_d1;
    end
  end

  // the watched bucket's state as the lookups of the last cycle saw it
  logic seen_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_held <= 1'b0;
    end else begin
      seen_held <= ctl.state[watch] == BKT_HELD;
    end
  end

  // the crossbar's and the slices' side of the contract
  always_comb begin
    if (cmd_valid) begin
      assume (cmd_op inside {BCMD_DRAIN, BCMD_DRAIN_SLICE, BCMD_HOLD});
      assume (int'(cmd_slice) < int'(NUM_SLICES));
      if (cmd_op == BCMD_HOLD) begin
        assume (ctl.state[cmd_bucket] == BKT_DRAINING);
      end
    end
    // A lookup that sees HELD never routes to a slice. The crossbar routes in the cycle after
    // the lookup, so a request of the watched bucket may still be routed in its first HELD cycle.
    // Other buckets keep the stricter rule of the same cycle.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_inc_valid[p]) begin
        if (port_inc_bucket[p] == watch) begin
          assume (!seen_held);
        end else begin
          assume (ctl.state[port_inc_bucket[p]] != BKT_HELD);
        end
      end
    end
    // a hold queue sends only once its bucket has flipped
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      if (hold_depart[h]) begin
        assume (u_bucket_map.queue_busy[h] && hold_flipped[h]);
      end
    end
    // slices retire only what reached them, and hold a bounded number
    assume (raw + added - retired >= 0);
    assume (raw < 1024);
  end

  logic flip_now;
  logic [MAX_HOLD_QUEUES-1:0] owner;

  assign flip_now = ctl.flip_valid && ctl.flip_bucket == watch;

  always_comb begin
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      owner[h] = u_bucket_map.queue_busy[h] && u_bucket_map.queue_bucket[h] == watch;
    end
  end

  // the counter shows every event three cycles late, and exactly
  counter_exact :
  assert property (@(posedge clk) !rst_n || count_t'(inflight[watch]) == raw_d2);

  // at the flip every event of the bucket has reached the counter and the count is zero
  flip_with_nothing_in_flight :
  assert property (@(posedge clk) !rst_n || !flip_now || (raw == '0 && added == '0));

  flip_only_when_held :
  assert property (@(posedge clk) !rst_n || !flip_now || ctl.state[watch] == BKT_HELD);

  held_owns_one_queue :
  assert property (@(posedge clk) !rst_n || $countones(owner) == (ctl.state[watch] == BKT_HELD ? 1 : 0));

endmodule
