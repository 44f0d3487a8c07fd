module idl_fabric_formal
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned INFLIGHT_W = 11,
    parameter int unsigned SLICE_LIMIT = 256,
    parameter bucket_t WATCH = '0
) (
    input logic clk,

    // ports
    input logic    [NUM_PORTS-1:0] port_valid,
    input bucket_t [NUM_PORTS-1:0] port_bucket,

    // handoff commands
    input logic        cmd_valid,
    input bucket_cmd_e cmd_op,
    input bucket_t     cmd_bucket,
    input slice_idx_t  cmd_slice,

    // slices
    input logic                          [NUM_SLICES-1:0] slice_ready,
    input logic                          [NUM_SLICES-1:0] retire_valid,
    input bucket_t                       [NUM_SLICES-1:0] retire_bucket,
    input logic    [NUM_SLICES-1:0][RETIRE_COUNT_W-1:0]   retire_count,

    // hold queue tracers
    input logic [MAX_HOLD_QUEUES-1:0] trace_pick
);

  localparam int unsigned HoldIdxW = $clog2(MAX_HOLD_QUEUES);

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

  // fabric
  idl_line_req_if port_req[NUM_PORTS] ();
  idl_line_req_if hold_in[MAX_HOLD_QUEUES] ();
  idl_line_req_if hold_req[MAX_HOLD_QUEUES] ();
  idl_line_req_if slice_req[NUM_SLICES] ();
  idl_retire_if slice_retire[NUM_SLICES] ();
  idl_bucket_ctl_if ctl ();

  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  logic [NUM_PORTS-1:0] lookup_held;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] lookup_queue;
  logic [NUM_PORTS-1:0] lookup_wait;
  logic [NUM_PORTS-1:0] inc_valid;
  bucket_t [NUM_PORTS-1:0] inc_bucket;
  logic [NUM_PORTS-1:0] bound_valid;
  logic [NUM_PORTS-1:0][HoldIdxW-1:0] bound_queue;
  logic [MAX_HOLD_QUEUES-1:0] hold_depart;
  logic [MAX_HOLD_QUEUES-1:0] hold_arrive;
  logic [MAX_HOLD_QUEUES-1:0] hold_empty;
  logic [MAX_HOLD_QUEUES-1:0] hold_next_valid;
  line_req_t hold_next_req[MAX_HOLD_QUEUES];
  logic [MAX_HOLD_QUEUES-1:0] hold_flipped;
  slice_idx_t [MAX_HOLD_QUEUES-1:0] hold_slice;
  logic [NUM_BUCKETS-1:0] inflight_zero;
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight;

  // Requests carry only their bucket, their port and one tag bit in the transaction field. The
  // tag is set when the lookup at the port sends the request toward the hold queue, and tells the
  // checker at the slice input which path a request took. A request taken while its bucket is
  // flipped waits for its route, which is then direct. The checker sees a request when it gets
  // its route.
  logic [NUM_PORTS-1:0] port_take;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    line_req_t req;

    always_comb begin
      req = '0;
      req.bucket = port_bucket[p];
      req.port = port_idx_t'(p);
      req.txn = wr_txn_t'(lookup_held[p]);
    end

    assign port_req[p].valid = port_valid[p];
    assign port_req[p].req = req;
    assign port_take[p] = inc_valid[p] || bound_valid[p];
  end

  logic [MAX_HOLD_QUEUES-1:0] push_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] push_bucket;
  logic [MAX_HOLD_QUEUES-1:0] pop_take;
  bucket_t [MAX_HOLD_QUEUES-1:0] pop_bucket;

  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_hold
    idl_hold_queue u_hold_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push      (hold_in[h]),
        .pop       (hold_req[h]),
        .next_valid(hold_next_valid[h]),
        .next_req  (hold_next_req[h]),
        .flipped   (hold_flipped[h]),
        .empty     (hold_empty[h])
    );

    assign push_take[h] = hold_in[h].valid && hold_in[h].ready;
    assign push_bucket[h] = hold_in[h].req.bucket;
    assign pop_take[h] = hold_req[h].valid && hold_req[h].ready;
    assign pop_bucket[h] = hold_req[h].req.bucket;

    idl_hold_queue_prop u_hold_queue_prop (
        .clk      (clk),
        .rst_n    (rst_n),
        .pick     (trace_pick[h]),
        .push_take(push_take[h]),
        .push_req (hold_in[h].req),
        .pop_valid(hold_req[h].valid),
        .pop_take (pop_take[h]),
        .pop_req  (hold_req[h].req),
        .flipped  (hold_flipped[h]),
        .empty    (hold_empty[h])
    );
  end

  logic [NUM_SLICES-1:0] slice_take;
  bucket_t [NUM_SLICES-1:0] slice_bucket;
  logic [NUM_SLICES-1:0] slice_from_hold;
  retire_t [NUM_SLICES-1:0] retire;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign slice_req[s].ready = slice_ready[s];
    assign slice_take[s] = slice_req[s].valid && slice_ready[s];
    assign slice_bucket[s] = slice_req[s].req.bucket;
    assign slice_from_hold[s] = slice_req[s].req.txn[0];
    assign retire[s].bucket = retire_bucket[s];
    assign retire[s].count = retire_count[s];
    assign slice_retire[s].valid = retire_valid[s];
    assign slice_retire[s].retire = retire[s];
  end

  assign ctl.cmd_valid = cmd_valid;
  assign ctl.cmd_op = cmd_op;
  assign ctl.cmd_bucket = cmd_bucket;
  assign ctl.cmd_slice = cmd_slice;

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
      .lookup_wait    (lookup_wait),
      .port_inc_valid (inc_valid),
      .port_inc_bucket(inc_bucket),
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

  idl_xbar_req #(
      .NUM_SLICES(NUM_SLICES)
  ) u_xbar_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_req       (port_req),
      .lookup_bucket  (lookup_bucket),
      .lookup_slice   (lookup_slice),
      .lookup_held    (lookup_held),
      .lookup_queue   (lookup_queue),
      .lookup_wait    (lookup_wait),
      .inc_valid      (inc_valid),
      .inc_bucket     (inc_bucket),
      .bound_valid    (bound_valid),
      .bound_queue    (bound_queue),
      .hold_in        (hold_in),
      .hold_req       (hold_req),
      .hold_next_valid(hold_next_valid),
      .hold_next_req  (hold_next_req),
      .hold_slice     (hold_slice),
      .hold_depart    (hold_depart),
      .hold_arrive    (hold_arrive),
      .slice_req      (slice_req)
  );

  idl_handoff_prop #(
      .NUM_SLICES(NUM_SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_handoff_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .watch           (watch),
      .port_take       (port_take),
      .port_bucket     (inc_bucket),
      .hold_push       (push_take),
      .hold_push_bucket(push_bucket),
      .hold_pop        (pop_take),
      .hold_pop_bucket (pop_bucket),
      .slice_take      (slice_take),
      .slice_bucket    (slice_bucket),
      .slice_from_hold (slice_from_hold),
      .retire_valid    (retire_valid),
      .retire          (retire),
      .table_state     (ctl.state),
      .table_slice     (ctl.slice),
      .flip_valid      (ctl.flip_valid),
      .flip_bucket     (ctl.flip_bucket),
      .inflight        (inflight),
      .queue_busy      (u_bucket_map.queue_busy),
      .queue_bucket    (u_bucket_map.queue_bucket),
      .queue_bound     (u_bucket_map.queue_bound),
      .queue_bound_inc (u_bucket_map.bound_inc)
  );

  // A complete move from reset: the bucket drains, is held, flips, and its first request reaches the
  // new slice. Walks are not modelled, so the hold may follow the drain at once.
  slice_idx_t home;
  logic moved_arrival;

  assign home = slice_idx_t'(int'(WATCH) % NUM_SLICES);

  always_comb begin
    moved_arrival = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice_take[s] && slice_bucket[s] == watch && slice_idx_t'(s) != home) begin
        moved_arrival = 1'b1;
      end
    end
  end

  move_complete :
  cover property (@(posedge clk) rst_n && moved_arrival);

