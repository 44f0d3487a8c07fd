// every bucket watched at once, the same checkers as the formal proof
module tb_handoff_props
  import idl_pkg::*;
#(
    parameter int unsigned SLICES = MAX_SLICES,
    parameter int unsigned HOLDS = MAX_HOLD_QUEUES,
    parameter int unsigned INFLIGHT_W = 11,
    parameter int unsigned BOUND_W = 6,
    parameter int unsigned BOUND_INC_W = 4
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic          [  NUM_PORTS-1:0]                  route_valid,
    input bucket_t       [  NUM_PORTS-1:0]                  route_bucket,
    input logic          [      HOLDS-1:0]                  push_valid,
    input logic          [      HOLDS-1:0]                  push_ready,
    input line_req_t                                        push_data  [HOLDS],
    input logic          [      HOLDS-1:0]                  pop_valid,
    input logic          [      HOLDS-1:0]                  pop_ready,
    input line_req_t                                        pop_data   [HOLDS],
    input logic          [     SLICES-1:0]                  sink_valid,
    input logic          [     SLICES-1:0]                  sink_ready,
    input line_req_t                                        sink_data  [SLICES],
    input logic          [     SLICES-1:0][      HOLDS-1:0] sink_hold,
    input logic          [     SLICES-1:0]                  retire_valid,
    input retire_t       [     SLICES-1:0]                  retire_data,
    input bucket_state_e [NUM_BUCKETS-1:0]                  table_state,
    input slice_idx_t    [NUM_BUCKETS-1:0]                  table_slice,
    input logic                                             flip_valid,
    input bucket_t                                          flip_bucket,
    input logic          [NUM_BUCKETS-1:0][ INFLIGHT_W-1:0] inflight,
    input logic          [      HOLDS-1:0]                  queue_busy,
    input bucket_t       [      HOLDS-1:0]                  queue_bucket,
    input logic          [      HOLDS-1:0][    BOUND_W-1:0] queue_bound,
    input logic          [      HOLDS-1:0][BOUND_INC_W-1:0] queue_bound_inc
);

  logic [NUM_PORTS-1:0] port_take;
  bucket_t [NUM_PORTS-1:0] port_bucket;
  logic [HOLDS-1:0] push_take;
  bucket_t [HOLDS-1:0] push_bucket;
  logic [HOLDS-1:0] pop_take;
  bucket_t [HOLDS-1:0] pop_bucket;
  logic [SLICES-1:0] sink_take;
  bucket_t [SLICES-1:0] sink_bucket;
  logic [SLICES-1:0] sink_from_hold;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_take[p]   = route_valid[p];
      port_bucket[p] = route_bucket[p];
    end
    for (int h = 0; h < HOLDS; h++) begin
      push_take[h]   = push_valid[h] && push_ready[h];
      push_bucket[h] = push_data[h].bucket;
      pop_take[h]    = pop_valid[h] && pop_ready[h];
      pop_bucket[h]  = pop_data[h].bucket;
    end
    for (int s = 0; s < SLICES; s++) begin
      sink_take[s] = sink_valid[s] && sink_ready[s];
      sink_bucket[s] = sink_data[s].bucket;
      sink_from_hold[s] = |sink_hold[s];
    end
  end

  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : g_bucket
    idl_handoff_prop #(
        .NUM_SLICES(SLICES),
        .NUM_HOLD  (HOLDS),
        .INFLIGHT_W(INFLIGHT_W),
        .BOUND_W   (BOUND_W),
        .BOUND_INC_W(BOUND_INC_W)
    ) u_handoff_prop (
        .clk             (clk),
        .rst_n           (rst_n),
        .watch           (bucket_t'(b)),
        .port_take       (port_take),
        .port_bucket     (port_bucket),
        .hold_push       (push_take),
        .hold_push_bucket(push_bucket),
        .hold_pop        (pop_take),
        .hold_pop_bucket (pop_bucket),
        .slice_take      (sink_take),
        .slice_bucket    (sink_bucket),
        .slice_from_hold (sink_from_hold),
        .retire_valid    (retire_valid),
        .retire          (retire_data),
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

endmodule

bind tb_xbar tb_handoff_props #(
    .SLICES(SLICES),
    .HOLDS (HOLDS)
) u_handoff_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .route_valid (u_xbar_req.inc_valid | u_xbar_req.bound_valid),
    .route_bucket(u_xbar_req.inc_bucket),
    .push_valid  (push_valid),
    .push_ready  (push_ready),
    .push_data   (push_data),
    .pop_valid   (pop_valid),
    .pop_ready   (pop_ready),
    .pop_data    (pop_data),
    .sink_valid  (sink_valid),
    .sink_ready  (sink_ready),
    .sink_data   (sink_data),
    .sink_hold   (u_xbar_req.out_hold),
    .retire_valid(retire_valid),
    .retire_data (retire_data),
    .table_state (ctl.state),
    .table_slice (ctl.slice),
    .flip_valid  (ctl.flip_valid),
    .flip_bucket (ctl.flip_bucket),
    .inflight    (inflight),
    .queue_busy  (u_bucket_map.queue_busy),
    .queue_bucket(u_bucket_map.queue_bucket),
    .queue_bound (u_bucket_map.queue_bound),
    .queue_bound_inc(u_bucket_map.bound_inc)
);

bind idl_hold_queue idl_hold_queue_prop #(
    .DEPTH(DEPTH)
) u_hold_queue_prop (
    .clk      (clk),
    .rst_n    (rst_n),
    .pick     (1'b1),
    .push_take(push_take),
    .push_req (push.req),
    .pop_valid(pop.valid),
    .pop_take (pop_take),
    .pop_req  (pop.req),
    .flipped  (flipped),
    .empty    (empty)
);
