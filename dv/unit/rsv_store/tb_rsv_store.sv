module tb_rsv_store;
  import idl_pkg::*;
  import idl_rsv_store_pkg::*;

  localparam int unsigned Sets = 16;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned Groups = Sets / GROUP_SETS;
  localparam int unsigned Entries = RSV_ROW_ENTRIES;
  localparam int unsigned Tags = 24;
  localparam int unsigned Cycles = 60000;

  logic clk;
  logic rst_n;

  logic read_en;
  set_idx_t read_set;
  set_idx_t s2_set;
  set_idx_t prev_read_set;
  line_addr_t s3_line;
  line_addr_t s3_lines[Entries];
  logic s3_forward;
  // the placement location is checked through the plan at stage 4
  set_idx_t s3_place_set;
  way_t s3_place_way;
  logic s4_valid;
  rsv_request_t s4_request;
  rsv_plan_t s4_plan;
  logic s4_commit;
  logic s5_write;
  line_addr_t s5_lines[Entries];

  idl_rsv_store #(
      .SETS(Sets)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .powered   (1'b1),
      .read_en   (read_en),
      .read_set  (read_set),
      .s2_set    (s2_set),
      .s3_line   (s3_line),
      .s3_lines  (s3_lines),
      .s3_forward(s3_forward),
      .s3_place_set(s3_place_set),
      .s3_place_way(s3_place_way),
      .s4_valid  (s4_valid),
      .s4_request(s4_request),
      .s4_plan   (s4_plan),
      .s4_commit (s4_commit),
      .s5_write  (s5_write),
      .s5_lines  (s5_lines)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int checks;
  int errors;
  longint cycle;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // reference model of both storages
  typedef struct {
    bit valid;
    bit dirty;
    int tag;
  } way_m;

  typedef struct {
    bit valid;
    bit dirty;
    int member;
    int tag;
  } entry_m;

  way_m normal[Sets][NUM_WAYS];
  entry_m reserve[Groups][Entries];
  bit tree[Groups][Entries-1];

  function automatic int set_of(line_addr_t line);
    return int'(line[SetW-1:0]);
  endfunction

  function automatic int tag_of(line_addr_t line);
    return int'(line[LINE_ADDR_W-1:SetW]);
  endfunction

  function automatic int group_of(int set);
    return set % Groups;
  endfunction

  function automatic int member_of(int set);
    return set / Groups;
  endfunction

  function automatic line_addr_t make_line(int tag, int set);
    return LINE_ADDR_W'(tag) * LINE_ADDR_W'(Sets) + LINE_ADDR_W'(set);
  endfunction

  // placing a line makes its entry most recently used: every node on its path points away
  function automatic void tree_touch(int group, int entry);
    int node;
    node = 0;
    for (int level = 3; level >= 0; level--) begin
      int side;
      side = (entry >> level) & 1;
      tree[group][node] = (side == 0);
      node = 2 * node + 1 + side;
    end
  endfunction

  function automatic int tree_victim(int group);
    int node;
    int entry;
    node = 0;
    entry = 0;
    for (int level = 3; level >= 0; level--) begin
      int side;
      side = int'(tree[group][node]);
      entry = entry * 2 + side;
      node = 2 * node + 1 + side;
    end
    return entry;
  endfunction

  function automatic int normal_way(line_addr_t line);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (normal[set_of(line)][w].valid && normal[set_of(line)][w].tag == tag_of(line)) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic int reserve_entry(line_addr_t line);
    int g;
    g = group_of(set_of(line));
    for (int e = 0; e < Entries; e++) begin
      if (reserve[g][e].valid && reserve[g][e].member == member_of(set_of(line)) &&
          reserve[g][e].tag == tag_of(line)) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        normal[s][w] = '{default: 0};
      end
    end
    for (int g = 0; g < Groups; g++) begin
      for (int e = 0; e < Entries; e++) begin
        reserve[g][e] = '{default: 0};
      end
      for (int n = 0; n < Entries - 1; n++) begin
        tree[g][n] = 1'b0;
      end
    end
  endfunction

  // ops in flight, stage 1 to stage 5
  typedef struct {
    bit valid;
    rsv_op_e op;
    line_addr_t line;
    bit write;
    bit walk_invalidate;
    rsv_mask_t walk_covered;
  } op_m;

  op_m stage[1:5];

  // swap ops behind indirect hits, and fills presented again after a reserve step
  op_m swap_q[$];
  op_m fill_q[$];

  // knobs of the running phase
  bit enable;
  int locked_group;
  int issue_percent;
  int install_percent;
  int walk_percent;
  int narrow_mask_percent;
  int empty_mask_percent;
  int drop_percent;

  // outcome of the op in stage 5 as the model sees it
  bit model_s5_write;
  int model_s5_group;
  rsv_mask_t model_s5_evict;
  line_addr_t model_s5_evict_line[Entries];

  // coverage
  int cov_direct;
  int cov_indirect_stay;
  int cov_to_invalid;
  int cov_swap;
  int cov_swap_dirty;
  int cov_place_free;
  int cov_place_evict;
  int cov_place_evict_dirty;
  int cov_off_leave;
  int cov_off_indirect;
  int cov_lock_replay;
  int cov_lock_leave;
  int cov_stale_replay;
  int cov_walk_evict;
  int cov_miss;
  int cov_swap_wanted;
  int cov_fill_steps;
  int cov_drop;
  int cov_clean;
  int cov_place_locked;
  int cov_stale_fill;
  int cov_lines_read;
  int cov_lines_forwarded;

  function automatic int first_free(int group);
    for (int e = 0; e < Entries; e++) begin
      if (!reserve[group][e].valid) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic bit line_in_flight(line_addr_t line);
    for (int s = 1; s <= 4; s++) begin
      if (stage[s].valid && stage[s].op == RSV_OP_INSTALL && stage[s].line == line) begin
        return 1'b1;
      end
    end
    foreach (fill_q[i]) begin
      if (fill_q[i].line == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit group_busy(int group);
    return stage[1].valid && (op_group(stage[1]) == group);
  endfunction

  function automatic op_m reserve_line_op();
    op_m op;
    int g;
    int e;
    op = '{op: RSV_OP_NONE, default: 0};
    g = int'($urandom % Groups);
    e = int'($urandom % Entries);
    if (reserve[g][e].valid) begin
      op.valid = 1'b1;
      op.op = chance(50) ? RSV_OP_DROP : RSV_OP_CLEAN;
      op.line = make_line(reserve[g][e].tag, reserve[g][e].member * Groups + g);
    end
    return op;
  endfunction

  // new op at stage 1: fills presented again and swap ops first, as the pipe ranks them
  function automatic op_m new_op();
    op_m op;
    int set;
    op = '{op: RSV_OP_NONE, default: 0};
    if (fill_q.size() > 0 && chance(60)) begin
      return fill_q.pop_front();
    end
    if (swap_q.size() > 0 && chance(60)) begin
      return swap_q.pop_front();
    end
    if (!chance(issue_percent)) begin
      return op;
    end
    if (chance(drop_percent)) begin
      op = reserve_line_op();
      if (op.valid && group_busy(group_of(set_of(op.line)))) begin
        op.valid = 1'b0;
      end
      return op;
    end
    set = int'($urandom % Sets);
    op.valid = 1'b1;
    op.line = make_line(int'($urandom % Tags), set);
    if (chance(walk_percent)) begin
      op.op = RSV_OP_WALK;
      op.line = LINE_ADDR_W'(group_of(set));
      op.walk_invalidate = chance(50);
      op.walk_covered = chance(50) ? '1 : rsv_mask_t'($urandom);
    end else if (chance(install_percent)) begin
      // a fill waits while the op ahead can write its group
      if ((normal_way(op.line) >= 0) || (reserve_entry(op.line) >= 0) || line_in_flight(op.line)) begin
        op.valid = 1'b0;
      end else begin
        op.op = RSV_OP_INSTALL;
      end
    end else begin
      op.op = RSV_OP_LOOKUP;
      op.write = chance(40);
    end
    return op;
  endfunction

  function automatic int op_group(op_m op);
    return (op.op == RSV_OP_WALK || op.op == RSV_OP_INIT) ? int'(op.line) % Groups :
        group_of(set_of(op.line));
  endfunction

  // normal-side facts the tag pipe would give, and the expected plan
  way_mask_t allowed;
  int victim_way;

  function automatic void normal_choice(line_addr_t line, bit fill);
    int set;
    way_mask_t valid_allowed;
    set = set_of(line);
    allowed = '0;
    if (!fill && chance(empty_mask_percent)) begin
      allowed = '0;
    end else if (chance(narrow_mask_percent)) begin
      allowed[$urandom%NUM_WAYS] = 1'b1;
      allowed[$urandom%NUM_WAYS] = 1'b1;
    end else begin
      allowed = '1;
    end
    victim_way = -1;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (allowed[w] && !normal[set][w].valid) begin
        victim_way = w;
      end
    end
    if (victim_way < 0 && allowed != '0) begin
      do begin
        victim_way = int'($urandom % NUM_WAYS);
      end while (!allowed[victim_way]);
    end
  endfunction

  function automatic rsv_request_t make_request(op_m op);
    rsv_request_t r;
    int set;
    r = '0;
    r.op = op.valid ? op.op : RSV_OP_NONE;
    r.enable = enable;
    r.unit_locked = op.valid && (op_group(op) == locked_group);
    r.place_locked = chance(5);
    r.write = op.write;
    r.walk_invalidate = op.walk_invalidate;
    r.walk_covered = op.walk_covered;
    if (op.valid && (op.op == RSV_OP_LOOKUP || op.op == RSV_OP_INSTALL || op.op == RSV_OP_SWAP)) begin
      set = set_of(op.line);
      normal_choice(op.line, op.op == RSV_OP_INSTALL);
      r.normal_hit = (normal_way(op.line) >= 0);
      r.alloc_ok = (allowed != '0);
      r.victim_ok = (victim_way >= 0);
      if (victim_way >= 0) begin
        r.victim_valid = normal[set][victim_way].valid;
        r.victim_dirty = normal[set][victim_way].dirty;
        r.victim_line = make_line(normal[set][victim_way].tag, set);
      end
    end
    return r;
  endfunction

  function automatic set_idx_t location_set(int group, int entry);
    return set_idx_t'((entry / 4) * Groups + group);
  endfunction

  // compares the plan with the model, then applies a committed op to the model
  function automatic bit check_and_apply(op_m op, rsv_request_t r, rsv_plan_t p, bit stale);
    int set;
    int g;
    int member;
    int hit_entry;
    bit expect_replay;
    bit commit;
    g = op_group(op);
    expect_replay = 1'b0;
    model_s5_evict = '0;
    unique case (op.op)
      RSV_OP_LOOKUP, RSV_OP_SWAP, RSV_OP_CLEAN: begin
        bit may_move;
        set = set_of(op.line);
        member = member_of(set);
        hit_entry = reserve_entry(op.line);
        check(!(r.normal_hit && hit_entry >= 0), "model holds a line twice");
        // behind a row write the compare is a cycle old, and the op replays
        if (!stale) begin
          check(p.indirect_hit == (!r.normal_hit && hit_entry >= 0), "indirect hit");
        end
        if (op.op == RSV_OP_LOOKUP) begin
          if (r.normal_hit) begin
            cov_direct++;
          end else if (hit_entry < 0) begin
            cov_miss++;
          end
        end
        may_move = r.alloc_ok && r.victim_ok && (!r.victim_valid || r.enable);
        if (stale) begin
          expect_replay = 1'b1;
          cov_stale_replay++;
        end else if (hit_entry >= 0 && !r.normal_hit) begin
          cov_off_indirect += int'(!r.enable && op.op == RSV_OP_LOOKUP);
          check(p.entry == rsv_entry_t'(hit_entry), "hit entry");
          check(p.entry_dirty == reserve[g][hit_entry].dirty, "hit entry dirty");
          check(p.entry_set == location_set(g, hit_entry), "hit location set");
          check(p.entry_way == way_t'(NUM_WAYS + hit_entry % 4), "hit location way");
          if (op.op != RSV_OP_SWAP) begin
            check(p.swap_wanted == may_move, "swap wanted after an indirect hit");
            check(p.move == RSV_MOVE_NONE, "a request moves nothing");
            if (op.op == RSV_OP_CLEAN) begin
              check(p.row_write == reserve[g][hit_entry].dirty, "a draining write cleans a dirty entry");
            end
          end else if (may_move && r.unit_locked) begin
            expect_replay = 1'b1;
            cov_lock_replay++;
          end else if (may_move && !r.victim_valid) begin
            check(p.move == RSV_MOVE_TO_INVALID, "move into an invalid way");
          end else if (may_move) begin
            check(p.move == RSV_MOVE_SWAP, "swap with the victim");
          end else begin
            check(p.move == RSV_MOVE_NONE, "indirect hit stays");
          end
        end else begin
          check(p.move == RSV_MOVE_NONE, "no move without an indirect hit");
        end
      end
      RSV_OP_INSTALL: begin
        set = set_of(op.line);
        // under the walk unit lock the victim leaves the cache, whatever the row holds
        if (r.victim_valid && r.enable && !r.unit_locked) begin
          if (stale || r.place_locked) begin
            expect_replay = 1'b1;
            cov_stale_fill += int'(stale);
            cov_place_locked += int'(r.place_locked);
          end else begin
            int target;
            target = first_free(g);
            if (target >= 0) begin
              check(p.move == RSV_MOVE_PLACE, "victim placed in a free entry");
              check(!p.evict_valid, "placement into a free entry evicts nothing");
            end else begin
              target = tree_victim(g);
              check(p.move == RSV_MOVE_EVICT, "LRU entry of a full row freed");
              check(p.evict_valid, "freeing evicts");
              check(p.evict_dirty == reserve[g][target].dirty, "evicted entry dirty");
              check(p.evict_line == make_line(
                    reserve[g][target].tag, reserve[g][target].member * Groups + g),
                    "evicted line");
            end
            check(p.entry == rsv_entry_t'(target), "placed entry");
            check(p.entry_set == location_set(g, target), "placed location set");
          end
        end else begin
          check(p.move == RSV_MOVE_NONE, "victim leaves the cache");
          check(!p.evict_valid && !p.row_write, "a leaving victim changes no reserve entry");
          cov_lock_leave += int'(r.victim_valid && r.enable && r.unit_locked);
        end
      end
      RSV_OP_DROP: begin
        hit_entry = reserve_entry(op.line);
        check(!stale, "re-run admitted behind a write of its group");
        check(p.indirect_hit == (hit_entry >= 0), "line found for dropping");
      end
      RSV_OP_WALK: begin
        if (stale) begin
          expect_replay = 1'b1;
        end else begin
          for (int e = 0; e < Entries; e++) begin
            bit evict;
            evict = op.walk_covered[e] && reserve[g][e].valid && reserve[g][e].dirty;
            check(p.walk_evict[e] == evict, "walker write-back of an entry");
            model_s5_evict[e] = evict;
            model_s5_evict_line[e] = make_line(reserve[g][e].tag, reserve[g][e].member * Groups + g);
          end
        end
      end
      default: begin
      end
    endcase
    check(p.replay == expect_replay, $sformatf("replay (op %s)", op.op.name()));

    // the rest of the pipe may replay the op too
    commit = !p.replay && ((op.op == RSV_OP_DROP) || chance(90));
    if (!commit) begin
      model_s5_evict = '0;
      return 1'b0;
    end

    unique case (op.op)
      RSV_OP_LOOKUP: begin
        int w;
        set = set_of(op.line);
        w = normal_way(op.line);
        hit_entry = reserve_entry(op.line);
        if (w >= 0) begin
          normal[set][w].dirty |= op.write;
        end else if (hit_entry >= 0) begin
          reserve[g][hit_entry].dirty |= op.write;
          cov_indirect_stay++;
          if (p.swap_wanted) begin
            op_m follow;
            cov_swap_wanted++;
            follow = '{op: RSV_OP_NONE, default: 0};
            follow.valid = 1'b1;
            follow.op = RSV_OP_SWAP;
            follow.line = op.line;
            if (chance(85)) begin
              swap_q.push_back(follow);
            end
          end
        end
      end
      RSV_OP_SWAP: begin
        set = set_of(op.line);
        hit_entry = reserve_entry(op.line);
        if (p.move == RSV_MOVE_TO_INVALID) begin
          bit dirty;
          dirty = reserve[g][hit_entry].dirty;
          reserve[g][hit_entry] = '{default: 0};
          normal[set][victim_way] = '{valid: 1'b1, dirty: dirty, tag: tag_of(op.line)};
          cov_to_invalid++;
        end else if (p.move == RSV_MOVE_SWAP) begin
          bit dirty;
          dirty = reserve[g][hit_entry].dirty;
          cov_swap_dirty += int'(normal[set][victim_way].dirty);
          reserve[g][hit_entry] = '{valid: 1'b1, dirty: normal[set][victim_way].dirty,
                                    member: member_of(set), tag: normal[set][victim_way].tag};
          tree_touch(g, hit_entry);
          normal[set][victim_way] = '{valid: 1'b1, dirty: dirty, tag: tag_of(op.line)};
          cov_swap++;
        end
      end
      RSV_OP_INSTALL: begin
        set = set_of(op.line);
        if (p.move == RSV_MOVE_PLACE) begin
          int target;
          target = int'(p.entry);
          cov_place_free++;
          reserve[g][target] = '{valid: 1'b1, dirty: normal[set][victim_way].dirty,
                                 member: member_of(set), tag: normal[set][victim_way].tag};
          tree_touch(g, target);
          normal[set][victim_way] = '{default: 0};
        end else if (p.move == RSV_MOVE_EVICT) begin
          int target;
          target = int'(p.entry);
          cov_place_evict++;
          cov_place_evict_dirty += int'(reserve[g][target].dirty);
          reserve[g][target] = '{default: 0};
        end else begin
          if (r.victim_valid && !r.enable) begin
            cov_off_leave++;
          end
          normal[set][victim_way] = '{valid: 1'b1, dirty: op.write, tag: tag_of(op.line)};
        end
        if (p.move != RSV_MOVE_NONE) begin
          cov_fill_steps++;
          fill_q.push_back(op);
        end
      end
      RSV_OP_DROP: begin
        hit_entry = reserve_entry(op.line);
        if (hit_entry >= 0) begin
          reserve[g][hit_entry] = '{default: 0};
          cov_drop++;
        end
      end
      // a draining write keeps the entry, clean, and may still be swapped in like a read
      RSV_OP_CLEAN: begin
        hit_entry = reserve_entry(op.line);
        if (hit_entry >= 0) begin
          cov_clean += int'(reserve[g][hit_entry].dirty);
          reserve[g][hit_entry].dirty = 1'b0;
          if (p.swap_wanted && chance(85)) begin
            op_m follow;
            follow = '{op: RSV_OP_NONE, default: 0};
            follow.valid = 1'b1;
            follow.op = RSV_OP_SWAP;
            follow.line = op.line;
            swap_q.push_back(follow);
          end
        end
      end
      RSV_OP_WALK: begin
        for (int e = 0; e < Entries; e++) begin
          if (op.walk_covered[e] && reserve[g][e].valid) begin
            cov_walk_evict += int'(reserve[g][e].dirty);
            reserve[g][e].dirty = 1'b0;
            if (op.walk_invalidate) begin
              reserve[g][e].valid = 1'b0;
            end
          end
        end
      end
      RSV_OP_INIT: begin
        for (int e = 0; e < Entries; e++) begin
          reserve[g][e] = '{default: 0};
        end
        for (int n = 0; n < Entries - 1; n++) begin
          tree[g][n] = 1'b0;
        end
      end
      default: begin
      end
    endcase
    return p.row_write;
  endfunction

  // The op at stage 3 sees its group's row after every op that has passed stage 4, which the
  // model holds until the op now at stage 4 is applied.
  function automatic void check_stage3_lines(op_m op);
    int g;
    bit expect_forward;
    line_addr_t seen;
    g = op_group(op);
    expect_forward = model_s5_write && (model_s5_group == g);
    check(s3_forward == expect_forward, "forward select at stage 3");
    for (int e = 0; e < Entries; e++) begin
      if (reserve[g][e].valid) begin
        seen = s3_forward ? s5_lines[e] : s3_lines[e];
        check(seen == make_line(reserve[g][e].tag, reserve[g][e].member * Groups + g), $sformatf(
              "line of entry %0d at stage 3 (forward %0b)", e, s3_forward));
        cov_lines_read += int'(!s3_forward);
        cov_lines_forwarded += int'(s3_forward);
      end
    end
  endfunction

  // drive on the falling edge, sample the plan before the rising edge
  rsv_request_t request;
  bit stale;
  bit wrote;
  bit prev_evict_check;
  rsv_mask_t prev_evict;
  line_addr_t prev_evict_line[Entries];

  task automatic run_cycles(int count);
    prev_read_set = read_set;
    repeat (count) begin
      @(negedge clk);
      cycle++;

      // write-back lines of the walker slot that entered stage 5
      if (prev_evict_check) begin
        for (int e = 0; e < Entries; e++) begin
          if (prev_evict[e]) begin
            check(s5_lines[e] == prev_evict_line[e], "walker write-back line at stage 5");
          end
        end
      end

      check(s2_set == prev_read_set, "set of the row read at stage 2");
      stage[1] = new_op();
      read_en = stage[1].valid;
      read_set = stage[1].valid ? set_idx_t'(stage[1].line[SetW-1:0]) : '0;
      prev_read_set = read_set;
      s3_line = stage[3].line;
      request = make_request(stage[4]);
      s4_valid = stage[4].valid;
      s4_request = request;
      #1;
      if (stage[3].valid) begin
        check_stage3_lines(stage[3]);
      end
      stale = model_s5_write && stage[4].valid && (model_s5_group == op_group(stage[4]));
      wrote = 1'b0;
      model_s5_evict = '0;
      if (stage[4].valid) begin
        wrote = check_and_apply(stage[4], request, s4_plan, stale);
        s4_commit = wrote || (!s4_plan.replay && !s4_plan.row_write);
        if (!wrote && s4_plan.row_write && !s4_plan.replay) begin
          s4_commit = 1'b0;
        end
      end else begin
        s4_commit = 1'b0;
      end
      prev_evict_check = wrote && (stage[4].op == RSV_OP_WALK);
      prev_evict = model_s5_evict;
      prev_evict_line = model_s5_evict_line;
      if (wrote) begin
        model_s5_group = op_group(stage[4]);
      end
      model_s5_write = wrote;

      @(posedge clk);
      for (int s = 5; s > 1; s--) begin
        stage[s] = stage[s-1];
      end
    end
  endtask

  // a walk of every row, as the tag initialization does
  task automatic init_rows();
    for (int g = 0; g < Groups; g++) begin
      @(negedge clk);
      read_en = 1'b1;
      read_set = set_idx_t'(g);
      s4_valid = 1'b0;
      s4_commit = 1'b0;
      @(negedge clk);
      read_en = 1'b0;
      @(negedge clk);
      @(negedge clk);
      s4_valid = 1'b1;
      s4_request = '0;
      s4_request.op = RSV_OP_INIT;
      s4_commit = 1'b1;
      #1;
      check(s4_plan.row_write && !s4_plan.replay, "row initialization");
      @(negedge clk);
      s4_valid = 1'b0;
      s4_commit = 1'b0;
    end
    @(negedge clk);
    @(negedge clk);
    model_clear();
  endtask

  task automatic phase(string name, int count);
    $display("phase %s: enable %0d lock %0d", name, enable, locked_group);
    run_cycles(count);
  endtask

  initial begin
    rst_n = 1'b0;
    read_en = 1'b0;
    read_set = '0;
    s3_line = '0;
    s4_valid = 1'b0;
    s4_request = '0;
    s4_commit = 1'b0;
    for (int s = 1; s <= 5; s++) begin
      stage[s] = '{op: RSV_OP_NONE, default: 0};
    end
    model_s5_write = 1'b0;
    prev_evict_check = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    init_rows();

    issue_percent = 70;
    install_percent = 45;
    walk_percent = 0;
    narrow_mask_percent = 80;
    empty_mask_percent = 5;
    drop_percent = 2;
    locked_group = -1;

    enable = 1'b1;
    phase("fill and swap", Cycles / 4);

    locked_group = 1;
    phase("walk unit lock on group 1", Cycles / 8);
    locked_group = -1;

    enable = 1'b0;
    walk_percent = 3;
    phase("reserve off under traffic, walker slots", Cycles / 8);

    enable = 1'b1;
    walk_percent = 1;
    phase("reserve on again", Cycles / 4);

    issue_percent = 100;
    narrow_mask_percent = 95;
    locked_group = 2;
    phase("back to back", Cycles / 4);

    repeat (8) @(negedge clk);
    $display("direct %0d miss %0d indirect stay %0d to invalid %0d swap %0d (dirty victim %0d)",
             cov_direct, cov_miss, cov_indirect_stay, cov_to_invalid, cov_swap, cov_swap_dirty);
    $display("place free %0d place evict %0d (dirty %0d) leave while off %0d, indirect while off %0d",
             cov_place_free, cov_place_evict, cov_place_evict_dirty, cov_off_leave,
             cov_off_indirect);
    $display("lock replay %0d lock leave %0d stale replay %0d walker write-backs %0d",
             cov_lock_replay, cov_lock_leave, cov_stale_replay, cov_walk_evict);
    $display("swaps wanted %0d fill steps %0d drops %0d locked placements %0d stale fills %0d",
             cov_swap_wanted, cov_fill_steps, cov_drop, cov_place_locked, cov_stale_fill);
    check(cov_direct > 0 && cov_miss > 0, "direct hits and misses seen");
    check(cov_indirect_stay > 0, "indirect hit that stays seen");
    check(cov_to_invalid > 0, "indirect hit into an invalid way seen");
    check(cov_swap > 0 && cov_swap_dirty > 0, "swap with a dirty victim seen");
    check(cov_place_free > 0, "victim move to a free entry seen");
    check(cov_place_evict > 0 && cov_place_evict_dirty > 0, "LRU eviction of a dirty entry seen");
    check(cov_off_leave > 0, "victim leaving while reserve storage is off seen");
    check(cov_off_indirect > 0, "indirect hit while reserve storage is off seen");
    check(cov_lock_replay > 0, "swaps replaying under the walk unit lock seen");
    check(cov_lock_leave > 0, "victims leaving under the walk unit lock seen");
    check(cov_stale_replay > 0, "replay behind a row write seen");
    check(cov_walk_evict > 0, "walker write-back seen");
    check(cov_swap_wanted > 0 && cov_fill_steps > 0 && cov_drop > 0 && cov_place_locked > 0 &&
          cov_stale_fill > 0, "swap ops, fill steps, drops, locked and stale placements seen");
    check(cov_clean > 0, "draining write cleaning a dirty entry seen");
    $display("dirty entries cleaned by draining writes %0d", cov_clean);
    $display("reserve lines at stage 3 as read %0d, forwarded from stage 5 %0d", cov_lines_read,
             cov_lines_forwarded);
    check(cov_lines_read > 0 && cov_lines_forwarded > 0, "stage 3 lines as read and forwarded seen");
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $display("FAIL %0d of %0d checks", errors, checks);
      $fatal(1, "tb_rsv_store failed");
    end
    $finish;
  end

endmodule
