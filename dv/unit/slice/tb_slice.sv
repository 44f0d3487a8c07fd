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
  idl_mem_req_if mem_rd[NUM_MEM_PORTS] ();
  idl_mem_req_if mem_wr[NUM_MEM_PORTS] ();
  idl_mem_rsp_if mem_rsp ();
  idl_cfg_if cfg ();
  idl_event_if events ();
  idl_slice_ctl_if ctl ();

  logic tags_ready;
  logic usage_access;

  // the bench applies backpressure through ready, and a directed phase takes the room of one port
  logic [NUM_PORTS-1:0] rsp_room = '1;
  assign line_rsp.room = rsp_room;

  idl_slice #(
      .SETS(SETS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .powered      (powered),
      .line_req     (line_req.dst),
      .line_rsp     (line_rsp.slice_src),
      .retire_report(retire.src),
      .mem_rd       (mem_rd),
      .mem_wr       (mem_wr),
      .mem_rsp      (mem_rsp.dst),
      .cfg          (cfg.dst),
      .events       (events.src),
      .ctl          (ctl.slice),
      .usage_access (usage_access)
  );

  way_mask_t part_mask[NUM_PARTITIONS];
  logic rsv_on = 1'b0;
  logic [NUM_BUCKETS-1:0] draining = '0;

  // slice control
  logic walk_start = 1'b0;
  walk_op_e walk_op = WALK_CLEAN;
  walk_filter_e walk_filter = WFILT_ALL;
  line_addr_t walk_base = '0;
  line_addr_t walk_limit = '0;
  logic [NUM_BUCKETS-1:0] walk_buckets = '0;
  logic [STEAL_W-1:0] walk_steal = STEAL_W'(1);
  logic mshr_mark = 1'b0;

  assign ctl.walk_start = walk_start;
  assign ctl.walk_op = walk_op;
  assign ctl.walk_filter = walk_filter;
  assign ctl.walk_base = walk_base;
  assign ctl.walk_limit = walk_limit;
  assign ctl.walk_buckets = walk_buckets;
  assign ctl.walk_steal = walk_steal;
  assign ctl.mshr_mark = mshr_mark;

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg.alloc_mask[p] = part_mask[p];
    end
    cfg.draining = draining;
    cfg.rsv_enable = rsv_on ? '1 : '0;
    cfg.drain_share_enable = 1'b0;
    cfg.drain_share = '0;
    cfg.drain_reserve = '0;
    cfg.slice_draining = '0;
  end

  assign tags_ready = ctl.tags_ready;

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

  // the line after an atomic, from the independent atomic model
  function automatic line_data_t atomic_result(line_data_t old, line_req_t req);
    atomic_model_pkg::result_t result;
    result = atomic_model_pkg::apply(old, req.atomic.atop, int'(req.atomic.size), int'(req.atomic.offset),
                                     req.data);
    return result.new_line;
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
    // the bench's memory takes one request per port and cycle, a write first
    assign mem_valid[p] = mem_rd[p].valid || mem_wr[p].valid;
    assign mem_reqs[p] = mem_wr[p].valid ? mem_wr[p].req : mem_rd[p].req;
    assign mem_wr[p].ready = mem_ready[p] && mem_wr[p].valid;
    assign mem_rd[p].ready = mem_ready[p] && !mem_wr[p].valid;
  end

  // requests and their expected answers
  typedef struct {
    logic is_read;
    logic is_atomic;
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
  int unsigned miss_events = 0;
  int unsigned indirect_events = 0;
  int unsigned swap_events = 0;

  // walks, seen at the control port and at the walker's slot handshake
  int unsigned slot_fires = 0;
  int unsigned last_slot_cycle = 0;
  int unsigned min_slot_gap = 0;
  int unsigned walk_replays = 0;
  int unsigned claim_cycles = 0;
  int unsigned walks_done = 0;
  int unsigned fence_checks = 0;
  logic walk_running = 1'b0;
  logic [NUM_BUCKETS-1:0] drained_written = '0;
  int unsigned written_in_walk[line_addr_t];
  line_mask_t last_strobe[line_addr_t];
  int unsigned fetch_held[line_addr_t];
  int mem_slow = 0;

  // results of merges and atomics that hold no lock, met while their line is locked
  int unsigned lockless_beside_lock = 0;

  function automatic logic lockless_result(logic valid, da_cmd_t cmd);
    logic locked = 1'b0;
    for (int i = 0; i < $bits(dut.u_tag_pipe.u_lock.valid); i++) begin
      locked |= dut.u_tag_pipe.u_lock.valid[i] && (dut.u_tag_pipe.u_lock.entry_line[i] == cmd.req.line);
    end
    return valid && ((cmd.op == DA_MERGE) || (cmd.op == DA_ATOMIC)) && !cmd.line_clean && locked;
  endfunction

  // the lines that a walk covers, from its filter
  function automatic logic walk_covers(line_addr_t line);
    if (walk_op == WALK_RSV_DISABLE) begin
      return 1'b0;
    end
    unique case (walk_filter)
      WFILT_RANGE: return (line >= walk_base) && (line <= walk_limit);
      WFILT_BUCKET: return walk_buckets[bucket_of(line)];
      default: return 1'b1;
    endcase
  endfunction

  function automatic line_data_t mem_line(line_addr_t line);
    return mem.exists(line) ? mem[line] : mem_init(line);
  endfunction

  // At the end of a walk memory holds the latest data of every covered line that was not
  // written while the walk ran.
  task automatic check_fence();
    foreach (golden[line]) begin
      if (walk_covers(line) && !written_in_walk.exists(line)) begin
        fence_checks++;
        expect_true(mem_line(line) == golden[line], $sformatf(
                    "line %h in memory at the end of the walk", line));
      end
    end
  endtask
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
      // requests already accepted and not answered, and a walk, keep the slice busy
      if (reads.size() + writes.size() != 0 || ctl.walk_busy) begin
        expect_true(!ctl.idle, "idle with work in the slice");
      end

      // outputs stay idle while the slice is off
      if (!powered) begin
        expect_true(
            !line_req.ready && !line_rsp.valid && !retire.valid && !tags_ready && mem_valid == '0 &&
            !ctl.walk_busy && !ctl.walk_done && events.pulse == '0,
            "isolated slice is quiet");
      end

      // requests
      if (line_req.valid && line_req.ready) begin
        automatic line_req_t req = line_req.req;
        automatic pending_t  entry;
        entry.is_read = (req.op == LREQ_READ);
        entry.is_atomic = (req.op == LREQ_ATOMIC);
        entry.line = req.line;
        if (!entry.is_read && walk_running) begin
          written_in_walk[req.line] = 1;
        end
        if (entry.is_atomic) begin
          // an atomic answers with the line as it was, and is tracked by its read slot
          entry.expect_data = golden.exists(req.line) ? golden[req.line] : mem_init(req.line);
          golden[req.line] = atomic_result(entry.expect_data, req);
          reads[{req.port, req.slot}] = entry;
        end else if (!entry.is_read) begin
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
        if (rsp.kind == LRSP_READ || rsp.kind == LRSP_ATOMIC) begin
          expect_true(reads.exists({rsp.port, rsp.slot}) &&
                          reads[{rsp.port, rsp.slot}].is_atomic == (rsp.kind == LRSP_ATOMIC),
                      "read or atomic response for an idle slot");
          if (reads.exists({rsp.port, rsp.slot})) begin
            expect_true(!rsp.error && rsp.data == reads[{rsp.port, rsp.slot}].expect_data,
                        $sformatf("%s data of line %h", (rsp.kind == LRSP_ATOMIC) ? "atomic" : "read",
                                  reads[{rsp.port, rsp.slot}].line));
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
      miss_events += int'(events.pulse[EVT_MISS]);
      indirect_events += int'(events.pulse[EVT_INDIRECT_HIT]);
      swap_events += int'(events.pulse[EVT_SWAP]);

      // walker slots, one in STEAL cycles at most
      if (dut.walk_slot.valid && dut.walk_slot.ready && dut.walk_slot.slot.op != WALK_INIT) begin
        if (slot_fires > 0 && (min_slot_gap == 0 || cyc - last_slot_cycle < min_slot_gap)) begin
          min_slot_gap = cyc - last_slot_cycle;
        end
        slot_fires++;
        last_slot_cycle = cyc;
      end
      walk_replays += int'(dut.walk_result_valid && dut.walk_result_replay);
      lockless_beside_lock += int'(lockless_result(dut.u_data_array.gen_bank[0].u_bank.d_valid,
                                                   dut.u_data_array.gen_bank[0].u_bank.d_cmd) ||
                                   lockless_result(dut.u_data_array.gen_bank[1].u_bank.d_valid,
                                                   dut.u_data_array.gen_bank[1].u_bank.d_cmd));
      claim_cycles += int'(dut.u_tag_pipe.walk_need != '0);
      expect_true(!ctl.walk_done || ctl.walk_busy, "walk done outside a walk");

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
            last_strobe[mem_reqs[p].line] = mem_reqs[p].strobe;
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
      if (ctl.walk_done) begin
        walks_done++;
        check_fence();
      end
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        mem_ready[p] <= !mem_block[p] &&
            ((mem_slow == 0) ? ($urandom_range(0, 2) != 0) : ($urandom_range(0, mem_slow) == 0));
      end
      mem_rsp.valid <= 1'b0;
      foreach (fetches[i]) begin
        if (fetches[i].due <= cyc && !fetch_hold && !fetch_held.exists(fetches[i].line)) begin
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


  // A miss entry whose fill does not install reopens for the requests that waited for it. A write
  // that may allocate arrives while the entry answers, so it is no member, and members join behind
  // it. Once the round has taken a read the entry refuses that write, which must close the round so
  // that the members behind it in the replay table are served.
  task automatic round_refusal_phase();
    localparam int unsigned Stalled = 2;
    localparam int unsigned Other = 5;
    line_addr_t line;
    line_req_t req;
    int unsigned start;
    int unsigned refusals;
    logic marked;
    $display("phase refused request in a reopened round");
    part_mask[1] = '0;
    line = line_addr_t'({32'h0130_0000, SET_W'(6)});

    // first round, answered through a port without room
    fetch_held[line] = 1;
    for (int k = 0; k < 3; k++) begin
      req = directed_read(line);
      req.part = part_t'(1);
      req.port = port_idx_t'(Stalled);
      directed_q.push_back(req);
    end
    wait_fetch(line);

    // members marked by the fill: a write behind the reads, and a read behind the write
    directed_q.push_back(directed_write(line, line_mask_t'(64'hFF), part_t'(1)));
    req = directed_read(line);
    req.part = part_t'(1);
    req.port = port_idx_t'(Other);
    directed_q.push_back(req);
    repeat (40) @(posedge clk);

    @(negedge clk);
    rsp_room[Stalled] = 1'b0;
    fetch_held.delete(line);
    start = cyc;
    marked = 1'b0;
    while (!marked && cyc - start < WATCHDOG) begin
      @(posedge clk);
      marked = dut.u_tag_pipe.u_replay.batch_mark;
    end
    expect_true(marked, "round refusal: the fill leaves the line out and marks its waiting requests");

    // a write that may allocate, then members that may not
    directed_q.push_back(directed_write(line, line_mask_t'(64'hFF00), part_t'(0)));
    directed_q.push_back(directed_write(line, line_mask_t'(64'hFF0000), part_t'(1)));
    req = directed_read(line);
    req.part = part_t'(1);
    req.port = port_idx_t'(Other);
    directed_q.push_back(req);
    repeat (40) @(posedge clk);
    @(negedge clk);
    rsp_room[Stalled] = 1'b1;

    // the write meets the reopened round, and every request completes
    start = cyc;
    refusals = 0;
    while ((directed_q.size() != 0 || line_req.valid || reads.size() != 0 || writes.size() != 0) &&
           cyc - start < WATCHDOG) begin
      @(posedge clk);
      if (dut.u_tag_pipe.s4_valid && dut.u_tag_pipe.s4_dec.replay &&
          dut.u_tag_pipe.s4_op.src == PSRC_REPLAY && dut.u_tag_pipe.s4_op.req.line == line &&
          dut.u_tag_pipe.s4_op.req.part == part_t'(0) && dut.u_tag_pipe.s4_mshr_match &&
          dut.u_mshr.reopened[dut.u_tag_pipe.s4_mshr_idx] &&
          dut.u_mshr.has_read[dut.u_tag_pipe.s4_mshr_idx]) begin
        refusals++;
      end
    end
    expect_true(refusals > 0, "round refusal: the reopened round refuses the write");
    expect_true(reads.size() == 0 && writes.size() == 0, $sformatf(
                "round refusal: %0d reads and %0d writes left after %0d cycles", reads.size(),
                writes.size(), cyc - start));
    $display("round refusal: %0d refusals, done in %0d cycles", refusals, cyc - start);
    part_mask[1] = '1;
    wait_idle("round refusal");
  endtask


  // maintenance walks through the control port
  function automatic line_addr_t walk_line(int tag, int set);
    return line_addr_t'({32'h0110_0000 + 32'(tag), SET_W'(set)});
  endfunction

  task automatic wait_done(string what);
    int unsigned start = cyc;
    while (directed_q.size() != 0 || line_req.valid || reads.size() != 0 || writes.size() != 0) begin
      @(posedge clk);
      if (cyc - start > WATCHDOG) begin
        expect_true(1'b0, $sformatf("watchdog in %s", what));
        break;
      end
    end
    repeat (5) @(posedge clk);
  endtask

  // one read on its own, classified by the hit and miss events
  task automatic probe(line_addr_t line, logic expect_hit, string what);
    int unsigned hits_before = hit_events;
    int unsigned misses_before = miss_events;
    directed_q.push_back(directed_read(line));
    wait_done(what);
    expect_true((hit_events - hits_before) + (miss_events - misses_before) == 1, $sformatf(
                "%s: one lookup for line %h", what, line));
    expect_true((hit_events - hits_before == 1) == expect_hit, $sformatf(
                "%s: line %h %s", what, line, expect_hit ? "hits" : "misses"));
  endtask

  task automatic run_walk(walk_op_e op, walk_filter_e filter, int steal, string what);
    int unsigned start = cyc;
    int unsigned done_before = walks_done;
    int unsigned fires_before = slot_fires;
    $display("walk %s", what);
    @(negedge clk);
    expect_true(!ctl.walk_busy, $sformatf("%s: walker free", what));
    written_in_walk.delete();
    walk_op = op;
    walk_filter = filter;
    walk_steal = STEAL_W'(steal);
    min_slot_gap = 0;
    walk_start = 1'b1;
    walk_running = 1'b1;
    @(negedge clk);
    walk_start = 1'b0;
    expect_true(ctl.walk_busy, $sformatf("%s: walk busy", what));
    while (walks_done == done_before) begin
      @(posedge clk);
      if (cyc - start > 4 * WATCHDOG) begin
        expect_true(1'b0, $sformatf("%s: walk does not finish", what));
        break;
      end
    end
    @(negedge clk);
    walk_running = 1'b0;
    expect_true(!ctl.walk_busy, $sformatf("%s: walker free after done", what));
    expect_true(slot_fires - fires_before >= ((op == WALK_RSV_DISABLE) ? SETS / 4 : SETS * 5 / 4),
                $sformatf("%s: every set and reserve row visited", what));
    expect_true(min_slot_gap >= ((steal == 0) ? 1 : steal), $sformatf(
                "%s: one slot in %0d cycles, closest %0d", what, steal, min_slot_gap));
    $display("walk %s: %0d cycles, %0d slots, %0d replays so far", what, cyc - start,
             slot_fires - fires_before, walk_replays);
  endtask

  task automatic quiesce(string what);
    int unsigned start = cyc;
    wait_done(what);
    mem_block = '0;
    mem_slow  = 0;
    while (!ctl.idle) begin
      @(posedge clk);
      if (cyc - start > WATCHDOG) begin
        $display("pipe busy %0d table %0d ecc %0d lock %0d credits %0d %0d %0d %0d mshr %0d wbb %0d retire %0d input %0d",
                 dut.pipe_busy, dut.u_tag_pipe.table_empty, dut.u_tag_pipe.ecc_empty, dut.u_tag_pipe.lock_empty,
                 dut.u_tag_pipe.bank_credit[0], dut.u_tag_pipe.bank_credit[1], dut.u_tag_pipe.read_credit,
                 dut.u_tag_pipe.ack_credit, dut.mshr_empty, dut.wbb_alloc.free_count, dut.retire_idle, dut.input_empty);
        expect_true(1'b0, $sformatf("%s: slice never idle", what));
        break;
      end
    end
  endtask

  task automatic walk_phase();
    logic hit;
    line_addr_t sample[$];
    logic [NUM_BUCKETS-1:0] mask;
    int unsigned writes_before[line_addr_t];

    // whole slice, after random traffic: memory gets every line and the cache is empty
    quiesce("before walks");
    run_walk(WALK_CLEAN_INV, WFILT_ALL, 3, "clean and invalidate, whole slice");
    foreach (golden[line]) begin
      if (sample.size() < 40) begin
        sample.push_back(line);
      end
    end
    foreach (sample[i]) begin
      probe(sample[i], 1'b0, "after invalidating the slice");
    end
    quiesce("after the first walk");

    // eight dirty lines per set, then a clean of a range of them
    for (int t = 0; t < 8; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        directed_q.push_back(directed_write(walk_line(t, set), '1, '0));
        directed_q.push_back(directed_write(walk_line(t, set), line_mask_t'(64'hF0F0) << t, '0));
      end
    end
    quiesce("eight lines per set");
    walk_base  = walk_line(2, 0);
    walk_limit = walk_line(5, int'(SETS) - 1);
    run_walk(WALK_CLEAN, WFILT_RANGE, 0, "clean, line range");
    foreach (writes_seen[line]) begin
      writes_before[line] = writes_seen[line];
    end
    run_walk(WALK_CLEAN, WFILT_RANGE, 1, "clean of the same range again");
    for (int t = 0; t < 8; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        automatic line_addr_t line = walk_line(t, set);
        automatic int unsigned first_count = writes_before.exists(line) ? writes_before[line] : 0;
        automatic int unsigned second_count = writes_seen.exists(line) ? writes_seen[line] : 0;
        expect_true(second_count == first_count, $sformatf("cleaned line %h stays clean", line));
      end
    end
    for (int t = 0; t < 8; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        probe(walk_line(t, set), 1'b1, "a clean keeps lines valid");
      end
    end

    // clean and invalidate by bucket mask
    mask = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    walk_buckets = mask;
    run_walk(WALK_CLEAN_INV, WFILT_BUCKET, 2, "clean and invalidate, bucket mask");
    for (int t = 0; t < 8; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        automatic line_addr_t line = walk_line(t, set);
        probe(line, !mask[bucket_of(line)], "bucket filter");
      end
    end

    // reserve disable: no reserve storage yet, so no normal way changes
    run_walk(WALK_RSV_DISABLE, WFILT_ALL, 1, "reserve disable");
    for (int set = 0; set < int'(SETS); set++) begin
      probe(walk_line(0, set), 1'b1, "reserve disable keeps normal ways");
    end
    quiesce("after the filtered walks");
  endtask

  // A draining bucket never allocates: write hits go to memory, a partial write to a
  // dirty line leaves the line and any other write hit keeps it valid and clean, write
  // misses go to memory with their strobes, and read misses install nothing.
  task automatic drain_phase();
    logic [NUM_BUCKETS-1:0] mask;
    line_mask_t wmask[line_addr_t];
    line_addr_t busy_line;
    $display("phase draining");
    run_walk(WALK_CLEAN, WFILT_ALL, 1, "clean before the drain");
    for (int t = 0; t < 8; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        if (t < 4) begin
          directed_q.push_back(directed_write(walk_line(t, set), '1, '0));
        end else begin
          directed_q.push_back(directed_read(walk_line(t, set)));
        end
      end
    end
    quiesce("lines before the drain");

    mask = '0;
    for (int set = 0; set < int'(SETS); set += 2) begin
      mask[bucket_of(walk_line(0, set))] = 1'b1;
      mask[bucket_of(walk_line(5, set))] = 1'b1;
      mask[bucket_of(walk_line(9, set))] = 1'b1;
      mask[bucket_of(walk_line(10, set))] = 1'b1;
    end
    @(negedge clk);
    draining = mask;

    // write hits to dirty (tags 0-3) and clean (tags 4-7) lines, write and read misses
    for (int t = 0; t < 8; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        automatic line_addr_t line = walk_line(t, set);
        wmask[line] = line_mask_t'({$urandom, $urandom}) | line_mask_t'(1);
        directed_q.push_back(directed_write(line, wmask[line], '0));
      end
    end
    for (int set = 0; set < int'(SETS); set++) begin
      directed_q.push_back(directed_write(walk_line(9, set), line_mask_t'(64'hFF00FF), '0));
      directed_q.push_back(directed_read(walk_line(10, set)));
    end
    quiesce("draining traffic");
    for (int t = 0; t < 8; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        automatic line_addr_t line = walk_line(t, set);
        if (mask[bucket_of(line)]) begin
          expect_true(mem_line(line) == golden[line], $sformatf("written through: %h", line));
          expect_true(last_strobe.exists(line) && last_strobe[line] == ((t < 4) ? '1 : wmask[line]),
                      $sformatf("bytes written through for %s line %h", (t < 4) ? "dirty" : "clean",
                                line));
          probe(line, 1'b1, (t < 4) ? "a draining write to a dirty line keeps it" :
                                       "a draining write to a clean line keeps it");
        end else begin
          probe(line, 1'b1, "a line outside the drain stays");
        end
      end
    end
    for (int set = 0; set < int'(SETS); set++) begin
      automatic line_addr_t line = walk_line(9, set);
      if (mask[bucket_of(line)]) begin
        expect_true(mem_line(line) == golden[line] && last_strobe[line] == line_mask_t'(64'hFF00FF),
                    $sformatf("write miss written through with its strobes: %h", line));
        probe(line, 1'b0, "a draining write miss allocates nothing");
      end
      line = walk_line(10, set);
      if (mask[bucket_of(line)]) begin
        probe(line, 1'b0, "a draining read miss installs nothing");
      end
    end

    // writes to one busy line merge into its waiting write-through
    busy_line = walk_line(12, 1);
    while (!mask[bucket_of(busy_line)]) begin
      busy_line = busy_line + line_addr_t'(SETS);
    end
    quiesce("before the busy line");
    writes_seen.delete(busy_line);
    mem_block = '1;
    for (int k = 0; k < 12; k++) begin
      directed_q.push_back(directed_write(busy_line, line_mask_t'(32'hF) << (4 * k), '0));
    end
    wait_done("writes to a busy line");
    repeat (50) @(posedge clk);
    expect_true(!ctl.idle, "write-throughs waiting keep the slice busy");
    quiesce("busy line");
    expect_true(writes_seen.exists(busy_line) && writes_seen[busy_line] <= 3, $sformatf(
                "twelve writes to a busy line reach memory in %0d writes",
                writes_seen.exists(busy_line) ? writes_seen[busy_line] : 0));
    expect_true(mem_line(busy_line) == golden[busy_line], "busy line in memory");

    // a walk of the draining buckets leaves none of their lines
    walk_buckets = mask;
    run_walk(WALK_CLEAN_INV, WFILT_BUCKET, 1, "walk of the draining buckets");
    for (int t = 0; t < 11; t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        automatic line_addr_t line = walk_line(t, set);
        if (mask[bucket_of(line)] && golden.exists(line)) begin
          probe(line, 1'b0, "no line of a walked draining bucket");
        end
      end
    end
    @(negedge clk);
    draining = '0;
    quiesce("end of the drain");
  endtask

  // A walker slot that needs more write-back entries than are free replays and claims
  // them, so that a stream of write-throughs cannot starve it.
  task automatic walk_admission_phase();
    int unsigned replays_before;
    int unsigned stream = 0;
    logic streaming;
    $display("phase walker admission");
    run_walk(WALK_CLEAN_INV, WFILT_ALL, 1, "empty the slice");
    for (int set = 3; set < 5; set++) begin
      for (int t = 0; t < int'(NUM_WAYS); t++) begin
        directed_q.push_back(directed_write(walk_line(20 + t, set), '1, '0));
      end
    end
    quiesce("two fully dirty sets");

    // write-throughs to distinct lines fill the buffer while memory takes nothing
    @(negedge clk);
    draining = '1;
    mem_block = '1;
    for (int k = 0; k < int'(WBB_ENTRIES) - 4; k++) begin
      directed_q.push_back(directed_write(walk_line(200 + k, 9), line_mask_t'(64'hFF), '0));
    end
    wait_done("buffer filled");
    replays_before = walk_replays;
    streaming = 1'b1;
    fork
      run_walk(WALK_CLEAN_INV, WFILT_ALL, 1, "walk against a full write-back buffer");
      begin
        repeat (300) @(posedge clk);
        mem_block = '0;
        mem_slow  = 40;
      end
      begin
        while (walk_running || streaming) begin
          @(posedge clk);
          streaming = walk_running;
          if (directed_q.size() < 2) begin
            directed_q.push_back(directed_write(walk_line(400 + int'(stream), 10), line_mask_t'(64'hFF00),
                                                '0));
            if (stream % 8 == 0) begin
              directed_q.push_back(directed_read(walk_line(20 + int'(stream % NUM_WAYS), 3)));
            end
            stream++;
          end
        end
      end
    join
    expect_true(walk_replays > replays_before && claim_cycles > 0,
                "walker slots replayed for write-back entries");
    expect_true(stream > 20, "write-throughs streamed during the walk");
    @(negedge clk);
    draining = '0;
    quiesce("after the admission phase");
  endtask

  // a mark covers the entries live at it, not those allocated later
  task automatic mark_phase();
    line_addr_t early[3];
    line_addr_t late[2];
    $display("phase retirement marks");
    quiesce("before the marks");
    expect_true(ctl.mshr_marked_clear, "nothing marked at first");
    fetch_hold = 1'b1;
    for (int k = 0; k < 3; k++) begin
      early[k] = walk_line(600 + k, k);
      directed_q.push_back(directed_read(early[k]));
    end
    wait_fetch(early[2]);
    @(negedge clk);
    mshr_mark = 1'b1;
    @(negedge clk);
    mshr_mark = 1'b0;
    expect_true(!ctl.mshr_marked_clear, "entries live at the mark");
    for (int k = 0; k < 2; k++) begin
      late[k] = walk_line(700 + k, k);
      fetch_held[late[k]] = 1;
      directed_q.push_back(directed_read(late[k]));
    end
    wait_fetch(late[1]);
    repeat (100) @(posedge clk);
    expect_true(!ctl.mshr_marked_clear, "marked entries wait for their fills");
    fetch_hold = 1'b0;
    begin
      automatic int unsigned start = cyc;
      while (!ctl.mshr_marked_clear && cyc - start < WATCHDOG) begin
        @(posedge clk);
      end
    end
    expect_true(ctl.mshr_marked_clear, "marked entries retire");
    // a retired entry's answer can still wait in the response slots for a few cycles
    repeat (40) @(posedge clk);
    expect_true(reads.size() == 2, "entries allocated after the mark still wait");
    expect_true(!ctl.idle, "waiting misses keep the slice busy");
    fetch_held.delete();
    quiesce("after the marks");
    expect_true(ctl.mshr_marked_clear && ctl.idle, "marks clear and slice idle at the end");
  endtask

  // A swap op issued right behind a whole-line write to the clean line that it will move
  // into reserve storage. With one allowed way the write's line is the swap's victim, and
  // the clean walk afterwards must find it dirty. The number of reads between the indirect
  // hit and the write is swept so that the swap meets the write at every distance.
  task automatic swap_victim_phase();
    line_addr_t filler;
    $display("phase swap behind a write to its victim");
    quiesce("before the swap phase");
    rsv_on = 1'b1;
    part_mask[0] = way_mask_t'(1);
    filler = walk_line(899, int'(SETS) - 1);
    directed_q.push_back(directed_read(filler));
    wait_done("filler install");
    for (int k = 0; k < int'(SETS) - 4; k++) begin
      automatic line_addr_t moved = walk_line(800 + k, k);
      automatic line_addr_t victim = walk_line(850 + k, k);
      directed_q.push_back(directed_read(moved));
      wait_done("first line");
      directed_q.push_back(directed_read(victim));
      wait_done("second line, first into reserve storage");
      directed_q.push_back(directed_read(moved));
      for (int f = 0; f < k; f++) begin
        directed_q.push_back(directed_read(filler));
      end
      directed_q.push_back(directed_write(victim, '1, '0));
      wait_done("indirect hit and write");
      quiesce("swap");
    end
    run_walk(WALK_CLEAN, WFILT_ALL, 1, "clean after the swaps");
    quiesce("after the swap phase");
    part_mask[0] = '1;
    rsv_on = 1'b0;
  endtask

  // Indirect hits back to back, each followed by a direct hit so that no pipeline slot is
  // idle, fill the swap queue. Every indirect hit must still move its line into the normal
  // set, so a second read of each line is a direct hit.
  task automatic swap_queue_phase();
    int unsigned indirect_before;
    int unsigned swaps_before;
    $display("phase swap queue");
    run_walk(WALK_CLEAN_INV, WFILT_ALL, 1, "empty the slice for the swap queue");
    rsv_on = 1'b1;
    // one line of every set at a time, so that each set installs its lines in the same order
    // whatever the memory timing, and the first one is the one pushed into reserve storage
    for (int t = 0; t <= int'(NUM_WAYS); t++) begin
      for (int set = 0; set < int'(SETS); set++) begin
        directed_q.push_back(directed_read(walk_line(1000 + t, set)));
      end
      quiesce("thirteen lines per set");
    end
    indirect_before = indirect_events;
    swaps_before = swap_events;
    for (int set = 0; set < int'(SETS); set++) begin
      directed_q.push_back(directed_read(walk_line(1000, set)));
      directed_q.push_back(directed_read(walk_line(1000 + int'(NUM_WAYS), set)));
    end
    quiesce("indirect hits back to back");
    $display("swap queue: %0d indirect hits, %0d swaps", indirect_events - indirect_before,
             swap_events - swaps_before);
    expect_true(indirect_events - indirect_before >= SETS / 2, "indirect hits back to back");
    expect_true(swap_events - swaps_before == indirect_events - indirect_before,
                "every indirect hit swapped");
    for (int set = 0; set < int'(SETS); set++) begin
      probe(walk_line(1000, set), 1'b1, "a swapped line hits in its normal set");
    end
    quiesce("after the swap queue phase");
    rsv_on = 1'b0;
  endtask

  // One line in reserve storage takes a request every cycle, partial writes and reads from
  // every port, while other lines of its set keep pushing it back into reserve storage. Each
  // indirect hit queues a swap of the line, so the swap queue fills with copies of it and holds
  // back the requests of the table and the input. Every request must still be answered, within
  // a bound far above what the burst needs when the swaps make progress.
  task automatic hot_swap_phase();
    localparam int unsigned Rounds = 6;
    localparam int unsigned Burst = 96;
    localparam int unsigned Bound = 3000;
    localparam int unsigned Set = 6;
    line_addr_t  hot;
    int unsigned start;
    int unsigned longest = 0;
    int unsigned indirect_before;
    $display("phase hot line in reserve storage");
    run_walk(WALK_CLEAN_INV, WFILT_ALL, 1, "empty the slice for the hot line");
    rsv_on = 1'b1;
    hot = walk_line(3000, Set);
    indirect_before = indirect_events;
    for (int round = 0; round < int'(Rounds); round++) begin
      // The hot line and twelve more lines of its set, whose installs push it into reserve storage.
      // Each fill completes before the next read, so the order of installs, and with it the LRU
      // state that places the hot line, does not depend on memory timing.
      directed_q.push_back(directed_read(hot));
      wait_done("hot line");
      for (int t = 1; t <= int'(NUM_WAYS); t++) begin
        directed_q.push_back(directed_read(walk_line(3000 + 16 * round + t, Set)));
        wait_done("a line of the hot line's set");
      end
      start = cyc;
      for (int i = 0; i < int'(Burst); i++) begin
        if (i % 3 == 2) begin
          directed_q.push_back(directed_read(hot));
        end else if (i % 8 == 7) begin
          directed_q.push_back(directed_read(
                               walk_line(3000 + 16 * round + 1 + i % int'(NUM_WAYS), Set)));
        end else begin
          directed_q.push_back(directed_write(hot, line_mask_t'(8'hFF) << (8 * (i % 8)), '0));
        end
      end
      while ((directed_q.size() != 0 || line_req.valid || reads.size() != 0 || writes.size() != 0) &&
             cyc - start <= Bound) begin
        @(posedge clk);
      end
      expect_true(cyc - start <= Bound, $sformatf(
                  "hot line round %0d: %0d requests answered within %0d cycles", round, Burst, Bound
                  ));
      if (cyc - start > longest) begin
        longest = cyc - start;
      end
      quiesce("hot line round");
    end
    $display("hot line: %0d indirect hits, longest burst %0d cycles",
             indirect_events - indirect_before, longest);
    expect_true(indirect_events - indirect_before >= Rounds, "hot line hit in reserve storage");
    directed_q.push_back(directed_read(hot));
    wait_done("hot line read back");
    quiesce("after the hot line phase");
    rsv_on = 1'b0;
  endtask

  // A miss entry of set 5 that has stopped gathering and will install stays open for the
  // whole of a bucket-mask walk that does not cover its line. The walk must not wait for it,
  // and ends within the bound of a walk whose slots do not replay: 1.25 x SETS slots, each
  // presented no sooner than the steal interval N after the one before and no later than
  // max(N, 8) cycles after it, plus 16 cycles.
  task automatic walk_busy_entry_phase();
    localparam int unsigned Steal = 2;
    line_addr_t busy;
    int unsigned start;
    int unsigned bound;
    int unsigned length;
    logic released = 1'b0;
    $display("phase walk beside a busy miss entry");
    run_walk(WALK_CLEAN_INV, WFILT_ALL, 1, "empty the slice for the busy entry");
    for (int set = 0; set < int'(SETS); set++) begin
      for (int t = 0; t < 4; t++) begin
        directed_q.push_back(directed_read(walk_line(1300 + t, set)));
      end
    end
    quiesce("clean lines in every set");
    busy = walk_line(1299, 5);
    fetch_held[busy] = 1;
    for (int k = 0; k < int'(MSHR_TARGETS); k++) begin
      directed_q.push_back(directed_read(busy));
    end
    wait_fetch(busy);
    repeat (20) @(posedge clk);
    walk_buckets = '1;
    walk_buckets[bucket_of(busy)] = 1'b0;
    bound = (SETS * 5 / 4) * ((Steal > 8) ? Steal : 8) + 16;
    start = cyc;
    fork
      run_walk(WALK_CLEAN_INV, WFILT_BUCKET, Steal, "bucket mask beside a busy miss entry");
      begin
        // the entry is let go well after the bound, so that a walk waiting for it still ends
        wait (walk_running);
        while (walk_running && cyc - start < 4 * bound) begin
          @(posedge clk);
        end
        released = 1'b1;
        fetch_held.delete();
      end
    join
    length = cyc - start;
    $display("walk beside a busy miss entry: %0d cycles, bound %0d", length, bound);
    expect_true(length <= bound + 2, $sformatf(
                "walk beside a busy miss entry ends within %0d cycles: %0d", bound, length));
    fetch_held.delete();
    quiesce("after the busy entry phase");
    for (int set = 0; set < int'(SETS); set++) begin
      for (int t = 0; t < 4; t++) begin
        automatic line_addr_t line = walk_line(1300 + t, set);
        probe(line, line == busy || bucket_of(line) == bucket_of(busy), "bucket walk beside a busy entry");
      end
    end
  endtask

  // A reserve row with every entry dirty meets a full write-back buffer and a stream of
  // write-throughs. Its slot claims freed entries as a set slot does, so the walk ends
  // while the stream goes on.
  task automatic walk_row_claim_phase();
    int unsigned stream = 0;
    int unsigned row_claims = 0;
    logic streaming;
    $display("phase reserve-row slot claiming entries");
    run_walk(WALK_CLEAN_INV, WFILT_ALL, 1, "empty the slice for the row claim");
    rsv_on = 1'b1;
    for (int member = 0; member < 4; member++) begin
      for (int t = 0; t < int'(NUM_WAYS + NUM_RSV_WAYS); t++) begin
        directed_q.push_back(directed_write(walk_line(1400 + t, member * int'(SETS) / 4), '1, '0));
      end
    end
    quiesce("a dirty reserve row");
    @(negedge clk);
    draining = '1;
    mem_block = '1;
    for (int k = 0; k < int'(WBB_ENTRIES) - 4; k++) begin
      directed_q.push_back(directed_write(walk_line(1500 + k, 9), line_mask_t'(64'hFF), '0));
    end
    wait_done("buffer filled");
    streaming = 1'b1;
    fork
      run_walk(WALK_CLEAN_INV, WFILT_ALL, 1, "walk of a dirty reserve row against a full buffer");
      begin
        repeat (300) @(posedge clk);
        mem_block = '0;
        mem_slow  = 40;
      end
      begin
        while (walk_running || streaming) begin
          @(posedge clk);
          streaming = walk_running;
          row_claims += int'(dut.u_tag_pipe.walk_need > (WBB_IDX_W + 1)'(NUM_WAYS));
          if (directed_q.size() < 2) begin
            directed_q.push_back(directed_write(walk_line(1600 + int'(stream), 10), line_mask_t'(64'hFF00),
                                                '0));
            stream++;
          end
        end
      end
    join
    $display("reserve-row claim: %0d cycles waiting for more than %0d entries, %0d write-throughs",
             row_claims, NUM_WAYS, stream);
    expect_true(row_claims > 0, "a reserve-row slot claimed write-back entries");
    expect_true(stream > 20, "write-throughs streamed during the walk");
    @(negedge clk);
    draining = '0;
    quiesce("after the row claim phase");
    for (int member = 0; member < 4; member++) begin
      for (int t = 0; t < int'(NUM_WAYS + NUM_RSV_WAYS); t++) begin
        automatic line_addr_t line = walk_line(1400 + t, member * int'(SETS) / 4);
        expect_true(mem_line(line) == golden[line], $sformatf("line %h written back", line));
      end
    end
    rsv_on = 1'b0;
  endtask

  // an AtomicLoad ADD of eight bytes at offset
  function automatic line_req_t directed_atomic(line_addr_t line, int offset);
    line_req_t   req = '0;
    int unsigned id = next_slot++;
    req.op = LREQ_ATOMIC;
    req.line = line;
    req.bucket = bucket_of(line);
    req.port = port_idx_t'(id >> RDB_SLOT_W);
    req.slot = rdb_slot_t'(id);
    req.txn = wr_txn_t'(next_txn++);
    req.atomic.atop = {ATOP_LOAD, 1'b0, AOP_ADD};
    req.atomic.size = AXI_SIZE_W'(3);
    req.atomic.offset = OFFSET_W'(offset);
    req.mask = line_mask_t'(8'hFF) << offset;
    for (int i = 0; i < LINE_W / 32; i++) begin
      req.data[i*32+:32] = $urandom;
    end
    return req;
  endfunction

  // A partial write or atomic that hits a dirty line of a draining bucket holds no lock and leaves
  // the line clean, so a partial write or atomic right behind it takes the line's ECC lock. The
  // first one's result must end no lock and retire nothing, and the second keeps its lock until
  // its own result. The gap between them is swept so that the second passes stage 4 at every
  // distance before the first one's result.
  task automatic lock_report_phase();
    line_addr_t line;
    line_addr_t filler[8];
    bucket_t bucket;
    $display("phase results of merges without a lock");
    quiesce("before the lock reports");
    line = walk_line(1900, 7);
    bucket = bucket_of(line);
    for (int f = 0; f < 8; f++) begin
      filler[f] = walk_line(1910 + f, f);
      while (bucket_of(filler[f]) == bucket) begin
        filler[f] = filler[f] + line_addr_t'(SETS);
      end
      directed_q.push_back(directed_write(filler[f], '1, '0));
    end
    quiesce("filler lines");
    for (int order = 0; order < 4; order++) begin
      for (int gap = 0; gap < 8; gap++) begin
        automatic string what = $sformatf("%s then %s, %0d reads between",
                                          order[0] ? "atomic" : "partial write",
                                          order[1] ? "atomic" : "partial write", gap);
        automatic int unsigned issued_before;
        automatic int unsigned reported_before;
        directed_q.push_back(directed_write(line, '1, '0));
        quiesce("dirty line");
        repeat (20) @(posedge clk);
        issued_before = bucket_issued[bucket];
        reported_before = bucket_reported[bucket];
        @(negedge clk);
        draining[bucket] = 1'b1;
        if (order[0]) begin
          directed_q.push_back(directed_atomic(line, 8));
        end else begin
          directed_q.push_back(directed_write(line, line_mask_t'(64'h0F00_00F0), '0));
        end
        for (int f = 0; f < gap; f++) begin
          directed_q.push_back(directed_read(filler[f]));
        end
        if (order[1]) begin
          directed_q.push_back(directed_atomic(line, 16));
        end else begin
          directed_q.push_back(directed_write(line, line_mask_t'(64'hF000_0F00_0000), '0));
        end
        quiesce(what);
        repeat (20) @(posedge clk);
        expect_true(bucket_reported[bucket] - reported_before == bucket_issued[bucket] - issued_before,
                    $sformatf("%s: bucket %0d retired %0d of %0d", what, bucket,
                              bucket_reported[bucket] - reported_before,
                              bucket_issued[bucket] - issued_before));
        expect_true(mem_line(line) == golden[line], $sformatf("%s: line written through", what));
        @(negedge clk);
        draining[bucket] = 1'b0;
      end
    end
    quiesce("after the lock reports");
    $display("lock reports: %0d results without a lock met a lock of their line", lockless_beside_lock);
    expect_true(lockless_beside_lock > 0, "a result without a lock met a lock of its line");
  endtask

  // power cycle with clean lines
  // In the first cycle that powered is low the slice flops still hold their state, so only the
  // clamp at the ports keeps them quiet then.
  task automatic power_cycle_phase();
    localparam int unsigned OffCycles = 40;
    line_addr_t  first_line;
    int unsigned issued_before;
    int unsigned ready_cycle;
    $display("phase power cycle");
    for (int set = 0; set < int'(SETS); set++) begin
      directed_q.push_back(directed_write(walk_line(1700, set), '1, '0));
      directed_q.push_back(directed_write(walk_line(1701, set), line_mask_t'(64'hF00F), '0));
    end
    quiesce("lines before the power cycle");
    run_walk(WALK_CLEAN, WFILT_ALL, 1, "clean before the power cycle");
    quiesce("clean before the power cycle");
    probe(walk_line(1700, 0), 1'b1, "a clean line stays until the power cycle");
    quiesce("probe before the power cycle");
    expect_true(line_req.ready && tags_ready, "an idle slice takes requests before the power-down");

    issued_before = issued;
    @(negedge clk);
    powered = 1'b0;
    first_line = walk_line(1701, 5);
    directed_q.push_back(directed_read(first_line));
    repeat (OffCycles) @(posedge clk);
    expect_true(issued == issued_before && line_req.valid,
                "no request taken while the slice is off");

    @(negedge clk);
    powered = 1'b1;
    wait (tags_ready);
    ready_cycle = cyc;
    wait_idle("read offered across the power cycle");
    expect_true(issued == issued_before + 1 && accept_cycle - ready_cycle <= 1, $sformatf(
                "read offered while off taken %0d cycles after the tags are ready",
                accept_cycle - ready_cycle));
    probe(first_line, 1'b1, "the read after power-up installs its line");
    for (int set = 0; set < int'(SETS); set++) begin
      if (set != 5) begin
        probe(walk_line(1701, set), 1'b0, "no line survives the power cycle");
      end
      probe(walk_line(1700, set), 1'b0, "no line survives the power cycle");
    end
    quiesce("after the power cycle");
  endtask

  // One port's crossbar queue stays full while it has more reads in the slice than there are shared
  // response slots. Reads of other lines from every other port must still be answered, one at a time
  // and then all together, and the stalled port's reads only after its room returns.
  task automatic port_isolation_phase();
    localparam int unsigned Stalled = 3;
    localparam int unsigned StalledReads = 14;
    localparam int unsigned Bound = 60;
    line_addr_t stalled_line;
    line_addr_t other_line[NUM_PORTS];
    int unsigned worst;
    int unsigned stalled_left;

    stalled_line = tags[1];
    stalled_line[SET_W-1:0] = SET_W'(3);
    directed_q.push_back(directed_write(stalled_line, '1, '0));
    for (int p = 0; p < NUM_PORTS; p++) begin
      other_line[p] = tags[2+p];
      other_line[p][SET_W-1:0] = SET_W'(4 + p);
      directed_q.push_back(directed_write(other_line[p], '1, '0));
    end
    wait_idle("isolation install");

    // the room changes between edges, as the crossbar's registered room would
    @(negedge clk);
    rsp_room[Stalled] = 1'b0;
    for (int i = 0; i < int'(StalledReads); i++) begin
      line_req_t req = directed_read(stalled_line);
      req.port = port_idx_t'(Stalled);
      directed_q.push_back(req);
    end
    repeat (200) @(posedge clk);

    worst = 0;
    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p != Stalled) begin
          for (int k = 0; k < ((round == 0) ? 1 : 3); k++) begin
            line_req_t req = directed_read(other_line[p]);
            int unsigned start = cyc;
            req.port = port_idx_t'(p);
            directed_q.push_back(req);
            if (round == 0) begin
              while ((directed_q.size() != 0 || line_req.valid || reads.exists({req.port, req.slot})) &&
                     (cyc - start < 4 * Bound)) begin
                @(posedge clk);
              end
              expect_true(!reads.exists({req.port, req.slot}) && cyc - start <= Bound, $sformatf(
                          "isolation: read of port %0d answered in %0d cycles while port %0d is stalled",
                          p, cyc - start, Stalled));
              worst = (cyc - start > worst) ? cyc - start : worst;
            end
          end
        end
      end
    end
    begin
      int unsigned start = cyc;
      logic others_left = 1'b1;
      while (others_left && cyc - start < 20 * Bound) begin
        @(posedge clk);
        others_left = (directed_q.size() != 0) || line_req.valid;
        foreach (reads[key]) begin
          if (key >> RDB_SLOT_W != Stalled) begin
            others_left = 1'b1;
          end
        end
      end
      expect_true(!others_left, "isolation: reads of the other ports answered while one port is stalled");
    end

    stalled_left = 0;
    foreach (reads[key]) begin
      stalled_left += (key >> RDB_SLOT_W == Stalled);
    end
    expect_true(stalled_left == StalledReads, $sformatf(
                "isolation: %0d of %0d reads of the stalled port still wait", stalled_left, StalledReads));
    $display("port isolation: worst single read %0d cycles, %0d reads of port %0d held", worst,
             stalled_left, Stalled);

    @(negedge clk);
    rsp_room[Stalled] = 1'b1;
    wait_idle("isolation release");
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

    port_isolation_phase();
    retire_burst();
    write_through_phase();
    round_refusal_phase();
    repeat (50) @(posedge clk);

    walk_phase();
    drain_phase();
    walk_admission_phase();
    mark_phase();
    swap_victim_phase();
    swap_queue_phase();
    hot_swap_phase();
    walk_busy_entry_phase();
    walk_row_claim_phase();
    lock_report_phase();
    power_cycle_phase();
    repeat (50) @(posedge clk);

    for (int b = 0; b < NUM_BUCKETS; b++) begin
      expect_true(bucket_reported[b] == bucket_issued[b] && bucket_held[b] == 0, $sformatf(
                  "bucket %0d: retired %0d of %0d", b, bucket_reported[b], bucket_issued[b]));
    end
    expect_true(retired == issued, $sformatf("retired %0d of %0d", retired, issued));
    expect_true(accesses == issued, "access events");
    expect_true(hit_events > 100, "hits seen");
    expect_true(fence_checks > 500, "lines checked at walk ends");
    $display("issued %0d answered %0d retired %0d hits %0d", issued, answered, retired, hit_events);
    $display("walks %0d, slots %0d, slot replays %0d, claim cycles %0d, fence checks %0d", walks_done,
             slot_fires, walk_replays, claim_cycles, fence_checks);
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
