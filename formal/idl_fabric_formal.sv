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

  // Requests carry only their bucket, their port and one bit in the transaction field, which lets
  // the hold queue checker tell a port's requests apart. The bit is the port's last lookup answer
  // and says nothing about the request's own path: the checker learns that at the slice input from
  // the crossbar's record of which source loaded the output register, as in simulation. A request
  // taken while its bucket is flipped waits for its route, which is then direct. The checker sees a
  // request when it gets its route.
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
    assign slice_from_hold[s] = |u_xbar_req.out_hold[s];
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

`ifdef HANDOFF_LEMMAS
  // Lemmas for the induction. They tie each reference count of the checker to the requests of the
  // watched bucket that the crossbar stages, its slice queues, its output registers and the hold
  // queues hold, and tie the checker's HELD and flipped flags to the map's queue of the bucket.
  localparam int unsigned XbarQueueDepth = 2;
  localparam int unsigned XbarWriteIdxW = 3;
  localparam int unsigned EntryBucketLsb = XbarWriteIdxW + $bits(atomic_desc_t);
  localparam int unsigned HoldPtrW = $clog2(HOLD_QUEUE_DEPTH);
  localparam int unsigned LemmaCountW = INFLIGHT_W + 2;

  typedef logic signed [LemmaCountW-1:0] lemma_count_t;

  // watched requests in each slice queue of the crossbar, and whether one heads elsewhere
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0][1:0] fifo_watched;
  logic [NUM_PORTS-1:0][NUM_SLICES-1:0] fifo_astray;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lemma_port
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lemma_slice
      logic [1:0] held_slots;
      logic first_watched;
      logic second_watched;
      logic head_idx;

      assign held_slots = u_xbar_req.g_port[p].g_queue[s].u_queue.count;
      assign head_idx = u_xbar_req.g_port[p].g_queue[s].u_queue.head;
      assign first_watched = held_slots >= 2'd1 && bucket_t'(
          u_xbar_req.g_port[p].g_queue[s].u_queue.slots[head_idx] >> EntryBucketLsb) == watch;
      assign second_watched = held_slots >= 2'd2 && bucket_t'(
          u_xbar_req.g_port[p].g_queue[s].u_queue.slots[!head_idx] >> EntryBucketLsb) == watch;
      assign fifo_watched[p][s] = 2'(first_watched) + 2'(second_watched);
      assign fifo_astray[p][s] = (first_watched || second_watched) &&
          ctl.slice[watch] != slice_idx_t'(s);

      slice_queue_in_range :
      assert property (@(posedge clk) !rst_n || held_slots <= 2'(XbarQueueDepth));

      slice_queue_pointers_agree :
      assert property (@(posedge clk) !rst_n ||
          (u_xbar_req.g_port[p].g_queue[s].u_queue.tail ^ head_idx) == held_slots[0]);
    end
  end

  // entries of each hold queue, all of the queue's own bucket
  logic [MAX_HOLD_QUEUES-1:0][$clog2(HOLD_QUEUE_DEPTH+1)-1:0] hold_count;
  logic [MAX_HOLD_QUEUES-1:0] hold_foreign;

  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_lemma_hold
    line_req_t head_req;
    line_req_t read_req;
    logic [HOLD_QUEUE_DEPTH-1:0] slot_bad;

    assign head_req = line_req_t'(g_hold[h].u_hold_queue.head);
    assign read_req = line_req_t'(g_hold[h].u_hold_queue.read_data);
    assign hold_count[h] = g_hold[h].u_hold_queue.count;

    for (genvar k = 0; k < HOLD_QUEUE_DEPTH; k++) begin : g_slot
      logic [HoldPtrW-1:0] slot;
      line_req_t slot_req;

      assign slot = g_hold[h].u_hold_queue.read_ptr + HoldPtrW'(k);
      assign slot_req = line_req_t'(g_hold[h].u_hold_queue.u_store.g_store.store[slot]);
      assign slot_bad[k] = 32'(k) < 32'(g_hold[h].u_hold_queue.stored) &&
          (!g_hold[h].u_hold_queue.u_store.g_store.fresh[slot] ||
           slot_req.bucket != u_bucket_map.queue_bucket[h]);
    end

    assign hold_foreign[h] = |slot_bad ||
        (g_hold[h].u_hold_queue.head_valid && head_req.bucket != u_bucket_map.queue_bucket[h]) ||
        (g_hold[h].u_hold_queue.read_valid && read_req.bucket != u_bucket_map.queue_bucket[h]);

    hold_pointers_agree :
    assert property (@(posedge clk) !rst_n ||
        HoldPtrW'(g_hold[h].u_hold_queue.write_ptr - g_hold[h].u_hold_queue.read_ptr) ==
        HoldPtrW'(g_hold[h].u_hold_queue.stored));

    hold_count_in_range :
    assert property (@(posedge clk) !rst_n ||
        32'(g_hold[h].u_hold_queue.stored) + 32'(g_hold[h].u_hold_queue.head_valid) +
        32'(g_hold[h].u_hold_queue.read_valid) <= HOLD_QUEUE_DEPTH);

    hold_holds_own_bucket :
    assert property (@(posedge clk) !rst_n || !hold_foreign[h]);

    hold_only_while_busy :
    assert property (@(posedge clk) !rst_n || hold_empty[h] || u_bucket_map.queue_busy[h]);

    hold_store_powered :
    assert property (@(posedge clk) !rst_n || g_hold[h].u_hold_queue.u_store.g_store.was_powered);

    hold_tracer_agrees :
    assert property (@(posedge clk) !rst_n ||
        32'(g_hold[h].u_hold_queue.count) == 32'(g_hold[h].u_hold_queue_prop.stored));

    // the traced request sits where the tracer places it, as in the hold queue job
    logic [HoldPtrW-1:0] traced_slot;
    line_req_t traced_req;
    line_req_t traced_slot_req;
    line_req_t next_req;
    logic traced_in_head;
    logic traced_in_read;
    logic traced_placed;

    assign traced_req = g_hold[h].u_hold_queue_prop.traced;
    assign next_req = line_req_t'(g_hold[h].u_hold_queue.read_data);
    assign traced_in_head = g_hold[h].u_hold_queue.head_valid && g_hold[h].u_hold_queue_prop.ahead == '0;
    assign traced_in_read = g_hold[h].u_hold_queue.read_valid &&
        32'(g_hold[h].u_hold_queue_prop.ahead) == 32'(g_hold[h].u_hold_queue.head_valid);
    assign traced_slot = g_hold[h].u_hold_queue.read_ptr + HoldPtrW'(g_hold[h].u_hold_queue_prop.ahead) -
        HoldPtrW'(g_hold[h].u_hold_queue.head_valid) - HoldPtrW'(g_hold[h].u_hold_queue.read_valid);
    assign traced_slot_req = line_req_t'(g_hold[h].u_hold_queue.u_store.g_store.store[traced_slot]);

    always_comb begin
      if (traced_in_head) begin
        traced_placed = head_req.bucket == traced_req.bucket && head_req.port == traced_req.port &&
            head_req.txn == traced_req.txn;
      end else if (traced_in_read) begin
        traced_placed = read_req.bucket == traced_req.bucket && read_req.port == traced_req.port &&
            read_req.txn == traced_req.txn;
      end else begin
        traced_placed = g_hold[h].u_hold_queue.u_store.g_store.fresh[traced_slot] &&
            traced_slot_req.bucket == traced_req.bucket && traced_slot_req.port == traced_req.port &&
            traced_slot_req.txn == traced_req.txn;
      end
    end

    hold_traced_in_place :
    assert property (@(posedge clk) !rst_n || !g_hold[h].u_hold_queue_prop.tracing || traced_placed);

    hold_next_in_order :
    assert property (@(posedge clk) !rst_n || !hold_next_valid[h] ||
        !g_hold[h].u_hold_queue_prop.tracing || g_hold[h].u_hold_queue_prop.ahead != 1 ||
        (next_req.bucket == traced_req.bucket && next_req.port == traced_req.port &&
         next_req.txn == traced_req.txn));
  end

  // Every request on its way to a hold queue names a busy queue of its own bucket, and each
  // queue's hold-bound count covers exactly those requests, the queue's entries and its departures
  // in the output registers. A head granted in the last cycle sits in an output register and is
  // popped from its queue in this one, so it is counted in the queue only.
  logic [NUM_PORTS-1:0] look_bound;
  logic [NUM_PORTS-1:0] stage_bound;
  logic [NUM_PORTS-1:0] bound_astray;
  logic [NUM_SLICES-1:0] departure_astray;
  logic [MAX_HOLD_QUEUES-1:0][7:0] bound_stored;

  always_comb begin
    bound_stored = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      look_bound[p] = u_xbar_req.look_valid[p] && !u_xbar_req.look_fresh[p] &&
          !u_xbar_req.saved_wait[p] && u_xbar_req.saved_held[p];
      stage_bound[p] = u_xbar_req.stage_valid[p] && !u_xbar_req.stage_wait[p] &&
          u_xbar_req.stage_held[p];
      bound_astray[p] = 1'b0;
      if (look_bound[p]) begin
        bound_stored[u_xbar_req.saved_queue[p]] += 8'd1;
        if (!u_bucket_map.queue_busy[u_xbar_req.saved_queue[p]] ||
            u_bucket_map.queue_bucket[u_xbar_req.saved_queue[p]] != u_xbar_req.look_req[p].bucket) begin
          bound_astray[p] = 1'b1;
        end
      end
      if (stage_bound[p]) begin
        bound_stored[u_xbar_req.stage_queue[p]] += 8'd1;
        if (!u_bucket_map.queue_busy[u_xbar_req.stage_queue[p]] ||
            u_bucket_map.queue_bucket[u_xbar_req.stage_queue[p]] != u_xbar_req.stage_req[p].bucket) begin
          bound_astray[p] = 1'b1;
        end
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      departure_astray[s] = 1'b0;
      for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
        if (u_xbar_req.out_hold[s][h]) begin
          bound_stored[h] += 8'(!u_xbar_req.hold_pop[h]);
          if (!u_xbar_req.out_valid[s] || !u_bucket_map.queue_busy[h] ||
              !u_bucket_map.queue_flipped[h] || u_bucket_map.queue_target[h] != slice_idx_t'(s) ||
              u_xbar_req.out_req[s].bucket != u_bucket_map.queue_bucket[h]) begin
            departure_astray[s] = 1'b1;
          end
        end
      end
    end
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      bound_stored[h] += 8'(hold_count[h]);
    end
  end

  // A registered answer for the watched bucket shows HELD exactly when the checker saw HELD, and
  // a direct route names the slice that the table names now.
  logic [NUM_PORTS-1:0] answer_fits;
  bucket_t [NUM_PORTS-1:0] look_bucket;
  bucket_t [NUM_PORTS-1:0] stage_bucket;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      look_bucket[p] = u_xbar_req.look_req[p].bucket;
      stage_bucket[p] = u_xbar_req.stage_req[p].bucket;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_answer
    assign answer_fits[p] = ((lookup_held[p] || lookup_wait[p]) == u_handoff_prop.seen_held) &&
        (lookup_held[p] || lookup_wait[p] || lookup_slice[p] == ctl.slice[watch]);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_lemma_stage
    bound_names_own_queue :
    assert property (@(posedge clk) !rst_n || !bound_astray[p]);

    fresh_answer_own :
    assert property (@(posedge clk) !rst_n ||
        !(u_xbar_req.look_fresh[p] && u_xbar_req.answer_for_stage[p]));

    fresh_only_when_valid :
    assert property (@(posedge clk) !rst_n || !u_xbar_req.look_fresh[p] || u_xbar_req.look_valid[p]);

    wait_only_when_valid :
    assert property (@(posedge clk) !rst_n || !u_xbar_req.stage_wait[p] || u_xbar_req.stage_valid[p]);

    waiting_stage_not_held :
    assert property (@(posedge clk) !rst_n || !(u_xbar_req.stage_wait[p] && u_xbar_req.stage_held[p]));

    waiting_lookup_not_held :
    assert property (@(posedge clk) !rst_n || !(u_xbar_req.saved_wait[p] && u_xbar_req.saved_held[p]));

    answer_held_or_wait :
    assert property (@(posedge clk) !rst_n || !(lookup_held[p] && lookup_wait[p]));

    // the answer in use belongs to the request that uses it
    fresh_answer_fits :
    assert property (@(posedge clk) !rst_n || !u_xbar_req.look_fresh[p] ||
        look_bucket[p] != watch || answer_fits[p]);

    stage_answer_fits :
    assert property (@(posedge clk) !rst_n || !u_xbar_req.answer_for_stage[p] ||
        !u_xbar_req.stage_wait[p] || stage_bucket[p] != watch || answer_fits[p]);

    fresh_held_answer_names_owner :
    assert property (@(posedge clk) !rst_n || !u_xbar_req.look_fresh[p] || !lookup_held[p] ||
        u_bucket_map.queue_busy[lookup_queue[p]] && !u_bucket_map.queue_flip_old[lookup_queue[p]] &&
        u_bucket_map.queue_bucket[lookup_queue[p]] == look_bucket[p]);

    stage_held_answer_names_owner :
    assert property (@(posedge clk) !rst_n || !u_xbar_req.answer_for_stage[p] ||
        !u_xbar_req.stage_wait[p] || !lookup_held[p] ||
        u_bucket_map.queue_busy[lookup_queue[p]] && !u_bucket_map.queue_flip_old[lookup_queue[p]] &&
        u_bucket_map.queue_bucket[lookup_queue[p]] == stage_bucket[p]);
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lemma_out
    departure_from_one_queue :
    assert property (@(posedge clk) !rst_n || $countones(u_xbar_req.out_hold[s]) <= 1);

    departure_of_flipped_owner :
    assert property (@(posedge clk) !rst_n || !departure_astray[s]);
  end

  // a queue pops the head that an output register took in the last cycle
  logic [MAX_HOLD_QUEUES-1:0] granted_out;

  always_comb begin
    granted_out = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      granted_out |= u_xbar_req.out_hold[s];
    end
  end

  for (genvar h = 0; h < MAX_HOLD_QUEUES; h++) begin : g_lemma_bound
    pop_follows_grant :
    assert property (@(posedge clk) !rst_n || !u_xbar_req.hold_pop[h] ||
        granted_out[h] && hold_req[h].valid);

    flip_seen_after_flip :
    assert property (@(posedge clk) !rst_n || !u_bucket_map.queue_flip_old[h] ||
        u_bucket_map.queue_flipped[h]);

    flipped_only_settled :
    assert property (@(posedge clk) !rst_n || !u_bucket_map.queue_flipped[h] ||
        32'(u_bucket_map.queue_age[h]) == 4);

    queue_age_in_range :
    assert property (@(posedge clk) !rst_n || 32'(u_bucket_map.queue_age[h]) <= 4);

    queue_target_exists :
    assert property (@(posedge clk) !rst_n || int'(u_bucket_map.queue_target[h]) < int'(NUM_SLICES));

    busy_queue_bucket_held :
    assert property (@(posedge clk) !rst_n || !u_bucket_map.queue_busy[h] ||
        ctl.state[u_bucket_map.queue_bucket[h]] == BKT_HELD);

    for (genvar g = h + 1; g < MAX_HOLD_QUEUES; g++) begin : g_pair
      queues_own_distinct_buckets :
      assert property (@(posedge clk) !rst_n || !u_bucket_map.queue_busy[h] ||
          !u_bucket_map.queue_busy[g] ||
          u_bucket_map.queue_bucket[h] != u_bucket_map.queue_bucket[g]);
    end

    queue_bound_stored :
    assert property (@(posedge clk) !rst_n ||
        8'(u_bucket_map.queue_bound[h]) + 8'(u_bucket_map.bound_inc[h]) == bound_stored[h]);
  end

  // the same sums, taken from the stored requests
  lemma_count_t stored_direct;
  lemma_count_t stored_staged;
  lemma_count_t stored_queued;
  lemma_count_t stored_departed;
  lemma_count_t slices_total;
  logic direct_astray;
  logic slices_astray;
  logic [MAX_HOLD_QUEUES-1:0] owner;
  logic owner_flipped;
  logic owner_aimed;

  always_comb begin
    stored_direct = '0;
    stored_staged = '0;
    stored_queued = '0;
    stored_departed = '0;
    direct_astray = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_xbar_req.look_valid[p] && !u_xbar_req.look_fresh[p] && !u_xbar_req.saved_wait[p] &&
          u_xbar_req.look_req[p].bucket == watch) begin
        if (u_xbar_req.saved_held[p]) begin
          stored_staged = stored_staged + 1'b1;
        end else begin
          stored_direct = stored_direct + 1'b1;
          if (u_xbar_req.saved_slice[p] != ctl.slice[watch]) begin
            direct_astray = 1'b1;
          end
        end
      end
      if (u_xbar_req.stage_valid[p] && !u_xbar_req.stage_wait[p] &&
          u_xbar_req.stage_req[p].bucket == watch) begin
        if (u_xbar_req.stage_held[p]) begin
          stored_staged = stored_staged + 1'b1;
        end else begin
          stored_direct = stored_direct + 1'b1;
          if (u_xbar_req.stage_slice[p] != ctl.slice[watch]) begin
            direct_astray = 1'b1;
          end
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        stored_direct = stored_direct + lemma_count_t'(fifo_watched[p][s]);
        if (fifo_astray[p][s]) begin
          direct_astray = 1'b1;
        end
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (u_xbar_req.out_valid[s] && u_xbar_req.out_req[s].bucket == watch) begin
        if (u_xbar_req.out_hold[s] != '0) begin
          stored_departed = stored_departed + lemma_count_t'((u_xbar_req.out_hold[s] & u_xbar_req.hold_pop) == '0);
        end else begin
          stored_direct = stored_direct + 1'b1;
        end
        if (ctl.slice[watch] != slice_idx_t'(s)) begin
          direct_astray = 1'b1;
        end
      end
    end
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      if (u_bucket_map.queue_bucket[h] == watch) begin
        stored_queued = stored_queued + lemma_count_t'(hold_count[h]);
      end
    end
  end

  always_comb begin
    slices_total = '0;
    slices_astray = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      slices_total = slices_total + u_handoff_prop.in_slice[s];
      if (u_handoff_prop.in_slice[s] != '0 && ctl.slice[watch] != slice_idx_t'(s)) begin
        slices_astray = 1'b1;
      end
    end
  end

  always_comb begin
    owner_flipped = 1'b0;
    owner_aimed = 1'b1;
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      owner[h] = u_bucket_map.queue_busy[h] && u_bucket_map.queue_bucket[h] == watch;
      if (owner[h]) begin
        owner_flipped = u_bucket_map.queue_flipped[h];
        if (u_bucket_map.queue_flipped[h] && u_bucket_map.queue_target[h] != ctl.slice[watch]) begin
          owner_aimed = 1'b0;
        end
      end
    end
  end

  routed_in_parts :
  assert property (@(posedge clk) !rst_n || u_handoff_prop.routed ==
      u_handoff_prop.direct + u_handoff_prop.departed + slices_total);

  direct_stored :
  assert property (@(posedge clk) !rst_n || u_handoff_prop.direct == stored_direct);

  staged_stored :
  assert property (@(posedge clk) !rst_n || u_handoff_prop.staged == stored_staged);

  queued_stored :
  assert property (@(posedge clk) !rst_n || u_handoff_prop.queued == stored_queued);

  departed_stored :
  assert property (@(posedge clk) !rst_n || u_handoff_prop.departed == stored_departed);

  direct_heads_to_mapped_slice :
  assert property (@(posedge clk) !rst_n || !direct_astray);

  only_mapped_slice_holds :
  assert property (@(posedge clk) !rst_n || !slices_astray);

  slice_within_limit :
  assert property (@(posedge clk) !rst_n || slices_total <= lemma_count_t'(SLICE_LIMIT));

  one_owner :
  assert property (@(posedge clk) !rst_n || $countones(owner) <= 1);

  flipped_agrees :
  assert property (@(posedge clk) !rst_n || !u_handoff_prop.held ||
      u_handoff_prop.flipped == owner_flipped);

  mapped_slice_exists :
  assert property (@(posedge clk) !rst_n || int'(ctl.slice[watch]) < int'(NUM_SLICES));

  flipped_owner_aimed :
  assert property (@(posedge clk) !rst_n || owner_aimed);

  // While the bucket waits HELD with nothing in flight, its queue settles and sees the zero count
  // in step with the checker's idle count. From the fourth idle cycle the queue is ready to flip,
  // and a lower queue can flip ahead of it only if it was held early enough to settle in time.
  // Each flip ahead of it uses up one of those queues.
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned LastIdle = 7;

  logic [HoldIdxW-1:0] owner_idx;
  logic [2:0] lower_pending;
  logic [3:0] idle_count;
  logic owner_settled_enough;

  assign idle_count = 4'(u_handoff_prop.idle_cycles);

  always_comb begin
    owner_idx = '0;
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      if (owner[h]) begin
        owner_idx = HoldIdxW'(h);
      end
    end
    lower_pending = '0;
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      if (HoldIdxW'(h) < owner_idx && u_bucket_map.queue_busy[h] && !u_bucket_map.queue_flipped[h] &&
          4'(u_bucket_map.queue_age[h]) + 4'd3 >= idle_count) begin
        lower_pending = lower_pending + 1'b1;
      end
    end
    owner_settled_enough = 4'(u_bucket_map.queue_age[owner_idx]) >=
        ((idle_count < 4'(SettleCycles)) ? idle_count : 4'(SettleCycles));
  end

  idle_means_nothing_before :
  assert property (@(posedge clk) !rst_n || !u_handoff_prop.idle_held ||
      (idle_count < 4'd1 || u_handoff_prop.routed_d1 == '0) &&
      (idle_count < 4'd2 || u_handoff_prop.routed_d2 == '0) &&
      (idle_count < 4'd3 || u_bucket_map.queue_zero[owner_idx]));

  // the map's counter pipeline holds exactly the events between the checker's delayed counts
  lemma_count_t piped_in;
  lemma_count_t piped_out;

  always_comb begin
    piped_in = '0;
    piped_out = '0;
    for (int i = 0; i < NUM_PORTS + MAX_HOLD_QUEUES; i++) begin
      if (u_bucket_map.inc_valid_q[i] && u_bucket_map.inc_bucket_q[i] == watch) begin
        piped_in = piped_in + 1'b1;
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (u_bucket_map.dec_valid_q[s] && u_bucket_map.dec_retire_q[s].bucket == watch) begin
        piped_out = piped_out + lemma_count_t'(u_bucket_map.dec_retire_q[s].count);
      end
    end
  end

  counter_stage_one :
  assert property (@(posedge clk) !rst_n ||
      u_handoff_prop.routed == u_handoff_prop.routed_d1 + piped_in - piped_out);

  counter_stage_two :
  assert property (@(posedge clk) !rst_n || u_handoff_prop.routed_d1 ==
      lemma_count_t'(inflight[watch]) + lemma_count_t'(u_bucket_map.inc_delta_q[watch]) -
      lemma_count_t'(u_bucket_map.dec_delta_q[watch]));

  // Once HELD for two cycles no route to a slice is counted, and before the flip nothing leaves a
  // hold queue, so the count can only fall, and a settled queue's zero flag means it is zero.
  logic waiting_held;

  assign waiting_held = u_handoff_prop.held && !u_handoff_prop.flipped;

  delayed_counts_never_negative :
  assert property (@(posedge clk) !rst_n ||
      !u_handoff_prop.routed_d1[LemmaCountW-1] && !u_handoff_prop.routed_d2[LemmaCountW-1]);

  held_count_falls :
  assert property (@(posedge clk) !rst_n || !waiting_held ||
      (32'(u_bucket_map.queue_age[owner_idx]) < 2 ||
       u_handoff_prop.routed <= u_handoff_prop.routed_d1) &&
      (32'(u_bucket_map.queue_age[owner_idx]) < 3 ||
       u_handoff_prop.routed_d1 <= u_handoff_prop.routed_d2));

  settled_zero_means_empty :
  assert property (@(posedge clk) !rst_n || !waiting_held ||
      32'(u_bucket_map.queue_age[owner_idx]) != 4 || !u_bucket_map.queue_zero[owner_idx] ||
      u_handoff_prop.routed_d2 == '0);

  held_age_matches_seen :
  assert property (@(posedge clk) !rst_n || !u_handoff_prop.held ||
      u_handoff_prop.seen_held == (u_bucket_map.queue_age[owner_idx] != '0));

  idle_owner_settles :
  assert property (@(posedge clk) !rst_n || !u_handoff_prop.idle_held || owner_settled_enough);

  idle_lower_queues_bounded :
  assert property (@(posedge clk) !rst_n || !u_handoff_prop.idle_held ||
      idle_count < 4'(SettleCycles) || idle_count > 4'(LastIdle) ||
      4'(lower_pending) + idle_count <= 4'(LastIdle));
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
