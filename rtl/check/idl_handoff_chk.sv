module idl_handoff_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned INFLIGHT_W = 11,
    parameter int unsigned BOUND_W = 6,
    parameter int unsigned BOUND_INC_W = 4,
    // Buckets watched: the 16 whose home is slice 9, which the power tests move, and the first and
    // last two. Watching all 256 slowed the harness by some 70%.
    parameter logic [NUM_BUCKETS-1:0] WATCH = {16'hc200, {14{16'h0200}}, 16'h0203}
) (
    input logic clk,
    input logic rst_n,

    // requests taken at the lookup
    input logic    [NUM_PORTS-1:0] route_valid,
    input bucket_t [NUM_PORTS-1:0] route_bucket,

    // hold queues and slice inputs
    idl_line_req_if.mon hold_in  [MAX_HOLD_QUEUES],
    idl_line_req_if.mon hold_req [MAX_HOLD_QUEUES],
    idl_line_req_if.mon slice_req[     NUM_SLICES],
    input logic [NUM_SLICES-1:0][MAX_HOLD_QUEUES-1:0] slice_hold,

    // retirements
    idl_retire_if.dst slice_retire[NUM_SLICES],

    // bucket table and counters
    input bucket_state_e [    NUM_BUCKETS-1:0]                 table_state,
    input slice_idx_t    [    NUM_BUCKETS-1:0]                 table_slice,
    input logic                                                flip_valid,
    input bucket_t                                             flip_bucket,
    input logic          [    NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight,
    input logic          [MAX_HOLD_QUEUES-1:0]                 queue_busy,
    input bucket_t       [MAX_HOLD_QUEUES-1:0]                 queue_bucket,
    input logic          [MAX_HOLD_QUEUES-1:0][   BOUND_W-1:0] queue_bound,
    input logic          [MAX_HOLD_QUEUES-1:0][BOUND_INC_W-1:0] queue_bound_inc
);

  logic [MAX_HOLD_QUEUES-1:0] push_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] push_bucket;
  logic [MAX_HOLD_QUEUES-1:0] pop_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] pop_bucket;
  logic [NUM_SLICES-1:0] slice_take;
  bucket_t [NUM_SLICES-1:0] slice_bucket;
  logic [NUM_SLICES-1:0] slice_from_hold;
  logic [NUM_SLICES-1:0] retire_valid;
  retire_t [NUM_SLICES-1:0] retire;

  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_hold
    assign push_take[h] = hold_in[h].valid && hold_in[h].ready;
    assign push_bucket[h] = hold_in[h].req.bucket;
    assign pop_take[h] = hold_req[h].valid && hold_req[h].ready;
    assign pop_bucket[h] = hold_req[h].req.bucket;
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign slice_take[s] = slice_req[s].valid && slice_req[s].ready;
    assign slice_bucket[s] = slice_req[s].req.bucket;
    assign slice_from_hold[s] = |slice_hold[s];
    assign retire_valid[s] = slice_retire[s].valid;
    assign retire[s] = slice_retire[s].retire;
  end

  // watched buckets
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_bucket
    if (WATCH[b]) begin : g_watch
      idl_handoff_prop #(
          .NUM_SLICES(NUM_SLICES),
          .NUM_HOLD  (MAX_HOLD_QUEUES),
          .INFLIGHT_W(INFLIGHT_W),
          .BOUND_W   (BOUND_W),
          .BOUND_INC_W(BOUND_INC_W)
      ) u_handoff_prop (
          .clk             (clk),
          .rst_n           (rst_n),
          .watch           (bucket_t'(b)),
          .port_take       (route_valid),
          .port_bucket     (route_bucket),
          .hold_push       (push_take),
          .hold_push_bucket(push_bucket),
          .hold_pop        (pop_take),
          .hold_pop_bucket (pop_bucket),
          .slice_take      (slice_take),
          .slice_bucket    (slice_bucket),
          .slice_from_hold (slice_from_hold),
          .retire_valid    (retire_valid),
          .retire          (retire),
          .table_state     (table_state),
          .table_slice     (table_slice),
          .flip_valid      (flip_valid),
          .flip_bucket     (flip_bucket),
          .inflight        (inflight),
          .queue_busy      (queue_busy),
          .queue_bucket    (queue_bucket),
          .queue_bound     (queue_bound),
          .queue_bound_inc (queue_bound_inc)
      );
    end
  end

endmodule

bind idl_top idl_handoff_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_handoff_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .route_valid (inc_valid | bound_valid),
    .route_bucket(inc_bucket),
    .hold_in     (hold_in),
    .hold_req    (hold_req),
    .slice_req   (slice_req),
    .slice_hold  (u_xbar_req.out_hold),
    .slice_retire(slice_retire),
    .table_state (bucket_ctl.state),
    .table_slice (bucket_ctl.slice),
    .flip_valid  (bucket_ctl.flip_valid),
    .flip_bucket (bucket_ctl.flip_bucket),
    .inflight    (u_bucket_map.inflight),
    .queue_busy  (u_bucket_map.queue_busy),
    .queue_bucket(u_bucket_map.queue_bucket),
    .queue_bound (u_bucket_map.queue_bound),
    .queue_bound_inc(u_bucket_map.bound_inc)
);