`ifdef COVER_DRAINED_MOVE
  // The whole move with work in flight: a request of the bucket is in the home slice while the
  // bucket drains, the bucket is held and flips, and a request reaches the new slice.
  logic move_drained;
  logic move_held;
  logic move_flipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_drained <= 1'b0;
      move_held <= 1'b0;
      move_flipped <= 1'b0;
    end else begin
      if (ctl.state[watch] == BKT_DRAINING && u_handoff_prop.in_slice[home] != '0) begin
        move_drained <= 1'b1;
      end
      if (move_drained && ctl.state[watch] == BKT_HELD) begin
        move_held <= 1'b1;
      end
      if (move_held && ctl.flip_valid && ctl.flip_bucket == watch) begin
        move_flipped <= 1'b1;
      end
    end
  end

  move_after_drain :
  cover property (@(posedge clk) rst_n && move_flipped && moved_arrival);
`endif

  // the sequencer's rules: known commands, slices that exist, a hold only of a DRAINING bucket
  always_comb begin
    if (cmd_valid) begin
      assume (cmd_op inside {BCMD_DRAIN, BCMD_DRAIN_SLICE, BCMD_HOLD});
      assume (int'(cmd_slice) < int'(NUM_SLICES));
      if (cmd_op == BCMD_HOLD) begin
        assume (ctl.state[cmd_bucket] == BKT_DRAINING);
      end
    end
  end

  // A slice retires only what it holds, and holds a bounded number of the watched bucket's
  // requests. Other buckets retire freely, which the watched bucket never sees.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_env
    always_comb begin
      if (retire_valid[s] && retire_bucket[s] == watch) begin
        assume (u_handoff_prop.in_slice[s] >= $signed({1'b0, retire_count[s]}));
      end
      if (slice_take[s] && slice_bucket[s] == watch) begin
        assume (u_handoff_prop.in_slice[s] < SLICE_LIMIT);
      end
    end
  end

endmodule
