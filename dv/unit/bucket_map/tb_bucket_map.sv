module tb_bucket_map;
  import idl_pkg::*;

  localparam int unsigned SLICES = 16;
  localparam int unsigned SMALL_SLICES = 3;
  localparam int unsigned INFLIGHT_W = 11;
  localparam int unsigned NUM_INC = NUM_PORTS + MAX_HOLD_QUEUES;
  // a counter shows the events of cycle t from cycle t + 3
  localparam int unsigned LATENCY = 3;
  localparam int unsigned HISTORY = LATENCY + 1;
  localparam int unsigned COUNT_LIMIT = 1800;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned HOT_BUCKETS = 4;
  localparam int unsigned HOLD_IDX_W = $clog2(MAX_HOLD_QUEUES);
  // cycles from the first HELD cycle until a flip may read a zero counter, and the most a flip may
  // then lag behind with every queue ready at once
  localparam int unsigned SETTLE = 4;
  localparam int unsigned FLIP_SLACK = MAX_HOLD_QUEUES + 2;

  logic clk;
  logic rst_n;

  // stimulus
  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  slice_idx_t [NUM_PORTS-1:0] small_lookup_slice;
  logic [NUM_PORTS-1:0] lookup_held;
  logic [NUM_PORTS-1:0][HOLD_IDX_W-1:0] lookup_queue;
  logic [NUM_PORTS-1:0] small_lookup_held;
  logic [NUM_PORTS-1:0] lookup_wait;
  logic [NUM_PORTS-1:0] small_lookup_wait;
  logic [MAX_HOLD_QUEUES-1:0] hold_empty;
  logic [NUM_PORTS-1:0][HOLD_IDX_W-1:0] small_lookup_queue;
  logic [NUM_PORTS-1:0] port_inc_valid;
  bucket_t [NUM_PORTS-1:0] port_inc_bucket;
  logic [MAX_HOLD_QUEUES-1:0] hold_depart;
  logic [MAX_HOLD_QUEUES-1:0] hold_flipped;
  slice_idx_t [MAX_HOLD_QUEUES-1:0] hold_slice;
  logic [MAX_HOLD_QUEUES-1:0] small_hold_flipped;
  slice_idx_t [MAX_HOLD_QUEUES-1:0] small_hold_slice;
  logic [SLICES-1:0] retire_valid;
  retire_t [SLICES-1:0] retire_data;
  logic [NUM_BUCKETS-1:0] draining;
  logic [NUM_BUCKETS-1:0] inflight_zero;
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight;
  logic [NUM_BUCKETS-1:0] small_draining;
  logic [NUM_BUCKETS-1:0] small_inflight_zero;
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] small_inflight;

  idl_retire_if slice_retire[SLICES] ();
  idl_retire_if small_retire[SMALL_SLICES] ();
  idl_bucket_ctl_if ctl ();
  idl_bucket_ctl_if small_ctl ();

  assign draining = ctl.draining;
  assign small_draining = small_ctl.draining;
  assign small_ctl.cmd_valid = 1'b0;
  assign small_ctl.cmd_op = BCMD_DRAIN;
  assign small_ctl.cmd_bucket = '0;
  assign small_ctl.cmd_slice = '0;

  for (genvar s = 0; s < SLICES; s++) begin : g_retire
    assign slice_retire[s].valid  = retire_valid[s];
    assign slice_retire[s].retire = retire_data[s];
  end

  for (genvar s = 0; s < SMALL_SLICES; s++) begin : g_small_retire
    assign small_retire[s].valid  = 1'b0;
    assign small_retire[s].retire = '0;
  end

  idl_bucket_map #(
      .NUM_SLICES(SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl            (ctl),
      .lookup_bucket  (lookup_bucket),
      .lookup_slice   (lookup_slice),
      .lookup_held    (lookup_held),
      .lookup_queue   (lookup_queue),
      .lookup_wait    (lookup_wait),
      .port_inc_valid (port_inc_valid),
      .port_inc_bucket(port_inc_bucket),
      .bound_valid    ('0),
      .bound_queue    ('0),
      .hold_depart    (hold_depart),
      .hold_arrive    ('0),
      .hold_empty     (hold_empty),
      .hold_flipped   (hold_flipped),
      .hold_slice     (hold_slice),
      .slice_retire   (slice_retire)
  );

  // reduced build, reset mapping only
  idl_bucket_map #(
      .NUM_SLICES(SMALL_SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_small (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl            (small_ctl),
      .lookup_bucket  (lookup_bucket),
      .lookup_slice   (small_lookup_slice),
      .lookup_held    (small_lookup_held),
      .lookup_queue   (small_lookup_queue),
      .lookup_wait    (small_lookup_wait),
      .port_inc_valid ('0),
      .port_inc_bucket('0),
      .bound_valid    ('0),
      .bound_queue    ('0),
      .hold_depart    ('0),
      .hold_arrive    ('0),
      .hold_empty     ('1),
      .hold_flipped   (small_hold_flipped),
      .hold_slice     (small_hold_slice),
      .slice_retire   (small_retire)
  );

  // the counts are internal to the map and read through the hierarchy
  assign inflight = u_dut.inflight;
  assign inflight_zero = u_dut.inflight_zero;
  assign small_inflight = u_small.inflight;
  assign small_inflight_zero = u_small.inflight_zero;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference model
  int model[NUM_BUCKETS];
  int history[HISTORY][NUM_BUCKETS];
  int cycle;
  int checks;
  int errors;
  slice_idx_t model_slice[NUM_BUCKETS];
  bucket_state_e model_state[NUM_BUCKETS];
  bit model_mask[NUM_BUCKETS];
  bit model_flipped[NUM_BUCKETS];
  bit model_flip_old[NUM_BUCKETS];
  slice_idx_t model_target[NUM_BUCKETS];
  int model_queue[NUM_BUCKETS];
  int hold_cycle[NUM_BUCKETS];
  int flip_wait[NUM_BUCKETS];
  int held_count;
  bucket_t hot[HOT_BUCKETS];
  int flips;
  int holds;
  int drains;
  int full_refusals;

  // traffic knobs
  bit queues_empty;
  bit queues_empty_next;
  bit force_cmd;

  // only a busy queue can hold requests
  assign hold_empty = ~u_dut.queue_busy | {MAX_HOLD_QUEUES{queues_empty}};

  bucket_cmd_e force_op;
  bucket_t force_bucket;
  slice_idx_t force_slice;
  int inc_percent;
  int retire_percent;
  int hot_percent;
  int cmd_percent;
  bit commands_on;
  bit depart_on;
  bit lookup_random;
  int sweep_base;

  // the command of this cycle and the flip seen before it
  bit cmd_accepted;
  bit flip_seen;
  bucket_t flip_seen_bucket;

  function automatic void model_reset();
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      model[b] = 0;
      model_slice[b] = slice_idx_t'(b % SLICES);
      model_state[b] = BKT_NORMAL;
      model_mask[b] = 1'b0;
      model_flipped[b] = 1'b0;
      model_flip_old[b] = 1'b0;
      model_target[b] = '0;
      model_queue[b] = -1;
      hold_cycle[b] = 0;
      flip_wait[b] = -1;
      for (int h = 0; h < HISTORY; h++) begin
        history[h][b] = 0;
      end
    end
    held_count = 0;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

`include "bucket_table_checks.svh"

  // checks before the cycle's inputs are applied
  task automatic check_counters();
    int expected;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      expected = history[(cycle+HISTORY-LATENCY)%HISTORY][b];
      checks++;
      if (int'(inflight[b]) != expected) begin
        fail($sformatf("bucket %0d counter %0d, expected %0d", b, inflight[b], expected));
      end
      if (inflight_zero[b] != (expected == 0)) begin
        fail($sformatf("bucket %0d zero flag %0b, expected count %0d", b, inflight_zero[b], expected
             ));
      end
      if (small_inflight[b] != '0 || !small_inflight_zero[b] || small_draining[b]) begin
        fail($sformatf("reduced build bucket %0d not idle", b));
      end
    end
  endtask

  // table readback, mask and flips against the model
  task automatic check_table();
    flip_seen = ctl.flip_valid;
    flip_seen_bucket = ctl.flip_bucket;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      check_bucket(b, draining[b], int'(SETTLE), int'(FLIP_SLACK));
    end
    check_flip();
  endtask

  // The map answers a lookup in the next cycle, from the table as it was in the cycle of the
  // lookup, so each cycle checks the answers to the last cycle's lookups.
  bit asked_valid;
  bucket_t asked_bucket[NUM_PORTS];
  slice_idx_t asked_slice[NUM_PORTS];
  bit asked_held[NUM_PORTS];
  bit asked_wait[NUM_PORTS];

  task automatic check_lookups();
    int queue;
    bucket_t bucket;
    for (int p = 0; p < NUM_PORTS && asked_valid; p++) begin
      bucket = asked_bucket[p];
      checks++;
      if (lookup_slice[p] != asked_slice[p] || lookup_held[p] != asked_held[p] ||
          lookup_wait[p] != asked_wait[p]) begin
        fail($sformatf(
             "port %0d bucket %0d looked up slice %0d held %0b wait %0b, expected %0d %0b %0b",
             p,
             bucket,
             lookup_slice[p],
             lookup_held[p],
             lookup_wait[p],
             asked_slice[p],
             asked_held[p],
             asked_wait[p]
             ));
      end
      if (asked_held[p] && lookup_held[p]) begin
        queue = int'(lookup_queue[p]);
        if (model_queue[bucket] < 0) begin
          for (int b = 0; b < NUM_BUCKETS; b++) begin
            if (model_state[b] == BKT_HELD && model_queue[b] == queue) begin
              fail($sformatf("buckets %0d and %0d share hold queue %0d", b, bucket, queue));
            end
          end
          model_queue[bucket] = queue;
        end else if (model_queue[bucket] != queue) begin
          fail($sformatf(
               "bucket %0d moved from hold queue %0d to %0d", bucket, model_queue[bucket], queue));
        end
      end
      checks++;
      if (int'(small_lookup_slice[p]) != int'(bucket) % SMALL_SLICES || small_lookup_held[p] ||
          small_lookup_wait[p]) begin
        fail($sformatf("reduced build bucket %0d looked up slice %0d", bucket, small_lookup_slice[p]
             ));
      end
    end

    // after the flip a lookup waits instead of joining the queue
    for (int p = 0; p < NUM_PORTS; p++) begin
      bucket = lookup_bucket[p];
      asked_bucket[p] = bucket;
      asked_slice[p] = model_slice[bucket];
      asked_held[p] = (model_state[bucket] == BKT_HELD) && !model_flipped[bucket];
      asked_wait[p] = (model_state[bucket] == BKT_HELD) && model_flipped[bucket];
    end
    asked_valid = 1'b1;
    checks++;
    if (ctl.cmd_ready != (ctl.cmd_op != BCMD_HOLD || held_count < int'(MAX_HOLD_QUEUES))) begin
      fail($sformatf("command ready %0b with %0d buckets held", ctl.cmd_ready, held_count));
    end
    if (ctl.cmd_valid && ctl.cmd_op == BCMD_HOLD && !ctl.cmd_ready) begin
      full_refusals++;
    end
  endtask

  function automatic bucket_t pick_bucket();
    if (int'($urandom_range(99, 0)) < hot_percent) begin
      return hot[$urandom_range(HOT_BUCKETS-1, 0)];
    end
    return bucket_t'($urandom);
  endfunction

  // a legal command for the model's table, or none
  task automatic drive_command();
    ctl.cmd_valid = 1'b0;
    ctl.cmd_op = bucket_cmd_e'($urandom_range(2, 0));
    ctl.cmd_bucket = bucket_t'($urandom);
    ctl.cmd_slice = slice_idx_t'($urandom_range(SLICES - 1, 0));
    if (force_cmd) begin
      ctl.cmd_valid = 1'b1;
      ctl.cmd_op = force_op;
      ctl.cmd_bucket = force_bucket;
      ctl.cmd_slice = force_slice;
      return;
    end
    if (!commands_on || int'($urandom_range(99, 0)) >= cmd_percent) begin
      return;
    end

    random_command(8, 0);
  endtask

  // a retirement only takes requests counted before this cycle
  task automatic drive_cycle(input bit in_reset);
    int available[NUM_BUCKETS];
    bucket_t bucket;
    int count;
    int limit;
    bit found;

    available = model;
    queues_empty = queues_empty_next;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (lookup_random) begin
        lookup_bucket[p] = pick_bucket();
      end else begin
        lookup_bucket[p] = bucket_t'(sweep_base + p);
      end
    end
    sweep_base += NUM_PORTS;

    // requests routed to a slice never name a HELD bucket
    for (int p = 0; p < NUM_PORTS; p++) begin
      bucket = pick_bucket();
      port_inc_valid[p] = 1'b0;
      port_inc_bucket[p] = bucket;
      if (int'($urandom_range(
              99, 0
          )) < inc_percent && model[bucket] < COUNT_LIMIT && model_state[bucket] != BKT_HELD) begin
        port_inc_valid[p] = 1'b1;
        if (!in_reset) begin
          model[bucket]++;
        end
      end
    end

    // Departures name the bucket of their queue. Outside the handoff phases they are free, so the
    // counter pipeline sees all twelve sources; during them only a flipped queue sends.
    for (int h = 0; h < MAX_HOLD_QUEUES; h++) begin
      bucket = u_dut.queue_bucket[h];
      hold_depart[h] = 1'b0;
      if (int'($urandom_range(
              99, 0
          )) < inc_percent && model[bucket] < COUNT_LIMIT &&
              (depart_on || (hold_flipped[h] && u_dut.queue_busy[h]))) begin
        hold_depart[h] = 1'b1;
        if (!in_reset) begin
          model[bucket]++;
        end
      end
    end

    for (int s = 0; s < SLICES; s++) begin
      retire_valid[s] = 1'b0;
      retire_data[s]  = retire_t'($urandom);
      if (int'($urandom_range(99, 0)) < retire_percent) begin
        found  = 1'b0;
        bucket = pick_bucket();
        for (int k = 0; k < NUM_BUCKETS && !found; k++) begin
          if (available[bucket] > 0) begin
            found = 1'b1;
          end else begin
            bucket = bucket + 1'b1;
          end
        end
        if (found || in_reset) begin
          limit = (available[bucket] < 7) ? available[bucket] : 7;
          count = (limit > 0) ? $urandom_range(limit, 1) : 1;
          retire_valid[s] = 1'b1;
          retire_data[s].bucket = bucket;
          retire_data[s].count = RETIRE_COUNT_W'(count);
          if (!in_reset) begin
            available[bucket] -= count;
            model[bucket] -= count;
          end
        end
      end
    end

    drive_command();
  endtask

  // table changes at the clock edge: the command on the state before it, returns, then the flip
  task automatic update_table();
    if (cmd_accepted) begin
      case (ctl.cmd_op)
        BCMD_DRAIN: begin
          model_state[ctl.cmd_bucket] = BKT_DRAINING;
          model_mask[ctl.cmd_bucket]  = 1'b1;
          drains++;
        end
        BCMD_DRAIN_SLICE: begin
          for (int b = 0; b < NUM_BUCKETS; b++) begin
            if (model_state[b] == BKT_NORMAL && model_slice[b] == ctl.cmd_slice) begin
              model_state[b] = BKT_DRAINING;
              model_mask[b]  = 1'b1;
              drains++;
            end
          end
        end
        default: begin
          model_state[ctl.cmd_bucket] = BKT_HELD;
          model_target[ctl.cmd_bucket] = ctl.cmd_slice;
          model_flipped[ctl.cmd_bucket] = 1'b0;
          model_queue[ctl.cmd_bucket] = -1;
          hold_cycle[ctl.cmd_bucket] = cycle;
          held_count++;
          holds++;
        end
      endcase
    end
    // a queue leaves no earlier than two cycles after its flip
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (model_state[b] == BKT_HELD && model_flip_old[b] && queues_empty) begin
        model_state[b]   = BKT_NORMAL;
        model_flipped[b] = 1'b0;
        model_queue[b]   = -1;
        held_count--;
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

  // one clock: check, drive, update the model, advance
  task automatic step(input bit in_reset);
    @(negedge clk);
    check_counters();
    if (!in_reset && rst_n) begin
      check_table();
    end else begin
      flip_seen = 1'b0;
    end
    rst_n = !in_reset;
    drive_cycle(in_reset);
    #1;
    cmd_accepted = ctl.cmd_valid && ctl.cmd_ready;
    if (!in_reset) begin
      check_lookups();
    end
    if (in_reset) begin
      model_reset();
      asked_valid = 1'b0;
    end else begin
      update_table();
    end
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      history[cycle%HISTORY][b] = model[b];
    end
    cycle++;
  endtask

  // reset mapping over every bucket, eight per cycle
  task automatic sweep_mapping();
    lookup_random = 1'b0;
    sweep_base = 0;
    run(NUM_BUCKETS / NUM_PORTS);
    lookup_random = 1'b1;
  endtask

  task automatic drain_all();
    int total;
    int held;
    inc_percent = 0;
    retire_percent = 100;
    hot_percent = 0;
    do begin
      run(1);
      total = 0;
      held  = 0;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        total += model[b];
        if (model_state[b] == BKT_HELD) begin
          held++;
        end
      end
    end while (total > 0 || held > 0);
    run(LATENCY + 1);
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      checks++;
      if (!inflight_zero[b]) begin
        fail($sformatf("bucket %0d not idle after drain", b));
      end
    end
  endtask

  // one directed command
  task automatic command(input bucket_cmd_e op, input bucket_t bucket, input slice_idx_t slice);
    force_cmd = 1'b1;
    force_op = op;
    force_bucket = bucket;
    force_slice = slice;
    run(1);
    force_cmd = 1'b0;
  endtask

  // A flipped bucket under lookups from every port in every cycle. Its queue is kept from
  // emptying, so it stays HELD and every lookup waits. Once the queue empties it is NORMAL.
  task automatic flipped_under_lookups(input bucket_t bucket, input int cycles);
    int waits;
    int limit;
    for (int h = 0; h < HOT_BUCKETS; h++) begin
      hot[h] = bucket;
    end
    hot_percent = 100;
    inc_percent = 100;
    retire_percent = 50;
    queues_empty_next = 1'b0;
    command(BCMD_DRAIN, bucket, '0);
    run(20);
    command(BCMD_HOLD, bucket, slice_idx_t'((int'(model_slice[bucket]) + 1) % SLICES));
    inc_percent = 0;
    retire_percent = 100;
    limit = 0;
    while (!model_flipped[bucket] && limit < 2000) begin
      run(1);
      limit++;
    end
    checks++;
    if (!model_flipped[bucket]) begin
      fail($sformatf("bucket %0d never flipped", bucket));
    end
    // the answers lag their lookups by one cycle
    run(1);
    waits = 0;
    for (int n = 0; n < cycles; n++) begin
      run(1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        waits += int'(lookup_wait[p]);
      end
    end
    checks++;
    if (waits != cycles * int'(NUM_PORTS) || ctl.state[bucket] != BKT_HELD) begin
      fail($sformatf("flipped bucket %0d: %0d lookups waited of %0d, state %0d", bucket, waits,
                     cycles * NUM_PORTS, ctl.state[bucket]));
    end
    queues_empty_next = 1'b1;
    run(3);
    checks++;
    if (ctl.state[bucket] != BKT_NORMAL || lookup_wait != '0 || lookup_held != '0) begin
      fail($sformatf("bucket %0d not NORMAL after its queue emptied", bucket));
    end
    hot_percent = 0;
    drain_all();
  endtask

  // saturation: every port on one bucket, then every slice retires it
  task automatic saturate(input bucket_t bucket);
    hot[0] = bucket;
    hot[1] = bucket;
    hot[2] = bucket;
    hot[3] = bucket;
    hot_percent = 100;
    inc_percent = 100;
    retire_percent = 0;
    run(COUNT_LIMIT / NUM_PORTS + 10);
    checks++;
    if (int'(inflight[bucket]) < COUNT_LIMIT - NUM_INC) begin
      fail($sformatf("saturated bucket reached only %0d", inflight[bucket]));
    end
    inc_percent = 0;
    retire_percent = 100;
    run(40);
    drain_all();
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    flips = 0;
    holds = 0;
    drains = 0;
    full_refusals = 0;
    rst_n = 1'b0;
    inc_percent = 0;
    retire_percent = 0;
    hot_percent = 0;
    cmd_percent = 0;
    commands_on = 1'b0;
    depart_on = 1'b1;
    lookup_random = 1'b1;
    queues_empty = 1'b1;
    queues_empty_next = 1'b1;
    force_cmd = 1'b0;
    force_op = BCMD_DRAIN;
    force_bucket = '0;
    force_slice = '0;
    sweep_base = 0;
    cmd_accepted = 1'b0;
    flip_seen = 1'b0;
    flip_seen_bucket = '0;
    for (int h = 0; h < HOT_BUCKETS; h++) begin
      hot[h] = bucket_t'($urandom);
    end
    model_reset();
    port_inc_valid = '0;
    hold_depart = '0;
    retire_valid = '0;
    lookup_bucket = '0;
    retire_data = '0;
    port_inc_bucket = '0;
    ctl.cmd_valid = 1'b0;
    ctl.cmd_op = BCMD_DRAIN;
    ctl.cmd_bucket = '0;
    ctl.cmd_slice = '0;

    // reset and reset mapping
    reset_for(4);
    sweep_mapping();

    // random traffic with collisions on hot buckets
    inc_percent = 50;
    retire_percent = 40;
    hot_percent = 30;
    run(3000);

    // heavy collisions
    hot_percent = 90;
    inc_percent = 80;
    retire_percent = 70;
    run(1500);
    drain_all();

    saturate(bucket_t'(8'ha5));
    saturate(bucket_t'(8'h00));

    flipped_under_lookups(bucket_t'(8'h3c), 200);
    flipped_under_lookups(bucket_t'(8'hff), 50);

    // handoffs under traffic, slow retirement first so that every queue gets taken
    for (int h = 0; h < HOT_BUCKETS; h++) begin
      hot[h] = bucket_t'($urandom);
    end
    depart_on = 1'b0;
    commands_on = 1'b1;
    hot_percent = 30;
    inc_percent = 50;
    retire_percent = 10;
    cmd_percent = 40;
    run(1500);
    retire_percent = 45;
    cmd_percent = 20;
    run(3000);
    commands_on = 1'b0;
    drain_all();

    // reset in mid-traffic and mid-handoff, with traffic in the first cycle after it
    commands_on = 1'b1;
    inc_percent = 50;
    retire_percent = 30;
    run(300);
    reset_for(2);
    inc_percent = 100;
    run(1);
    inc_percent = 50;
    run(200);
    reset_for(1);
    commands_on = 1'b0;
    depart_on   = 1'b1;
    run(20);
    inc_percent = 0;
    retire_percent = 0;
    sweep_mapping();

    // random traffic again, then drain to zero
    inc_percent = 60;
    retire_percent = 50;
    hot_percent = 20;
    run(2000);
    drain_all();

    $display("%0d drains, %0d holds, %0d flips, %0d holds refused for want of a queue", drains,
             holds, flips, full_refusals);
    checks++;
    if (holds < 100 || flips < 100 || full_refusals == 0) begin
      fail("too few handoffs");
    end
    errors += u_dut.u_bucket_map_chk.failures + u_small.u_bucket_map_chk.failures;
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
