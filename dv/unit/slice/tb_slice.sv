module tb_slice;
  import idl_pkg::*;

  localparam int unsigned SETS = 16;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned REQUESTS = 3000;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned TAGS = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic powered = 1'b0;
  always #5 clk = ~clk;

  idl_line_req_if line_req ();
  idl_line_rsp_if line_rsp ();
  idl_retire_if retire ();
  idl_mem_req_if mem_req[NUM_MEM_PORTS] ();
  idl_mem_rsp_if mem_rsp ();
  idl_cfg_if cfg ();
  idl_event_if events ();
  idl_walker_ctl_if walk_ctl ();

  logic tags_ready;
  logic usage_access;

  // the bench applies backpressure through ready and leaves every port with room
  assign line_rsp.room = '1;

  idl_slice #(
      .SETS(SETS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .powered      (powered),
      .line_req     (line_req.dst),
      .line_rsp     (line_rsp.slice_src),
      .retire_report(retire.src),
      .mem_req      (mem_req),
      .mem_rsp      (mem_rsp.dst),
      .cfg          (cfg.dst),
      .events       (events.src),
      .walk_ctl     (walk_ctl.walker),
      .tags_ready   (tags_ready),
      .usage_access (usage_access)
  );

  way_mask_t part_mask[NUM_PARTITIONS];

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg.alloc_mask[p] = part_mask[p];
    end
    cfg.draining = '0;
    cfg.steal_rate = '0;
    cfg.rsv_enable = '0;
    cfg.drain_share_enable = 1'b0;
    cfg.drain_share = '0;
    cfg.slice_draining = '0;
    walk_ctl.start = 1'b0;
    walk_ctl.op = WALK_INIT;
    walk_ctl.filter = WFILT_ALL;
    walk_ctl.range_base = '0;
    walk_ctl.range_limit = '0;
    walk_ctl.bucket_mask = '0;
  end

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cyc = 0;
  int unsigned last_progress = 0;

  task automatic expect_true(logic cond, string what);
    checks++;
    if (!cond) begin
      errors++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // memory behind the four downstream ports
  line_data_t mem[line_addr_t];
  line_data_t golden[line_addr_t];

  function automatic line_data_t mem_init(line_addr_t line);
    line_data_t value;
    for (int i = 0; i < LINE_W / 32; i++) begin
      value[i*32+:32] = 32'(line) * 32'h2545F491 + 32'(i);
    end
    return value;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old, line_data_t data, line_mask_t mask);
    line_data_t value = old;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (mask[b]) begin
        value[b*8+:8] = data[b*8+:8];
      end
    end
    return value;
  endfunction

  typedef struct {
    int unsigned due;
    mshr_idx_t   mshr;
    line_addr_t  line;
  } fetch_t;

  fetch_t fetches[$];

  // memory controls of the directed phases
  logic [NUM_MEM_PORTS-1:0] mem_block = '0;
  logic fetch_hold = 1'b0;
  logic error_on = 1'b0;
  line_addr_t error_line;
  int unsigned writes_seen[line_addr_t];

  // retirements per bucket: taken in, reported, and held back until a downstream write
  int unsigned bucket_issued[NUM_BUCKETS];
  int unsigned bucket_reported[NUM_BUCKETS];
  int unsigned bucket_held[NUM_BUCKETS];
  int unsigned max_report_burst = 0;

  logic [NUM_MEM_PORTS-1:0] mem_valid;
  logic [NUM_MEM_PORTS-1:0] mem_ready;
  mem_req_t mem_reqs[NUM_MEM_PORTS];

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_mem
    assign mem_valid[p] = mem_req[p].valid;
    assign mem_reqs[p] = mem_req[p].req;
    assign mem_req[p].ready = mem_ready[p];
  end

  // requests and their expected answers
  typedef struct {
    logic is_read;
    line_addr_t line;
    line_data_t expect_data;
  } pending_t;

  pending_t reads[int];
  pending_t writes[int];
  int unsigned issued = 0;
  int unsigned answered = 0;
  int unsigned retired = 0;
  int unsigned accesses = 0;
  int unsigned hit_events = 0;
  int unsigned next_slot = 0;
  int unsigned next_txn = 0;
  line_addr_t tags[TAGS];
  logic generate_on = 1'b0;
  line_req_t directed_q[$];
  int unsigned held_lines[line_addr_t];
  int unsigned accept_cycle = 0;
  int unsigned answer_cycle = 0;

  function automatic line_req_t make_request();
    line_req_t req = '0;
    req.line = tags[$urandom_range(0, TAGS-1)];
    req.line[SET_W-1:0] = SET_W'($urandom_range(0, SETS - 1));
    req.bucket = bucket_of(req.line);
    req.port = port_idx_t'($urandom_range(0, NUM_PORTS - 1));
    if ($urandom_range(0, 1) == 0) begin
      req.op = LREQ_READ;
    end else begin
      req.op   = LREQ_WRITE;
      req.mask = ($urandom_range(0, 3) == 0) ? '1 : {$urandom, $urandom};
      for (int i = 0; i < LINE_W / 32; i++) begin
        req.data[i*32+:32] = $urandom;
      end
    end
    return req;
  endfunction

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      line_req.valid <= 1'b0;
      line_rsp.ready <= 1'b0;
      mem_ready <= '0;
      mem_rsp.valid <= 1'b0;
    end else begin
      // outputs stay idle while the slice is off
      if (!powered) begin
        expect_true(
            !line_req.ready && !line_rsp.valid && !retire.valid && !tags_ready && mem_valid == '0,
            "isolated slice is quiet");
      end

      // requests
      if (line_req.valid && line_req.ready) begin
        automatic line_req_t req = line_req.req;
        automatic pending_t  entry;
        entry.is_read = (req.op == LREQ_READ);
        entry.line = req.line;
        if (!entry.is_read) begin
          golden[req.line] = merge_bytes(
              golden.exists(req.line) ? golden[req.line] : mem_init(req.line), req.data, req.mask);
          writes[{req.port, req.txn}] = entry;
        end else begin
          entry.expect_data = golden.exists(req.line) ? golden[req.line] : mem_init(req.line);
          reads[{req.port, req.slot}] = entry;
        end
        issued++;
        bucket_issued[req.bucket]++;
        accept_cycle = cyc;
        line_req.valid <= 1'b0;
      end
      if ((!line_req.valid || line_req.ready) && directed_q.size() > 0) begin
        line_req.valid <= 1'b1;
        line_req.req   <= directed_q.pop_front();
      end else if ((!line_req.valid || line_req.ready) && generate_on && issued < REQUESTS && $urandom_range(
              0, 3
          ) != 0) begin
        automatic line_req_t req = make_request();
        if (req.op == LREQ_READ) begin
          req.slot = rdb_slot_t'(next_slot++);
          if (!reads.exists({req.port, req.slot})) begin
            line_req.valid <= 1'b1;
            line_req.req   <= req;
          end
        end else begin
          req.txn = wr_txn_t'(next_txn++);
          if (!writes.exists({req.port, req.txn})) begin
            line_req.valid <= 1'b1;
            line_req.req   <= req;
          end
        end
      end

      // responses, with backpressure
      if (line_rsp.valid && line_rsp.ready) begin
        automatic line_rsp_t rsp = line_rsp.rsp;
        if (rsp.kind == LRSP_READ) begin
          expect_true(reads.exists({rsp.port, rsp.slot}), "read response for an idle slot");
          if (reads.exists({rsp.port, rsp.slot})) begin
            expect_true(!rsp.error && rsp.data == reads[{rsp.port, rsp.slot}].expect_data,
                        $sformatf("read data of line %h", reads[{rsp.port, rsp.slot}].line));
            reads.delete({rsp.port, rsp.slot});
          end
        end else begin
          expect_true(writes.exists({rsp.port, rsp.txn}) && !rsp.error, "write ack");
          writes.delete({rsp.port, rsp.txn});
        end
        answered++;
        answer_cycle  = cyc;
        last_progress = cyc;
      end
      line_rsp.ready <= !generate_on || ($urandom_range(0, 3) != 0);

      if (retire.valid) begin
        automatic bucket_t bucket = retire.retire.bucket;
        retired += retire.retire.count;
        bucket_reported[bucket] += retire.retire.count;
        expect_true(bucket_reported[bucket] + bucket_held[bucket] <= bucket_issued[bucket],
                    $sformatf(
                    "bucket %0d retired early: reported %0d held %0d issued %0d",
                    bucket,
                    bucket_reported[bucket],
                    bucket_held[bucket],
                    bucket_issued[bucket]
                    ));
      end
      accesses += int'(events.pulse[EVT_ACCESS]);
      hit_events += int'(events.pulse[EVT_DIRECT_HIT]);

      // downstream ports
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (mem_valid[p] && mem_ready[p]) begin
          expect_true(mem_port_of(mem_reqs[p].line) == mem_port_idx_t'(p), "downstream port");
          if (mem_reqs[p].op == MREQ_WRITE) begin
            writes_seen[mem_reqs[p].line] = writes_seen.exists(mem_reqs[p].line) ?
                writes_seen[mem_reqs[p].line] + 1 : 1;
            if (held_lines.exists(mem_reqs[p].line)) begin
              bucket_held[bucket_of(mem_reqs[p].line)] -= held_lines[mem_reqs[p].line];
              held_lines.delete(mem_reqs[p].line);
            end
            mem[mem_reqs[p].line] = merge_bytes(
              mem.exists(
                mem_reqs[p].line
              ) ? mem[mem_reqs[p].line] : mem_init(
                mem_reqs[p].line
              ),
              mem_reqs[p].data,
              mem_reqs[p].strobe
            );
          end else begin
            automatic fetch_t fetch;
            fetch.due  = cyc + $urandom_range(20, 60);
            fetch.mshr = mem_reqs[p].mshr;
            fetch.line = mem_reqs[p].line;
            fetches.push_back(fetch);
          end
        end
      end
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        mem_ready[p] <= !mem_block[p] && ($urandom_range(0, 2) != 0);
      end
      mem_rsp.valid <= 1'b0;
      foreach (fetches[i]) begin
        if (fetches[i].due <= cyc && !fetch_hold) begin
          mem_rsp.valid <= 1'b1;
          mem_rsp.rsp.mshr <= fetches[i].mshr;
          mem_rsp.rsp.error <= error_on && (fetches[i].line == error_line);
          mem_rsp.rsp.data <= mem.exists(
              fetches[i].line
          ) ? mem[fetches[i].line] : mem_init(
              fetches[i].line
          );
          fetches.delete(i);
          break;
        end
      end
    end
  end


  // directed requests, with ids that stay clear of those in flight
  function automatic line_req_t directed_read(line_addr_t line);
    line_req_t   req = '0;
    int unsigned id = next_slot++;
    req.op = LREQ_READ;
    req.line = line;
    req.bucket = bucket_of(line);
    req.port = port_idx_t'(id >> RDB_SLOT_W);
    req.slot = rdb_slot_t'(id);
    return req;
  endfunction

  function automatic line_req_t directed_write(line_addr_t line, line_mask_t mask, part_t part);
    line_req_t   req = '0;
    int unsigned id = next_txn++;
    req.op = LREQ_WRITE;
    req.line = line;
    req.bucket = bucket_of(line);
    req.part = part;
    req.mask = mask;
    req.port = port_idx_t'(id >> WR_TXN_W);
    req.txn = wr_txn_t'(id);
    for (int i = 0; i < LINE_W / 32; i++) begin
      req.data[i*32+:32] = $urandom;
    end
    return req;
  endfunction

  task automatic wait_idle(string what);
    int unsigned start = cyc;
    while (directed_q.size() != 0 || line_req.valid || reads.size() != 0 || writes.size() != 0) begin
      @(posedge clk);
      if (cyc - start > WATCHDOG) begin
        expect_true(1'b0, $sformatf("watchdog in %s", what));
        break;
      end
    end
    repeat (100) @(posedge clk);
  endtask

  task automatic wait_fetch(line_addr_t line);
    int unsigned start = cyc;
    logic seen = 1'b0;
    while (!seen && cyc - start < WATCHDOG) begin
      @(posedge clk);
      foreach (fetches[i]) begin
        if (fetches[i].line == line) begin
          seen = 1'b1;
        end
      end
    end
    expect_true(seen, $sformatf("fetch of line %h", line));
  endtask

  // a write-through whose retirement must wait for the memory port to take it
  task automatic write_through_hold(line_addr_t line, string what);
    int unsigned start = cyc;
    bucket_t bucket = bucket_of(line);
    repeat (150) @(posedge clk);
    expect_true(!writes_seen.exists(line), $sformatf("%s: write held back", what));
    expect_true(bucket_reported[bucket] == bucket_issued[bucket] - held_lines[line], $sformatf(
                "%s: nothing but the write-through pending", what));
    mem_block = '0;
    while (!writes_seen.exists(
        line
    ) && cyc - start < WATCHDOG) begin
      @(posedge clk);
    end
    expect_true(writes_seen.exists(line), $sformatf("%s: write-through reaches memory", what));
    repeat (20) @(posedge clk);
    expect_true(bucket_reported[bucket] == bucket_issued[bucket], $sformatf(
                "%s: retired once taken", what));
  endtask

  // retirements from many sources at once: write targets of full MSHR entries
  // answered while read hits stream through the response stage
  task automatic retire_burst();
    line_addr_t hot[32];
    line_addr_t cold[MSHR_ENTRIES];
    $display("phase retire burst");
    for (int i = 0; i < 32; i++) begin
      hot[i] = line_addr_t'({32'h00C0_0000 + 32'(i / int'(SETS)), SET_W'(i)});
      directed_q.push_back(directed_write(hot[i], '1, '0));
    end
    wait_idle("hot lines");
    fetch_hold = 1'b1;
    for (int e = 0; e < int'(MSHR_ENTRIES); e++) begin
      cold[e] = line_addr_t'({32'h00D0_0000 + 32'(e), SET_W'(e)});
      for (int k = 0; k < int'(MSHR_TARGETS); k++) begin
        directed_q.push_back(directed_write(cold[e], line_mask_t'(8'hFF) << (8 * k), '0));
      end
    end
    while (directed_q.size() != 0 || writes.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    for (int i = 0; i < 600; i++) begin
      directed_q.push_back(directed_read(hot[$urandom_range(0, 31)]));
    end
    fetch_hold = 1'b0;
    wait_idle("retire burst");
  endtask

  // write-throughs retire only when the memory port takes them
  task automatic write_through_phase();
    line_addr_t line;
    line_req_t  req;
    $display("phase write-through retirement");

    // write miss with an empty partition mask
    part_mask[5] = '0;
    line = line_addr_t'({32'h00E0_0000, SET_W'(3)});
    mem_block = '1;
    req = directed_write(line, line_mask_t'(64'hFF00), part_t'(5));
    held_lines[line] = 1;
    bucket_held[req.bucket] += 1;
    directed_q.push_back(req);
    write_through_hold(line, "write miss without allocation");
    part_mask[5] = '1;
    wait_idle("write miss without allocation");

    // partial writes in an MSHR entry whose fill finds the mask emptied
    line = line_addr_t'({32'h00E0_0001, SET_W'(4)});
    fetch_hold = 1'b1;
    held_lines[line] = 3;
    bucket_held[bucket_of(line)] += 3;
    for (int k = 0; k < 3; k++) begin
      directed_q.push_back(directed_write(line, line_mask_t'(8'hFF) << (8 * k), part_t'(6)));
    end
    wait_fetch(line);
    while (writes.size() != 0) begin
      @(posedge clk);
    end
    part_mask[6] = '0;
    mem_block = '1;
    fetch_hold = 1'b0;
    write_through_hold(line, "fill without install");
    part_mask[6] = '1;
    wait_idle("fill without install");

    // partial writes in an MSHR entry whose fetch fails
    line = line_addr_t'({32'h00E0_0002, SET_W'(5)});
    error_line = line;
    error_on = 1'b1;
    fetch_hold = 1'b1;
    held_lines[line] = 2;
    bucket_held[bucket_of(line)] += 2;
    for (int k = 0; k < 2; k++) begin
      directed_q.push_back(directed_write(line, line_mask_t'(8'hFF) << (8 * k), part_t'(7)));
    end
    wait_fetch(line);
    while (writes.size() != 0) begin
      @(posedge clk);
    end
    mem_block  = '1;
    fetch_hold = 1'b0;
    write_through_hold(line, "failed fill");
    error_on = 1'b0;
    wait_idle("failed fill");

    // the written bytes reached memory
    directed_q.push_back(directed_read(line_addr_t'({32'h00E0_0000, SET_W'(3)})));
    directed_q.push_back(directed_read(line_addr_t'({32'h00E0_0001, SET_W'(4)})));
    directed_q.push_back(directed_read(line_addr_t'({32'h00E0_0002, SET_W'(5)})));
    wait_idle("read back");
  endtask

  initial begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      part_mask[p] = '1;
    end
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      bucket_issued[b] = 0;
      bucket_reported[b] = 0;
      bucket_held[b] = 0;
    end
    for (int i = 0; i < int'(TAGS); i++) begin
      tags[i] = line_addr_t'({$urandom, $urandom});
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    powered <= 1'b1;
    wait (tags_ready);
    @(posedge clk);
    generate_on = 1'b1;
    while (issued < REQUESTS || reads.size() != 0 || writes.size() != 0) begin
      @(posedge clk);
      if (cyc - last_progress > WATCHDOG) begin
        expect_true(1'b0, "watchdog");
        break;
      end
    end
    generate_on = 1'b0;
    repeat (200) @(posedge clk);

    // unloaded direct hit: install a line, then time a read of it
    directed_q.push_back(directed_write(tags[0], '1, '0));
    wait_idle("install");
    directed_q.push_back(directed_read(tags[0]));
    wait (reads.size() != 0);
    wait (reads.size() == 0);
    $display("direct read hit: accepted at %0d, answered at %0d", accept_cycle, answer_cycle);
    expect_true(answer_cycle - accept_cycle <= 9, "slice part of the hit latency budget");
    repeat (50) @(posedge clk);

    retire_burst();
    write_through_phase();
    repeat (50) @(posedge clk);

    for (int b = 0; b < NUM_BUCKETS; b++) begin
      expect_true(bucket_reported[b] == bucket_issued[b] && bucket_held[b] == 0, $sformatf(
                  "bucket %0d: retired %0d of %0d", b, bucket_reported[b], bucket_issued[b]));
    end
    expect_true(retired == issued, $sformatf("retired %0d of %0d", retired, issued));
    expect_true(accesses == issued, "access events");
    expect_true(hit_events > 100, "hits seen");
    $display("issued %0d answered %0d retired %0d hits %0d", issued, answered, retired, hit_events);
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(10 * 1000000);
    $error("cycle limit reached");
    $finish;
  end

endmodule
