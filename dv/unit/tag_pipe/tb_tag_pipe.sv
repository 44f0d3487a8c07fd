module tb_tag_pipe;
  import idl_pkg::*;

  localparam int unsigned SETS = 16;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned TAG_POOL = 20;
  localparam int unsigned PARTS = 4;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned BANK_DEPTH = DA_QUEUE_DEPTH;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  idl_line_req_if req_if ();
  idl_fill_if fill_if ();
  idl_walk_slot_if walk_if ();
  idl_da_cmd_if da_if ();
  idl_da_merge_if merge_if ();
  idl_mshr_cmd_if mshr_if ();
  idl_wbb_alloc_if wbb_if ();
  idl_cfg_if cfg_if ();

  logic ack_valid;
  slice_rsp_t ack;
  logic read_credit_return;
  logic ack_credit_return;
  logic [RETIRE_COUNT_W-1:0] fill_writes;
  logic fill_retry;
  logic merge_retire_valid;
  bucket_t merge_retire_bucket;
  logic [NUM_EVENTS-1:0] event_pulse;
  logic busy;
  line_addr_t walk_base;
  line_addr_t walk_limit;
  logic [NUM_BUCKETS-1:0] walk_buckets;
  logic walk_result_valid;
  logic walk_result_replay;
  logic walk_evicting;

  idl_tag_pipe #(
      .SETS(SETS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .powered            (1'b1),
      .rsv_enable         (cfg_if.rsv_enable[0]),
      .req_in             (req_if.dst),
      .fill               (fill_if.pipe),
      .fill_writes        (fill_writes),
      .fill_retry         (fill_retry),
      // no miss entry reopens here, so batch members never wait and every batch is dropped
      .batch_open         (),
      .batch_ready        ('1),
      .batch_drop         ('1),
      .batch_close        (),
      .batch_close_idx    (),
      .walk               (walk_if.pipe),
      .da_cmd             (da_if.pipe),
      .da_merge           (merge_if.pipe),
      .mshr_cmd           (mshr_if.pipe),
      .wbb_alloc          (wbb_if.pipe),
      .cfg                (cfg_if.dst),
      .walk_base          (walk_base),
      .walk_limit         (walk_limit),
      .walk_buckets       (walk_buckets),
      .walk_result_valid  (walk_result_valid),
      .walk_result_replay (walk_result_replay),
      .walk_evicting      (walk_evicting),
      .ack_valid          (ack_valid),
      .ack                (ack),
      .read_credit_return (read_credit_return),
      .ack_credit_return  (ack_credit_return),
      .read_take          (),
      .read_take_port     (),
      .read_cancel        (),
      .read_cancel_port   (),
      .read_room          ('1),
      .merge_retire_valid (merge_retire_valid),
      .merge_retire_bucket(merge_retire_bucket),
      .event_pulse        (event_pulse),
      .busy               (busy)
  );

  // bookkeeping
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cyc = 0;
  int unsigned last_progress = 0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  task automatic expect_true(logic cond, string what);
    checks++;
    if (!cond) begin
      fail(what);
    end
  endtask

  // memory image, and the image that upstream has been promised
  line_data_t mem[line_addr_t];
  line_data_t golden[line_addr_t];

  function automatic line_data_t mem_init(line_addr_t line);
    line_data_t value;
    for (int i = 0; i < LINE_W / 32; i++) begin
      value[i*32+:32] = 32'(line) * 32'h9E3779B1 + 32'(i);
    end
    return value;
  endfunction

  function automatic line_data_t mem_read(line_addr_t line);
    return mem.exists(line) ? mem[line] : mem_init(line);
  endfunction

  function automatic line_data_t golden_read(line_addr_t line);
    return golden.exists(line) ? golden[line] : mem_init(line);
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

  // requests in flight, keyed by an id spread over port, slot and txn
  typedef struct {
    logic is_read;
    line_addr_t line;
    line_mask_t mask;
    line_data_t data;
    line_data_t expect_data;
    bucket_t bucket;
    part_t part;
  } request_t;

  request_t requests[int];
  int unsigned next_uid = 0;
  int unsigned issued = 0;
  int unsigned completed = 0;

  function automatic int uid_of(line_req_t req);
    return int'({req.port, req.slot, req.txn});
  endfunction

  task automatic complete_read(int uid, line_data_t data, logic error, string where);
    if (!requests.exists(uid)) begin
      fail($sformatf("%s: unknown read %0d", where, uid));
      return;
    end
    if (!error) begin
      expect_true(data == requests[uid].expect_data, $sformatf(
                  "%s: read data of line %h", where, requests[uid].line));
    end
    requests.delete(uid);
    completed++;
    last_progress = cyc;
  endtask

  // reference tag state
  logic ref_valid[SETS][NUM_WAYS];
  logic ref_dirty[SETS][NUM_WAYS];
  logic [TAG_W-1:0] ref_tag[SETS][NUM_WAYS];
  logic [PLRU_W-1:0] ref_plru[SETS];

  // tree of 12 leaves: root halves 0-5 / 6-11, then threes, then one against a pair.
  // A bit steers the victim walk, 0 to the lower ways, and a touch points it away.
  function automatic logic [PLRU_W-1:0] ref_touch(logic [PLRU_W-1:0] bits, int way);
    int three = way / 3;
    int member = way % 3;
    bits[0] = (way <= 5);
    if (three <= 1) begin
      bits[1] = (three == 0);
    end else begin
      bits[2] = (three == 2);
    end
    bits[3+2*three] = (member == 0);
    if (member == 1) begin
      bits[4+2*three] = 1'b1;
    end else if (member == 2) begin
      bits[4+2*three] = 1'b0;
    end
    return bits;
  endfunction

  function automatic int ref_victim(logic [PLRU_W-1:0] bits, way_mask_t allowed);
    logic lower;
    logic upper;
    int   three;
    int   base;
    lower = |allowed[5:0];
    upper = |allowed[11:6];
    if (upper && (bits[0] || !lower)) begin
      lower = |allowed[8:6];
      upper = |allowed[11:9];
      three = (upper && (bits[2] || !lower)) ? 3 : 2;
    end else begin
      lower = |allowed[2:0];
      upper = |allowed[5:3];
      three = (upper && (bits[1] || !lower)) ? 1 : 0;
    end
    base = three * 3;
    if (allowed[base] && (!bits[3+2*three] || !(allowed[base+1] || allowed[base+2]))) begin
      return base;
    end
    if (allowed[base+1] && (!bits[4+2*three] || !allowed[base+2])) begin
      return base + 1;
    end
    return base + 2;
  endfunction

  function automatic int ref_lookup(line_addr_t line);
    int set = int'(line[SET_W-1:0]);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (ref_valid[set][w] && ref_tag[set][w] == line[LINE_ADDR_W-1:SET_W]) begin
        return w;
      end
    end
    return -1;
  endfunction

  // locks of clean lines under a partial write, with the index that the command names
  typedef struct {
    line_addr_t line;
    int set;
    int way;
    int idx;
    logic released;
    int unsigned release_cycle;
    logic waiting;
    int unsigned waiting_cycle;
    int unsigned made_cycle;
  } lock_t;

  lock_t locks[$];

  function automatic logic line_locked(line_addr_t line);
    foreach (locks[i]) begin
      if (locks[i].line == line && !locks[i].released) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the pipe saw the locks of stage 4, two cycles before its outputs are checked
  function automatic way_mask_t locked_ways_seen(int set);
    way_mask_t ways = '0;
    foreach (locks[i]) begin
      if (locks[i].set == set && (!locks[i].released || locks[i].release_cycle + 3 > cyc)) begin
        ways[locks[i].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  // locks that wait for the re-run of a failed merge, as stage 4 saw them
  function automatic way_mask_t waiting_ways_seen(int set);
    way_mask_t ways = '0;
    foreach (locks[i]) begin
      if (locks[i].set == set && !locks[i].released && locks[i].waiting &&
          locks[i].waiting_cycle + 3 <= cyc) begin
        ways[locks[i].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  // a new lock names no lock that is still held
  task automatic add_lock(line_addr_t line, int set, int way);
    int idx = int'(da_if.cmd.lock_idx);
    foreach (locks[i]) begin
      expect_true(locks[i].released || locks[i].idx != idx, $sformatf(
                  "lock of line %h names lock %0d of line %h", line, idx, locks[i].line));
    end
    locks.push_back('{line, set, way, idx, 1'b0, 0, 1'b0, 0, cyc});
  endtask

  task automatic drop_lock(line_addr_t line);
    for (int i = locks.size() - 1; i >= 0; i--) begin
      if (locks[i].line == line) begin
        locks.delete(i);
      end
    end
  endtask

  // merges that failed on an uncorrectable word and must run again
  line_req_t ecc_pending[$];

  // configuration, with the copy that stage 4 read, which stage 3 took a cycle before
  way_mask_t cfg_mask[NUM_PARTITIONS];
  logic [NUM_BUCKETS-1:0] cfg_draining;
  way_mask_t seen_mask[NUM_PARTITIONS];
  logic [NUM_BUCKETS-1:0] seen_draining;
  way_mask_t taken_mask[NUM_PARTITIONS];
  logic [NUM_BUCKETS-1:0] taken_draining;

  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_if.alloc_mask[p] = cfg_mask[p];
    end
    cfg_if.draining = cfg_draining;
    cfg_if.rsv_enable = '0;
    cfg_if.drain_share_enable = 1'b0;
    cfg_if.drain_share = '0;
    cfg_if.drain_reserve = '0;
    cfg_if.slice_draining = '0;
  end

  function automatic logic no_alloc_seen(part_t part, bucket_t bucket);
    return (seen_mask[part] == '0) || seen_draining[bucket];
  endfunction

  // MSHR stand-in
  typedef struct {
    logic valid;
    line_addr_t line;
    logic install;
    logic has_read;
    int targets;
    int read_uid[$];
    logic fill_sent;
    logic presented;
    logic fetched;
    int unsigned ready_cycle;
    logic error;
    logic dirty;
    line_mask_t wmask;
    line_data_t buffer;
    part_t part;
    bucket_t bucket;
    logic done;
    int unsigned free_cycle;
  } mshr_t;

  mshr_t mshr[MSHR_ENTRIES];
  int mshr_cap = MSHR_ENTRIES;
  int fetch_delay_min = 4;
  int fetch_delay_max = 40;
  int fill_idx = -1;
  int error_rate = 0;
  logic fetch_hold = 1'b0;

  function automatic int mshr_find(line_addr_t line);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr[i].valid && mshr[i].line == line) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int mshr_used();
    int used = 0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      used += int'(mshr[i].valid);
    end
    return used;
  endfunction

  function automatic int mshr_free_idx();
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (!mshr[i].valid) begin
        return i;
      end
    end
    return 0;
  endfunction

  task automatic clear_mshr(int i);
    mshr[i].valid = 1'b0;
    mshr[i].line = '0;
    mshr[i].install = 1'b0;
    mshr[i].has_read = 1'b0;
    mshr[i].targets = 0;
    mshr[i].read_uid.delete();
    mshr[i].fill_sent = 1'b0;
    mshr[i].presented = 1'b0;
    mshr[i].fetched = 1'b0;
    mshr[i].ready_cycle = 0;
    mshr[i].error = 1'b0;
    mshr[i].dirty = 1'b0;
    mshr[i].wmask = '0;
    mshr[i].buffer = '0;
    mshr[i].part = '0;
    mshr[i].bucket = '0;
    mshr[i].done = 1'b0;
    mshr[i].free_cycle = 0;
  endtask

  function automatic logic read_merge_ok(int i);
    return !mshr[i].presented && mshr[i].targets < MSHR_TARGETS;
  endfunction

  function automatic logic write_merge_ok(int i);
    return !mshr[i].presented && !mshr[i].has_read && mshr[i].targets < MSHR_TARGETS;
  endfunction

  // write-back buffer stand-in
  typedef struct {
    logic valid;
    line_addr_t line;
    logic data_ready;
    int retire;
    line_mask_t strobe;
    line_data_t data;
    int unsigned order;
    logic walk;
  } wbb_t;

  wbb_t wbb[WBB_ENTRIES];
  int wbb_cap = WBB_ENTRIES;
  // the pipe sees a new cap a few cycles late
  int wbb_cap_before = WBB_ENTRIES;
  int unsigned wbb_cap_cycle = 0;
  // the pipe sees the walker slots' entries a cycle late, and decides a cycle before stage 5
  int walk_held_seen[3] = '{0, 0, 0};
  int unsigned wbb_order = 0;
  int wbb_take_rate = 50;

  // A walker slot's k-th write-back takes the k-th free entry, as the buffer hands them out.
  logic [WBB_ENTRIES-1:0] wbb_free_vec;

  always_comb begin
    int rank;
    int seen;
    rank = 0;
    for (int e = 0; e < RSV_ROW_ENTRIES; e++) begin
      wbb_if.walk_idx[e] = '0;
      if (wbb_if.walk_mask[e]) begin
        seen = 0;
        for (int i = 0; i < WBB_ENTRIES; i++) begin
          if (wbb_free_vec[i]) begin
            if (seen == rank) begin
              wbb_if.walk_idx[e] = WBB_IDX_W'(i);
            end
            seen++;
          end
        end
        rank++;
      end
    end
  end

  function automatic int wbb_walk_held();
    int held = 0;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      held += int'(wbb[i].valid && wbb[i].walk);
    end
    return held;
  endfunction

  function automatic int walk_held_recent();
    int held = wbb_walk_held();
    foreach (walk_held_seen[i]) begin
      held = (walk_held_seen[i] > held) ? walk_held_seen[i] : held;
    end
    return held;
  endfunction

  function automatic int wbb_used();
    int used = 0;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      used += int'(wbb[i].valid);
    end
    return used;
  endfunction

  function automatic logic wbb_holds(line_addr_t line);
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (wbb[i].valid && wbb[i].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the memory port takes the entries of a line in allocation order
  function automatic logic wbb_youngest(int idx);
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (wbb[i].valid && wbb[i].line == wbb[idx].line && wbb[i].order > wbb[idx].order) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int wbb_free_idx();
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (!wbb[i].valid) begin
        return i;
      end
    end
    return 0;
  endfunction

  // data array stand-in: in-order queue per bank
  line_data_t da_store[SETS][NUM_WAYS];
  da_cmd_t bank_queue[DA_BANKS][$];
  int ecc_rate = 0;
  int bank_rate = 60;
  int read_credit_delay[$];
  int ack_credit_delay[$];

  // event counts
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned evictions = 0;
  int unsigned reruns = 0;
  int unsigned write_throughs = 0;
  int unsigned fills_kept_out = 0;
  int unsigned merges = 0;
  int unsigned fill_retries = 0;
  int unsigned fills_given_up = 0;
  int unsigned fills_waited = 0;
  int unsigned full_merges = 0;
  int unsigned drain_hits = 0;
  int unsigned drain_updates = 0;
  int unsigned drain_throughs = 0;
  int unsigned wt_merges = 0;


  // walker slots: one in flight, its outcome seen at stage 5
  logic walking = 1'b0;
  logic walk_pending = 1'b0;
  walk_slot_t walk_cur;
  int walk_writebacks[$];
  line_addr_t walk_wb_line[$];
  int unsigned walk_passes = 0;
  int unsigned walk_lock_replays = 0;
  int unsigned walk_room_replays = 0;
  int unsigned walk_other_replays = 0;
  int unsigned walk_evictions = 0;
  int unsigned walk_invalidated = 0;
  int unsigned walk_cleaned = 0;
  int unsigned mshr_busy_cycle[SETS];
  int unsigned install_cycle[SETS];
  logic unit_model_valid = 1'b0;
  int unit_model_group = 0;

  function automatic logic walk_filter_covers(walk_slot_t slot, line_addr_t line);
    unique case (slot.filter)
      WFILT_RANGE: return (line >= walk_base) && (line <= walk_limit);
      WFILT_BUCKET: return walk_buckets[bucket_of(line)];
      default: return 1'b1;
    endcase
  endfunction

  // a miss entry of a covered line of the set that has stopped gathering and will install
  function automatic logic walk_mshr_busy(int set);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr[i].valid && int'(mshr[i].line[SET_W-1:0]) == set && mshr[i].install &&
          walk_filter_covers(walk_cur, mshr[i].line) &&
          (mshr[i].presented || mshr[i].targets >= int'(MSHR_TARGETS))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // any lock, for a reserve-row slot, whose row spans four sets
  function automatic logic walk_any_locked();
    foreach (locks[i]) begin
      if (!locks[i].released || locks[i].release_cycle + 4 > cyc) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // locks of covered lines of the set made before the slot's stage 4 pass and not yet released
  function automatic logic walk_set_locked(int set, logic strict);
    foreach (locks[i]) begin
      if (locks[i].set == set && walk_filter_covers(walk_cur, locks[i].line) && (strict ? (!locks[i].released && locks[i].made_cycle + 1 < cyc) :
                                           (!locks[i].released || locks[i].release_cycle + 4 > cyc))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic observe_walk_result();
    int set = int'(walk_cur.set[SET_W-1:0]);
    int wanted = 0;
    int bank_need[DA_BANKS];
    logic[NUM_WAYS-1:0] covered;
    walk_pending = 1'b0;
    bank_need[0] = 0;
    bank_need[1] = 0;
    covered = '0;
    if (!walk_cur.rsv_row) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        covered[w] = ref_valid[set][w] &&
            walk_filter_covers(walk_cur, {ref_tag[set][w], SET_W'(set)});
        if (covered[w] && ref_dirty[set][w]) begin
          wanted++;
          bank_need[w%2] = 1;
        end
      end
    end
    if (walk_result_replay) begin
      walk_replayed = walk_cur;
      walk_redo = 1'b1;
      // a replay needs a reason: a locked line, a busy miss entry, or too little room
      expect_true(!walk_cur.rsv_row || walk_any_locked(), "reserve-row slot replayed without a lock");
      expect_true(!da_if.valid && !wbb_if.valid && !mshr_if.valid && !ack_valid,
                  "replayed walker slot issued commands");
      if (walk_cur.rsv_row || walk_set_locked(set, 1'b0)) begin
        walk_lock_replays++;
      end else if (cyc - install_cycle[set] <= 2) begin
        // an install into the set right ahead of the slot changed a tag that it filtered
        walk_other_replays++;
      end else if (wbb_cap - wbb_used() < wanted + 2 ||
                   walk_held_recent() + wanted > int'(WBB_WALK_CAP) ||
                   (cyc - wbb_cap_cycle <= 4 && wbb_cap_before - wbb_used() < wanted + 2) ||
                   bank_queue[0].size() + bank_need[0] + 2 > BANK_DEPTH ||
                   bank_queue[1].size() + bank_need[1] + 2 > BANK_DEPTH) begin
        walk_room_replays++;
      end else begin
        // the pipe sees the MSHR status a few cycles late
        expect_true(cyc - mshr_busy_cycle[set] <= 5, $sformatf(
                    "walker slot of set %0d replayed without cause", set));
        walk_other_replays++;
      end
      return;
    end
    // a reserve-row slot touches no normal way, so the locks of the normal set do not hold it back
    expect_true(walk_cur.rsv_row || !walk_set_locked(set, 1'b1), $sformatf(
                "walker slot of set %0d passed while a line of the set is locked", set));
    walk_passes++;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (covered[w]) begin
        if (ref_dirty[set][w]) begin
          walk_writebacks.push_back(w);
          walk_wb_line.push_back({ref_tag[set][w], SET_W'(set)});
        end
        ref_dirty[set][w] = 1'b0;
        walk_cleaned++;
        if (walk_cur.op == WALK_CLEAN_INV) begin
          ref_valid[set][w] = 1'b0;
          walk_invalidated++;
        end
      end
    end
    // the unit lock runs from the first normal set of a group to its reserve row
    if (walk_cur.rsv_row) begin
      unit_model_valid = 1'b0;
    end else if ((set >> (SET_W - 2)) == 0) begin
      unit_model_valid = 1'b1;
      unit_model_group = set % (int'(SETS) / 4);
    end
  endtask

  // A passing slot with dirty lines sends one walk command with its dirty ways, and takes all its
  // write-back entries in the same cycle.
  task automatic observe_walk_writeback_first();
    logic [RSV_ROW_ENTRIES-1:0] mask;
    line_addr_t lines[RSV_ROW_ENTRIES];
    wbb_idx_t slot_idx[RSV_ROW_ENTRIES];
    da_cmd_t cmd;
    int rank;
    if (walk_writebacks.size() == 0) begin
      expect_true(!da_if.valid && !wbb_if.valid && !wbb_if.walk_valid && !mshr_if.valid && !ack_valid,
                  "walker slot without write-backs issued commands");
      return;
    end
    mask = '0;
    while (walk_writebacks.size() != 0) begin
      int way;
      way = walk_writebacks.pop_front();
      mask[way] = 1'b1;
      lines[way] = walk_wb_line.pop_front();
    end
    cmd = da_if.cmd;
    expect_true(da_if.valid && cmd.op == DA_WALK && cmd.set == set_idx_t'(walk_cur.set) &&
                cmd.walk_rsv == walk_cur.rsv_row && cmd.walk_mask == mask,
                $sformatf("walk command of set %0d, dirty ways %h", walk_cur.set, mask));
    expect_true(wbb_if.walk_valid && !wbb_if.valid && wbb_if.walk_mask == mask,
                "walker write-backs taken in one cycle");
    expect_true(!mshr_if.valid && !ack_valid && !fill_if.done_valid, "extra commands in a walk");
    rank = 0;
    for (int w = 0; w < RSV_ROW_ENTRIES; w++) begin
      if (mask[w]) begin
        int idx;
        idx = wbb_free_idx();
        expect_true(cmd.walk_wbb[w] == wbb_idx_t'(idx) && wbb_if.walk_idx[w] == wbb_idx_t'(idx),
                    $sformatf("walker write-back entry of way %0d", w));
        expect_true(wbb_if.walk_lines[w] == lines[w], $sformatf("walker write-back of line %h", lines[w]));
        wbb[idx].valid = 1'b1;
        wbb[idx].line = lines[w];
        wbb[idx].data_ready = 1'b0;
        wbb[idx].retire = 0;
        wbb[idx].strobe = '1;
        wbb[idx].data = '0;
        wbb[idx].order = wbb_order++;
        wbb[idx].walk = 1'b1;
        walk_evictions++;
        rank++;
      end
    end
    expect_true(wbb_walk_held() <= int'(WBB_WALK_CAP), "walker slots hold more than their cap");
    for (int b = 0; b < DA_BANKS; b++) begin
      logic [RSV_ROW_ENTRIES-1:0] bank_ways;
      bank_ways = '0;
      for (int w = b; w < RSV_ROW_ENTRIES; w += DA_BANKS) begin
        bank_ways[w] = 1'b1;
      end
      if ((mask & bank_ways) != '0) begin
        expect_true(bank_queue[b].size() < BANK_DEPTH, "bank queue overrun");
        bank_queue[b].push_back(cmd);
      end
    end
    last_progress = cyc;
  endtask

  // stage 5 observation
  task automatic observe_outputs();
    logic f;
    logic d;
    logic m;
    logic w;
    logic a;
    logic [NUM_EVENTS-1:0] expect_events;
    f = fill_if.done_valid;
    d = da_if.valid;
    m = mshr_if.valid;
    w = wbb_if.valid;
    a = ack_valid;
    expect_events = '0;

    if (walk_result_valid && walking) begin
      observe_walk_result();
      if (!walk_result_replay) begin
        observe_walk_writeback_first();
      end
    end else if (fill_retry) begin
      // a fill whose victim choice went stale is presented again
      int idx = int'(fill_if.done_idx);
      expect_true(
          mshr[idx].valid && mshr[idx].fill_sent && !mshr[idx].done && !f && !d && !m && !w && !a,
          "fill sent back");
      mshr[idx].fill_sent = 1'b0;
      fill_retries++;
      if ((seen_mask[mshr[idx].part] & ~locked_ways_seen(
              int'(mshr[idx].line[SET_W-1:0])
          )) == '0) begin
        fills_waited++;
      end
    end else if (f) begin
      observe_fill(expect_events);
    end else if (d) begin
      observe_hit(expect_events);
    end else if (m) begin
      observe_miss(expect_events);
    end else if (w) begin
      observe_write_through(expect_events);
    end else begin
      expect_true(!a, "ack without an operation");
    end

    expect_true(event_pulse[EVT_DIRECT_HIT] == expect_events[EVT_DIRECT_HIT], "hit event");
    expect_true(event_pulse[EVT_MISS] == expect_events[EVT_MISS], "miss event");
    expect_true(event_pulse[EVT_EVICT] == expect_events[EVT_EVICT], "evict event");
  endtask

  task automatic push_bank(da_cmd_t cmd);
    int bank = int'(cmd.way[0]);
    expect_true(bank_queue[bank].size() < BANK_DEPTH, "bank queue overrun");
    bank_queue[bank].push_back(cmd);
  endtask

  task automatic wbb_take_alloc(wbb_alloc_t alloc);
    int idx = wbb_free_idx();
    expect_true(!wbb[idx].valid, "allocation of a busy write-back entry");
    wbb[idx].valid = 1'b1;
    wbb[idx].line = alloc.line;
    wbb[idx].data_ready = alloc.data_valid;
    wbb[idx].retire = int'(alloc.retire_count);
    wbb[idx].strobe = alloc.strobe;
    wbb[idx].data = alloc.data;
    wbb[idx].order = wbb_order++;
    wbb[idx].walk = 1'b0;
  endtask

  task automatic observe_fill(inout logic [NUM_EVENTS-1:0] expect_events);
    int idx = int'(fill_if.done_idx);
    int set;
    way_mask_t allowed;
    logic install;
    int victim;
    line_addr_t line;
    if (!mshr[idx].valid || !mshr[idx].fill_sent || mshr[idx].done) begin
      fail($sformatf("fill done for idle entry %0d", idx));
      return;
    end
    line = mshr[idx].line;
    set = int'(line[SET_W-1:0]);
    allowed = seen_mask[mshr[idx].part] & ~locked_ways_seen(set);
    install = mshr[idx].install && !seen_draining[mshr[idx].bucket] && !mshr[idx].error &&
        (allowed != '0);
    // with every allowed way locked, a fill waits for the locks that end on their own
    if (mshr[idx].install && !seen_draining[mshr[idx].bucket] && !mshr[idx].error &&
        (seen_mask[mshr[idx].part] != '0) && (allowed == '0)) begin
      expect_true((seen_mask[mshr[idx].part] & locked_ways_seen(set) & ~waiting_ways_seen(set
                  )) == '0, $sformatf("fill of line %h left out while a lock ends on its own", line
                  ));
      fills_given_up++;
    end
    expect_true(fill_if.done_installed == install, $sformatf("install decision of line %h", line));
    expect_true(!mshr_if.valid && !ack_valid, "fill with MSHR command or ack");
    expect_true(ref_lookup(line) < 0, "fill of a line already present");
    if (install) begin
      victim = -1;
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        if (allowed[w] && !ref_valid[set][w]) begin
          victim = w;
        end
      end
      if (victim < 0) begin
        victim = ref_victim(ref_plru[set], allowed);
      end
      expect_true(da_if.valid && int'(da_if.cmd.way) == victim && int'(da_if.cmd.set) == set,
                  $sformatf("victim of line %h: got %0d want %0d", line, da_if.cmd.way, victim));
      if (ref_valid[set][victim] && ref_dirty[set][victim]) begin
        expect_true(da_if.cmd.op == DA_EVICT_WRITE, "dirty victim needs DA_EVICT_WRITE");
        expect_true(
            wbb_if.valid && wbb_if.alloc.writeback && !wbb_if.alloc.data_valid &&
                        wbb_if.alloc.line == {ref_tag[set][victim], SET_W'(set)} &&
                        da_if.cmd.wbb == wbb_if.alloc_idx && wbb_if.alloc.retire_count == '0,
            "write-back of the dirty victim");
      end else begin
        expect_true(da_if.cmd.op == DA_WRITE && !wbb_if.valid, "clean victim is overwritten");
      end
      expect_events[EVT_EVICT] = ref_valid[set][victim];
      evictions += int'(ref_valid[set][victim]);
      expect_true(da_if.cmd.req.data == mshr[idx].buffer, "fill data");
      if (wbb_if.valid) begin
        wbb_take_alloc(wbb_if.alloc);
      end
      push_bank(da_if.cmd);
      install_cycle[set] = cyc;
      ref_valid[set][victim] = 1'b1;
      ref_dirty[set][victim] = mshr[idx].dirty;
      ref_tag[set][victim] = line[LINE_ADDR_W-1:SET_W];
      ref_plru[set] = ref_touch(ref_plru[set], victim);
    end else begin
      expect_true(!da_if.valid, "non-installing fill writes the array");
      fills_kept_out++;
      if (mshr[idx].error ? (mshr[idx].wmask != '0) : mshr[idx].dirty) begin
        expect_true(
            wbb_if.valid && wbb_if.alloc.data_valid && wbb_if.alloc.line == line &&
                        wbb_if.alloc.strobe == (mshr[idx].error ? mshr[idx].wmask : '1) &&
                        wbb_if.alloc.data == mshr[idx].buffer &&
                        wbb_if.alloc.bucket == mshr[idx].bucket &&
                        int'(wbb_if.alloc.retire_count) ==
                        mshr[idx].targets - mshr[idx].read_uid.size(),
            "write-through of a non-installing fill");
        if (wbb_if.valid) begin
          wbb_take_alloc(wbb_if.alloc);
        end
      end else begin
        expect_true(!wbb_if.valid, "write-back buffer use of a clean fill");
      end
    end
    mshr[idx].done = 1'b1;
    mshr[idx].free_cycle = cyc + 2 + mshr[idx].targets;
    foreach (mshr[idx].read_uid[i]) begin
      complete_read(mshr[idx].read_uid[i], mshr[idx].buffer, mshr[idx].error, "fill answer");
    end
  endtask

  // A write hit to a draining bucket is written through, and the line stays valid and becomes
  // clean. A full write, or a partial write to a clean line, gives memory the written bytes. A
  // partial write to a dirty line merges in the array, which sends the merged line.
  task automatic observe_drain_hit(int uid, inout logic [NUM_EVENTS-1:0] expect_events);
    request_t r = requests[uid];
    int set = int'(r.line[SET_W-1:0]);
    int way = ref_lookup(r.line);
    logic full;
    logic whole;
    if (way < 0) begin
      fail("draining write hit on an absent line");
      return;
    end
    full  = &r.mask;
    whole = ref_dirty[set][way] && !full;
    expect_true(no_alloc_seen(r.part, r.bucket) && seen_draining[r.bucket],
                "write hit written through outside a drain");
    expect_true(!line_locked(r.line) && mshr_find(r.line) < 0, "write-through of a busy line");
    expect_true(
        wbb_if.valid && wbb_if.alloc.line == r.line && wbb_if.alloc.strobe == r.mask &&
                    wbb_if.alloc.data == r.data && !wbb_if.alloc.writeback &&
                    wbb_if.alloc.retire_count == RETIRE_COUNT_W'(full) &&
                    wbb_if.alloc.bucket == r.bucket && wbb_if.alloc.data_valid == !whole &&
                    (full || !wbb_if.merge),
        $sformatf("write-through of draining write hit %h", r.line));
    expect_true(
        da_if.valid && da_if.cmd.op == (full ? DA_WRITE : DA_MERGE) &&
                    int'(da_if.cmd.way) == way && int'(da_if.cmd.set) == set &&
                    da_if.cmd.line_clean == (!full && !whole) && da_if.cmd.through == whole &&
                    da_if.cmd.req.data == r.data && da_if.cmd.req.mask == r.mask &&
                    (!whole || da_if.cmd.wbb == wbb_if.alloc_idx),
        "array update of the line under a draining write");
    expect_true(!mshr_if.valid && ack_valid && ack.retire == whole && int'(ack.rsp.txn) == uid % 64 &&
                int'(ack.rsp.port) == (uid >> 12), "draining write hit ack");
    expect_events[EVT_DIRECT_HIT] = 1'b1;
    hits++;
    drain_hits++;
    if (wbb_if.merge) begin
      int target = int'(wbb_if.merge_idx);
      expect_true(wbb[target].valid && wbb[target].line == r.line && wbb_youngest(target) &&
                  wbb[target].retire > 0 && wbb[target].retire < 7,
                  $sformatf("merge of a draining write hit of line %h", r.line));
      wbb[target].retire++;
      wbb[target].data = merge_bytes(wbb[target].data, r.data, r.mask);
      wbb[target].strobe |= r.mask;
      wt_merges++;
    end else begin
      wbb_take_alloc(wbb_if.alloc);
    end
    push_bank(da_if.cmd);
    if (whole) begin
      drain_throughs++;
    end else if (!full) begin
      add_lock(r.line, set, way);
    end
    drain_updates++;
    ref_dirty[set][way] = 1'b0;
    ref_plru[set] = ref_touch(ref_plru[set], way);
    requests.delete(uid);
    completed++;
    ack_credit_delay.push_back(1 + $urandom_range(0, 3));
    last_progress = cyc;
  endtask

  task automatic observe_hit(inout logic [NUM_EVENTS-1:0] expect_events);
    line_req_t req = da_if.cmd.req;
    int uid = uid_of(req);
    int set = int'(req.line[SET_W-1:0]);
    int way = ref_lookup(req.line);
    if (!requests.exists(uid)) begin
      fail($sformatf("array command for unknown request %0d", uid));
      return;
    end
    if (!requests[uid].is_read && seen_draining[req.bucket]) begin
      observe_drain_hit(uid, expect_events);
      return;
    end
    expect_true(way >= 0 && int'(da_if.cmd.way) == way && int'(da_if.cmd.set) == set, $sformatf(
                "hit of line %h in way %0d, reference way %0d", req.line, da_if.cmd.way, way));
    if (way < 0) begin
      return;
    end
    expect_true(!line_locked(req.line), "hit on a locked line");
    expect_true(mshr_find(req.line) < 0, "hit while an MSHR holds the line");
    expect_true(!mshr_if.valid && !wbb_if.valid && !fill_if.done_valid, "extra commands on a hit");
    expect_events[EVT_DIRECT_HIT] = 1'b1;
    hits++;
    if (requests[uid].is_read) begin
      expect_true(da_if.cmd.op == DA_READ && !ack_valid, "read hit command");
    end else if (&requests[uid].mask) begin
      expect_true(da_if.cmd.op == DA_WRITE && ack_valid && ack.retire, "full write hit command");
    end else begin
      expect_true(
          da_if.cmd.op == DA_MERGE && da_if.cmd.line_clean == !ref_dirty[set][way] &&
                      ack_valid && ack.retire == ref_dirty[set][way],
          "partial write hit command");
      if (!ref_dirty[set][way]) begin
        add_lock(req.line, set, way);
      end
    end
    if (!requests[uid].is_read) begin
      expect_true(ack_valid && ack.rsp.kind == LRSP_WRITE && ack.rsp.txn == req.txn, "write ack");
      ref_dirty[set][way] = 1'b1;
      requests.delete(uid);
      completed++;
      ack_credit_delay.push_back(1 + $urandom_range(0, 3));
    end
    push_bank(da_if.cmd);
    ref_plru[set] = ref_touch(ref_plru[set], way);
  endtask

  task automatic observe_miss(inout logic [NUM_EVENTS-1:0] expect_events);
    mshr_cmd_t cmd = mshr_if.cmd;
    line_req_t req = cmd.req;
    int uid = uid_of(req);
    int entry = mshr_find(req.line);
    logic is_rerun;
    logic fetch;
    int idx;
    is_rerun = !ack_valid && (req.op != LREQ_READ);
    expect_true(!da_if.valid && !wbb_if.valid, "extra commands on a miss");
    if (is_rerun) begin
      // the failed merge goes to memory as a miss after its way is invalidated
      int way;
      int set = int'(req.line[SET_W-1:0]);
      expect_true(ecc_pending.size() > 0 && ecc_pending[0] == req, "re-run of a failed merge");
      if (ecc_pending.size() > 0) begin
        void'(ecc_pending.pop_front());
      end
      way = ref_lookup(req.line);
      expect_true(way >= 0, "failed merge target is present");
      if (way >= 0) begin
        ref_valid[set][way] = 1'b0;
      end
      drop_lock(req.line);
      reruns++;
      expect_true(cmd.alloc && cmd.install && entry < 0 && !no_alloc_seen(req.part, req.bucket),
                  "re-run allocates");
    end else begin
      if (!requests.exists(uid)) begin
        fail($sformatf("MSHR command for unknown request %0d", uid));
        return;
      end
      expect_true(ref_lookup(req.line) < 0, $sformatf("miss on present line %h", req.line));
      expect_true(!line_locked(req.line), "miss on a locked line");
      expect_events[EVT_MISS] = 1'b1;
      misses++;
      if (entry >= 0) begin
        expect_true(!cmd.alloc && int'(cmd.idx) == entry, "merge into the entry of the line");
        merges++;
        expect_true(req.op == LREQ_READ ? read_merge_ok(entry) : write_merge_ok(entry),
                    "merge into an entry that does not take it");
        full_merges += int'(mshr_used() == int'(MSHR_ENTRIES));
      end else begin
        expect_true(cmd.alloc, "allocation for a line without entry");
        fetch = (req.op == LREQ_READ) || !(&req.mask);
        expect_true(!(fetch && wbb_holds(req.line)), "fetch while the line waits in the buffer");
        if (req.op == LREQ_READ) begin
          expect_true(cmd.install == !no_alloc_seen(req.part, req.bucket), "install flag");
        end else begin
          expect_true(cmd.install && !no_alloc_seen(req.part, req.bucket),
                      "write miss allocates only where it may install");
        end
      end
      if (req.op != LREQ_READ) begin
        expect_true(ack_valid && !ack.retire && ack.rsp.txn == req.txn, "write miss ack");
        ack_credit_delay.push_back(1 + $urandom_range(0, 3));
      end else begin
        expect_true(!ack_valid, "ack for a read");
      end
    end

    if (cmd.alloc) begin
      expect_true(cmd.idx == mshr_if.alloc_idx, "MSHR allocation index");
      idx = int'(mshr_if.alloc_idx);
      expect_true(!mshr[idx].valid, "allocation of a busy MSHR entry");
      clear_mshr(idx);
      mshr[idx].valid = 1'b1;
      mshr[idx].line = req.line;
      mshr[idx].install = cmd.install;
      mshr[idx].part = req.part;
      mshr[idx].bucket = req.bucket;
      mshr[idx].fetched = (req.op != LREQ_READ) && (&req.mask);
      mshr[idx].ready_cycle = cyc + $urandom_range(fetch_delay_min, fetch_delay_max);
    end else begin
      idx = int'(cmd.idx);
    end
    if (idx < 0 || idx >= int'(MSHR_ENTRIES) || !mshr[idx].valid) begin
      return;
    end
    mshr[idx].targets++;
    if (req.op == LREQ_READ) begin
      mshr[idx].has_read = 1'b1;
      mshr[idx].read_uid.push_back(uid);
    end else begin
      mshr[idx].dirty  = 1'b1;
      mshr[idx].buffer = merge_bytes(mshr[idx].buffer, req.data, req.mask);
      mshr[idx].wmask |= req.mask;
      if (!is_rerun) begin
        requests.delete(uid);
        completed++;
      end
    end
    last_progress = cyc;
  endtask

  task automatic observe_write_through(inout logic [NUM_EVENTS-1:0] expect_events);
    wbb_alloc_t alloc = wbb_if.alloc;
    int way;
    int set = int'(alloc.line[SET_W-1:0]);
    expect_true(alloc.data_valid && !alloc.writeback, "write-through allocation");
    way = ref_lookup(alloc.line);
    if (ack_valid) begin
      int uid = -1;
      // the ack names only port and transaction
      foreach (requests[key]) begin
        if (uid < 0 && !requests[key].is_read && requests[key].line == alloc.line &&
            (key >> 12) == int'(ack.rsp.port) && (key % 64) == int'(ack.rsp.txn)) begin
          uid = key;
        end
      end
      ack_credit_delay.push_back(1 + $urandom_range(0, 3));
      expect_true(uid >= 0, "write-through of a known write");
      if (uid < 0) begin
        return;
      end
      if (way >= 0) begin
        ack_credit_delay.pop_back();
        observe_drain_hit(uid, expect_events);
        return;
      end
      expect_true(way < 0 && mshr_find(alloc.line) < 0 && !line_locked(alloc.line),
                  "write-through of a line held elsewhere");
      expect_true(no_alloc_seen(requests[uid].part, requests[uid].bucket),
                  "write-through where the line may allocate");
      expect_true(
          alloc.strobe == requests[uid].mask && alloc.data == requests[uid].data &&
                      !ack.retire && alloc.bucket == requests[uid].bucket &&
                      alloc.retire_count == RETIRE_COUNT_W'(1),
          "write-through bytes, retired when the memory port takes them");
      expect_events[EVT_MISS] = 1'b1;
      misses++;
      write_throughs++;
      requests.delete(uid);
      completed++;
      if (wbb_if.merge) begin
        // the youngest entry of the line, a write-through not yet taken by the memory port
        int target = int'(wbb_if.merge_idx);
        expect_true(wbb[target].valid && wbb[target].line == alloc.line && wbb_youngest(target) &&
                    wbb[target].retire > 0 && wbb[target].retire < 7,
                    $sformatf("merge of a write-through of line %h", alloc.line));
        wbb[target].retire++;
        wbb[target].data = merge_bytes(wbb[target].data, alloc.data, alloc.strobe);
        wbb[target].strobe |= alloc.strobe;
        wt_merges++;
        last_progress = cyc;
        return;
      end
    end else begin
      expect_true(
          ecc_pending.size() > 0 && ecc_pending[0].line == alloc.line &&
                      alloc.strobe == ecc_pending[0].mask &&
                      alloc.bucket == ecc_pending[0].bucket &&
                      alloc.retire_count == RETIRE_COUNT_W'(1),
          "write-through of a failed merge");
      if (ecc_pending.size() > 0) begin
        expect_true(no_alloc_seen(ecc_pending[0].part, ecc_pending[0].bucket),
                    "re-run written through where it may allocate");
        void'(ecc_pending.pop_front());
      end
      if (way >= 0) begin
        ref_valid[set][way] = 1'b0;
      end
      drop_lock(alloc.line);
      reruns++;
    end
    wbb_take_alloc(alloc);
    last_progress = cyc;
  endtask

  // data array execution, at most one command per cycle
  task automatic run_array();
    int bank;
    da_cmd_t cmd;
    int set;
    int way;
    da_if.credit   <= '0;
    merge_if.valid <= 1'b0;
    if ($urandom_range(0, 99) >= bank_rate) begin
      return;
    end
    bank = $urandom_range(0, DA_BANKS - 1);
    if (bank_queue[bank].size() == 0) begin
      bank = 1 - bank;
    end
    if (bank_queue[bank].size() == 0) begin
      return;
    end
    cmd = bank_queue[bank].pop_front();
    set = int'(cmd.set);
    way = int'(cmd.way);
    da_if.credit[bank] <= 1'b1;
    case (cmd.op)
      DA_READ: begin
        complete_read(uid_of(cmd.req), da_store[set][way], 1'b0, "array read");
        read_credit_delay.push_back($urandom_range(0, 4));
      end
      DA_WRITE: da_store[set][way] = cmd.req.data;
      DA_EVICT: begin
        wbb[cmd.wbb].data = da_store[set][way];
        wbb[cmd.wbb].strobe = '1;
        wbb[cmd.wbb].data_ready = 1'b1;
      end
      // the bank reads its own dirty ways of a walk, from the array as the commands ahead left it
      DA_WALK: begin
        for (int w = bank; w < int'(NUM_WAYS); w += DA_BANKS) begin
          if (cmd.walk_mask[w]) begin
            wbb[cmd.walk_wbb[w]].data = da_store[set][w];
            wbb[cmd.walk_wbb[w]].data_ready = 1'b1;
          end
        end
      end
      DA_EVICT_WRITE: begin
        wbb[cmd.wbb].data = da_store[set][way];
        wbb[cmd.wbb].data_ready = 1'b1;
        da_store[set][way] = cmd.req.data;
      end
      DA_MERGE: begin
        da_merge_done_t done;
        done.lock_idx = cmd.lock_idx;
        done.set = cmd.set;
        done.way = cmd.way;
        done.req = cmd.req;
        done.replay = cmd.line_clean && ($urandom_range(0, 99) < ecc_rate);
        done.uncorrectable = done.replay;
        if (done.replay) begin
          ecc_pending.push_back(cmd.req);
        end else begin
          da_store[set][way] = merge_bytes(da_store[set][way], cmd.req.data, cmd.req.mask);
        end
        if (cmd.through) begin
          wbb[cmd.wbb].data = da_store[set][way];
          wbb[cmd.wbb].strobe = done.replay ? '0 : '1;
          wbb[cmd.wbb].data_ready = 1'b1;
        end
        foreach (locks[i]) begin
          if (cmd.line_clean && locks[i].line == cmd.req.line && !locks[i].released) begin
            expect_true(locks[i].idx == int'(cmd.lock_idx), $sformatf(
                        "merge of line %h names lock %0d, its lock is %0d", cmd.req.line, cmd.lock_idx,
                        locks[i].idx));
            if (done.replay) begin
              // the lock stays until the re-run passes
              locks[i].waiting = 1'b1;
              locks[i].waiting_cycle = cyc;
            end else begin
              locks[i].released = 1'b1;
              locks[i].release_cycle = cyc;
            end
          end
        end
        // only a merge that holds a lock reports
        merge_if.valid <= cmd.line_clean;
        merge_if.done  <= done;
      end
      default:  fail("unexpected array command");
    endcase
  endtask

  // the memory port takes write-back entries in allocation order
  task automatic run_wbb();
    int oldest = -1;
    if ($urandom_range(0, 99) >= wbb_take_rate) begin
      return;
    end
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (wbb[i].valid && (oldest < 0 || wbb[i].order < wbb[oldest].order)) begin
        oldest = i;
      end
    end
    if (oldest < 0 || !wbb[oldest].data_ready || wbb_if.claim[oldest]) begin
      return;
    end
    mem[wbb[oldest].line] =
        merge_bytes(mem_read(wbb[oldest].line), wbb[oldest].data, wbb[oldest].strobe);
    wbb[oldest].valid = 1'b0;
  endtask

  // fetches, fill presentation and release of answered entries
  task automatic run_mshr();
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr[i].valid && !mshr[i].fetched && !fetch_hold && cyc >= mshr[i].ready_cycle) begin
        mshr[i].fetched = 1'b1;
        mshr[i].error   = ($urandom_range(0, 99) < error_rate);
        mshr[i].buffer  = merge_bytes(mem_read(mshr[i].line), mshr[i].buffer, mshr[i].wmask);
      end
      if (mshr[i].valid && mshr[i].done && cyc >= mshr[i].free_cycle) begin
        mshr[i].valid = 1'b0;
      end
    end
    if (fill_if.valid && fill_if.ready) begin
      mshr[fill_idx].fill_sent = 1'b1;
      mshr[fill_idx].presented = 1'b1;
      fill_idx = -1;
    end
    if (fill_idx < 0) begin
      for (int i = 0; i < MSHR_ENTRIES; i++) begin
        if (fill_idx < 0 && mshr[i].valid && mshr[i].fetched && !mshr[i].fill_sent &&
            $urandom_range(
                0, 3
            ) != 0) begin
          fill_idx = i;
        end
      end
    end
  endtask

  task automatic drive_status();
    mshr_status_t [MSHR_ENTRIES-1:0] status;
    line_status_t [WBB_ENTRIES-1:0] wstatus;
    logic [WBB_ENTRIES-1:0] wopen;
    logic [WBB_ENTRIES-1:0] free_now;
    fill_t fill;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      status[i].valid = mshr[i].valid;
      status[i].line = mshr[i].line;
      status[i].read_merge_ok = mshr[i].valid && read_merge_ok(i);
      status[i].write_merge_ok = mshr[i].valid && write_merge_ok(i);
    end
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      wstatus[i].valid = wbb[i].valid;
      wstatus[i].line  = wbb[i].line;
    end
    mshr_if.status <= status;
    mshr_if.free_count <= (MSHR_IDX_W + 1)'((mshr_cap > mshr_used()) ? mshr_cap - mshr_used() : 0);
    mshr_if.alloc_idx <= MSHR_IDX_W'(mshr_free_idx());
    wbb_if.status <= wstatus;
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      wopen[i] = wbb[i].valid && wbb[i].retire > 0 && wbb[i].retire < 7 && wbb_youngest(i);
    end
    wbb_if.open <= wopen;

    wbb_if.free_count <= (WBB_IDX_W + 1)'((wbb_cap > wbb_used()) ? wbb_cap - wbb_used() : 0);
    wbb_if.alloc_idx <= WBB_IDX_W'(wbb_free_idx());
    wbb_if.walk_count <= (WBB_IDX_W + 1)'(wbb_walk_held());
    walk_held_seen[2] = walk_held_seen[1];
    walk_held_seen[1] = walk_held_seen[0];
    walk_held_seen[0] = wbb_walk_held();
    // the vector is written whole, because Verilator left bits stale when each bit was written in the loop
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      free_now[i] = !wbb[i].valid;
    end
    wbb_free_vec <= free_now;
    fill = '0;
    if (fill_idx >= 0) begin
      fill.idx = MSHR_IDX_W'(fill_idx);
      fill.line = mshr[fill_idx].line;
      fill.part = mshr[fill_idx].part;
      fill.bucket = mshr[fill_idx].bucket;
      fill.dirty = mshr[fill_idx].dirty;
      fill.error = mshr[fill_idx].error;
      fill.mask = mshr[fill_idx].wmask;
      fill.data = mshr[fill_idx].buffer;
    end
    fill_if.valid <= (fill_idx >= 0);
    fill_if.fill <= fill;
    fill_writes   <= (fill_idx >= 0) ?
        RETIRE_COUNT_W'(mshr[fill_idx].targets - mshr[fill_idx].read_uid.size()) : '0;
  endtask

  task automatic return_credits();
    logic read_return = 1'b0;
    logic ack_return = 1'b0;
    if (read_credit_delay.size() > 0) begin
      if (read_credit_delay[0] == 0) begin
        void'(read_credit_delay.pop_front());
        read_return = 1'b1;
      end else begin
        read_credit_delay[0]--;
      end
    end
    if (ack_credit_delay.size() > 0) begin
      if (ack_credit_delay[0] == 0) begin
        void'(ack_credit_delay.pop_front());
        ack_return = 1'b1;
      end else begin
        ack_credit_delay[0]--;
      end
    end
    read_credit_return <= read_return;
    ack_credit_return  <= ack_return;
  endtask

  // request stream
  line_addr_t tag_pool[TAG_POOL];
  line_addr_t last_line;
  int hot_sets = 4;
  int tag_count = TAG_POOL;
  int same_line_rate = 25;
  int write_rate = 50;
  logic generating = 1'b0;
  logic mask_phase = 1'b0;
  logic [SET_W-1:0] readback_set;
  int readback_way = 0;
  logic readback = 1'b0;
  line_addr_t readback_lines[$];
  line_req_t directed[$];

  function automatic line_req_t make_request();
    line_req_t req;
    line_addr_t line;
    int kind;
    req = '0;
    if ($urandom_range(0, 99) < same_line_rate && issued > 0) begin
      line = last_line;
    end else begin
      line = tag_pool[$urandom_range(0, tag_count-1)] << SET_W;
      line[SET_W-1:0] = SET_W'($urandom_range(0, hot_sets - 1));
    end
    kind = $urandom_range(0, 99);
    req.line = line;
    req.part = part_t'($urandom_range(0, PARTS - 1));
    req.bucket = bucket_of(line);
    if (kind >= write_rate) begin
      req.op = LREQ_READ;
    end else begin
      req.op = LREQ_WRITE;
      if (kind < write_rate / 4) begin
        req.mask = '1;
      end else begin
        req.mask = {$urandom, $urandom};
      end
      for (int i = 0; i < LINE_W / 32; i++) begin
        req.data[i*32+:32] = $urandom;
      end
    end
    {req.port, req.slot, req.txn} = 15'(next_uid);
    return req;
  endfunction

  task automatic accept_request(line_req_t req);
    request_t r;
    int uid = uid_of(req);
    if (requests.exists(uid)) begin
      fail("request id reused while in flight");
    end
    r.is_read = (req.op == LREQ_READ);
    r.line = req.line;
    r.mask = req.mask;
    r.data = req.data;
    r.bucket = req.bucket;
    r.part = req.part;
    if (!r.is_read) begin
      golden[req.line] = merge_bytes(golden_read(req.line), req.data, req.mask);
    end
    r.expect_data = golden_read(req.line);
    requests[uid] = r;
    last_line = req.line;
    issued++;
    next_uid++;
  endtask

  // walker stand-in: tag initialization slots, then maintenance slots with their filter
  int init_set = 0;
  int walk_budget = 0;
  walk_slot_t walk_replayed;
  logic walk_redo = 1'b0;

  always_comb begin
    walk_base = walk_base_q;
    walk_limit = walk_limit_q;
    walk_buckets = walk_buckets_q;
  end

  line_addr_t walk_base_q = '0;
  line_addr_t walk_limit_q = '0;
  logic [NUM_BUCKETS-1:0] walk_buckets_q = '0;

  walk_slot_t walk_directed[$];
  logic walk_directed_only = 1'b0;

  // a replayed slot comes back unchanged, as the walker presents it again
  function automatic walk_slot_t next_walk_slot();
    walk_slot_t slot;
    line_addr_t a;
    line_addr_t b;
    if (walk_redo) begin
      walk_redo = 1'b0;
      return walk_replayed;
    end
    if (walk_directed.size() != 0) begin
      return walk_directed.pop_front();
    end
    slot.op = ($urandom_range(0, 1) == 0) ? WALK_CLEAN : WALK_CLEAN_INV;
    slot.set = set_idx_t'($urandom_range(0, hot_sets - 1));
    slot.rsv_row = ($urandom_range(0, 4) == 0);
    if (slot.rsv_row) begin
      slot.set = set_idx_t'($urandom_range(0, int'(SETS) / 4 - 1));
    end
    unique case ($urandom_range(0, 2))
      0: slot.filter = WFILT_ALL;
      1: slot.filter = WFILT_RANGE;
      default: slot.filter = WFILT_BUCKET;
    endcase
    a = tag_pool[$urandom_range(0, TAG_POOL - 1)] << SET_W;
    b = (tag_pool[$urandom_range(0, TAG_POOL - 1)] << SET_W) | line_addr_t'(SETS - 1);
    walk_base_q = (a < b) ? a : b & ~line_addr_t'(SETS - 1);
    walk_limit_q = (a < b) ? b : a | line_addr_t'(SETS - 1);
    walk_buckets_q = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return slot;
  endfunction

  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      req_if.valid <= 1'b0;
      walk_if.valid <= 1'b0;
      fill_if.valid <= 1'b0;
      merge_if.valid <= 1'b0;
      da_if.credit <= '0;
      read_credit_return <= 1'b0;
      ack_credit_return <= 1'b0;
    end else begin
      observe_outputs();
      seen_mask = taken_mask;
      seen_draining = taken_draining;
      taken_mask = cfg_mask;
      taken_draining = cfg_draining;
      for (int i = locks.size() - 1; i >= 0; i--) begin
        if (locks[i].released && locks[i].release_cycle + 3 <= cyc) begin
          locks.delete(i);
        end
      end
      // the unit lock follows the slots that passed
      if (walking) begin
        expect_true(dut.u_walk.unit_lock_valid == unit_model_valid &&
                    (!unit_model_valid || int'(dut.u_walk.unit_lock_group) == unit_model_group),
                    "walk unit lock");
      end

      // walker
      if (walking) begin
        if (walk_if.valid && walk_if.ready) begin
          walk_pending = 1'b1;
          walk_cur = walk_if.slot;
          walk_if.valid <= 1'b0;
        end else if (!walk_if.valid && !walk_pending && walk_writebacks.size() == 0 &&
                     !walk_evicting && walk_budget > 0 && $urandom_range(0, 3) == 0 &&
                     (!walk_directed_only || walk_redo || walk_directed.size() != 0)) begin
          walk_if.valid <= 1'b1;
          walk_if.slot <= next_walk_slot();
          walk_budget--;
        end
      end else begin
        if (walk_if.valid && walk_if.ready) begin
          init_set++;
        end
        walk_if.valid <= (init_set < int'(SETS));
        walk_if.slot <= '{
            op: WALK_INIT,
            set: set_idx_t'(init_set),
            rsv_row: 1'b0,
            filter: WFILT_ALL
        };
      end

      // new requests
      if (req_if.valid && req_if.ready) begin
        accept_request(req_if.req);
        req_if.valid <= 1'b0;
      end
      if ((!req_if.valid || req_if.ready) && init_set >= int'(SETS)) begin
        if (directed.size() > 0) begin
          automatic line_req_t req = directed.pop_front();
          {req.port, req.slot, req.txn} = 15'(next_uid);
          req_if.valid <= 1'b1;
          req_if.req   <= req;
        end else if (generating && $urandom_range(0, 99) < 80) begin
          req_if.valid <= 1'b1;
          req_if.req   <= make_request();
        end else if (readback && readback_lines.size() > 0 && requests.size() < 8) begin
          automatic line_req_t req = '0;
          req.op = LREQ_READ;
          req.line = readback_lines.pop_front();
          req.bucket = bucket_of(req.line);
          {req.port, req.slot, req.txn} = 15'(next_uid);
          req_if.valid <= 1'b1;
          req_if.req   <= req;
        end
      end

      for (int set = 0; set < int'(SETS); set++) begin
        if (walk_mshr_busy(set)) begin
          mshr_busy_cycle[set] = cyc;
        end
      end
      run_array();
      run_wbb();
      run_mshr();
      return_credits();
      drive_status();
    end
  end

  // configuration changes during the run
  task automatic random_masks(int empty_rate);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if ($urandom_range(0, 99) < empty_rate) begin
        cfg_mask[p] = '0;
      end else begin
        cfg_mask[p] = way_mask_t'($urandom) | way_mask_t'(1 << $urandom_range(0, NUM_WAYS - 1));
      end
    end
  endtask

  task automatic wait_quiet();
    int unsigned start = cyc;
    while (directed.size() != 0 || req_if.valid || requests.size() != 0 || mshr_used() != 0 ||
           wbb_used() != 0 || busy ||
           bank_queue[0].size() != 0 || bank_queue[1].size() != 0 || fill_idx >= 0 ||
           ecc_pending.size() != 0) begin
      @(posedge clk);
      if (cyc - start > WATCHDOG) begin
        fail("no quiet state");
        break;
      end
    end
  endtask

  task automatic dump_state();
    $display("table %0d busy %0d fill_idx %0d req valid %0d ready %0d", dut.table_count, busy,
             fill_idx, req_if.valid, req_if.ready);
    $display("mshr free %0d wbb free %0d credits %0d %0d read %0d ack %0d", mshr_if.free_count,
             wbb_if.free_count, dut.bank_credit[0], dut.bank_credit[1], dut.read_credit,
             dut.ack_credit);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr[i].valid) begin
        $display("mshr %0d line %h fetched %0d sent %0d done %0d targets %0d", i, mshr[i].line,
                 mshr[i].fetched, mshr[i].fill_sent, mshr[i].done, mshr[i].targets);
      end
    end
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      if (wbb[i].valid) begin
        $display("wbb %0d line %h ready %0d", i, wbb[i].line, wbb[i].data_ready);
      end
    end
    foreach (requests[uid]) begin
      $display("request %0d line %h read %0d", uid, requests[uid].line, requests[uid].is_read);
    end
    for (int i = 0; i < 8; i++) begin
      $display("replay %0d valid %0d pending %0d line %h", i, dut.u_replay.valid[i],
               dut.u_replay.pending[i], dut.u_replay.entry_line[i]);
    end
  endtask

  task automatic run_phase(string name, int count);
    int unsigned target = issued + count;
    $display("phase %s", name);
    generating = 1'b1;
    while (issued < target) begin
      @(posedge clk);
      if (cyc - last_progress > WATCHDOG) begin
        fail($sformatf("watchdog in phase %s", name));
        dump_state();
        $finish;
      end
    end
    generating = 1'b0;
  endtask

  // final state against the reference
  task automatic check_final();
    typedef struct packed {
      logic valid;
      logic dirty;
      logic [TAG_W-1:0] tag;
    } entry_t;
    typedef struct packed {
      entry_t [NUM_WAYS-1:0] way;
      logic [PLRU_W-1:0] plru;
    } row_t;
    row_t row;
    for (int s = 0; s < int'(SETS); s++) begin
      row = row_t'(dut.u_lookup.u_tag_ram.g_store.store[s]);
      expect_true(row.plru == ref_plru[s], $sformatf("PLRU bits of set %0d", s));
      for (int w = 0; w < NUM_WAYS; w++) begin
        expect_true(
            row.way[w].valid == ref_valid[s][w] &&
                        (!ref_valid[s][w] || (row.way[w].dirty == ref_dirty[s][w] &&
                                              row.way[w].tag == ref_tag[s][w])),
            $sformatf("tag entry set %0d way %0d", s, w));
      end
    end
    foreach (golden[line]) begin
      int way = ref_lookup(line);
      int set = int'(line[SET_W-1:0]);
      if (way >= 0 && ref_dirty[set][way]) begin
        expect_true(da_store[set][way] == golden[line], $sformatf("cached line %h", line));
      end else begin
        expect_true(mem_read(line) == golden[line], $sformatf("memory line %h", line));
      end
    end
  endtask

  initial begin
    for (int i = 0; i < int'(TAG_POOL); i++) begin
      tag_pool[i] = line_addr_t'({$urandom, $urandom}) >> SET_W;
    end
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      clear_mshr(i);
    end
    for (int i = 0; i < WBB_ENTRIES; i++) begin
      wbb[i] = '{default: '0};
    end
    for (int s = 0; s < int'(SETS); s++) begin
      ref_plru[s] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        ref_valid[s][w] = 1'b0;
        ref_dirty[s][w] = 1'b0;
        ref_tag[s][w]   = '0;
      end
    end
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_mask[p] = '1;
    end
    cfg_draining = '0;
    seen_mask = cfg_mask;
    seen_draining = cfg_draining;
    taken_mask = cfg_mask;
    taken_draining = cfg_draining;

    drive_status();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_set >= int'(SETS));
    repeat (10) @(posedge clk);

    // Merges while every MSHR entry is busy, when the allocation index names a busy
    // entry. The cache is still empty, so every line of the phase is installed by its
    // fill and hits when it is read again.
    $display("phase merges into a full MSHR file");
    fetch_hold = 1'b1;
    for (int k = 0; k <= int'(MSHR_ENTRIES); k++) begin
      automatic line_req_t req = '0;
      req.line = line_addr_t'({32'h00C0_0000 + 32'(k), SET_W'(k)});
      req.bucket = bucket_of(req.line);
      req.part = part_t'(k % PARTS);
      if (k % 2 == 0) begin
        req.op = LREQ_READ;
      end else begin
        req.op = LREQ_WRITE;
        req.mask = line_mask_t'(64'hFF) << (8 * (k % 8));
        req.data = {LINE_W / 32{$urandom}};
      end
      directed.push_back(req);
      if (k == int'(MSHR_ENTRIES) - 1) begin
        while (mshr_used() < int'(MSHR_ENTRIES) && cyc - last_progress < WATCHDOG) begin
          @(posedge clk);
        end
        expect_true(mshr_used() == int'(MSHR_ENTRIES), "MSHR file filled");
      end
    end
    // two read merges and a write merge, with no entry free
    for (int k = 0; k < 3; k++) begin
      automatic line_req_t req = '0;
      req.line = line_addr_t'({32'h00C0_0000 + 32'(k * 3), SET_W'(k * 3)});
      req.bucket = bucket_of(req.line);
      req.part = part_t'((k * 3) % PARTS);
      if (k == 1) begin
        req.op = LREQ_WRITE;
        req.mask = line_mask_t'(64'hFF00);
        req.data = {LINE_W / 32{$urandom}};
      end else begin
        req.op = LREQ_READ;
      end
      directed.push_back(req);
    end
    while (full_merges < 3 && cyc - last_progress < WATCHDOG) begin
      @(posedge clk);
    end
    expect_true(full_merges == 3 && mshr_used() == int'(MSHR_ENTRIES),
                "merges while the MSHR file is full");
    repeat (20) @(posedge clk);
    fetch_hold = 1'b0;
    wait_quiet();
    begin
      automatic int unsigned hits_before = hits;
      automatic int unsigned misses_before = misses;
      for (int k = 0; k <= int'(MSHR_ENTRIES); k++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_READ;
        req.line = line_addr_t'({32'h00C0_0000 + 32'(k), SET_W'(k)});
        req.bucket = bucket_of(req.line);
        expect_true(ref_lookup(req.line) >= 0, $sformatf("line %h installed by its fill", req.line
                    ));
        directed.push_back(req);
      end
      wait_quiet();
      expect_true(hits - hits_before == MSHR_ENTRIES + 1 && misses == misses_before,
                  "lines of the full MSHR file hit after their fills");
    end

    run_phase("single ops", 400);
    wait_quiet();

    // same-line writes and reads behind a full MSHR file keep their order
    $display("phase ordered replays");
    @(negedge clk);
    mshr_cap = 0;
    for (int i = 0; i < 6; i++) begin
      automatic line_req_t req = '0;
      req.line = (tag_pool[3] << SET_W) | line_addr_t'(5);
      req.bucket = bucket_of(req.line);
      req.part = part_t'(i % PARTS);
      req.op = (i % 3 == 2) ? LREQ_READ : LREQ_WRITE;
      req.mask = (i == 3) ? '1 : line_mask_t'(64'hFF) << (8 * i);
      for (int w = 0; w < LINE_W / 32; w++) begin
        req.data[w*32+:32] = $urandom;
      end
      directed.push_back(req);
    end
    repeat (200) @(posedge clk);
    expect_true(requests.size() == 6, "requests wait while no MSHR is free");
    @(negedge clk);
    mshr_cap = MSHR_ENTRIES;
    wait_quiet();

    hot_sets = 2;
    same_line_rate = 50;
    run_phase("same set and line", 1000);

    @(negedge clk);
    mshr_cap = 2;
    wbb_cap = 2;
    wbb_take_rate = 10;
    run_phase("full MSHR and write-back buffer", 800);
    @(negedge clk);
    mshr_cap = MSHR_ENTRIES;
    wbb_cap = WBB_ENTRIES;
    wbb_take_rate = 50;
    wait_quiet();

    hot_sets = 4;
    same_line_rate = 25;
    ecc_rate = 30;
    error_rate = 10;
    run_phase("ECC replays and fill errors", 1000);
    ecc_rate   = 0;
    error_rate = 0;
    wait_quiet();

    mask_phase = 1'b1;
    fork
      begin
        run_phase("partition masks", 1400);
        mask_phase = 1'b0;
      end
      begin
        while (mask_phase) begin
          repeat ($urandom_range(5, 60)) @(posedge clk);
          @(negedge clk);
          random_masks(20);
          cfg_draining = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                          $urandom} & {8{$urandom}};
        end
      end
    join
    @(negedge clk);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_mask[p] = '1;
    end
    cfg_draining = '0;
    wait_quiet();

    // one or two allowed ways over a few lines: victims are lines still in use
    hot_sets = 1;
    tag_count = 4;
    same_line_rate = 0;
    @(negedge clk);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_mask[p] = (p % 2 == 0) ? 12'h001 : 12'h300;
    end
    run_phase("thrash", 1200);
    @(negedge clk);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_mask[p] = '1;
    end
    tag_count = TAG_POOL;
    wait_quiet();

    // fills whose only allowed way is locked by a partial write to a clean line:
    // they wait for the merge report, and give up only on a lock that waits for a re-run
    for (int round = 0; round < 2; round++) begin
      $display("phase fills against locked ways%s", round == 0 ? "" : ", failing merges");
      @(negedge clk);
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        cfg_mask[p] = 12'h001;
      end
      for (int k = 0; k < 2 * int'(SETS); k++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_READ;
        req.line = line_addr_t'({32'h00A0_0000 + 32'(k), SET_W'(k)});
        req.bucket = bucket_of(req.line);
        directed.push_back(req);
      end
      wait_quiet();
      // with one MSHR the re-run of a failed merge waits for the fill's entry
      bank_rate = 2;
      fetch_delay_min = 2;
      fetch_delay_max = 8;
      ecc_rate = (round == 0) ? 0 : 100;
      mshr_cap = (round == 0) ? MSHR_ENTRIES : 1;
      for (int k = 0; k < 2 * int'(SETS); k++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_WRITE;
        req.line = line_addr_t'({32'h00A0_0000 + 32'(k), SET_W'(k)});
        req.bucket = bucket_of(req.line);
        req.mask = line_mask_t'(64'hF0);
        req.data = {LINE_W / 32{$urandom}};
        directed.push_back(req);
        req = '0;
        req.op = LREQ_READ;
        req.line = line_addr_t'({32'h00B0_0000 + 32'(k + 64 * round), SET_W'(k)});
        req.bucket = bucket_of(req.line);
        directed.push_back(req);
        wait_quiet();
      end
      bank_rate = 60;
      fetch_delay_min = 4;
      fetch_delay_max = 40;
      ecc_rate = 0;
      mshr_cap = MSHR_ENTRIES;
    end
    expect_true(fills_waited > 0 && fills_given_up > 0, "fills met locked ways");
    @(negedge clk);
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      cfg_mask[p] = '1;
    end
    wait_quiet();

    // walker slots under traffic, with partial writes that lock clean lines of the walked sets
    hot_sets = 4;
    same_line_rate = 20;
    walk_budget = 600;
    walking = 1'b1;
    fork
      begin
        run_phase("walker slots under traffic", 2500);
      end
      begin
        while (walk_budget > 0) begin
          repeat ($urandom_range(50, 200)) @(posedge clk);
          @(negedge clk);
          cfg_draining = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                          $urandom} & {8{$urandom}};
          wbb_cap_before = wbb_cap;
          wbb_cap = ($urandom_range(0, 2) == 0) ? 4 : WBB_ENTRIES;
          wbb_cap_cycle = cyc;
        end
      end
    join
    while ((walk_budget > 0 || walk_pending || walk_writebacks.size() != 0) &&
           cyc - last_progress < WATCHDOG) begin
      @(posedge clk);
    end
    @(negedge clk);
    cfg_draining = '0;
    wbb_cap = WBB_ENTRIES;
    wait_quiet();
    walking = 1'b0;
    $display("walker slots: %0d passed, replays on locks %0d, on room %0d, on miss entries %0d",
             walk_passes, walk_lock_replays, walk_room_replays, walk_other_replays);
    $display("walker write-backs %0d, lines cleaned %0d, invalidated %0d", walk_evictions,
             walk_cleaned, walk_invalidated);
    expect_true(walk_passes > 300 && walk_evictions > 100 && walk_invalidated > 50 &&
                walk_lock_replays > 0 && walk_room_replays > 0, "walker slot mix");

    // Walker slots over four fully dirty sets while draining writes to other lines also
    // wait for write-back entries and the memory port is slow: freed entries go to the
    // waiting slot and to the writes in turn, so writes pass while a slot waits.
    $display("phase walker slots and draining writes waiting for entries");
    for (int set = 0; set < 4; set++) begin
      for (int w = 0; w < int'(NUM_WAYS); w++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_WRITE;
        req.line = line_addr_t'({32'h00C0_0000 + 32'(w), SET_W'(set)});
        req.bucket = bucket_of(req.line);
        req.mask = '1;
        req.data = {LINE_W / 32{$urandom}};
        directed.push_back(req);
      end
    end
    wait_quiet();
    @(negedge clk);
    cfg_draining = '1;
    wbb_take_rate = 6;
    begin
      automatic int unsigned passes_before = walk_passes;
      automatic int unsigned room_replays_before = walk_room_replays;
      automatic int shared = 0;
      automatic int short_taken = 0;
      automatic int waiting_cycles = 0;
      automatic int turn_taken = 0;
      automatic int turn_out_of_order = 0;
      for (int k = 0; k < 96; k++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_WRITE;
        req.line = line_addr_t'({32'h00D0_0000 + 32'(k / 8), SET_W'(8 + k % 8)});
        req.bucket = bucket_of(req.line);
        req.mask = line_mask_t'(64'hFF) << (8 * (k % 8));
        req.data = {LINE_W / 32{$urandom}};
        directed.push_back(req);
      end
      repeat (150) @(posedge clk);
      walk_redo = 1'b0;
      for (int set = 0; set < 4; set++) begin
        walk_directed.push_back('{op: WALK_CLEAN, set: set_idx_t'(set), rsv_row: 1'b0, filter: WFILT_ALL});
      end
      walk_directed_only = 1'b1;
      walk_budget = 1000;
      walking = 1'b1;
      while (walk_directed.size() != 0 || walk_redo || walk_if.valid || walk_pending ||
             walk_writebacks.size() != 0 || directed.size() != 0 || requests.size() != 0) begin
        @(posedge clk);
        if (dut.u_walk.need != '0) begin
          waiting_cycles++;
          if (wbb_if.valid && !wbb_if.merge && !wbb_if.alloc.writeback) begin
            shared++;
          end
          // an entry that the waiting slot still lacks, given to another op
          if (dut.s4_valid && !dut.s4_walk && dut.s4_dec.pass && dut.s4_dec.wbb_valid &&
              !dut.s4_dec.wbb_merge && dut.wbb_room <= dut.u_walk.need) begin
            short_taken++;
          end
          // the one entry that the slot has not claimed goes to the oldest waiting write
          if (dut.s4_valid && !dut.s4_walk && dut.s4_dec.pass && dut.s4_dec.wbb_valid &&
              !dut.s4_dec.wbb_merge && dut.wbb_room <= dut.u_walk.claim + 1'b1) begin
            automatic int uid = uid_of(dut.s4_op.req);
            automatic int ahead = (dut.s5_valid && dut.s5_dec.pass) ? uid_of(dut.s5_op.req) : -1;
            turn_taken++;
            foreach (requests[key]) begin
              if (key < uid && key != ahead && !requests[key].is_read) begin
                turn_out_of_order++;
                $display("cycle %0d: write %0d took the open entry ahead of write %0d", cyc, uid,
                         key);
                break;
              end
            end
          end
        end
        if (cyc - last_progress > WATCHDOG) begin
          fail("watchdog in the phase of walker slots and draining writes");
          break;
        end
      end
      walk_budget = 0;
      walk_directed_only = 1'b0;
      $display("walker slots waited %0d cycles, draining writes took %0d entries meanwhile, %0d of them short",
               waiting_cycles, shared, short_taken);
      $display("entries taken on the writes' turn %0d, ahead of an older waiting write %0d", turn_taken,
               turn_out_of_order);
      expect_true(turn_taken >= 8 && turn_out_of_order == 0,
                  "an entry freed on the writes' turn goes to the oldest waiting write");
      expect_true(walk_passes - passes_before == 4, $sformatf(
                  "every directed walker slot passed once: %0d passes", walk_passes - passes_before));
      expect_true(walk_room_replays > room_replays_before, "walker slots waited for room");
      expect_true(short_taken >= 8, $sformatf(
                  "entries that a waiting slot lacked given to draining writes in turn: %0d", short_taken));
    end
    @(negedge clk);
    cfg_draining = '0;
    wbb_take_rate = 50;
    wait_quiet();
    walking = 1'b0;

    // Walker slots over four sets of eight dirty lines each with the memory port stopped: three
    // slots take 24 entries, the fourth waits at the cap although the buffer has room for it,
    // and draining writes of other lines still find entries until the port moves again.
    $display("phase walker slots at their cap of write-back entries");
    for (int set = 0; set < 4; set++) begin
      for (int w = 0; w < 8; w++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_WRITE;
        req.line = line_addr_t'({32'h00E0_0000 + 32'(w), SET_W'(set)});
        req.bucket = bucket_of(req.line);
        req.mask = '1;
        req.data = {LINE_W / 32{$urandom}};
        directed.push_back(req);
      end
    end
    wait_quiet();
    @(negedge clk);
    wbb_take_rate = 0;
    begin
      automatic int unsigned passes_before = walk_passes;
      automatic int unsigned room_replays_before = walk_room_replays;
      automatic int unsigned throughs_before;
      automatic int at_cap_cycles = 0;
      automatic int held_at_cap;
      automatic int throughs_at_cap = 0;
      walk_redo = 1'b0;
      for (int set = 0; set < 4; set++) begin
        walk_directed.push_back('{op: WALK_CLEAN, set: set_idx_t'(set), rsv_row: 1'b0, filter: WFILT_ALL});
      end
      walk_directed_only = 1'b1;
      walk_budget = 1000;
      walking = 1'b1;
      while ((walk_passes - passes_before < 3 || walk_room_replays == room_replays_before) &&
             cyc - last_progress < WATCHDOG) begin
        @(posedge clk);
      end
      repeat (40) @(posedge clk);
      held_at_cap = wbb_walk_held();
      expect_true(walk_passes - passes_before == 3 && held_at_cap == int'(WBB_WALK_CAP),
                  $sformatf("%0d walker slots hold %0d entries with the port stopped",
                            walk_passes - passes_before, held_at_cap));
      expect_true(walk_room_replays > room_replays_before, "the fourth walker slot waits at the cap");
      @(negedge clk);
      cfg_draining = '1;
      throughs_before = write_throughs;
      for (int k = 0; k < 6; k++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_WRITE;
        req.line = line_addr_t'({32'h00E8_0000 + 32'(k), SET_W'(8 + k)});
        req.bucket = bucket_of(req.line);
        req.mask = line_mask_t'(64'hFF) << (8 * k);
        req.data = {LINE_W / 32{$urandom}};
        directed.push_back(req);
      end
      repeat (300) begin
        @(posedge clk);
        if (wbb_walk_held() == held_at_cap && walk_passes - passes_before == 3) begin
          at_cap_cycles++;
        end
      end
      throughs_at_cap = int'(write_throughs - throughs_before);
      expect_true(at_cap_cycles == 300 && throughs_at_cap == 6, $sformatf(
                  "draining writes beside walker slots at their cap: %0d of 6 written through", throughs_at_cap));
      expect_true(wbb_used() == held_at_cap + 6, $sformatf("entries in use %0d", wbb_used()));
      $display("walker slots at their cap for %0d cycles, draining writes written through meanwhile %0d",
               at_cap_cycles, throughs_at_cap);
      @(negedge clk);
      wbb_take_rate = 30;
      last_progress = cyc;
      while ((walk_passes - passes_before < 4 || directed.size() != 0 || requests.size() != 0) &&
             cyc - last_progress < WATCHDOG) begin
        @(posedge clk);
      end
      expect_true(walk_passes - passes_before == 4, $sformatf(
                  "every walker slot passed once the port moved: %0d passes", walk_passes - passes_before));
      walk_budget = 0;
      walk_directed_only = 1'b0;
    end
    @(negedge clk);
    cfg_draining = '0;
    wbb_take_rate = 50;
    wait_quiet();
    walking = 1'b0;

    // DP-2 on a draining line X with the memory port stopped: W1 misses and its write-through waits
    // in the buffer, a read of X then misses and must wait behind it, and W3 of X after the read
    // must neither merge into W1's entry nor pass the read. Once the port moves, the read passes
    // stage 4 ahead of W3.
    $display("phase later writes behind a fetching miss of a waiting write-through");
    begin
      automatic line_addr_t x = line_addr_t'({32'h00F0_0000, SET_W'(5)});
      automatic line_req_t req = '0;
      automatic int x_passes_stalled = 0;
      automatic int x_merges = 0;
      automatic lreq_op_e x_order[$];
      wait_quiet();
      @(negedge clk);
      cfg_draining = '1;
      wbb_take_rate = 0;
      req.op = LREQ_WRITE;
      req.line = x;
      req.bucket = bucket_of(x);
      req.mask = line_mask_t'(64'hFFFF);
      req.data = {LINE_W / 32{$urandom}};
      directed.push_back(req);
      last_progress = cyc;
      while (!wbb_holds(x) && cyc - last_progress < WATCHDOG) begin
        @(posedge clk);
      end
      expect_true(wbb_holds(x), "W1's write-through waits in the buffer");
      @(negedge clk);
      req = '0;
      req.op = LREQ_READ;
      req.line = x;
      req.bucket = bucket_of(x);
      directed.push_back(req);
      repeat (20) @(posedge clk);
      @(negedge clk);
      req = '0;
      req.op = LREQ_WRITE;
      req.line = x;
      req.bucket = bucket_of(x);
      req.mask = line_mask_t'(64'hFF00);
      req.data = {LINE_W / 32{$urandom}};
      directed.push_back(req);
      repeat (300) begin
        @(posedge clk);
        if (dut.s4_valid && dut.s4_op.req.line == x && dut.s4_dec.pass &&
            (dut.s4_op.src == PSRC_NEW || dut.s4_op.src == PSRC_REPLAY)) begin
          x_passes_stalled++;
        end
        if (wbb_if.valid && wbb_if.merge && wbb_if.alloc.line == x) begin
          x_merges++;
        end
      end
      expect_true(x_passes_stalled == 0 && x_merges == 0, $sformatf(
                  "requests of X passed %0d times and merged %0d times behind the waiting read",
                  x_passes_stalled, x_merges));
      @(negedge clk);
      wbb_take_rate = 50;
      last_progress = cyc;
      while (x_order.size() < 2 && cyc - last_progress < WATCHDOG) begin
        @(posedge clk);
        if (dut.s4_valid && dut.s4_op.req.line == x && dut.s4_dec.pass &&
            (dut.s4_op.src == PSRC_NEW || dut.s4_op.src == PSRC_REPLAY)) begin
          x_order.push_back(dut.s4_op.req.op);
        end
      end
      expect_true(x_order.size() == 2 && x_order[0] == LREQ_READ && x_order[1] == LREQ_WRITE,
                  "the read of X passes its ordering point ahead of W3");
      @(negedge clk);
      cfg_draining = '0;
      wait_quiet();
    end

    // A partial write locks a clean line of set 1 while the data array stands still. Slots
    // that do not cover that line, the reserve rows of its group and of another group and a
    // set slot of set 2, pass at once. The set slot of set 1 waits until the lock is gone.
    $display("phase walker slots beside a lock");
    begin
      automatic line_addr_t locked = line_addr_t'({32'h00C8_0000, SET_W'(1)});
      automatic line_req_t req = '0;
      automatic int unsigned passes_before;
      automatic int unsigned replays_before;
      automatic int unsigned lock_replays_before;
      req.op = LREQ_READ;
      req.line = locked;
      req.bucket = bucket_of(locked);
      directed.push_back(req);
      wait_quiet();
      @(negedge clk);
      bank_rate = 0;
      req.op = LREQ_WRITE;
      req.mask = line_mask_t'(64'hFF);
      req.data = {LINE_W / 32{$urandom}};
      directed.push_back(req);
      while (directed.size() != 0 || requests.size() != 0) begin
        @(posedge clk);
      end
      repeat (10) @(posedge clk);
      expect_true(dut.u_lock.valid != '0, "a partial write holds its lock while the array stands still");
      passes_before = walk_passes;
      replays_before = walk_lock_replays + walk_room_replays + walk_other_replays;
      lock_replays_before = walk_lock_replays;
      walk_redo = 1'b0;
      walk_directed.push_back('{op: WALK_CLEAN, set: set_idx_t'(1), rsv_row: 1'b1, filter: WFILT_ALL});
      walk_directed.push_back('{op: WALK_CLEAN, set: set_idx_t'(2), rsv_row: 1'b1, filter: WFILT_ALL});
      walk_directed.push_back('{op: WALK_CLEAN, set: set_idx_t'(2), rsv_row: 1'b0, filter: WFILT_ALL});
      walk_directed.push_back('{op: WALK_CLEAN, set: set_idx_t'(1), rsv_row: 1'b0, filter: WFILT_ALL});
      walk_directed_only = 1'b1;
      walk_budget = 1000;
      walking = 1'b1;
      while (walk_passes - passes_before < 3 && cyc - last_progress < WATCHDOG) begin
        @(posedge clk);
      end
      expect_true(walk_lock_replays + walk_room_replays + walk_other_replays == replays_before,
                  "slots that do not cover the locked line pass at once");
      repeat (200) @(posedge clk);
      expect_true(walk_passes - passes_before == 3 && walk_lock_replays > lock_replays_before,
                  "the set slot of the locked line waits for the lock");
      @(negedge clk);
      bank_rate = 60;
      while ((walk_directed.size() != 0 || walk_redo || walk_if.valid || walk_pending ||
              walk_writebacks.size() != 0) && cyc - last_progress < WATCHDOG) begin
        @(posedge clk);
      end
      expect_true(walk_passes - passes_before == 4, "the set slot passes once the lock is gone");
      walk_budget = 0;
      walk_directed_only = 1'b0;
      wait_quiet();
      walking = 1'b0;
    end

    // A stream of draining writes to one uncached line while the memory port is slow:
    // each one merges into the waiting write-through, so the line holds one entry.
    $display("phase write-throughs to one busy line");
    @(negedge clk);
    cfg_draining = '1;
    wbb_take_rate = 3;
    begin
      automatic int unsigned merges_before = wt_merges;
      automatic int peak = 0;
      automatic line_addr_t busy_line = line_addr_t'({32'h00F0_0000, SET_W'(7)});
      for (int k = 0; k < 24; k++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_WRITE;
        req.line = busy_line;
        req.bucket = bucket_of(req.line);
        req.mask = line_mask_t'(64'hFF) << (8 * (k % 8));
        req.data = {LINE_W / 32{$urandom}};
        directed.push_back(req);
      end
      while (directed.size() != 0 || requests.size() != 0) begin
        automatic int held = 0;
        @(posedge clk);
        for (int i = 0; i < WBB_ENTRIES; i++) begin
          held += int'(wbb[i].valid && wbb[i].line == busy_line);
        end
        peak = (held > peak) ? held : peak;
        if (cyc - last_progress > WATCHDOG) begin
          fail("watchdog in the busy-line phase");
          break;
        end
      end
      expect_true(wt_merges - merges_before >= 12, $sformatf(
                  "writes merged into the waiting write-through: %0d", wt_merges - merges_before));
      expect_true(peak <= 5, $sformatf("entries held by one busy line: %0d", peak));
    end
    @(negedge clk);
    cfg_draining = '0;
    wbb_take_rate = 50;
    wait_quiet();

    // Reads of one uncached line of a draining bucket, back to back: each fill completes
    // without install while the next reads are in stages 3 and 4 behind it.
    $display("phase reads behind fills that do not install");
    @(negedge clk);
    cfg_draining = '1;
    for (int round = 0; round < 4; round++) begin
      automatic line_addr_t cold_line = line_addr_t'({32'h00E0_0000 + 32'(round), SET_W'(9)});
      for (int k = 0; k < 24; k++) begin
        automatic line_req_t req = '0;
        req.op = LREQ_READ;
        req.line = cold_line;
        req.bucket = bucket_of(req.line);
        directed.push_back(req);
      end
      while (directed.size() != 0 || requests.size() != 0) begin
        @(posedge clk);
        if (cyc - last_progress > WATCHDOG) begin
          fail("watchdog in the phase of reads behind fills that do not install");
          break;
        end
      end
    end
    @(negedge clk);
    cfg_draining = '0;
    wait_quiet();

    hot_sets = int'(SETS);
    same_line_rate = 10;
    bank_rate = 30;
    run_phase("random", 1400);
    bank_rate = 60;
    wait_quiet();

    // read every written line back through the pipe
    foreach (golden[line]) begin
      readback_lines.push_back(line);
    end
    readback = 1'b1;
    while (readback_lines.size() > 0) begin
      @(posedge clk);
      if (cyc - last_progress > WATCHDOG) begin
        fail("watchdog in read-back");
        break;
      end
    end
    wait_quiet();
    readback = 1'b0;
    repeat (10) @(posedge clk);
    check_final();

    expect_true(
        hits > 100 && misses > 100 && evictions > 50 && reruns > 5 &&
                    write_throughs > 5 && fills_kept_out > 5 && merges > 50 && drain_hits > 5 &&
                    drain_updates > 5 && drain_throughs > 0,
        "traffic mix");
    $display("issued %0d completed %0d hits %0d misses %0d evictions %0d", issued, completed, hits,
             misses, evictions);
    $display("merges %0d re-runs %0d write-throughs %0d fills not installed %0d sent back %0d",
             merges, reruns, write_throughs, fills_kept_out, fill_retries);
    $display("fills sent back on locks %0d, left out on re-run locks %0d", fills_waited,
             fills_given_up);
    $display("draining write hits %0d, lines kept valid %0d, merged lines sent %0d, write-throughs merged %0d",
             drain_hits, drain_updates, drain_throughs, wt_merges);
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $error("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

  initial begin
    #(10 * 2000000);
    $error("cycle limit reached");
    $finish;
  end

endmodule
