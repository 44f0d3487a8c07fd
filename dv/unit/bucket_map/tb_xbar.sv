module tb_xbar;
  import idl_pkg::*;

  parameter int unsigned SLICES = 16;
  localparam int unsigned DEPTH = 2;
  localparam int unsigned HOLDS = MAX_HOLD_QUEUES;
  localparam int unsigned HOLD_DEPTH = HOLD_QUEUE_DEPTH;
  localparam int unsigned HOLD_IDX_W = $clog2(HOLDS);
  localparam int unsigned INFLIGHT_W = 11;
  // a counter shows the events of cycle t from cycle t + 3
  localparam int unsigned LATENCY = 3;
  localparam int unsigned HISTORY = LATENCY + 1;
  // unloaded cycles from acceptance to the far side
  localparam int unsigned REQ_LATENCY = 4;
  localparam int unsigned WRITE_DEPTH = 8;
  localparam int unsigned RSP_LATENCY = 2;
  localparam int unsigned MAX_RETIRE = 7;
  localparam int unsigned HOT_BUCKETS = 6;
  // a HELD bucket with nothing in flight flips within this many cycles of its hold settling
  localparam int unsigned FLIP_LIMIT = 12;
  localparam int unsigned WATCHDOG_CYCLES = 80000;

  logic clk;
  logic rst_n;

  // fabric under test
  idl_line_req_if port_req[NUM_PORTS] ();
  idl_line_req_if hold_in[HOLDS] ();
  idl_line_req_if hold_req[HOLDS] ();
  idl_line_req_if slice_req[SLICES] ();
  idl_line_rsp_if slice_rsp[SLICES] ();
  idl_line_rsp_if port_rsp[NUM_PORTS] ();
  idl_retire_if slice_retire[SLICES] ();
  idl_bucket_ctl_if ctl ();

  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  logic [NUM_PORTS-1:0] lookup_held;
  logic [NUM_PORTS-1:0][HOLD_IDX_W-1:0] lookup_queue;
  logic [NUM_PORTS-1:0] lookup_wait;
  logic [NUM_PORTS-1:0] inc_valid;
  bucket_t [NUM_PORTS-1:0] inc_bucket;
  logic [NUM_PORTS-1:0] bound_valid;
  logic [NUM_PORTS-1:0][HOLD_IDX_W-1:0] bound_queue;
  logic [HOLDS-1:0] hold_depart;
  logic [HOLDS-1:0] hold_arrive;
  logic [HOLDS-1:0] hold_empty;
  logic [HOLDS-1:0] hold_next_valid;
  line_req_t hold_next_req[HOLDS];
  logic [HOLDS-1:0] hold_flipped;
  slice_idx_t [HOLDS-1:0] hold_slice;
  logic [NUM_BUCKETS-1:0] inflight_zero;
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight;

  // testbench side of the interfaces
  logic [NUM_PORTS-1:0] port_valid;
  line_req_t port_data[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_ready;
  logic [HOLDS-1:0] push_valid;
  logic [HOLDS-1:0] push_ready;
  line_req_t push_data[HOLDS];
  logic [HOLDS-1:0] pop_valid;
  logic [HOLDS-1:0] pop_ready;
  line_req_t pop_data[HOLDS];
  logic [SLICES-1:0] sink_valid;
  line_req_t sink_data[SLICES];
  logic [SLICES-1:0] sink_ready;
  logic [SLICES-1:0] source_valid;
  line_rsp_t source_data[SLICES];
  logic [SLICES-1:0] source_ready;
  logic [SLICES-1:0][NUM_PORTS-1:0] source_room;
  logic [NUM_PORTS-1:0] rsp_valid;
  line_rsp_t rsp_data[NUM_PORTS];
  logic [NUM_PORTS-1:0] rsp_ready;
  logic [SLICES-1:0] retire_valid;
  retire_t [SLICES-1:0] retire_data;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_req[p].valid = port_valid[p];
    assign port_req[p].req = port_data[p];
    assign port_ready[p] = port_req[p].ready;
    assign rsp_valid[p] = port_rsp[p].valid;
    assign rsp_data[p] = port_rsp[p].rsp;
    assign port_rsp[p].ready = rsp_ready[p];
  end

  for (genvar h = 0; h < HOLDS; h++) begin : g_hold
    assign push_valid[h] = hold_in[h].valid;
    assign push_ready[h] = hold_in[h].ready;
    assign push_data[h]  = hold_in[h].req;
    assign pop_valid[h]  = hold_req[h].valid;
    assign pop_ready[h]  = hold_req[h].ready;
    assign pop_data[h]   = hold_req[h].req;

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
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    assign sink_valid[s] = slice_req[s].valid;
    assign sink_data[s] = slice_req[s].req;
    assign slice_req[s].ready = sink_ready[s];
    assign slice_rsp[s].valid = source_valid[s];
    assign slice_rsp[s].rsp = source_data[s];
    assign source_ready[s] = slice_rsp[s].ready;
    assign source_room[s] = slice_rsp[s].room;
    assign slice_retire[s].valid = retire_valid[s];
    assign slice_retire[s].retire = retire_data[s];
  end

  idl_bucket_map #(
      .NUM_SLICES(SLICES),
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
      .NUM_SLICES (SLICES),
      .QUEUE_DEPTH(DEPTH),
      .NUM_HOLD   (HOLDS),
      .WRITE_DEPTH(WRITE_DEPTH)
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

  idl_xbar_rsp #(
      .NUM_SLICES (SLICES),
      .QUEUE_DEPTH(DEPTH)
  ) u_xbar_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .slice_rsp(slice_rsp),
      .port_rsp (port_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference state
  typedef struct {
    int port;
    int slice;
    int bucket;
    int accepted;
    bit held;
    bit waiting;
    bit pushed;
    bit carries;
    line_req_t req;
  } sent_t;

  sent_t sent[int];
  // direct requests per (port, slice), and every request per (port, bucket), in acceptance order
  int req_expect[NUM_PORTS][SLICES][$];
  int bucket_expect[NUM_PORTS][NUM_BUCKETS][$];
  int rsp_expect[SLICES][NUM_PORTS][$];
  int req_open[NUM_PORTS][SLICES];
  // direct writes and atomics per port, accepted and not yet at their slice
  int writes_open[NUM_PORTS];
  int rsp_open[SLICES][NUM_PORTS];
  // the last two requests each port handed over, which may still sit in the lookup and route
  // stages, the one taken in the last cycle, which gets its answer in this one, and those whose
  // bucket had flipped, oldest first
  int last_id[NUM_PORTS];
  int prev_id[NUM_PORTS];
  int look_id[NUM_PORTS];
  int wait_ids[NUM_PORTS][$];
  line_rsp_t rsp_pending[SLICES][$];
  // entry of rsp_pending that the slice offers
  int source_index[SLICES];
  // response side: ports whose R channel is held, and cycles each slice has waited with a response for
  // a port that is not held
  logic [NUM_PORTS-1:0] rsp_stalled;
  int rsp_wait[SLICES];
  bit rsp_progress_on;
  int retire_pending[SLICES][$];

  // bucket model
  int model[NUM_BUCKETS];
  int history[HISTORY][NUM_BUCKETS];
  int bound[NUM_BUCKETS];
  // requests of a bucket routed to, or sent from a hold queue to, each slice and not yet retired
  int pending[NUM_BUCKETS][SLICES];
  slice_idx_t model_slice[NUM_BUCKETS];
  bucket_state_e model_state[NUM_BUCKETS];
  bit model_mask[NUM_BUCKETS];
  bit model_flipped[NUM_BUCKETS];
  bit model_flip_old[NUM_BUCKETS];
  slice_idx_t model_target[NUM_BUCKETS];
  // the table as a lookup saw it in the last cycle, answered in this one
  slice_idx_t seen_slice[NUM_BUCKETS];
  bucket_state_e seen_state[NUM_BUCKETS];
  bit seen_flipped[NUM_BUCKETS];
  slice_idx_t seen_target[NUM_BUCKETS];
  int hold_cycle[NUM_BUCKETS];
  int flip_wait[NUM_BUCKETS];
  int queue_of[NUM_BUCKETS];
  int queue_fill[HOLDS];
  int held_count;
  bucket_t hot[HOT_BUCKETS];

  int next_id;
  int cycle;
  int checks;
  int errors;
  int req_delivered;
  int rsp_delivered;
  int held_delivered;
  int flips;
  int returns;
  int full_stalls;
  int write_stalls;
  int mask_arrivals;
  int flip_cycle_lookups;
  int wait_stalls;
  int waited_cycles;
  int late_routes;
  int port_delivered[NUM_PORTS];

  // traffic knobs
  int port_percent;
  int sink_percent;
  int source_percent;
  int rsp_ready_percent;
  int retire_percent;
  int hot_percent;
  int write_percent;
  int cmd_percent;
  int force_bucket;
  int sink_period;
  logic [NUM_PORTS-1:0] read_only;
  logic [SLICES-1:0] sink_blocked;
  logic [SLICES-1:0] retire_blocked;
  logic [NUM_PORTS-1:0] port_enable;
  logic [NUM_PORTS-1:0] port_taken;
  logic [SLICES-1:0] source_taken;
  bit commands_on;
  bit check_latency;

  // a directed command waits here until it is taken
  bit order_valid;
  bucket_cmd_e order_op;
  bucket_t order_bucket;
  slice_idx_t order_slice;

  // what the map did this cycle, seen before the edge
  bit flip_seen;
  bucket_t flip_seen_bucket;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

`include "bucket_table_checks.svh"

  // requests offered during the reset stay known, so a late copy of one is still caught
  function automatic void model_reset();
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      model[b] = 0;
      bound[b] = 0;
      model_slice[b] = slice_idx_t'(b % SLICES);
      model_state[b] = BKT_NORMAL;
      model_mask[b] = 1'b0;
      model_flipped[b] = 1'b0;
      model_flip_old[b] = 1'b0;
      model_target[b] = '0;
      seen_slice[b] = slice_idx_t'(b % SLICES);
      seen_state[b] = BKT_NORMAL;
      seen_flipped[b] = 1'b0;
      seen_target[b] = '0;
      hold_cycle[b] = 0;
      flip_wait[b] = -1;
      queue_of[b] = -1;
      for (int h = 0; h < HISTORY; h++) begin
        history[h][b] = 0;
      end
      for (int s = 0; s < SLICES; s++) begin
        pending[b][s] = 0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        bucket_expect[p][b].delete();
      end
    end
    for (int h = 0; h < HOLDS; h++) begin
      queue_fill[h] = 0;
    end
    held_count = 0;
    for (int s = 0; s < SLICES; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        req_expect[p][s].delete();
        rsp_expect[s][p].delete();
        req_open[p][s] = 0;
        rsp_open[s][p] = 0;
        last_id[p] = -1;
        prev_id[p] = -1;
        look_id[p] = -1;
        wait_ids[p].delete();
        writes_open[p] = 0;
      end
      rsp_pending[s].delete();
      retire_pending[s].delete();
    end
  endfunction

  function automatic line_req_t new_request(input int port);
    line_req_t req;
    req = line_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    req.line[31:0] = 32'(next_id);
    req.port = port_idx_t'(port);
    if (read_only[port] || int'($urandom_range(99, 0)) >= write_percent) begin
      req.op = LREQ_READ;
    end else begin
      req.op = ($urandom_range(3, 0) == 0) ? LREQ_ATOMIC : LREQ_WRITE;
    end
    if (force_bucket >= 0) begin
      req.bucket = bucket_t'(force_bucket);
    end else if (int'($urandom_range(99, 0)) < hot_percent) begin
      req.bucket = hot[$urandom_range(HOT_BUCKETS-1, 0)];
    end else begin
      req.bucket = bucket_t'($urandom);
    end
    sent[next_id] = '{
        port: port,
        slice: -1,
        bucket: int'(req.bucket),
        accepted: -1,
        held: 1'b0,
        waiting: 1'b0,
        pushed: 1'b0,
        carries: req.op != LREQ_READ,
        req: req
    };
    next_id++;
    return req;
  endfunction

  // table readback, mask, hold-bound counts and the flip, against the model
  task automatic check_table();
    int queue_bucket;
    flip_seen = ctl.flip_valid;
    flip_seen_bucket = ctl.flip_bucket;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      check_bucket(b, ctl.draining[b], 4, int'(FLIP_LIMIT));
      if (model_state[b] != BKT_HELD && bound[b] != 0) begin
        fail($sformatf("bucket %0d has %0d hold-bound requests but is not HELD", b, bound[b]));
      end
    end

    // the map keeps its counts per queue
    for (int h = 0; h < HOLDS; h++) begin
      if (u_bucket_map.queue_busy[h]) begin
        queue_bucket = int'(u_bucket_map.queue_bucket[h]);
        checks++;
        if (int'(u_bucket_map.queue_bound[h]) + int'(u_bucket_map.bound_inc[h]) !=
            bound[queue_bucket]) begin
          fail($sformatf(
               "hold-bound count of bucket %0d is %0d and %0d arriving, expected %0d",
               queue_bucket,
               u_bucket_map.queue_bound[h],
               u_bucket_map.bound_inc[h],
               bound[queue_bucket]
               ));
        end
      end
    end

    check_flip();

    checks++;
    if (ctl.cmd_ready != (ctl.cmd_op != BCMD_HOLD || held_count < int'(HOLDS))) begin
      fail($sformatf("command ready %0b with %0d buckets held", ctl.cmd_ready, held_count));
    end
  endtask

  // observe every transfer of this cycle, just before the clock edge
  task automatic observe();
    int id;
    int slice;
    int expected;
    int bucket;
    int fill_now[HOLDS];
    int bound_now[NUM_BUCKETS];
    int held_accepts[NUM_BUCKETS];
    int pushed_bucket[HOLDS];
    bit legal;
    int place;
    line_req_t expected_req;

    fill_now  = queue_fill;
    bound_now = bound;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      held_accepts[b] = 0;
    end

    // pushes into the hold queues, one bucket per queue
    for (int h = 0; h < HOLDS; h++) begin
      pushed_bucket[h] = -1;
      if (push_valid[h] && push_ready[h]) begin
        id = int'(push_data[h].line[31:0]);
        checks++;
        if (!sent.exists(id) || !sent[id].held || sent[id].pushed) begin
          fail($sformatf("hold queue %0d took request %0d, not held or pushed twice", h, id));
          continue;
        end
        checks++;
        if (push_data[h] != sent[id].req) begin
          fail($sformatf("hold queue %0d took request %0d altered", h, id));
        end
        bucket = sent[id].bucket;
        pushed_bucket[h] = bucket;
        if (queue_of[bucket] < 0) begin
          for (int b = 0; b < NUM_BUCKETS; b++) begin
            if (queue_of[b] == h) begin
              fail($sformatf("buckets %0d and %0d share hold queue %0d", b, bucket, h));
            end
          end
          queue_of[bucket] = h;
        end else if (queue_of[bucket] != h) begin
          fail($sformatf(
               "bucket %0d pushed into queue %0d, its queue is %0d", bucket, h, queue_of[bucket]));
        end
        sent[id].pushed = 1'b1;
        queue_fill[h]++;
      end
    end

    // crossbar inputs
    // A port may stall only while one of its last two requests, in the lookup and route stages,
    // waits for its flipped bucket, or while the route stage waits for room: the queue of its
    // slice is full, its hold queue is full or taken by another port, or the port's write
    // storage is full.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_valid[p] && !port_ready[p]) begin
        legal = 1'b0;
        foreach (wait_ids[p][k]) begin
          legal = 1'b1;
        end
        if (legal) begin
          wait_stalls++;
        end
        for (int k = 0; k < 2 && !legal; k++) begin
          id = (k == 0) ? prev_id[p] : last_id[p];
          if (id < 0 || !sent.exists(id) || sent[id].slice < 0) begin
            continue;
          end
          if (!sent[id].held) begin
            legal = req_open[p][sent[id].slice] > DEPTH;
            if (!legal && sent[id].carries && writes_open[p] > WRITE_DEPTH) begin
              legal = 1'b1;
              write_stalls++;
            end
          end else if (!sent[id].pushed) begin
            bucket = sent[id].bucket;
            for (int h = 0; h < HOLDS; h++) begin
              if (pushed_bucket[h] == bucket) begin
                legal = 1'b1;
              end
            end
            if (queue_of[bucket] >= 0 && fill_now[queue_of[bucket]] == HOLD_DEPTH) begin
              legal = 1'b1;
              full_stalls++;
            end
          end
        end
        checks++;
        if (!legal) begin
          fail($sformatf("port %0d stalled with no full queue ahead", p));
        end
      end
      if (port_valid[p]) begin
        slice = int'(model_slice[port_data[p].bucket]);
        if (model_state[port_data[p].bucket] != BKT_HELD && req_open[p][slice] > DEPTH + 2 &&
            port_ready[p]) begin
          fail($sformatf(
               "port %0d accepted toward slice %0d with %0d queued", p, slice, req_open[p][slice]));
        end
      end
    end

    // A request is looked up in the cycle it is taken and gets its answer, from the table as it
    // was then, in the next cycle. It is counted then, unless its bucket had flipped and was not
    // yet NORMAL. Such a request waits and is looked up again from the route stage, and the
    // crossbar reports its route when an answer says NORMAL, which must be an answer to a lookup
    // made after the bucket left the flipped state. The route of a waiting request is taken at the
    // cycle the crossbar reports, because how long it sits in the lookup stage depends on the route
    // stage ahead of it.
    for (int p = 0; p < NUM_PORTS; p++) begin
      id = -1;
      if (look_id[p] >= 0 && sent.exists(look_id[p])) begin
        id = look_id[p];
        bucket = sent[id].bucket;
        if (seen_state[bucket] == BKT_HELD && seen_flipped[bucket]) begin
          wait_ids[p].push_back(id);
          sent[id].waiting = 1'b1;
          checks++;
          if (inc_valid[p] || bound_valid[p]) begin
            fail($sformatf("request %0d of port %0d routed to its flipped bucket", id, p));
          end
          id = -1;
        end else begin
          checks++;
          if (!(inc_valid[p] || bound_valid[p])) begin
            fail($sformatf("request %0d of port %0d got no route in its answer cycle", id, p));
          end
        end
      end else if (inc_valid[p] || bound_valid[p]) begin
        checks++;
        if (wait_ids[p].size() == 0) begin
          fail($sformatf("port %0d routed a request that it does not hold", p));
        end else begin
          id = wait_ids[p].pop_front();
          bucket = sent[id].bucket;
          sent[id].waiting = 1'b0;
          late_routes++;
          if (seen_state[bucket] == BKT_HELD && seen_flipped[bucket]) begin
            fail($sformatf("request %0d of port %0d routed while its bucket was flipped", id, p));
          end
        end
      end
      waited_cycles += wait_ids[p].size();
      if (id >= 0) begin
        bucket = sent[id].bucket;
        if (seen_state[bucket] == BKT_HELD) begin
          sent[id].held  = 1'b1;
          sent[id].slice = int'(seen_target[bucket]);
          bound[bucket]++;
          held_accepts[bucket]++;
        end else begin
          slice = int'(seen_slice[bucket]);
          sent[id].slice = slice;
          // a later request of the port can get its route while this one waited, but never
          // passes it, so the slice expects the port's requests in the order they were taken
          place = req_expect[p][slice].size();
          while (place > 0 && req_expect[p][slice][place-1] > id) begin
            place--;
          end
          req_expect[p][slice].insert(place, id);
          req_open[p][slice]++;
          if (sent[id].carries) begin
            writes_open[p]++;
          end
          pending[bucket][slice]++;
          model[bucket]++;
        end
      end
      look_id[p] = -1;
      if (port_valid[p] && port_ready[p]) begin
        id = int'(port_data[p].line[31:0]);
        bucket = int'(port_data[p].bucket);
        sent[id].accepted = cycle;
        bucket_expect[p][bucket].push_back(id);
        prev_id[p] = last_id[p];
        last_id[p] = id;
        look_id[p] = id;
        if (flip_seen && flip_seen_bucket == bucket) begin
          flip_cycle_lookups++;
        end
      end
    end

    // departures from the hold queues, counted like routed requests
    for (int h = 0; h < HOLDS; h++) begin
      if (pop_valid[h] && pop_ready[h]) begin
        id = int'(pop_data[h].line[31:0]);
        checks++;
        if (!sent.exists(id) || !sent[id].pushed) begin
          fail($sformatf("hold queue %0d sent unknown request %0d", h, id));
          continue;
        end
        bucket = sent[id].bucket;
        if (!model_flipped[bucket] || int'(hold_slice[h]) != int'(model_slice[bucket])) begin
          fail($sformatf(
               "bucket %0d left its hold queue for slice %0d before its flip", bucket, hold_slice[h]
               ));
        end
        checks++;
        if (pop_data[h] != sent[id].req) begin
          fail($sformatf("hold queue %0d sent request %0d altered", h, id));
        end
        queue_fill[h]--;
        pending[bucket][sent[id].slice]++;
        model[bucket]++;
      end
    end

    // slices receive in order per port and bucket, and a bucket only where nothing of it is left
    for (int s = 0; s < SLICES; s++) begin
      if (sink_valid[s] && sink_ready[s]) begin
        id = int'(sink_data[s].line[31:0]);
        checks++;
        if (!sent.exists(id) || sent[id].accepted < 0) begin
          fail($sformatf("slice %0d got unknown request %0d", s, id));
          continue;
        end
        bucket = sent[id].bucket;
        expected_req = sent[id].req;
        if (!sent[id].carries) begin
          expected_req.mask = '0;
          expected_req.data = '0;
        end
        checks++;
        if (sink_data[s] != expected_req) begin
          fail($sformatf("slice %0d got request %0d altered", s, id));
        end
        if (sent[id].slice != s) begin
          fail($sformatf("request %0d for slice %0d arrived at slice %0d", id, sent[id].slice, s));
          continue;
        end
        if (bucket_expect[sent[id].port][bucket].size() == 0) begin
          fail($sformatf("request %0d duplicated at slice %0d", id, s));
          continue;
        end
        expected = bucket_expect[sent[id].port][bucket].pop_front();
        port_delivered[sent[id].port]++;
        if (expected != id) begin
          fail($sformatf(
               "slice %0d got request %0d of port %0d bucket %0d, expected %0d",
               s,
               id,
               sent[id].port,
               bucket,
               expected
               ));
        end
        for (int other = 0; other < SLICES; other++) begin
          if (other != s && pending[bucket][other] != 0) begin
            fail($sformatf(
                 "request %0d of bucket %0d reached slice %0d with %0d left in slice %0d",
                 id,
                 bucket,
                 s,
                 pending[bucket][other],
                 other
                 ));
          end
        end
        if (model_state[bucket] != BKT_NORMAL && !model_flipped[bucket]) begin
          checks++;
          mask_arrivals++;
          if (!ctl.draining[bucket]) begin
            fail($sformatf(
                 "request %0d of moving bucket %0d reached slice %0d unmasked", id, bucket, s));
          end
        end
        if (sent[id].held) begin
          bound[bucket]--;
          held_delivered++;
        end else begin
          if (req_expect[sent[id].port][s].size() == 0 ||
              req_expect[sent[id].port][s][0] != id) begin
            fail($sformatf(
                 "slice %0d got request %0d out of order for port %0d", s, id, sent[id].port));
          end else begin
            void'(req_expect[sent[id].port][s].pop_front());
          end
          req_open[sent[id].port][s]--;
          if (sent[id].carries) begin
            writes_open[sent[id].port]--;
          end
          if (check_latency && cycle - sent[id].accepted != REQ_LATENCY) begin
            fail($sformatf("request %0d took %0d cycles", id, cycle - sent[id].accepted));
          end
        end
        req_delivered++;
        retire_pending[s].push_back(bucket);
        rsp_pending[s].push_back(line_rsp_t'({$urandom, $urandom}));
        rsp_pending[s][$].port = port_idx_t'(sent[id].port);
        rsp_pending[s][$].data[31:0] = 32'(id);
        rsp_pending[s][$].data[39:32] = 8'(s);
        rsp_pending[s][$].data[71:40] = 32'(cycle);
        sent.delete(id);
      end
    end

    rsp_check_room();
    rsp_check_progress();

    // ports receive in order per slice
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rsp_valid[p] && rsp_ready[p]) begin
        id = int'(rsp_data[p].data[31:0]);
        slice = int'(rsp_data[p].data[39:32]);
        checks++;
        if (int'(rsp_data[p].port) != p) begin
          fail($sformatf("port %0d got a response for port %0d", p, rsp_data[p].port));
          continue;
        end
        if (slice >= SLICES || rsp_expect[slice][p].size() == 0) begin
          fail($sformatf("port %0d got unexpected response %0d", p, id));
          continue;
        end
        expected = rsp_expect[slice][p].pop_front();
        if (expected != id) begin
          fail($sformatf(
               "port %0d got response %0d of slice %0d, expected %0d", p, id, slice, expected));
        end
        if (check_latency && cycle - int'(rsp_data[p].data[71:40]) != RSP_LATENCY + 1) begin
          fail($sformatf(
               "response %0d took %0d cycles", id, cycle - int'(rsp_data[p].data[71:40]) - 1));
        end
        rsp_open[slice][p]--;
        rsp_delivered++;
      end
    end

    for (int s = 0; s < SLICES; s++) begin
      if (retire_valid[s]) begin
        model[retire_data[s].bucket] -= int'(retire_data[s].count);
        pending[retire_data[s].bucket][s] -= int'(retire_data[s].count);
      end
    end

    // the table that this cycle's lookups see
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      seen_slice[b] = model_slice[b];
      seen_state[b] = model_state[b];
      seen_flipped[b] = model_flipped[b];
      seen_target[b] = model_target[b];
    end

    // table changes at the edge: the command on the state before it, returns, then the flip
    if (ctl.cmd_valid && ctl.cmd_ready) begin
      if (order_valid && ctl.cmd_op == order_op && ctl.cmd_bucket == order_bucket) begin
        order_valid = 1'b0;
      end
      case (ctl.cmd_op)
        BCMD_DRAIN: begin
          model_state[ctl.cmd_bucket] = BKT_DRAINING;
          model_mask[ctl.cmd_bucket]  = 1'b1;
        end
        BCMD_DRAIN_SLICE: begin
          for (int b = 0; b < NUM_BUCKETS; b++) begin
            if (model_state[b] == BKT_NORMAL && model_slice[b] == ctl.cmd_slice) begin
              model_state[b] = BKT_DRAINING;
              model_mask[b]  = 1'b1;
            end
          end
        end
        default: begin
          model_state[ctl.cmd_bucket] = BKT_HELD;
          model_target[ctl.cmd_bucket] = ctl.cmd_slice;
          model_flipped[ctl.cmd_bucket] = 1'b0;
          model_flip_old[ctl.cmd_bucket] = 1'b0;
          hold_cycle[ctl.cmd_bucket] = cycle;
          held_count++;
        end
      endcase
    end
    // a queue leaves no earlier than two cycles after its flip
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (model_state[b] == BKT_HELD && model_flip_old[b] && bound_now[b] == 0 &&
          held_accepts[b] == 0) begin
        model_state[b] = BKT_NORMAL;
        model_flipped[b] = 1'b0;
        queue_of[b] = -1;
        held_count--;
        returns++;
      end
      model_flip_old[b] = model_flipped[b];
    end
    if (flip_seen) begin
      model_slice[flip_seen_bucket] = model_target[flip_seen_bucket];
      model_mask[flip_seen_bucket] = 1'b0;
      model_flipped[flip_seen_bucket] = 1'b1;
      flips++;
    end
  endtask

  task automatic check_counters();
    int expected;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      expected = history[(cycle+HISTORY-LATENCY)%HISTORY][b];
      checks++;
      if (int'(inflight[b]) != expected) begin
        fail($sformatf("bucket %0d counter %0d, expected %0d", b, inflight[b], expected));
      end
    end
  endtask

  // a legal command for the model's table: the directed one if any, else a random one
  task automatic drive_command();
    ctl.cmd_valid = 1'b0;
    ctl.cmd_op = bucket_cmd_e'($urandom_range(2, 0));
    ctl.cmd_bucket = bucket_t'($urandom);
    ctl.cmd_slice = slice_idx_t'($urandom_range(SLICES - 1, 0));
    if (order_valid) begin
      ctl.cmd_valid  = 1'b1;
      ctl.cmd_op     = order_op;
      ctl.cmd_bucket = order_bucket;
      ctl.cmd_slice  = order_slice;
      return;
    end
    if (!commands_on || int'($urandom_range(99, 0)) >= cmd_percent) begin
      return;
    end

    random_command(4, 70);
  endtask

  // new inputs for the next cycle, right after the clock edge
  task automatic drive(input bit in_reset);
    int bucket;
    int count;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((!port_valid[p] || port_taken[p] || in_reset) && port_enable[p] && int'($urandom_range(
              99, 0
          )) < port_percent) begin
        port_valid[p] = 1'b1;
        port_data[p]  = new_request(p);
      end else if (port_taken[p] || in_reset) begin
        port_valid[p] = 1'b0;
      end
    end

    for (int s = 0; s < SLICES; s++) begin
      if (sink_period > 0) begin
        sink_ready[s] = !sink_blocked[s] && (cycle % sink_period == 0);
      end else begin
        sink_ready[s] = !sink_blocked[s] && int'($urandom_range(99, 0)) < sink_percent;
      end

      rsp_offer(s, in_reset);

      retire_valid[s] = 1'b0;
      retire_data[s]  = retire_t'($urandom);
      if (!in_reset && !retire_blocked[s] && retire_pending[s].size() > 0 && int'($urandom_range(
              99, 0
          )) < retire_percent) begin
        bucket = retire_pending[s].pop_front();
        count  = 1;
        for (int k = 0; k < retire_pending[s].size() && count < MAX_RETIRE; k++) begin
          if (retire_pending[s][k] == bucket) begin
            retire_pending[s].delete(k);
            count++;
            k--;
          end
        end
        retire_valid[s] = 1'b1;
        retire_data[s].bucket = bucket_t'(bucket);
        retire_data[s].count = RETIRE_COUNT_W'(count);
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      rsp_ready[p] = !rsp_stalled[p] && int'($urandom_range(99, 0)) < rsp_ready_percent;
    end

    if (in_reset) begin
      order_valid = 1'b0;
    end
    drive_command();
  endtask

  // response side: the slice model offers its oldest response whose port queue has room, as a slice does
  task automatic rsp_offer(input int s, input bit in_reset);
    if (!source_valid[s] || source_taken[s] || in_reset) begin
      source_valid[s] = 1'b0;
      if (!in_reset && int'($urandom_range(99, 0)) < source_percent) begin
        for (int k = 0; k < rsp_pending[s].size() && !source_valid[s]; k++) begin
          if (source_room[s][rsp_pending[s][k].port]) begin
            source_valid[s] = 1'b1;
            source_data[s] = rsp_pending[s][k];
            source_index[s] = k;
          end
        end
      end
    end
  endtask

  // Ready never depends on the offered response, and the room of each queue follows its count exactly,
  // with the response offered in the same cycle counted. A port output register holding a response of
  // the slice no longer counts in its queue.
  task automatic rsp_check_room();
    for (int s = 0; s < SLICES; s++) begin
      checks++;
      if (!source_ready[s]) begin
        fail($sformatf("slice %0d response ready low", s));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        int queued;
        queued = rsp_open[s][p];
        if (rsp_valid[p] && int'(rsp_data[p].data[39:32]) == s) begin
          queued--;
        end
        if (source_valid[s] && int'(source_data[s].port) == p) begin
          queued++;
        end
        if (source_room[s][p] != (queued < DEPTH)) begin
          fail($sformatf("slice %0d port %0d room %0b with %0d queued and offered", s, p, source_room[s][p],
                         queued));
        end
      end
      if (source_valid[s] && source_ready[s]) begin
        rsp_expect[s][source_data[s].port].push_back(int'(source_data[s].data[31:0]));
        rsp_open[s][source_data[s].port]++;
        rsp_pending[s].delete(source_index[s]);
      end
    end
  endtask

  // A slice with a response for a port that is not held delivers one within a round of that port's
  // arbiter, whatever the held ports' queues hold.
  task automatic rsp_check_progress();
    for (int s = 0; s < SLICES; s++) begin
      bit waiting;
      waiting = 1'b0;
      for (int k = 0; k < rsp_pending[s].size(); k++) begin
        if (!rsp_stalled[rsp_pending[s][k].port]) begin
          waiting = 1'b1;
        end
      end
      if (!rsp_progress_on || source_taken[s] || !waiting) begin
        rsp_wait[s] = 0;
      end else begin
        rsp_wait[s]++;
        checks++;
        if (rsp_wait[s] > SLICES + 2) begin
          fail($sformatf("slice %0d held %0d cycles behind a held port", s, rsp_wait[s]));
        end
      end
    end
  endtask

  // One port holds its ready low under full traffic while the others keep taking responses.
  task automatic rsp_stalled_port(input int port);
    port_percent = 100;
    sink_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    retire_percent = 100;
    rsp_stalled = NUM_PORTS'(1) << port;
    run(DEPTH * SLICES + 20);
    rsp_progress_on = 1'b1;
    run(600);
    rsp_progress_on = 1'b0;
    rsp_stalled = '0;
    drain(2000);
  endtask

  task automatic step(input bit in_reset);
    @(posedge clk);
    #1;
    rst_n = !in_reset;
    drive(in_reset);
    @(negedge clk);
    check_counters();
    port_taken   = port_valid & port_ready;
    source_taken = source_valid & source_ready;
    if (in_reset) begin
      model_reset();
    end else begin
      check_table();
      observe();
    end
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      history[cycle%HISTORY][b] = model[b];
    end
    cycle++;
  endtask

  // a directed command, issued until it is taken
  task automatic command(input bucket_cmd_e op, input int bucket, input int slice);
    order_valid = 1'b1;
    order_op = op;
    order_bucket = bucket_t'(bucket);
    order_slice = slice_idx_t'(slice);
    while (order_valid) begin
      run(1);
    end
  endtask

  function automatic int open_work();
    int total;
    total = 0;
    for (int s = 0; s < SLICES; s++) begin
      total += rsp_pending[s].size() + retire_pending[s].size();
      for (int p = 0; p < NUM_PORTS; p++) begin
        total += rsp_expect[s][p].size() + req_expect[p][s].size();
      end
    end
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      total += bound[b];
    end
    return total;
  endfunction

  function automatic int moving();
    int count;
    count = 0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (model_state[b] == BKT_HELD) begin
        count++;
      end
    end
    return count;
  endfunction

  // stop new traffic and let every request, response, retirement and held bucket finish
  task automatic drain(input int limit);
    int waited;
    port_percent = 0;
    sink_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    retire_percent = 100;
    sink_blocked = '0;
    retire_blocked = '0;
    commands_on = 1'b0;
    waited = 0;
    while ((open_work() > 0 || moving() > 0 || port_valid != '0) && waited < limit) begin
      run(1);
      waited++;
    end
    run(LATENCY + 2);
    checks++;
    if (open_work() > 0 || moving() > 0) begin
      fail($sformatf(
           "%0d transfers and %0d held buckets still open after the drain", open_work(), moving()));
    end
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      checks++;
      if (!inflight_zero[b]) begin
        fail($sformatf("bucket %0d not idle after the drain", b));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bucket_expect[p][b].size() != 0) begin
          fail($sformatf(
               "port %0d lost %0d requests of bucket %0d", p, bucket_expect[p][b].size(), b));
        end
      end
    end
  endtask

  // one request and one response through an idle fabric
  task automatic unloaded_latency();
    check_latency = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sink_percent = 100;
      source_percent = 100;
      rsp_ready_percent = 100;
      retire_percent = 100;
      port_percent = 100;
      port_enable = NUM_PORTS'(1) << p;
      run(1);
      port_percent = 0;
      drain(20);
    end
    port_enable   = '1;
    check_latency = 1'b0;
  endtask

  function automatic int next_slice(input int bucket);
    return (int'(model_slice[bucket]) + 1) % SLICES;
  endfunction

  // DR-6: requests that left the hold queue count in the new slice, so a second move of the
  // bucket waits for them
  task automatic dr6_hold_departure_count();
    int bucket;
    int old_slice;
    int new_slice;
    int queued;
    bucket = 8'h3c;
    old_slice = int'(model_slice[bucket]);
    new_slice = next_slice(bucket);
    sink_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    retire_percent = 100;
    force_bucket = bucket;
    port_enable = 8'b0000_0011;

    command(BCMD_DRAIN, bucket, 0);
    command(BCMD_HOLD, bucket, new_slice);
    retire_blocked = SLICES'(1) << new_slice;
    port_percent   = 100;
    run(6);
    port_percent = 0;
    run(60);
    queued = pending[bucket][new_slice];
    checks++;
    if (model_state[bucket] != BKT_NORMAL || model_slice[bucket] != slice_idx_t'(new_slice) ||
        queued < 4) begin
      fail($sformatf(
           "dr6: bucket %0d in state %0d slice %0d with %0d departed",
           bucket,
           model_state[bucket],
           model_slice[bucket],
           queued
           ));
    end
    checks++;
    if (int'(inflight[bucket]) != queued) begin
      fail($sformatf("dr6: counter %0d after %0d departures", inflight[bucket], queued));
    end

    // the second move must wait for every departed request to retire
    command(BCMD_DRAIN, bucket, 0);
    command(BCMD_HOLD, bucket, (new_slice + 1) % SLICES);
    run(40);
    checks++;
    if (model_flipped[bucket] || model_slice[bucket] != slice_idx_t'(new_slice)) begin
      fail("dr6: second move flipped before the departed requests retired");
    end
    retire_blocked = '0;
    run(30);
    checks++;
    if (model_state[bucket] != BKT_NORMAL || model_slice[bucket] != slice_idx_t'((new_slice + 1) %
                                                                                  SLICES)) begin
      fail("dr6: second move did not complete");
    end
    force_bucket = -1;
    port_enable  = '1;
    drain(200);
    if (old_slice == new_slice) begin
      fail("dr6: no move");
    end
  endtask

  // SR-2: the mask bit is set from DRAINING through HELD and clears at the flip, and a request
  // routed while DRAINING reaches the old slice with it still set
  task automatic sr2_mask_until_flip();
    int bucket;
    int old_slice;
    int earlier;
    bucket = 8'h71;
    old_slice = int'(model_slice[bucket]);
    force_bucket = bucket;
    port_enable = 8'b0000_0001;
    retire_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    sink_percent = 100;

    command(BCMD_DRAIN, bucket, 0);
    sink_blocked = SLICES'(1) << old_slice;
    port_percent = 100;
    run(1);
    port_percent = 0;
    checks++;
    if (!ctl.draining[bucket]) begin
      fail("sr2: mask bit clear in the first DRAINING cycle");
    end
    run(3);
    command(BCMD_HOLD, bucket, next_slice(bucket));
    earlier = mask_arrivals;
    run(20);
    checks++;
    if (!ctl.draining[bucket] || model_state[bucket] != BKT_HELD || model_flipped[bucket]) begin
      fail(
          "sr2: bucket left HELD or lost its mask bit with a request still routed to the old slice");
    end
    sink_blocked = '0;
    while (!model_flipped[bucket] && model_state[bucket] == BKT_HELD) begin
      run(1);
    end
    run(1);
    checks++;
    if (mask_arrivals == earlier || ctl.draining[bucket]) begin
      fail("sr2: no masked arrival at the old slice, or the mask bit outlived the flip");
    end
    force_bucket = -1;
    port_enable  = '1;
    drain(200);
  endtask

  // SR-3: a request that saw HELD is still in the crossbar while the queue is empty after the
  // flip, so the bucket stays HELD until the new slice takes it
  task automatic sr3_hold_bound_in_crossbar();
    int bucket;
    int new_slice;
    int arrived;
    bucket = 8'hc5;
    new_slice = next_slice(bucket);
    force_bucket = bucket;
    port_enable = 8'b0000_0100;
    retire_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    sink_percent = 100;

    command(BCMD_DRAIN, bucket, 0);
    command(BCMD_HOLD, bucket, new_slice);
    sink_blocked = SLICES'(1) << new_slice;
    port_percent = 100;
    run(1);
    port_percent = 0;
    while (!model_flipped[bucket]) begin
      run(1);
    end
    run(10);
    checks++;
    if (model_state[bucket] != BKT_HELD || bound[bucket] != 1 || !hold_empty[queue_of[bucket]]) begin
      fail($sformatf(
           "sr3: bucket in state %0d with %0d bound, queue empty %0b",
           model_state[bucket],
           bound[bucket],
           hold_empty[queue_of[bucket]]
           ));
    end

    // a lookup after the flip waits at the port, and the crossbar request alone holds the bucket
    port_percent = 100;
    run(1);
    port_percent = 0;
    run(10);
    checks++;
    if (model_state[bucket] != BKT_HELD || bound[bucket] != 1 || last_id[2] < 0 ||
        !sent.exists(last_id[2]) || !sent[last_id[2]].waiting) begin
      fail("sr3: second request did not wait at its lookup");
    end
    arrived = held_delivered;
    sink_blocked = '0;
    run(10);
    checks++;
    if (model_state[bucket] != BKT_NORMAL || held_delivered != arrived + 1 ||
        sent.exists(last_id[2])) begin
      fail("sr3: bucket did not return, or the waiting request did not reach the new slice");
    end

    // after the return a request goes straight to the new slice
    port_percent = 100;
    run(1);
    port_percent = 0;
    force_bucket = -1;
    port_enable  = '1;
    drain(200);
  endtask

  // DR-35: a flipped hold queue takes turns with seven ports that keep its new slice busy, and
  // sends one request per cycle, so its 16 requests leave within about 32 cycles
  task automatic hold_drain_turns();
    int bucket;
    int busy_bucket;
    int new_slice;
    int queue;
    int start;
    int took;
    int others;
    bucket = 8'h6e;
    new_slice = next_slice(bucket);
    busy_bucket = -1;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (busy_bucket < 0 && b != bucket && model_state[b] == BKT_NORMAL &&
          int'(model_slice[b]) == new_slice) begin
        busy_bucket = b;
      end
    end
    retire_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    sink_percent = 100;

    // one request in flight in the old slice keeps the bucket from flipping while its queue fills
    retire_blocked = '1;
    force_bucket = bucket;
    port_enable = 8'b0000_0001;
    command(BCMD_DRAIN, bucket, 0);
    port_percent = 100;
    run(1);
    port_percent = 0;
    run(10);
    command(BCMD_HOLD, bucket, new_slice);
    port_percent = 100;
    run(HOLD_QUEUE_DEPTH + 8);
    queue = queue_of[bucket];
    checks++;
    if (queue < 0 || !hold_full(queue) || busy_bucket < 0) begin
      fail($sformatf("dr35: hold queue %0d not full, or no bucket in slice %0d", queue, new_slice));
    end

    // the other seven ports saturate the new slice
    force_bucket = busy_bucket;
    port_enable = 8'b1111_1110;
    run(40);
    retire_blocked = '0;
    while (!model_flipped[bucket]) begin
      run(1);
    end
    start = cycle;
    others = req_delivered - held_delivered;
    while (!hold_empty[queue] && cycle - start < 400) begin
      run(1);
    end
    took = cycle - start;
    others = req_delivered - held_delivered - others;
    checks++;
    if (took > 2 * HOLD_QUEUE_DEPTH + 8) begin
      fail($sformatf("dr35: flipped hold queue took %0d cycles to drain into a busy slice", took));
    end
    // the ports keep at least every other grant meanwhile
    checks++;
    if (others < took / 2 - 2) begin
      fail($sformatf("dr35: the ports got %0d requests through in %0d cycles", others, took));
    end
    $display("dr35: a flipped hold queue drained in %0d cycles into a slice that seven ports keep busy, which took %0d of their requests meanwhile",
             took, others);
    force_bucket = -1;
    port_enable  = '1;
    port_percent = 0;
    drain(2000);
  endtask

  // a full hold queue holds back only the ports whose next request is for its bucket
  // A slice that takes one request in eight and that the reads of seven ports keep busy still
  // takes the writes of the eighth port. A write needs its port's offer, which must come in a
  // cycle where the slice loads, and the slice never loads after a cycle without a stall.
  task automatic slow_slice_writes();
    int bucket;
    int writes;
    bucket = 8'h21;
    sink_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    retire_percent = 100;
    force_bucket = bucket;
    write_percent = 100;
    read_only = 8'b0111_1111;
    sink_period = 8;
    port_percent = 100;
    writes = port_delivered[NUM_PORTS-1];
    run(2400);
    writes = port_delivered[NUM_PORTS-1] - writes;
    checks++;
    // 300 loads shared by eight ports, and one in eight of them at least for the writing port
    if (writes < 2400 / 8 / NUM_PORTS / 2) begin
      fail($sformatf(
           "slow slice: %0d writes of port %0d delivered in 2400 cycles", writes, NUM_PORTS - 1));
    end
    sink_period = 0;
    read_only = '0;
    write_percent = 50;
    force_bucket = -1;
    drain(2000);
  endtask

  task automatic full_hold_queue();
    int bucket;
    int earlier;
    bucket = 8'h5a;
    earlier = full_stalls;
    retire_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    sink_percent = 100;
    // keep the bucket HELD and unflipped with one request that its old slice does not retire
    retire_blocked = '1;
    force_bucket = bucket;
    port_enable = 8'b0000_0001;
    command(BCMD_DRAIN, bucket, 0);
    port_percent = 100;
    run(1);
    port_percent = 0;
    run(10);
    command(BCMD_HOLD, bucket, next_slice(bucket));
    port_enable  = 8'b0000_1111;
    port_percent = 100;
    run(12);
    force_bucket = -1;
    port_enable  = '1;
    port_percent = 70;
    hot_percent  = 0;
    run(200);
    checks++;
    if (full_stalls == earlier || moving() == 0) begin
      fail("full hold queue never reached");
    end
    retire_blocked = '0;
    hot_percent = 40;
    drain(2000);
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    next_id = 0;
    req_delivered = 0;
    rsp_delivered = 0;
    held_delivered = 0;
    flips = 0;
    returns = 0;
    full_stalls = 0;
    write_stalls = 0;
    mask_arrivals = 0;
    flip_cycle_lookups = 0;
    wait_stalls = 0;
    waited_cycles = 0;
    late_routes = 0;
    rst_n = 1'b0;
    port_valid = '0;
    sink_ready = '0;
    source_valid = '0;
    rsp_ready = '0;
    retire_valid = '0;
    retire_data = '0;
    sink_blocked = '0;
    retire_blocked = '0;
    port_enable = '1;
    port_taken = '0;
    source_taken = '0;
    commands_on = 1'b0;
    rsp_stalled = '0;
    rsp_progress_on = 1'b0;
    for (int s = 0; s < SLICES; s++) begin
      source_index[s] = 0;
      rsp_wait[s] = 0;
    end
    check_latency = 1'b0;
    port_percent = 0;
    sink_percent = 0;
    source_percent = 0;
    rsp_ready_percent = 0;
    retire_percent = 0;
    hot_percent = 0;
    write_percent = 50;
    cmd_percent = 0;
    force_bucket = -1;
    sink_period = 0;
    read_only = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_delivered[p] = 0;
    end
    order_valid = 1'b0;
    order_op = BCMD_DRAIN;
    order_bucket = '0;
    order_slice = '0;
    flip_seen = 1'b0;
    flip_seen_bucket = '0;
    ctl.cmd_valid = 1'b0;
    ctl.cmd_op = BCMD_DRAIN;
    ctl.cmd_bucket = '0;
    ctl.cmd_slice = '0;
    for (int h = 0; h < HOT_BUCKETS; h++) begin
      hot[h] = bucket_t'($urandom);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_data[p] = '0;
    end
    for (int s = 0; s < SLICES; s++) begin
      source_data[s] = '0;
    end
    model_reset();

    // requests are offered during reset and must not be taken
    port_percent = 100;
    reset_for(4);
    port_percent = 0;
    run(2);
    drain(50);

    unloaded_latency();

    // random traffic with backpressure on both sides
    port_percent = 70;
    sink_percent = 60;
    source_percent = 80;
    rsp_ready_percent = 70;
    retire_percent = 50;
    run(3000);

    // half of the slices stop taking requests, the others keep flowing
    sink_blocked = (SLICES'(1) << (SLICES / 2)) - 1'b1;
    port_percent = 90;
    run(400);
    sink_blocked = ~((SLICES'(1) << (SLICES / 2)) - 1'b1);
    run(400);
    sink_blocked = '0;
    run(200);

    // saturated slices and ports
    sink_percent = 100;
    rsp_ready_percent = 100;
    port_percent = 100;
    run(1500);
    drain(2000);

    // directed handoff cases
    dr6_hold_departure_count();
    sr2_mask_until_flip();
    sr3_hold_bound_in_crossbar();
    full_hold_queue();
    hold_drain_turns();
    slow_slice_writes();

    // one held port, then another, with the other ports' responses flowing
    rsp_stalled_port(0);
    rsp_stalled_port(NUM_PORTS - 1);

    // handoffs under traffic on hot buckets with random backpressure
    port_percent = 70;
    sink_percent = 60;
    source_percent = 80;
    rsp_ready_percent = 80;
    retire_percent = 40;
    hot_percent = 50;
    cmd_percent = 30;
    commands_on = 1'b1;
    run(6000);
    retire_percent = 10;
    sink_percent   = 40;
    run(2000);
    drain(4000);

    // reset in mid-handoff, with requests in the first cycle after it
    port_percent = 60;
    retire_percent = 40;
    sink_percent = 70;
    commands_on = 1'b1;
    run(500);
    reset_for(2);
    port_percent = 100;
    run(1);
    port_percent = 60;
    run(1000);
    drain(4000);

    $display("%0d requests (%0d through hold queues) and %0d responses delivered", req_delivered,
             held_delivered, rsp_delivered);
    $display(
        "%0d flips, %0d returns, %0d lookups in a flip cycle, %0d masked arrivals, %0d stalls behind a full hold queue",
        flips, returns, flip_cycle_lookups, mask_arrivals, full_stalls);
    $display("%0d stalls behind a full write storage", write_stalls);
    $display("%0d requests routed after waiting for a flipped bucket, %0d cycles waited, %0d stalls",
             late_routes, waited_cycles, wait_stalls);
    checks++;
    if (req_delivered < 1000 * SLICES || rsp_delivered < 1000 * SLICES || held_delivered < 500) begin
      fail("too little traffic delivered");
    end
    checks++;
    if (flips < 50 || returns < 50 || flip_cycle_lookups == 0 || mask_arrivals == 0 ||
        full_stalls == 0 || late_routes == 0) begin
      fail("a handoff scenario was not reached");
    end
    errors += u_bucket_map.u_bucket_map_chk.failures + u_xbar_req.u_xbar_req_chk.failures +
        u_xbar_rsp.u_xbar_rsp_chk.failures;
    for (int h = 0; h < HOLDS; h++) begin
      errors += hold_failures(h);
    end
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  function automatic bit hold_full(input int h);
    case (h)
      0: return g_hold[0].u_hold_queue.full;
      1: return g_hold[1].u_hold_queue.full;
      2: return g_hold[2].u_hold_queue.full;
      default: return g_hold[3].u_hold_queue.full;
    endcase
  endfunction

  function automatic int hold_failures(input int h);
    case (h)
      0: return int'(g_hold[0].u_hold_queue.u_hold_queue_chk.failures);
      1: return int'(g_hold[1].u_hold_queue.u_hold_queue_chk.failures);
      2: return int'(g_hold[2].u_hold_queue.u_hold_queue_chk.failures);
      default: return int'(g_hold[3].u_hold_queue.u_hold_queue_chk.failures);
    endcase
  endfunction

endmodule
