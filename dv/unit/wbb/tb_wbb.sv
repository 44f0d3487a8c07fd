module tb_wbb;
  import idl_pkg::*;

  localparam int unsigned Entries = WBB_ENTRIES;
  localparam int unsigned PoolSize = 16;
  localparam int unsigned Watchdog = 5000;

  logic clk;
  logic rst_n;

  idl_wbb_alloc_if alloc_if ();
  idl_wbb_data_if data_if ();
  idl_mem_req_if mem_req_if[NUM_MEM_PORTS] ();
  logic writeback_event;
  logic [NUM_MEM_PORTS-1:0] retire_valid;
  bucket_t [NUM_MEM_PORTS-1:0] retire_bucket;
  logic [NUM_MEM_PORTS-1:0][RETIRE_COUNT_W-1:0] retire_count;

  logic [NUM_MEM_PORTS-1:0] req_valid;
  mem_req_t req_payload[NUM_MEM_PORTS];
  logic [NUM_MEM_PORTS-1:0] req_ready;

  idl_wbb #(
      .ENTRIES(Entries)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .powered        (1'b1),
      .alloc_if       (alloc_if),
      .data_if        (data_if),
      .mem_req_if     (mem_req_if),
      .retire_valid   (retire_valid),
      .retire_bucket  (retire_bucket),
      .retire_count   (retire_count),
      .writeback_event(writeback_event)
  );

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    assign req_valid[p] = mem_req_if[p].valid;
    assign req_payload[p] = mem_req_if[p].req;
    assign mem_req_if[p].ready = req_ready[p];
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // knobs
  int alloc_percent;
  int through_percent;
  int ready_percent;
  int data_delay_max;
  int stalled_port;
  bit generate_on;

  int checks;
  int errors;
  longint cycle;
  longint last_progress;
  int cov_head_waits_other_moves;
  int cov_stall_other_moves;
  int cov_full;
  int cov_same_line;
  int cov_merges;
  int cov_partial_evict;
  int cov_claims_lost;
  int merge_percent;
  int partial_percent;
  int walk_percent;
  int cov_walks;
  int cov_walk_big;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  line_addr_t pool_line[PoolSize];

  // model
  typedef struct {
    int                        idx;
    line_addr_t                line;
    bit                        through;
    line_data_t                data;
    line_mask_t                strobe;
    bit                        poison;
    bucket_t                   bucket;
    logic [RETIRE_COUNT_W-1:0] retire_count;
  } entry_m;

  entry_m port_q[NUM_MEM_PORTS][$];
  bit m_live[Entries];
  // taken by the memory port at the last edge, and not usable until the next
  bit m_taken[Entries];
  bit m_fresh[Entries];
  line_addr_t m_line[Entries];
  bit m_data_ready[Entries];
  line_data_t m_evict_data[Entries];
  bit m_evict_poison[Entries];
  line_mask_t m_evict_strobe[Entries];
  bit m_writeback[Entries];
  bit m_walk[Entries];

  // the array sends whole lines, except an atomic's write-through of a clean line
  typedef struct {
    int idx;
    longint due;
    line_data_t data;
    line_mask_t strobe;
    bit poison;
  } data_m;

  data_m data_q[$];

  wbb_alloc_t bus_alloc;
  bit bus_valid;
  bit bus_partial;
  bit bus_merge;
  int bus_merge_idx;
  int claim_idx;
  bit expect_event;
  bit bus_walk;
  logic [RSV_ROW_ENTRIES-1:0] bus_walk_mask;
  line_addr_t bus_walk_lines[RSV_ROW_ENTRIES];

  // the youngest entry of a line, which alone takes merges
  function automatic bit youngest_of_line(int idx);
    int p;
    int last;
    p = port_of_line(m_line[idx]);
    last = -1;
    for (int k = 0; k < port_q[p].size(); k++) begin
      if (port_q[p][k].line == m_line[idx]) begin
        last = port_q[p][k].idx;
      end
    end
    return last == idx;
  endfunction

  function automatic int queue_pos(int idx);
    int p;
    p = port_of_line(m_line[idx]);
    for (int k = 0; k < port_q[p].size(); k++) begin
      if (port_q[p][k].idx == idx) begin
        return k;
      end
    end
    return -1;
  endfunction

  function automatic int port_of_line(line_addr_t line);
    return int'(line[1:0] ^ line[13:12]);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t d;
    for (int w = 0; w < LINE_W / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic int live_count();
    int n;
    n = 0;
    for (int i = 0; i < Entries; i++) begin
      n += int'(m_live[i]);
    end
    return n;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < Entries; i++) begin
      m_live[i] = 1'b0;
      m_taken[i] = 1'b0;
      m_fresh[i] = 1'b0;
    end
    for (int p = 0; p < NUM_MEM_PORTS; p++) begin
      port_q[p].delete();
    end
    data_q.delete();
    bus_valid = 1'b0;
    bus_merge = 1'b0;
    bus_walk = 1'b0;
    claim_idx = -1;
    expect_event = 1'b0;
  endtask

  bit reset_applied;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_applied) begin
        for (int p = 0; p < NUM_MEM_PORTS; p++) begin
          check(!req_valid[p], "write request during reset");
        end
      end
      reset_applied = 1'b1;
      bus_valid = 1'b0;
      bus_walk = 1'b0;
      alloc_if.valid <= 1'b0;
      alloc_if.walk_valid <= 1'b0;
      data_if.valid <= 1'b0;
      req_ready <= '0;
    end else begin
      bit head_blocked;
      bit any_sent;
      reset_applied = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        m_fresh[i] = m_taken[i];
        m_taken[i] = 1'b0;
      end

      check(writeback_event == expect_event, "write-back event");
      expect_event = 1'b0;

      // merge taking effect at this edge: a later write-through laid over a waiting one
      if (bus_valid && bus_merge) begin
        int p;
        int k;
        p = port_of_line(bus_alloc.line);
        k = queue_pos(bus_merge_idx);
        check(m_live[bus_merge_idx] && m_line[bus_merge_idx] == bus_alloc.line && k >= 0 &&
              youngest_of_line(bus_merge_idx), "merge into the youngest entry of its line");
        if (k >= 0) begin
          check(port_q[p][k].retire_count != '0 && port_q[p][k].retire_count != '1,
                "merge into a write-through with room in its count");
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (bus_alloc.strobe[b]) begin
              port_q[p][k].data[b*8+:8] = bus_alloc.data[b*8+:8];
            end
          end
          port_q[p][k].strobe |= bus_alloc.strobe;
          port_q[p][k].retire_count += bus_alloc.retire_count;
        end
        cov_merges++;
      end

      // allocation taking effect at this edge
      if (bus_valid && !bus_merge) begin
        entry_m e;
        int idx;
        int p;
        idx = int'(alloc_if.alloc_idx);
        check(!m_live[idx], "allocation index points at a live entry");
        check(!m_fresh[idx], "allocation index points at an entry freed at the last edge");
        e.idx = idx;
        e.line = bus_alloc.line;
        e.through = bus_alloc.data_valid;
        e.data = bus_alloc.data;
        e.strobe = bus_alloc.strobe;
        e.poison = bus_alloc.poison;
        e.bucket = bus_alloc.bucket;
        e.retire_count = bus_alloc.retire_count;
        p = port_of_line(e.line);
        for (int k = 0; k < port_q[p].size(); k++) begin
          if (port_q[p][k].line == e.line) begin
            cov_same_line++;
          end
        end
        port_q[p].push_back(e);
        m_live[idx] = 1'b1;
        m_line[idx] = e.line;
        m_data_ready[idx] = e.through;
        m_evict_poison[idx] = 1'b0;
        m_writeback[idx] = bus_alloc.writeback;
        m_walk[idx] = 1'b0;
        if (!e.through) begin
          data_q.push_back('{idx: idx, due: cycle + urange(1, data_delay_max),
                           data: random_line(),
                           strobe: bus_partial ? line_mask_t'({$urandom, $urandom}) : '1,
                           poison: chance(10)});
        end
      end

      // A walker slot's write-backs take the usable entries in index order, its k-th line the
      // k-th of them, and queue in its way order. An entry freed at the last edge is not usable.
      if (bus_walk) begin
        int free_idx[$];
        int k;
        free_idx.delete();
        for (int i = 0; i < Entries; i++) begin
          if (!m_live[i] && !m_fresh[i]) begin
            free_idx.push_back(i);
          end
        end
        k = 0;
        for (int w = 0; w < RSV_ROW_ENTRIES; w++) begin
          if (bus_walk_mask[w]) begin
            entry_m e;
            int idx;
            int p;
            check(k < free_idx.size(), "walker write-backs beyond the free entries");
            idx = (k < free_idx.size()) ? free_idx[k] : 0;
            check(int'(alloc_if.walk_idx[w]) == idx, "walker write-back entry");
            k++;
            e.idx = idx;
            e.line = bus_walk_lines[w];
            e.through = 1'b0;
            e.data = '0;
            e.strobe = '1;
            e.poison = 1'b0;
            e.bucket = bucket_of(e.line);
            e.retire_count = '0;
            p = port_of_line(e.line);
            port_q[p].push_back(e);
            m_live[idx] = 1'b1;
            m_line[idx] = e.line;
            m_data_ready[idx] = 1'b0;
            m_evict_poison[idx] = 1'b0;
            m_writeback[idx] = 1'b1;
            m_walk[idx] = 1'b1;
            data_q.push_back('{idx: idx, due: cycle + urange(1, data_delay_max),
                             data: random_line(), strobe: '1, poison: chance(10)});
          end
        end
        cov_walks++;
        if (k > 8) begin
          cov_walk_big++;
        end
      end

      // data from the array, counted as a write-back in the next cycle
      if (data_if.valid) begin
        int idx;
        idx = int'(data_if.data.idx);
        expect_event = m_writeback[idx];
        m_evict_data[idx] = data_if.data.data;
        m_evict_poison[idx] = data_if.data.poison;
        m_evict_strobe[idx] = data_if.data.strobe;
        m_data_ready[idx] = 1'b1;
      end

      // requests taken by the memory port, in allocation order per port
      head_blocked = 1'b0;
      any_sent = 1'b0;
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (port_q[p].size() > 0 && !m_data_ready[port_q[p][0].idx]) begin
          head_blocked = 1'b1;
        end
        if (!(req_valid[p] && req_ready[p])) begin
          check(!retire_valid[p], "retirement without a write taken");
        end
        if (req_valid[p] && req_ready[p]) begin
          entry_m e;
          line_data_t expect_data;
          any_sent = 1'b1;
          if (p != stalled_port && stalled_port >= 0) begin
            cov_stall_other_moves++;
          end
          check(port_q[p].size() > 0, "write request with nothing queued");
          if (port_q[p].size() > 0) begin
            e = port_q[p].pop_front();
            expect_data = e.through ? e.data : m_evict_data[e.idx];
            if (!e.through) begin
              e.strobe = m_evict_strobe[e.idx];
              cov_partial_evict += int'(e.strobe != '1);
            end
            check(m_data_ready[e.idx], "write sent before its data arrived");
            check(req_payload[p].op == MREQ_WRITE, "write opcode");
            check(req_payload[p].line == e.line, "write line or order");
            check(req_payload[p].strobe == e.strobe, "write strobe");
            check(req_payload[p].data == expect_data, "write data");
            check(req_payload[p].poison == (e.poison | (!e.through && m_evict_poison[e.idx])),
                  "write poison");
            check(
                retire_valid[p] == (e.retire_count != '0) &&
                  (!retire_valid[p] || (retire_bucket[p] == e.bucket &&
                                        retire_count[p] == e.retire_count)),
                "retirement when the memory port takes the entry");
            m_live[e.idx] = 1'b0;
            m_taken[e.idx] = 1'b1;
            last_progress = cycle;
          end
        end
      end
      if (head_blocked && any_sent) begin
        cov_head_waits_other_moves++;
      end

      // drive the next cycle
      // A merge claims its entry for a cycle first, as the tag pipeline does, and goes ahead
      // only if the entry was still open while claimed.
      bus_valid = 1'b0;
      bus_merge = 1'b0;
      bus_partial = 1'b0;
      bus_walk = 1'b0;
      if (claim_idx >= 0) begin
        if (alloc_if.open[claim_idx] && generate_on) begin
          bus_valid = 1'b1;
          bus_merge = 1'b1;
          bus_merge_idx = claim_idx;
          bus_alloc = '0;
          bus_alloc.line = m_line[claim_idx];
          bus_alloc.data_valid = 1'b1;
          bus_alloc.strobe = line_mask_t'({$urandom, $urandom});
          bus_alloc.data = random_line();
          bus_alloc.retire_count = RETIRE_COUNT_W'(1);
        end else begin
          cov_claims_lost++;
        end
        claim_idx = -1;
      end else if (generate_on && chance(merge_percent)) begin
        for (int i = 0; i < Entries; i++) begin
          if (claim_idx < 0 && alloc_if.open[i] && chance(50)) begin
            claim_idx = i;
          end
        end
      end
      if (!bus_valid && claim_idx < 0 && generate_on && chance(
              alloc_percent
          ) && int'(alloc_if.free_count) - int'(alloc_if.valid && !alloc_if.merge) -
          int'(alloc_if.walk_valid ? $countones(alloc_if.walk_mask) : 0) > 0) begin
        bus_valid = 1'b1;
        bus_alloc.line = pool_line[$urandom%PoolSize];
        bus_alloc.data_valid = chance(through_percent);
        bus_partial = !bus_alloc.data_valid && chance(partial_percent);
        bus_alloc.writeback = !bus_alloc.data_valid && !bus_partial;
        bus_alloc.poison = bus_alloc.data_valid && chance(10);
        bus_alloc.strobe = bus_alloc.data_valid ?
            line_mask_t'({$urandom, $urandom}) : '1;
        bus_alloc.data = random_line();
        bus_alloc.bucket = bucket_t'($urandom);
        bus_alloc.retire_count = bus_alloc.data_valid ?
            RETIRE_COUNT_W'($urandom_range(1, 6)) : '0;
      end
      // a walker slot's write-backs, never in the cycle of another allocation
      if (!bus_valid && claim_idx < 0 && generate_on && chance(walk_percent)) begin
        int want;
        int room;
        room = int'(alloc_if.free_count) - int'(alloc_if.valid && !alloc_if.merge) -
            int'(alloc_if.walk_valid ? $countones(alloc_if.walk_mask) : 0);
        bus_walk_mask = '0;
        want = urange(1, RSV_ROW_ENTRIES);
        for (int w = 0; w < RSV_ROW_ENTRIES; w++) begin
          if (w < want && $countones(bus_walk_mask) < room && chance(85)) begin
            bus_walk_mask[w] = 1'b1;
          end
          // A line that the walk writes back is dirty, so no write-through of it waits; the
          // lines come from a range of their own.
          bus_walk_lines[w] = {1'b1, pool_line[$urandom%PoolSize][LINE_ADDR_W-2:0] ^
                               (LINE_ADDR_W - 1)'(w << 20)};
        end
        bus_walk = (bus_walk_mask != '0);
      end
      alloc_if.walk_valid <= bus_walk;
      alloc_if.walk_mask <= bus_walk ? bus_walk_mask : '0;
      for (int w = 0; w < RSV_ROW_ENTRIES; w++) begin
        alloc_if.walk_lines[w] <= bus_walk_lines[w];
      end
      alloc_if.valid <= bus_valid;
      alloc_if.merge <= bus_merge;
      alloc_if.merge_idx <= wbb_idx_t'(bus_merge ? bus_merge_idx : 0);
      alloc_if.claim <= (claim_idx >= 0) ? (WBB_ENTRIES'(1) << claim_idx) : '0;
      alloc_if.alloc <= bus_valid ? bus_alloc : wbb_alloc_t'({$urandom, $urandom});

      data_if.valid  <= 1'b0;
      data_if.data   <= '{idx: wbb_idx_t'($urandom), poison: 1'b0, strobe: '1, data: random_line()};
      for (int k = 0; k < data_q.size(); k++) begin
        if (data_q[k].due <= cycle) begin
          data_if.valid <= 1'b1;
          data_if.data <= '{
              idx: wbb_idx_t'(data_q[k].idx),
              poison: data_q[k].poison,
              strobe: data_q[k].strobe,
              data: data_q[k].data
          };
          data_q.delete(k);
          break;
        end
      end

      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        req_ready[p] <= (p != stalled_port) && chance(ready_percent);
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      int live;
      live = live_count();
      for (int i = 0; i < Entries; i++) begin
        check(alloc_if.status[i].valid == m_live[i], "status valid");
        if (m_live[i]) begin
          check(alloc_if.status[i].line == m_line[i], "status line");
        end
      end
      begin
        int taken;
        taken = 0;
        for (int i = 0; i < Entries; i++) begin
          taken += int'(m_taken[i]);
        end
        check(int'(alloc_if.free_count) == Entries - live - taken, "free count");
      end
      begin
        int walk_live;
        walk_live = 0;
        for (int i = 0; i < Entries; i++) begin
          walk_live += int'(m_live[i] && m_walk[i]);
        end
        check(int'(alloc_if.walk_count) == walk_live, "entries held by walker slots");
      end
      if (live == Entries) begin
        cov_full++;
      end
    end
  end

  task automatic set_defaults();
    alloc_percent = 50;
    through_percent = 40;
    ready_percent = 60;
    data_delay_max = 20;
    stalled_port = -1;
    generate_on = 1'b0;
    merge_percent = 0;
    partial_percent = 0;
    walk_percent = 0;
  endtask

  task automatic wait_idle(input string phase);
    bit busy;
    busy = 1'b1;
    while (busy) begin
      @(posedge clk);
      busy = bus_valid || bus_walk || (data_q.size() > 0) || (live_count() > 0);
      if (cycle - last_progress > Watchdog) begin
        $error("watchdog: %s made no progress for %0d cycles", phase, Watchdog);
        errors++;
        $finish;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic run_random(input int cycles);
    last_progress = cycle;
    generate_on   = 1'b1;
    repeat (cycles) @(posedge clk);
    generate_on = 1'b0;
  endtask

  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
    last_progress = 0;
    set_defaults();
    for (int i = 0; i < PoolSize; i++) begin
      pool_line[i] = line_addr_t'({$urandom, $urandom}) & ~(line_addr_t'(1) << (LINE_ADDR_W - 1));
    end
    model_reset();
    alloc_if.valid = 1'b0;
    alloc_if.merge = 1'b0;
    alloc_if.merge_idx = '0;
    alloc_if.claim = '0;
    alloc_if.walk_valid = 1'b0;
    alloc_if.walk_mask = '0;
    data_if.valid = 1'b0;
    req_ready = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    run_random(3000);
    wait_idle("random");

    // one port stalled, the others keep moving
    set_defaults();
    stalled_port = 1;
    run_random(400);
    repeat (200) @(posedge clk);
    stalled_port = -1;
    wait_idle("stalled port");

    // slow data from the array and a slow memory port
    set_defaults();
    alloc_percent   = 90;
    through_percent = 10;
    data_delay_max  = 120;
    ready_percent   = 20;
    run_random(3000);
    wait_idle("slow data");

    // later write-throughs merged into waiting ones, and array data with partial strobes
    set_defaults();
    merge_percent   = 30;
    partial_percent = 40;
    through_percent = 50;
    ready_percent   = 15;
    run_random(3000);
    wait_idle("merges and partial array data");

    // walker slots taking many entries at once among evictions and write-throughs
    set_defaults();
    walk_percent  = 15;
    merge_percent = 20;
    alloc_percent = 20;
    data_delay_max = 8;
    ready_percent = 70;
    run_random(3000);
    wait_idle("walker write-backs");

    // reset in mid-traffic, then an allocation in the first cycle after it
    set_defaults();
    walk_percent = 10;
    generate_on = 1'b1;
    repeat (300) @(posedge clk);
    generate_on = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    generate_on   = 1'b1;
    alloc_percent = 100;
    @(posedge clk);
    set_defaults();
    run_random(2000);
    wait_idle("after reset");

    check(cov_head_waits_other_moves > 0, "cover: a head waits for data while another port sends");
    check(cov_stall_other_moves > 0, "cover: a stalled port does not block the others");
    check(cov_full > 0, "cover: buffer full");
    check(cov_same_line > 0, "cover: two entries of one line");
    check(cov_merges > 100 && cov_partial_evict > 100, "cover: merges and array data with partial strobes");
    check(cov_walks > 100 && cov_walk_big > 10, "cover: walker slots with many write-backs");
    $display("cover: head waits %0d, stalled port bypassed %0d, full cycles %0d, same line %0d",
             cov_head_waits_other_moves, cov_stall_other_moves, cov_full, cov_same_line);
    $display("cover: merges %0d, array data with partial strobes %0d, claims that found the entry closed %0d",
             cov_merges, cov_partial_evict, cov_claims_lost);
    $display("cover: walker slots %0d, with over eight write-backs %0d", cov_walks, cov_walk_big);
    if (errors == 0) begin
      $display("%0d cycles", cycle);
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d of %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $error("cycle limit reached");
    $finish;
  end

endmodule
