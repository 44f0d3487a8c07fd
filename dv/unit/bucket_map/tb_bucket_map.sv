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

  logic clk;
  logic rst_n;

  // stimulus
  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  slice_idx_t [NUM_PORTS-1:0] small_lookup_slice;
  logic table_write;
  bucket_t table_write_bucket;
  slice_idx_t table_write_slice;
  bucket_state_e table_write_state;
  logic [NUM_PORTS-1:0] port_inc_valid;
  bucket_t [NUM_PORTS-1:0] port_inc_bucket;
  logic [MAX_HOLD_QUEUES-1:0] hold_inc_valid;
  bucket_t [MAX_HOLD_QUEUES-1:0] hold_inc_bucket;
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
      .clk               (clk),
      .rst_n             (rst_n),
      .lookup_bucket     (lookup_bucket),
      .lookup_slice      (lookup_slice),
      .table_write       (table_write),
      .table_write_bucket(table_write_bucket),
      .table_write_slice (table_write_slice),
      .table_write_state (table_write_state),
      .port_inc_valid    (port_inc_valid),
      .port_inc_bucket   (port_inc_bucket),
      .hold_inc_valid    (hold_inc_valid),
      .hold_inc_bucket   (hold_inc_bucket),
      .slice_retire      (slice_retire),
      .draining          (draining),
      .inflight_zero     (inflight_zero),
      .inflight          (inflight)
  );

  // reduced build, reset mapping only
  idl_bucket_map #(
      .NUM_SLICES(SMALL_SLICES),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_small (
      .clk               (clk),
      .rst_n             (rst_n),
      .lookup_bucket     (lookup_bucket),
      .lookup_slice      (small_lookup_slice),
      .table_write       (1'b0),
      .table_write_bucket('0),
      .table_write_slice ('0),
      .table_write_state (BKT_NORMAL),
      .port_inc_valid    ('0),
      .port_inc_bucket   ('0),
      .hold_inc_valid    ('0),
      .hold_inc_bucket   ('0),
      .slice_retire      (small_retire),
      .draining          (small_draining),
      .inflight_zero     (small_inflight_zero),
      .inflight          (small_inflight)
  );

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
  bucket_t hot[HOT_BUCKETS];

  // traffic knobs
  int inc_percent;
  int retire_percent;
  int hot_percent;
  bit table_writes_on;
  bit lookup_random;
  int sweep_base;

  function automatic void model_reset();
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      model[b] = 0;
      model_slice[b] = slice_idx_t'(b % SLICES);
      model_state[b] = BKT_NORMAL;
      for (int h = 0; h < HISTORY; h++) begin
        history[h][b] = 0;
      end
    end
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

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
      if (draining[b] != (model_state[b] == BKT_DRAINING)) begin
        fail($sformatf("bucket %0d draining flag %0b", b, draining[b]));
      end
      if (small_inflight[b] != '0 || !small_inflight_zero[b] || small_draining[b]) begin
        fail($sformatf("reduced build bucket %0d not idle", b));
      end
    end
  endtask

  task automatic check_lookups();
    for (int p = 0; p < NUM_PORTS; p++) begin
      checks++;
      if (lookup_slice[p] != model_slice[lookup_bucket[p]]) begin
        fail($sformatf(
             "port %0d bucket %0d looked up slice %0d, expected %0d",
             p,
             lookup_bucket[p],
             lookup_slice[p],
             model_slice[lookup_bucket[p]]
             ));
      end
      checks++;
      if (int'(small_lookup_slice[p]) != int'(lookup_bucket[p]) % SMALL_SLICES) begin
        fail($sformatf(
             "reduced build bucket %0d looked up slice %0d", lookup_bucket[p], small_lookup_slice[p]
             ));
      end
    end
  endtask

  function automatic bucket_t pick_bucket();
    if (int'($urandom_range(99, 0)) < hot_percent) begin
      return hot[$urandom_range(HOT_BUCKETS-1, 0)];
    end
    return bucket_t'($urandom);
  endfunction

  // a retirement only takes requests counted before this cycle
  task automatic drive_cycle(input bit in_reset);
    int available[NUM_BUCKETS];
    bucket_t bucket;
    int count;
    int limit;
    bit found;

    available = model;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (lookup_random) begin
        lookup_bucket[p] = pick_bucket();
      end else begin
        lookup_bucket[p] = bucket_t'(sweep_base + p);
      end
    end
    sweep_base += NUM_PORTS;

    for (int i = 0; i < NUM_INC; i++) begin
      bucket = pick_bucket();
      if (int'($urandom_range(99, 0)) < inc_percent && model[bucket] < COUNT_LIMIT) begin
        if (i < NUM_PORTS) begin
          port_inc_valid[i]  = 1'b1;
          port_inc_bucket[i] = bucket;
        end else begin
          hold_inc_valid[i-NUM_PORTS]  = 1'b1;
          hold_inc_bucket[i-NUM_PORTS] = bucket;
        end
        if (!in_reset) begin
          model[bucket]++;
        end
      end else if (i < NUM_PORTS) begin
        port_inc_valid[i]  = 1'b0;
        port_inc_bucket[i] = bucket_t'($urandom);
      end else begin
        hold_inc_valid[i-NUM_PORTS]  = 1'b0;
        hold_inc_bucket[i-NUM_PORTS] = bucket_t'($urandom);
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

    table_write = 1'b0;
    table_write_bucket = bucket_t'($urandom);
    table_write_slice = slice_idx_t'($urandom_range(SLICES - 1, 0));
    table_write_state = bucket_state_e'($urandom_range(2, 0));
    if (table_writes_on && $urandom_range(1, 0) == 1) begin
      table_write = 1'b1;
    end
  endtask

  // one clock: check, drive, update the model, advance
  task automatic step(input bit in_reset);
    @(negedge clk);
    check_counters();
    rst_n = !in_reset;
    drive_cycle(in_reset);
    #1;
    check_lookups();
    if (in_reset) begin
      model_reset();
    end else if (table_write) begin
      model_slice[table_write_bucket] = table_write_slice;
      model_state[table_write_bucket] = table_write_state;
    end
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      history[cycle%HISTORY][b] = model[b];
    end
    cycle++;
  endtask

  task automatic run(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      step(1'b0);
    end
  endtask

  task automatic reset_for(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      step(1'b1);
    end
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
    inc_percent = 0;
    retire_percent = 100;
    hot_percent = 0;
    do begin
      run(1);
      total = 0;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        total += model[b];
      end
    end while (total > 0);
    run(LATENCY + 1);
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      checks++;
      if (!inflight_zero[b]) begin
        fail($sformatf("bucket %0d not idle after drain", b));
      end
    end
  endtask

  // saturation: every source on one bucket, then every slice retires it
  task automatic saturate(input bucket_t bucket);
    hot[0] = bucket;
    hot[1] = bucket;
    hot[2] = bucket;
    hot[3] = bucket;
    hot_percent = 100;
    inc_percent = 100;
    retire_percent = 0;
    run(COUNT_LIMIT / NUM_INC + 10);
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
    int watchdog;
    watchdog = 0;
    forever begin
      @(posedge clk);
      watchdog++;
      if (watchdog > WATCHDOG_CYCLES) begin
        $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
    end
  end

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    rst_n = 1'b0;
    inc_percent = 0;
    retire_percent = 0;
    hot_percent = 0;
    table_writes_on = 1'b0;
    lookup_random = 1'b1;
    sweep_base = 0;
    for (int h = 0; h < HOT_BUCKETS; h++) begin
      hot[h] = bucket_t'($urandom);
    end
    model_reset();
    table_write = 1'b0;
    port_inc_valid = '0;
    hold_inc_valid = '0;
    retire_valid = '0;
    lookup_bucket = '0;
    retire_data = '0;
    port_inc_bucket = '0;
    hold_inc_bucket = '0;
    table_write_bucket = '0;
    table_write_slice = '0;
    table_write_state = BKT_NORMAL;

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

    // table updates under traffic
    for (int h = 0; h < HOT_BUCKETS; h++) begin
      hot[h] = bucket_t'($urandom);
    end
    hot_percent = 30;
    inc_percent = 50;
    retire_percent = 45;
    table_writes_on = 1'b1;
    run(1000);
    table_writes_on = 1'b0;

    // reset in mid-traffic, with traffic in the first cycle after it
    reset_for(2);
    inc_percent = 100;
    run(1);
    inc_percent = 50;
    run(200);
    reset_for(1);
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

    errors += u_dut.u_bucket_map_chk.failures + u_small.u_bucket_map_chk.failures;
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
