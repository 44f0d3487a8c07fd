module tb_xbar;
  import idl_pkg::*;

  parameter int unsigned SLICES = 16;
  localparam int unsigned DEPTH = 2;
  localparam int unsigned HOLDS = MAX_HOLD_QUEUES;
  localparam int unsigned SOURCES = NUM_PORTS + HOLDS;
  localparam int unsigned INFLIGHT_W = 11;
  // a counter shows the events of cycle t from cycle t + 3
  localparam int unsigned LATENCY = 3;
  localparam int unsigned HISTORY = LATENCY + 1;
  // unloaded cycles from acceptance to the far side
  localparam int unsigned REQ_LATENCY = 3;
  localparam int unsigned RSP_LATENCY = 2;
  localparam int unsigned MAX_RETIRE = 7;
  localparam int unsigned WATCHDOG_CYCLES = 60000;

  logic clk;
  logic rst_n;

  // fabric under test
  idl_line_req_if port_req[NUM_PORTS] ();
  idl_line_req_if hold_req[HOLDS] ();
  idl_line_req_if slice_req[SLICES] ();
  idl_line_rsp_if slice_rsp[SLICES] ();
  idl_line_rsp_if port_rsp[NUM_PORTS] ();
  idl_retire_if slice_retire[SLICES] ();

  bucket_t [NUM_PORTS-1:0] lookup_bucket;
  slice_idx_t [NUM_PORTS-1:0] lookup_slice;
  logic [NUM_PORTS-1:0] inc_valid;
  bucket_t [NUM_PORTS-1:0] inc_bucket;
  logic [HOLDS-1:0] hold_inc_valid;
  bucket_t [HOLDS-1:0] hold_inc_bucket;
  logic table_write;
  bucket_t table_write_bucket;
  slice_idx_t table_write_slice;
  logic [NUM_BUCKETS-1:0] draining;
  logic [NUM_BUCKETS-1:0] inflight_zero;
  logic [NUM_BUCKETS-1:0][INFLIGHT_W-1:0] inflight;

  // testbench side of the interfaces
  logic [NUM_PORTS-1:0] port_valid;
  line_req_t port_data[NUM_PORTS];
  logic [NUM_PORTS-1:0] port_ready;
  logic [HOLDS-1:0] hold_valid;
  line_req_t hold_data[HOLDS];
  logic [HOLDS-1:0] hold_ready;
  slice_idx_t [HOLDS-1:0] hold_slice;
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
    assign hold_req[h].valid = hold_valid[h];
    assign hold_req[h].req = hold_data[h];
    assign hold_ready[h] = hold_req[h].ready;
    assign hold_inc_valid[h] = hold_valid[h] && hold_ready[h];
    assign hold_inc_bucket[h] = hold_data[h].bucket;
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
      .clk               (clk),
      .rst_n             (rst_n),
      .lookup_bucket     (lookup_bucket),
      .lookup_slice      (lookup_slice),
      .table_write       (table_write),
      .table_write_bucket(table_write_bucket),
      .table_write_slice (table_write_slice),
      .table_write_state (BKT_NORMAL),
      .port_inc_valid    (inc_valid),
      .port_inc_bucket   (inc_bucket),
      .hold_inc_valid    (hold_inc_valid),
      .hold_inc_bucket   (hold_inc_bucket),
      .slice_retire      (slice_retire),
      .draining          (draining),
      .inflight_zero     (inflight_zero),
      .inflight          (inflight)
  );

  idl_xbar_req #(
      .NUM_SLICES (SLICES),
      .QUEUE_DEPTH(DEPTH),
      .NUM_HOLD   (HOLDS)
  ) u_xbar_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_req     (port_req),
      .lookup_bucket(lookup_bucket),
      .lookup_slice (lookup_slice),
      .inc_valid    (inc_valid),
      .inc_bucket   (inc_bucket),
      .hold_req     (hold_req),
      .hold_slice   (hold_slice),
      .slice_req    (slice_req)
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
    int source;
    int slice;
    int port;
    int bucket;
    int accepted;
  } sent_t;

  sent_t sent[int];
  int req_expect[SOURCES][SLICES][$];
  int rsp_expect[SLICES][NUM_PORTS][$];
  int req_open[NUM_PORTS][SLICES];
  int rsp_open[SLICES][NUM_PORTS];
  // slice of the last request each port handed over, which may still sit in the input stage
  int last_slice[NUM_PORTS];
  line_rsp_t rsp_pending[SLICES][$];
  // entry of rsp_pending that the slice offers
  int source_index[SLICES];
  // response side: ports whose R channel is held, and cycles each slice has waited with a response for
  // a port that is not held
  logic [NUM_PORTS-1:0] rsp_stalled;
  int rsp_wait[SLICES];
  bit rsp_progress_on;
  int retire_pending[SLICES][$];
  int model[NUM_BUCKETS];
  int history[HISTORY][NUM_BUCKETS];
  slice_idx_t model_slice[NUM_BUCKETS];
  int next_id;
  int cycle;
  int checks;
  int errors;
  int req_delivered;
  int rsp_delivered;

  // traffic knobs
  int port_percent;
  int hold_percent;
  int sink_percent;
  int source_percent;
  int rsp_ready_percent;
  int retire_percent;
  logic [SLICES-1:0] sink_blocked;
  logic [NUM_PORTS-1:0] port_enable;
  logic [NUM_PORTS-1:0] port_taken;
  logic [HOLDS-1:0] hold_taken;
  logic [SLICES-1:0] source_taken;
  bit table_writes_on;
  bit check_latency;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // requests offered during the reset stay known, so a late copy of one is still caught
  function automatic void model_reset();
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      model[b] = 0;
      model_slice[b] = slice_idx_t'(b % SLICES);
      for (int h = 0; h < HISTORY; h++) begin
        history[h][b] = 0;
      end
    end
    for (int i = 0; i < SOURCES; i++) begin
      for (int s = 0; s < SLICES; s++) begin
        req_expect[i][s].delete();
      end
    end
    for (int s = 0; s < SLICES; s++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rsp_expect[s][p].delete();
        req_open[p][s] = 0;
        rsp_open[s][p] = 0;
        last_slice[p] = -1;
      end
      rsp_pending[s].delete();
      retire_pending[s].delete();
    end
  endfunction

  function automatic line_req_t new_request(input int source, input int port);
    line_req_t req;
    req = line_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    req.data[31:0] = 32'(next_id);
    req.port = port_idx_t'(port);
    req.bucket = bucket_t'($urandom);
    sent[next_id] = '{
        source: source,
        slice: -1,
        port: port,
        bucket: int'(req.bucket),
        accepted: -1
    };
    next_id++;
    return req;
  endfunction

  // observe every transfer of this cycle, just before the clock edge
  task automatic observe();
    int id;
    int source;
    int slice;
    int expected;

    // crossbar inputs
    // A port may stall only behind its last request, held in the input stage while the queue of
    // that request's slice is full, and a (port, slice) path holds at most the stage, the queue
    // and the slice output register.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_valid[p]) begin
        slice = int'(model_slice[port_data[p].bucket]);
        checks++;
        if (!port_ready[p] && (last_slice[p] < 0 || req_open[p][last_slice[p]] <= DEPTH)) begin
          fail($sformatf("port %0d stalled with its last request's slice not full", p));
        end
        if (req_open[p][slice] > DEPTH + 1 && port_ready[p]) begin
          fail($sformatf(
               "port %0d accepted toward slice %0d with %0d queued", p, slice, req_open[p][slice]));
        end
      end
      if (port_valid[p] && port_ready[p]) begin
        id = int'(port_data[p].data[31:0]);
        slice = int'(model_slice[port_data[p].bucket]);
        sent[id].slice = slice;
        sent[id].accepted = cycle;
        req_expect[p][slice].push_back(id);
        req_open[p][slice]++;
        last_slice[p] = slice;
        model[port_data[p].bucket]++;
      end
    end
    for (int h = 0; h < HOLDS; h++) begin
      if (hold_valid[h] && hold_ready[h]) begin
        id = int'(hold_data[h].data[31:0]);
        slice = int'(hold_slice[h]);
        sent[id].slice = slice;
        sent[id].accepted = cycle;
        req_expect[NUM_PORTS+h][slice].push_back(id);
        model[hold_data[h].bucket]++;
      end
    end

    // slices receive in order per source
    for (int s = 0; s < SLICES; s++) begin
      if (sink_valid[s] && sink_ready[s]) begin
        id = int'(sink_data[s].data[31:0]);
        checks++;
        if (!sent.exists(id) || sent[id].accepted < 0) begin
          fail($sformatf("slice %0d got unknown request %0d", s, id));
          continue;
        end
        source = sent[id].source;
        if (sent[id].slice != s) begin
          fail($sformatf("request %0d for slice %0d arrived at slice %0d", id, sent[id].slice, s));
          continue;
        end
        if (req_expect[source][s].size() == 0) begin
          fail($sformatf("request %0d duplicated at slice %0d", id, s));
          continue;
        end
        expected = req_expect[source][s].pop_front();
        if (expected != id) begin
          fail($sformatf(
               "slice %0d got request %0d of source %0d, expected %0d", s, id, source, expected));
        end
        if (check_latency && cycle - sent[id].accepted != REQ_LATENCY) begin
          fail($sformatf("request %0d took %0d cycles", id, cycle - sent[id].accepted));
        end
        if (source < NUM_PORTS) begin
          req_open[source][s]--;
        end
        req_delivered++;
        retire_pending[s].push_back(sent[id].bucket);
        rsp_pending[s].push_back(line_rsp_t'({$urandom, $urandom}));
        rsp_pending[s][$].port = port_idx_t'(sent[id].port);
        rsp_pending[s][$].data[31:0] = 32'(id);
        rsp_pending[s][$].data[39:32] = 8'(s);
        rsp_pending[s][$].data[71:40] = 32'(cycle);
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
      end
    end

    if (table_write) begin
      model_slice[table_write_bucket] = table_write_slice;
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

  // new inputs for the next cycle, right after the clock edge
  task automatic drive(input bit in_reset);
    int bucket;
    int count;
    int port;

    for (int p = 0; p < NUM_PORTS; p++) begin
      if ((!port_valid[p] || port_taken[p] || in_reset) && port_enable[p] && int'($urandom_range(
              99, 0
          )) < port_percent) begin
        port_valid[p] = 1'b1;
        port_data[p]  = new_request(p, p);
      end else if (port_taken[p] || in_reset) begin
        port_valid[p] = 1'b0;
      end
    end

    for (int h = 0; h < HOLDS; h++) begin
      if ((!hold_valid[h] || hold_taken[h] || in_reset) && int'($urandom_range(
              99, 0
          )) < hold_percent) begin
        port = $urandom_range(NUM_PORTS - 1, 0);
        hold_valid[h] = 1'b1;
        hold_data[h] = new_request(NUM_PORTS + h, port);
        hold_slice[h] = slice_idx_t'($urandom_range(SLICES - 1, 0));
      end else if (hold_taken[h] || in_reset) begin
        hold_valid[h] = 1'b0;
      end
    end

    for (int s = 0; s < SLICES; s++) begin
      sink_ready[s] = !sink_blocked[s] && int'($urandom_range(99, 0)) < sink_percent;

      rsp_offer(s, in_reset);

      retire_valid[s] = 1'b0;
      retire_data[s]  = retire_t'($urandom);
      if (!in_reset && retire_pending[s].size() > 0 && int'($urandom_range(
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

    table_write = table_writes_on && int'($urandom_range(99, 0)) < 20;
    table_write_bucket = bucket_t'($urandom);
    table_write_slice = slice_idx_t'($urandom_range(SLICES - 1, 0));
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

  // Ready never depends on the offered response, and the room of each queue follows its count exactly.
  // A port output register holding a response of the slice no longer counts in its queue.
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
        if (source_room[s][p] != (queued < DEPTH)) begin
          fail($sformatf("slice %0d port %0d room %0b with %0d queued", s, p, source_room[s][p], queued));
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
    hold_percent = 20;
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
    hold_taken   = hold_valid & hold_ready;
    source_taken = source_valid & source_ready;
    if (in_reset) begin
      model_reset();
    end else begin
      observe();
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

  function automatic int open_work();
    int total;
    total = 0;
    for (int s = 0; s < SLICES; s++) begin
      total += rsp_pending[s].size() + retire_pending[s].size();
      for (int p = 0; p < NUM_PORTS; p++) begin
        total += rsp_expect[s][p].size();
      end
      for (int i = 0; i < SOURCES; i++) begin
        total += req_expect[i][s].size();
      end
    end
    return total;
  endfunction

  // stop new traffic and let every request, response and retirement finish
  task automatic drain(input int limit);
    int waited;
    port_percent = 0;
    hold_percent = 0;
    sink_percent = 100;
    source_percent = 100;
    rsp_ready_percent = 100;
    retire_percent = 100;
    sink_blocked = '0;
    table_writes_on = 1'b0;
    waited = 0;
    while ((open_work() > 0 || port_valid != '0 || hold_valid != '0) && waited < limit) begin
      run(1);
      waited++;
    end
    run(LATENCY + 2);
    checks++;
    if (open_work() > 0) begin
      fail($sformatf("%0d transfers still open after the drain", open_work()));
    end
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      checks++;
      if (!inflight_zero[b]) begin
        fail($sformatf("bucket %0d not idle after the drain", b));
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
    next_id = 0;
    req_delivered = 0;
    rsp_delivered = 0;
    rst_n = 1'b0;
    port_valid = '0;
    hold_valid = '0;
    hold_slice = '0;
    sink_ready = '0;
    source_valid = '0;
    rsp_ready = '0;
    retire_valid = '0;
    retire_data = '0;
    table_write = 1'b0;
    table_write_bucket = '0;
    table_write_slice = '0;
    sink_blocked = '0;
    port_enable = '1;
    port_taken = '0;
    hold_taken = '0;
    source_taken = '0;
    rsp_stalled = '0;
    rsp_progress_on = 1'b0;
    for (int s = 0; s < SLICES; s++) begin
      source_index[s] = 0;
      rsp_wait[s] = 0;
    end
    table_writes_on = 1'b0;
    check_latency = 1'b0;
    port_percent = 0;
    hold_percent = 0;
    sink_percent = 0;
    source_percent = 0;
    rsp_ready_percent = 0;
    retire_percent = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_data[p] = '0;
    end
    for (int h = 0; h < HOLDS; h++) begin
      hold_data[h] = '0;
    end
    for (int s = 0; s < SLICES; s++) begin
      source_data[s] = '0;
    end
    model_reset();

    // requests are offered during reset and must not be taken
    port_percent = 100;
    hold_percent = 100;
    reset_for(4);
    port_percent = 0;
    hold_percent = 0;
    run(2);
    drain(50);

    unloaded_latency();

    // random traffic with backpressure on both sides
    port_percent = 70;
    hold_percent = 20;
    sink_percent = 60;
    source_percent = 80;
    rsp_ready_percent = 70;
    retire_percent = 50;
    run(4000);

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
    hold_percent = 50;
    run(2000);
    drain(2000);

    // one held port, then another, with the other ports' responses flowing
    rsp_stalled_port(0);
    rsp_stalled_port(NUM_PORTS - 1);

    // table changes under traffic
    port_percent = 60;
    hold_percent = 10;
    sink_percent = 70;
    rsp_ready_percent = 80;
    table_writes_on = 1'b1;
    run(2000);
    table_writes_on = 1'b0;

    // reset in mid-traffic, with requests in the first cycle after it
    reset_for(2);
    port_percent = 100;
    run(1);
    port_percent = 60;
    run(1000);
    drain(2000);

    $display("%0d requests and %0d responses delivered", req_delivered, rsp_delivered);
    checks++;
    if (req_delivered < 1000 * SLICES || rsp_delivered < 1000 * SLICES) begin
      fail("too little traffic delivered");
    end
    errors += u_bucket_map.u_bucket_map_chk.failures + u_xbar_req.u_xbar_req_chk.failures +
        u_xbar_rsp.u_xbar_rsp_chk.failures;
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
