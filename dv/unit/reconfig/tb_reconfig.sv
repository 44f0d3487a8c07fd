module tb_reconfig;
  import idl_pkg::*;

  parameter int SLICES = 16;

  // figures from the specification and the controller's stated timing
  // the walk pulse leaves the controller 4 mask cycles and 3 pipeline cycles after DRAIN_SLICE
  localparam int WalkAfterDrain = 7;
  localparam int RemapPeriod = 1500;
  localparam int MaxHeld = 4;
  localparam int HomeCount = NUM_BUCKETS / SLICES;
  // a policy decision reaches the command checks SLICES + 5 cycles after the period's last cycle,
  // and the policy holds the sequencer in the SLICES + 3 cycles before it
  localparam int DecisionAfterEnd = SLICES + 5;
  localparam int HoldFirst = -(SLICES + 3);
  // holds of the flip target test are taken only in the first cycles of a period
  localparam int HoldWindow = 16;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;
  int checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // units under test
  idl_bucket_ctl_if bctl ();
  idl_slice_ctl_if sctl[SLICES] ();
  idl_reconfig_regs_if rif ();

  logic [SLICES-1:0] usage_access;
  logic [SLICES-1:0] powered;
  logic [SLICES-1:0] slice_draining;
  logic [SLICES-1:0] qreqn;
  logic [SLICES-1:0] qactive;
  logic [SLICES-1:0] qacceptn;
  logic [SLICES-1:0] qdeny;

  idl_reconfig #(
      .NUM_SLICES(SLICES)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .bucket_ctl    (bctl),
      .slice_ctl     (sctl),
      .regs          (rif),
      .usage_access  (usage_access),
      .powered       (powered),
      .slice_draining(slice_draining),
      .qreqn         (qreqn),
      .qactive       (qactive),
      .qacceptn      (qacceptn),
      .qdeny         (qdeny)
  );

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // bucket map model
  slice_idx_t m_slice[NUM_BUCKETS];
  bucket_state_e m_state[NUM_BUCKETS];
  slice_idx_t m_target[NUM_BUCKETS];
  logic m_flipped[NUM_BUCKETS];
  int m_timer[NUM_BUCKETS];
  logic map_ready;
  int map_ready_pct;
  logic holds_at_start;
  int period_pos;
  logic flip_valid;
  bucket_t flip_bucket;
  int held_count;

  always_comb begin
    held_count = 0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (m_state[b] == BKT_HELD) held_count++;
      bctl.slice[b] = m_slice[b];
      bctl.state[b] = m_state[b];
      bctl.draining[b] = (m_state[b] == BKT_DRAINING) || (m_state[b] == BKT_HELD && !m_flipped[b]);
    end
    bctl.cmd_ready   = map_ready && (bctl.cmd_op != BCMD_HOLD ||
        (held_count < MaxHeld && (!holds_at_start || period_pos < HoldWindow)));
    bctl.flip_valid  = flip_valid;
    bctl.flip_bucket = flip_bucket;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        m_slice[b]   <= slice_idx_t'(b % SLICES);
        m_state[b]   <= BKT_NORMAL;
        m_target[b]  <= '0;
        m_flipped[b] <= 1'b0;
        m_timer[b]   <= 0;
      end
      map_ready   <= 1'b0;
      flip_valid  <= 1'b0;
      flip_bucket <= '0;
    end else begin
      automatic logic flipped_now = 1'b0;
      map_ready  <= ($urandom_range(99) < map_ready_pct);
      flip_valid <= 1'b0;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        if (m_state[b] == BKT_HELD && !m_flipped[b]) begin
          if (m_timer[b] > 0) begin
            m_timer[b] <= m_timer[b] - 1;
          end else if (!flipped_now) begin
            flipped_now = 1'b1;
            m_slice[b]   <= m_target[b];
            m_flipped[b] <= 1'b1;
            m_timer[b]   <= $urandom_range(0, 20);
            flip_valid   <= 1'b1;
            flip_bucket  <= bucket_t'(b);
          end
        end else if (m_state[b] == BKT_HELD) begin
          if (m_timer[b] > 0) begin
            m_timer[b] <= m_timer[b] - 1;
          end else begin
            m_state[b]   <= BKT_NORMAL;
            m_flipped[b] <= 1'b0;
          end
        end
      end
      if (bctl.cmd_valid && bctl.cmd_ready) begin
        unique case (bctl.cmd_op)
          BCMD_DRAIN: begin
            if (m_state[bctl.cmd_bucket] != BKT_NORMAL) fail("map: DRAIN of a bucket not NORMAL");
            m_state[bctl.cmd_bucket]  <= BKT_DRAINING;
            m_target[bctl.cmd_bucket] <= bctl.cmd_slice;
          end
          BCMD_DRAIN_SLICE: begin
            for (int b = 0; b < NUM_BUCKETS; b++) begin
              if (m_slice[b] == bctl.cmd_slice && m_state[b] == BKT_NORMAL) begin
                m_state[b] <= BKT_DRAINING;
              end
            end
          end
          BCMD_HOLD: begin
            if (m_state[bctl.cmd_bucket] != BKT_DRAINING)
              fail("map: HOLD of a bucket not DRAINING");
            m_state[bctl.cmd_bucket]   <= BKT_HELD;
            m_target[bctl.cmd_bucket]  <= bctl.cmd_slice;
            m_flipped[bctl.cmd_bucket] <= 1'b0;
            m_timer[bctl.cmd_bucket]   <= $urandom_range(1, 40);
          end
          default: fail("map: unknown command");
        endcase
      end
    end
  end

  // slice models
  logic [SLICES-1:0] m_tags;
  logic [SLICES-1:0] m_walk_busy;
  logic [SLICES-1:0] m_walk_done;
  logic [SLICES-1:0] m_marked;
  logic [SLICES-1:0] m_idle;
  logic [SLICES-1:0] m_walk_start;
  logic [SLICES-1:0] m_mark;
  walk_op_e m_walk_op[SLICES];
  walk_filter_e m_walk_filter[SLICES];
  logic [NUM_BUCKETS-1:0] m_walk_buckets[SLICES];
  logic [STEAL_W-1:0] m_walk_steal[SLICES];
  line_addr_t m_walk_base[SLICES];
  line_addr_t m_walk_limit[SLICES];
  int usage_pct[SLICES];
  int usage_quota[SLICES];
  logic quota_mode;
  logic quota_swap;
  int walk_max;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    int   tags_timer;
    int   walk_timer;
    walk_op_e walk_op_q;
    walk_filter_e walk_filter_q;
    line_addr_t walk_base_q;
    line_addr_t walk_limit_q;
    logic [NUM_BUCKETS-1:0] walk_buckets_q;
    logic [STEAL_W-1:0] walk_steal_q;
    int   mark_timer;
    logic idle_random;

    assign sctl[s].tags_ready = m_tags[s];
    assign sctl[s].walk_busy = m_walk_busy[s];
    assign sctl[s].walk_done = m_walk_done[s];
    assign sctl[s].mshr_marked_clear = !m_marked[s];
    assign sctl[s].idle = m_idle[s];
    assign m_walk_start[s] = sctl[s].walk_start;
    assign m_mark[s] = sctl[s].mshr_mark;
    assign m_walk_op[s] = sctl[s].walk_op;
    assign m_walk_filter[s] = sctl[s].walk_filter;
    assign m_walk_buckets[s] = sctl[s].walk_buckets;
    assign m_walk_steal[s] = sctl[s].walk_steal;
    assign m_walk_base[s] = sctl[s].walk_base;
    assign m_walk_limit[s] = sctl[s].walk_limit;
    assign m_idle[s] = idle_random && !m_walk_busy[s] && !m_marked[s];

    always @(posedge clk) begin
      if (!rst_n) begin
        m_tags[s] <= 1'b0;
        tags_timer <= $urandom_range(50, 300);
        m_walk_busy[s] <= 1'b0;
        m_walk_done[s] <= 1'b0;
        walk_timer <= 0;
        m_marked[s] <= 1'b0;
        mark_timer <= 0;
        idle_random <= 1'b1;
        usage_access[s] <= 1'b0;
      end else begin
        m_walk_done[s] <= 1'b0;
        idle_random <= ($urandom_range(99) < 85);
        if (quota_mode) begin
          usage_access[s] <= powered[s] && m_tags[s] && period_pos >= 200 && period_pos < 200 + usage_quota[s];
        end else begin
          usage_access[s] <= powered[s] && m_tags[s] && ($urandom_range(999) < usage_pct[s]);
        end
        if (!powered[s]) begin
          m_tags[s]  <= 1'b0;
          tags_timer <= $urandom_range(20, 200);
          if (m_walk_busy[s] || m_marked[s]) fail($sformatf("slice %0d powered off while busy", s));
          m_walk_busy[s] <= 1'b0;
          m_marked[s] <= 1'b0;
        end else if (!m_tags[s]) begin
          if (tags_timer == 0) m_tags[s] <= 1'b1;
          else tags_timer <= tags_timer - 1;
        end
        if (m_walk_busy[s] && !m_walk_start[s] &&
            (m_walk_op[s] != walk_op_q || m_walk_filter[s] != walk_filter_q ||
             m_walk_base[s] != walk_base_q || m_walk_limit[s] != walk_limit_q ||
             m_walk_buckets[s] != walk_buckets_q || m_walk_steal[s] != walk_steal_q)) begin
          fail($sformatf("walk fields of slice %0d changed during its walk", s));
        end
        walk_op_q <= m_walk_op[s];
        walk_filter_q <= m_walk_filter[s];
        walk_base_q <= m_walk_base[s];
        walk_limit_q <= m_walk_limit[s];
        walk_buckets_q <= m_walk_buckets[s];
        walk_steal_q <= m_walk_steal[s];
        if (m_walk_start[s]) begin
          if (m_walk_busy[s]) fail($sformatf("walk started on busy slice %0d", s));
          if (!powered[s] || !m_tags[s])
            fail($sformatf("walk started on slice %0d before its tags", s));
          m_walk_busy[s] <= 1'b1;
          walk_timer <= $urandom_range(20, walk_max);
        end else if (m_walk_busy[s]) begin
          if (walk_timer == 0) begin
            m_walk_busy[s] <= 1'b0;
            m_walk_done[s] <= 1'b1;
          end else begin
            walk_timer <= walk_timer - 1;
          end
        end
        if (m_mark[s]) begin
          m_marked[s] <= 1'b1;
          mark_timer  <= $urandom_range(0, 600);
        end else if (m_marked[s]) begin
          if (mark_timer == 0) m_marked[s] <= 1'b0;
          else mark_timer <= mark_timer - 1;
        end
      end
    end
  end

  // Q-channel power controller models
  typedef enum int {
    PC_ON,
    PC_WAIT,
    PC_OFF,
    PC_WAKE,
    PC_DENY,
    PC_UNDENY
  } pc_state_e;

  pc_state_e pc_state[SLICES];
  int deny_pct[SLICES];
  int pc_off_count;
  int pc_deny_count;
  int answer_delay;

  for (genvar s = 0; s < SLICES; s++) begin : g_power
    int timer;

    always @(posedge clk) begin
      if (!rst_n) begin
        pc_state[s] <= PC_ON;
        qacceptn[s] <= 1'b1;
        qdeny[s] <= 1'b0;
        timer <= 0;
      end else begin
        unique case (pc_state[s])
          PC_ON: begin
            if (!qreqn[s]) begin
              pc_state[s] <= PC_WAIT;
              timer <= $urandom_range(1, 30) + answer_delay;
            end
          end
          PC_WAIT: begin
            if (qreqn[s]) begin
              fail($sformatf("qreqn %0d withdrawn before an answer", s));
            end else if (timer > 0) begin
              timer <= timer - 1;
            end else if ($urandom_range(99) < deny_pct[s]) begin
              qdeny[s] <= 1'b1;
              pc_state[s] <= PC_DENY;
              pc_deny_count <= pc_deny_count + 1;
            end else begin
              qacceptn[s]  <= 1'b0;
              pc_state[s]  <= PC_OFF;
              pc_off_count <= pc_off_count + 1;
            end
          end
          PC_DENY: begin
            if (qreqn[s]) begin
              pc_state[s] <= PC_UNDENY;
              timer <= $urandom_range(0, 20);
            end
          end
          PC_UNDENY: begin
            if (!qreqn[s]) begin
              fail($sformatf("qreqn %0d fell in Q_CONTINUE", s));
            end else if (timer > 0) begin
              timer <= timer - 1;
            end else begin
              qdeny[s] <= 1'b0;
              pc_state[s] <= PC_ON;
            end
          end
          PC_OFF: begin
            if (qreqn[s]) begin
              pc_state[s] <= PC_WAKE;
              timer <= $urandom_range(1, 40);
            end
          end
          PC_WAKE: begin
            if (!qreqn[s]) begin
              fail($sformatf("qreqn %0d fell in Q_EXIT", s));
            end else if (timer > 0) begin
              timer <= timer - 1;
            end else begin
              qacceptn[s] <= 1'b1;
              pc_state[s] <= PC_ON;
            end
          end
          default: fail("power model state");
        endcase
      end
    end
  end

  // Q-channel outputs through reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      checks++;
      if (qreqn != '1 || qactive != '1) fail($sformatf("qreqn %h qactive %h in reset", qreqn, qactive));
    end
  end

  // register side
  logic [PCT_W-1:0] low_pct;
  logic [PCT_W-1:0] high_pct;
  logic [HYST_W-1:0] hysteresis;
  logic [SLICE_W:0] min_live;
  logic policy_enable;

  assign rif.policy_enable = policy_enable;
  assign rif.policy_low_pct = low_pct;
  assign rif.policy_high_pct = high_pct;
  assign rif.policy_hysteresis = hysteresis;
  assign rif.policy_min_live = min_live;
  logic [PERIOD_W-1:0] remap_period;
  logic remap_restart;

  assign rif.remap_period = remap_period;
  assign rif.remap_restart = remap_restart;
  assign rif.seq_steal = 4'd3;

  // reference: usage counts, service state and the policy
  logic [SLICES-1:0] access_d1;
  logic [SLICES-1:0] access_d2;
  longint unsigned ref_current[SLICES];
  longint unsigned ref_last[SLICES];
  longint unsigned ref_total_current;
  longint unsigned ref_total_last;
  int ref_period_count;
  int ref_period_length;
  logic ref_period_end;
  logic [SLICES-1:0] qdeny_q;
  int cold_streak[SLICES];
  int hot_streak[SLICES];
  logic [SLICES-1:0] ref_in_service;
  logic [SLICES-1:0] ref_in_service_q;
  logic ref_seq_busy_q;
  logic [SLICES-1:0] ref_powered_q;
  int eval_countdown;
  logic eval_enable;
  int ref_target;
  int ref_target_q;
  int periods_checked;
  int restarts_seen;
  int policy_decisions;
  int holds_at_period_end;


  // a slice is in service when powered, its tags are ready and no power sequence holds it
  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      ref_in_service[s] = powered[s] && m_tags[s] &&
          !(rif.seq_busy && rif.seq_kind inside {SEQ_POWER_DOWN, SEQ_POWER_UP} && rif.seq_slice == s);
    end
  end

  longint unsigned ref_last_mid[SLICES];

  always @(negedge clk) begin
    for (int s = 0; s < SLICES; s++) ref_last_mid[s] = ref_last[s];
  end

  function automatic int least_used();
    automatic int target = -1;
    for (int s = 0; s < SLICES; s++) begin
      if (ref_in_service[s] && (target < 0 || ref_last_mid[s] < ref_last_mid[target])) target = s;
    end
    return target;
  endfunction

  // the least used slice in service, ties to the lowest number
  always_comb begin
    ref_target = -1;
    for (int s = 0; s < SLICES; s++) begin
      if (ref_in_service[s] && (ref_target < 0 || ref_last[s] < ref_last[ref_target])) begin
        ref_target = s;
      end
    end
  end

  // expected sequence start
  logic exp_start;
  seq_kind_e exp_kind;
  int exp_slice;
  int exp_bucket;
  longint unsigned exp_deadline;
  // refusal pulses seen
  int got_refused;
  int got_rejected;
  int got_walk_refused[SLICES];

  // the policy takes the slice and sequence state two cycles after the period end, with a start
  // pulse counting as busy, so the caller passes what the slices showed in that cycle
  task automatic policy_evaluate(logic enable, logic busy, logic [SLICES-1:0] in_service,
                                 logic [SLICES-1:0] powered_now);
    automatic longint unsigned total = ref_total_last;
    automatic int hyst = (hysteresis == 0) ? 1 : int'(hysteresis);
    automatic int candidate = -1;
    automatic int off = -1;
    automatic int live = 0;
    automatic logic any_hot = 1'b0;
    if (!enable) return;
    for (int s = 0; s < SLICES; s++) begin
      if (!in_service[s]) begin
        cold_streak[s] = 0;
        hot_streak[s]  = 0;
      end else if (total != 0) begin
        if (100 * ref_last[s] < longint'(low_pct) * total)
          cold_streak[s] = (cold_streak[s] < 15) ? cold_streak[s] + 1 : 15;
        else cold_streak[s] = 0;
        if (100 * ref_last[s] > longint'(high_pct) * total)
          hot_streak[s] = (hot_streak[s] < 15) ? hot_streak[s] + 1 : 15;
        else hot_streak[s] = 0;
      end
    end
    if (busy) return;
    for (int s = SLICES - 1; s >= 0; s--) begin
      if (!powered_now[s]) off = s;
    end
    for (int s = 0; s < SLICES; s++) begin
      if (in_service[s]) begin
        live++;
        if (hot_streak[s] >= hyst) any_hot = 1'b1;
        if (cold_streak[s] >= hyst && (candidate < 0 || ref_last[s] < ref_last[candidate]))
          candidate = s;
      end
    end
    if (any_hot && off >= 0) begin
      expect_start(SEQ_POWER_UP, off, 0, 3 * SLICES + 20);
      policy_decisions++;
    end else if (candidate >= 0 && live > int'(min_live)) begin
      expect_start(SEQ_POWER_DOWN, candidate, 0, 3 * SLICES + 20);
      policy_decisions++;
    end
  endtask

  task automatic expect_start(seq_kind_e kind, int slice, int bucket, int allowed);
    if (exp_start) fail("two sequence starts expected at once");
    exp_start = 1'b1;
    exp_kind = kind;
    exp_slice = slice;
    exp_bucket = bucket;
    exp_deadline = cycle + longint'(allowed);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      access_d1 <= '0;
      access_d2 <= '0;
      ref_period_count = 0;
      ref_period_end = 1'b0;
      eval_countdown = 0;
      qdeny_q <= '0;
      ref_total_current = 0;
      ref_total_last = 0;
      for (int s = 0; s < SLICES; s++) begin
        ref_current[s] = 0;
        ref_last[s] = 0;
        cold_streak[s] = 0;
        hot_streak[s] = 0;
      end
    end else begin
      // counts of the period that ended at the previous edge, and the policy on them
      if (ref_period_end) begin
        automatic longint unsigned sum = 0;
        for (int s = 0; s < SLICES; s++) begin
          if (rif.usage_last[s] != ref_last[s][31:0]) begin
            fail($sformatf("USAGE_LAST[%0d] %0d, expected %0d", s, rif.usage_last[s], ref_last[s]));
          end
          sum += ref_last[s];
          checks++;
        end
        if (rif.usage_total_last != ref_total_last[31:0] || sum != ref_total_last) begin
          fail($sformatf("USAGE_TOTAL %0d, expected %0d", rif.usage_total_last, ref_total_last));
        end
        periods_checked++;
        eval_countdown = 3;
        eval_enable = policy_enable;
      end else if (eval_countdown > 0) begin
        eval_countdown--;
        if (eval_countdown == 0) begin
          policy_evaluate(eval_enable, ref_seq_busy_q || rif.seq_busy, ref_in_service_q,
                          ref_powered_q);
        end
      end
      access_d1 <= usage_access;
      access_d2 <= access_d1;

      // a power-down that ends in a deny clears the cold streak
      for (int s = 0; s < SLICES; s++) begin
        if (qdeny[s] && !qdeny_q[s]) cold_streak[s] = 0;
      end
      qdeny_q <= qdeny;

      // the length is taken in a period's first cycle, and a restart begins a period in the next
      // cycle without ending the current one
      if (ref_period_count == 0) begin
        ref_period_length = (remap_period < 1024) ? 1024 :
            (remap_period > 32'h0FFF_FFFF) ? 32'h0FFF_FFFF : int'(remap_period);
      end
      ref_period_end = !remap_restart && (ref_period_count == ref_period_length - 1);
      for (int s = 0; s < SLICES; s++) begin
        ref_current[s] += access_d2[s];
        ref_total_current += access_d2[s];
      end
      if (remap_restart) begin
        for (int s = 0; s < SLICES; s++) ref_current[s] = 0;
        ref_total_current = 0;
        ref_period_count = 0;
        restarts_seen++;
      end else if (ref_period_end) begin
        for (int s = 0; s < SLICES; s++) begin
          ref_last[s] = ref_current[s];
          ref_current[s] = 0;
        end
        ref_total_last = ref_total_current;
        ref_total_current = 0;
        ref_period_count = 0;
        if (quota_swap) begin
          automatic int first = usage_quota[0];
          usage_quota[0] = usage_quota[1];
          usage_quota[1] = first;
        end
      end else begin
        ref_period_count++;
      end
      ref_target_q <= ref_target;
      period_pos <= ref_period_count;
      ref_in_service_q <= ref_in_service;
      ref_seq_busy_q <= rif.seq_busy;
      ref_powered_q <= powered;
    end
  end

  // scoreboard of the sequences
  typedef enum int {
    SB_IDLE,
    SB_DOWN,
    SB_UP,
    SB_RETURN,
    SB_MOVE
  } sb_kind_e;

  sb_kind_e sb_kind;
  int sb_slice;
  longint unsigned sb_t_drain;
  logic sb_marked;
  logic sb_drained;
  int sb_bucket;
  int sb_host;
  logic sb_walk_started;
  logic sb_walk_cleaned;
  logic sb_walk_done;
  logic hb_cleaned;
  int sb_owned;
  int sb_holds;
  logic sb_exit_seen;
  int sb_idle_age;
  // one bucket handoff of a return or a move
  int hb_phase;
  int hb_bucket;
  int hb_host;
  int hb_dest;
  int hb_last;
  logic [SLICES-1:0] fw_walk_expected;
  logic [SLICES-1:0] fw_walk_running;
  walk_op_e fw_walk_op[SLICES];
  walk_filter_e fw_walk_filter[SLICES];
  logic [STEAL_W-1:0] fw_walk_steal[SLICES];
  int fw_walk_done_due[SLICES];
  logic seq_busy_q;
  logic bcmd_valid_q;
  logic [SLICES-1:0] qreqn_q;
  logic [SLICES-1:0] powered_q;
  int downs_done;
  int returns_done;
  int moves_done;
  int denies_seen;
  int fw_walks_done;
  int holds_checked;

  function automatic int owned_by(int slice);
    automatic int count = 0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (m_slice[b] == slice) count++;
    end
    return count;
  endfunction

  // next home bucket of a slice to return, after the one last returned
  function automatic int next_home(int slice, int after);
    for (int b = slice; b < NUM_BUCKETS; b += SLICES) begin
      if (b > after && m_slice[b] != slice) return b;
    end
    return -1;
  endfunction

  // a firmware walk starts on a slice in service that no sequence involves and no walk occupies
  function automatic logic walk_allowed(int slice);
    automatic
    logic
    involved = sb_kind != SB_IDLE && (slice == sb_slice ||
        (sb_kind == SB_MOVE && slice == sb_host) || (hb_phase != 0 && slice == hb_host));
    return ref_in_service[slice] && !involved && !m_walk_busy[slice] && !fw_walk_running[slice];
  endfunction

  // a range whose base is above its limit is passed on unchanged and covers no line
  function automatic line_addr_t walk_base_of(int slice);
    return line_addr_t'(slice * 1000 + ((slice % 2 == 1) ? 77 : 0));
  endfunction

  function automatic line_addr_t walk_limit_of(int slice);
    return line_addr_t'(slice * 1000 + ((slice % 2 == 1) ? 0 : 77));
  endfunction

  task automatic handoff_start(int bucket, int dest);
    hb_phase = 1;
    hb_cleaned = 1'b0;
    hb_bucket = bucket;
    hb_host = m_slice[bucket];
    hb_dest = dest;
    sb_t_drain = cycle;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_kind  = SB_IDLE;
      hb_phase = 0;
      seq_busy_q <= 1'b0;
      bcmd_valid_q <= 1'b0;
      qreqn_q <= '1;
      powered_q <= '1;
      fw_walk_running = '0;
      fw_walk_expected = '0;
      sb_idle_age = 0;
      for (int s = 0; s < SLICES; s++) fw_walk_done_due[s] = 0;
    end else begin
      seq_busy_q <= rif.seq_busy;
      bcmd_valid_q <= bctl.cmd_valid;
      qreqn_q <= qreqn;
      powered_q <= powered;

      // service state as the registers show it
      if (rif.slice_in_service[SLICES-1:0] != ref_in_service) begin
        fail($sformatf("SLICE_SERVICE %h, expected %h", rif.slice_in_service, ref_in_service));
      end
      if (rif.slice_powered[SLICES-1:0] != powered)
        fail("SLICE_STATUS powered differs from the slices");

      // sequence start
      if (rif.seq_busy && !seq_busy_q) begin
        if (!exp_start) begin
          fail($sformatf("unexpected sequence kind %0d slice %0d", rif.seq_kind, rif.seq_slice));
        end else if (rif.seq_kind != exp_kind || rif.seq_slice != exp_slice ||
                     (exp_kind == SEQ_MOVE && rif.seq_bucket != exp_bucket)) begin
          fail($sformatf(
               "sequence kind %0d slice %0d bucket %0d, expected %0d %0d %0d",
               rif.seq_kind,
               rif.seq_slice,
               rif.seq_bucket,
               exp_kind,
               exp_slice,
               exp_bucket
               ));
        end
        exp_start = 1'b0;
        checks++;
        sb_slice = rif.seq_slice;
        sb_marked = 1'b0;
        sb_drained = 1'b0;
        sb_bucket = int'(rif.seq_bucket);
        sb_host = int'(m_slice[rif.seq_bucket]);
        sb_walk_started = 1'b0;
        sb_walk_cleaned = 1'b0;
        sb_walk_done = 1'b0;
        sb_holds = 0;
        sb_exit_seen = 1'b0;
        hb_phase = 0;
        hb_last = -1;
        unique case (rif.seq_kind)
          SEQ_POWER_DOWN: begin
            sb_kind = SB_DOWN;
            if (!ref_in_service_q[sb_slice]) fail("power-down of a slice out of service");
          end
          SEQ_POWER_UP: begin
            sb_kind = SB_UP;
            if (powered[sb_slice]) fail("power-up of a powered slice");
          end
          SEQ_MOVE: begin
            sb_kind = SB_MOVE;
          end
          default: fail("sequence of kind none");
        endcase
      end else if (exp_start && cycle > exp_deadline) begin
        fail($sformatf("expected sequence kind %0d slice %0d did not start", exp_kind, exp_slice));
        exp_start = 1'b0;
      end

      sb_idle_age = (sb_kind == SB_DOWN && m_idle[sb_slice]) ? 0 : sb_idle_age + 1;

      // flip target of a power-down, from the usage of the cycle in which the map takes the hold
      if (bctl.cmd_valid && bctl.cmd_ready && bctl.cmd_op == BCMD_HOLD && sb_kind == SB_DOWN) begin
        automatic int target = least_used();
        if (int'(bctl.cmd_slice) != target) begin
          fail($sformatf(
               "hold of bucket %0d toward slice %0d, least used in service is %0d",
               bctl.cmd_bucket,
               bctl.cmd_slice,
               target
               ));
        end
        if (holds_at_start) holds_at_period_end++;
        holds_checked++;
        checks++;
      end

      // bucket commands
      if (bctl.cmd_valid && bctl.cmd_ready) begin
        automatic int b = int'(bctl.cmd_bucket);
        automatic int t = int'(bctl.cmd_slice);
        checks++;
        unique case (sb_kind)
          SB_DOWN: begin
            if (bctl.cmd_op == BCMD_DRAIN_SLICE) begin
              if (t != sb_slice || sb_drained) fail("power-down: DRAIN_SLICE");
              sb_drained = 1'b1;
              sb_t_drain = cycle;
              sb_owned   = owned_by(sb_slice);
            end else if (bctl.cmd_op == BCMD_HOLD) begin
              if (!sb_walk_done) fail("power-down: hold before the walk finished");
              if (m_marked[sb_slice] || !sb_marked)
                fail("power-down: hold before the marked miss entries retired");
              if (m_slice[b] != sb_slice) fail("power-down: hold of a bucket of another slice");
              sb_holds++;
            end else begin
              fail("power-down: DRAIN of a single bucket");
            end
          end
          SB_RETURN, SB_MOVE: begin
            if (bctl.cmd_op == BCMD_DRAIN) begin
              if (hb_phase != 0) fail("handoff: DRAIN while another bucket moves");
              if (sb_kind == SB_RETURN) begin
                if (b != next_home(sb_slice, hb_last)) begin
                  fail($sformatf(
                       "return of bucket %0d, expected %0d", b, next_home(sb_slice, hb_last)));
                end
                if (t != sb_slice) fail("return: DRAIN toward another slice");
              end else if (b != sb_bucket || hb_last >= 0) begin
                fail("move: DRAIN of the wrong bucket");
              end
              handoff_start(b, t);
            end else if (bctl.cmd_op == BCMD_HOLD) begin
              if (hb_phase != 3 || b != hb_bucket || t != hb_dest)
                fail("handoff: HOLD out of order");
              hb_phase = 4;
            end else begin
              fail("handoff: DRAIN_SLICE");
            end
          end
          default: fail($sformatf("bucket command %0d outside a sequence", bctl.cmd_op));
        endcase
      end

      // a moved bucket is over once it is NORMAL in its target
      if (hb_phase == 4 && m_state[hb_bucket] == BKT_NORMAL && m_slice[hb_bucket] == hb_dest) begin
        hb_phase = 0;
        hb_last  = hb_bucket;
      end

      // miss entry marks
      for (int s = 0; s < SLICES; s++) begin
        if (m_mark[s]) begin
          if (sb_kind != SB_DOWN || s != sb_slice || cycle > sb_t_drain + 2)
            fail("mark outside step 1");
          sb_marked = 1'b1;
        end
      end

      // walks
      for (int s = 0; s < SLICES; s++) begin
        if (m_walk_start[s]) begin
          checks++;
          if (sb_kind == SB_DOWN && s == sb_slice) begin
            // a cleaning walk, then a clean and invalidate
            if (!sb_marked || (sb_walk_started && !sb_walk_cleaned) || sb_walk_done)
              fail("power-down: walk order");
            if (cycle < sb_t_drain + WalkAfterDrain)
              fail("power-down: walk before the mask reached the slice");
            if (m_walk_op[s] != (sb_walk_started ? WALK_CLEAN_INV : WALK_CLEAN) ||
                m_walk_filter[s] != WFILT_ALL)
              fail("power-down: walk kind");
            if (m_walk_steal[s] != 4'd3) fail("power-down: walk steal rate");
            sb_walk_started = 1'b1;
          end else if ((sb_kind == SB_RETURN || sb_kind == SB_MOVE) && hb_phase == 1 && s == hb_host) begin
            if (cycle < sb_t_drain + WalkAfterDrain)
              fail("handoff: walk before the mask reached the slice");
            if (m_walk_op[s] != (hb_cleaned ? WALK_CLEAN_INV : WALK_CLEAN) ||
                m_walk_filter[s] != WFILT_BUCKET ||
                m_walk_buckets[s] != (NUM_BUCKETS'(1) << hb_bucket))
              fail("handoff: walk kind");
            hb_phase = 2;
          end else if (fw_walk_expected[s]) begin
            if (m_walk_op[s] != fw_walk_op[s] || m_walk_filter[s] != fw_walk_filter[s] ||
                m_walk_steal[s] != fw_walk_steal[s])
              fail("firmware walk fields");
            if (m_walk_filter[s] == WFILT_RANGE && (m_walk_base[s] != walk_base_of(s) ||
                m_walk_limit[s] != walk_limit_of(s)))
              fail("firmware walk range");
            if (m_walk_filter[s] == WFILT_BUCKET && m_walk_buckets[s] != {8{32'h0F0F_0000 | 32'(s)}}) begin
              fail("firmware walk buckets");
            end
            fw_walk_expected[s] = 1'b0;
            fw_walk_running[s]  = 1'b1;
          end else begin
            fail($sformatf("unexpected walk on slice %0d", s));
          end
        end
        if (m_walk_done[s]) begin
          if (sb_kind == SB_DOWN && s == sb_slice && sb_walk_cleaned) sb_walk_done = 1'b1;
          else if (sb_kind == SB_DOWN && s == sb_slice && sb_walk_started) sb_walk_cleaned = 1'b1;
          else if ((sb_kind == SB_RETURN || sb_kind == SB_MOVE) && hb_phase == 2 && s == hb_host) begin
            hb_phase = hb_cleaned ? 3 : 1;
            hb_cleaned = 1'b1;
          end
          else if (fw_walk_running[s]) begin
            fw_walk_running[s]  = 1'b0;
            fw_walk_done_due[s] = 3;
          end
        end
        if (rif.walk_done[s]) begin
          if (fw_walk_done_due[s] == 0) fail($sformatf("unexpected WALK_DONE of slice %0d", s));
          fw_walk_done_due[s] = 0;
          fw_walks_done++;
        end else if (fw_walk_done_due[s] > 0) begin
          fw_walk_done_due[s]--;
          if (fw_walk_done_due[s] == 0) fail($sformatf("missing WALK_DONE of slice %0d", s));
        end
      end

      // Q-channel
      for (int s = 0; s < SLICES; s++) begin
        if (!qreqn[s] && qreqn_q[s]) begin
          if (sb_kind != SB_DOWN || s != sb_slice) fail("qreqn fell outside a power-down");
          else begin
            if (owned_by(s) != 0) fail("qreqn fell while the slice owns a bucket");
            if (sb_holds != sb_owned)
              fail($sformatf("qreqn fell after %0d of %0d holds", sb_holds, sb_owned));
            if (sb_idle_age > 4) fail("qreqn fell while the slice was busy");
          end
        end
        if (qreqn[s] && !qreqn_q[s]) begin
          if (sb_kind == SB_UP && s == sb_slice) sb_exit_seen = 1'b1;
          else if (!(sb_kind == SB_DOWN && s == sb_slice && pc_state[s] inside {PC_DENY}))
            fail("qreqn rose unexpectedly");
        end
        if (powered[s] != powered_q[s]) begin
          checks++;
          if (!powered[s] && pc_state[s] != PC_OFF) fail("slice powered off without an accept");
          if (powered[s] && (pc_state[s] != PC_ON || !sb_exit_seen))
            fail("slice powered on before the exit");
          if (!powered[s] && owned_by(s) != 0) fail("slice powered off while it owns a bucket");
        end
      end
      if (sb_kind == SB_UP && hb_phase == 0 && bctl.cmd_valid && !m_tags[sb_slice]) begin
        fail("return before the tags are ready");
      end
      if (sb_kind == SB_UP && m_tags[sb_slice] && powered[sb_slice]) begin
        sb_kind = SB_RETURN;
      end

      // a deny turns the power-down into the return of the slice's home buckets
      if (sb_kind == SB_DOWN && rif.seq_busy && rif.seq_kind == SEQ_POWER_UP) begin
        checks++;
        if (!rif.seq_denied || !(pc_state[sb_slice] inside {PC_DENY, PC_UNDENY}))
          fail("power-down became a return without a deny");
        if (!sb_walk_done || sb_holds != sb_owned) fail("power-down ended early");
        sb_kind = SB_RETURN;
        hb_last = -1;
        denies_seen++;
      end

      // sequence end
      if (rif.seq_done) begin
        checks++;
        unique case (sb_kind)
          SB_DOWN: begin
            if (!sb_walk_done || sb_holds != sb_owned) fail("power-down ended early");
            if (rif.seq_busy) fail("RECONFIG_DONE while the power-down still runs");
            if (powered[sb_slice] || rif.seq_denied)
              fail("power-down ended with the slice powered");
            sb_kind = SB_IDLE;
            downs_done++;
          end
          SB_RETURN: begin
            if (hb_phase != 0 || next_home(sb_slice, -1) >= 0)
              fail("return ended with home buckets away");
            if (rif.seq_busy) fail("return done pulse while busy");
            sb_kind = SB_IDLE;
            returns_done++;
          end
          SB_MOVE: begin
            if (hb_phase != 0 || hb_last != sb_bucket) fail("move ended early");
            sb_kind = SB_IDLE;
            moves_done++;
          end
          default: fail("RECONFIG_DONE outside a sequence");
        endcase
      end else if (!rif.seq_busy && seq_busy_q && sb_kind != SB_IDLE) begin
        fail("sequence ended without RECONFIG_DONE");
        sb_kind = SB_IDLE;
      end

      // status and outputs that follow the sequence
      for (int s = 0; s < SLICES; s++) begin
        automatic
        logic
        draining = sb_kind == SB_DOWN && s == sb_slice && sb_drained && cycle > sb_t_drain;
        if (slice_draining[s] != draining)
          fail($sformatf("slice_draining %0d is %0d", s, slice_draining[s]));
        if (m_walk_busy[s] && !rif.walk_busy[s])
          fail($sformatf("walk of slice %0d not shown busy", s));
        if (!qactive[s] && pc_state[s] != PC_OFF)
          fail($sformatf("qactive %0d low while powered", s));
        if (qactive[s] && !powered[s] && !qreqn[s] && pc_state[s] == PC_OFF) begin
          fail($sformatf("qactive %0d high in Q_STOPPED", s));
        end
      end
      if (rif.seq_busy && sb_kind != SB_IDLE) begin
        automatic
        seq_kind_e
        kind = sb_kind == SB_DOWN ? SEQ_POWER_DOWN : sb_kind == SB_MOVE ? SEQ_MOVE : SEQ_POWER_UP;
        if (rif.seq_kind != kind || int'(rif.seq_slice) != sb_slice)
          fail("SEQ_STATUS kind or slice");
        if (hb_phase inside {2, 3} && int'(rif.seq_bucket) != hb_bucket) fail("SEQ_STATUS bucket");
      end

      // refusals
      if (rif.cmd_refused) got_refused++;
      if (rif.move_rejected) got_rejected++;
      for (int s = 0; s < SLICES; s++) begin
        if (rif.walk_refused[s]) got_walk_refused[s]++;
      end
      for (int s = SLICES; s < MAX_SLICES; s++) begin
        if (rif.walk_refused[s] || rif.walk_done[s])
          fail("walk cause of a slice that is not built");
      end
    end
  end

  // firmware commands, each predicted from the rules of the specification
  task automatic fw_command(reconfig_cmd_e op, int slice, int bucket);
    automatic logic accept;
    automatic int   host = m_slice[bucket];
    @(posedge clk);
    unique case (op)
      RCMD_POWER_DOWN:
      accept = !rif.seq_busy && slice < SLICES && ref_in_service[slice] &&
          ($countones(ref_in_service) > 1);
      RCMD_POWER_UP: accept = !rif.seq_busy && slice < SLICES && !powered[slice];
      RCMD_MOVE:
      accept = !rif.seq_busy && m_state[bucket] == BKT_NORMAL && slice < SLICES &&
          ref_in_service[host] && ref_in_service[slice] && host != slice;
      default: accept = 1'b0;
    endcase
    rif.cmd_valid <= 1'b1;
    rif.cmd_op <= op;
    rif.cmd_slice <= slice_idx_t'(slice);
    rif.cmd_bucket <= bucket_t'(bucket);
    @(posedge clk);
    rif.cmd_valid <= 1'b0;
    if (accept) begin
      expect_start(
          op == RCMD_POWER_DOWN ? SEQ_POWER_DOWN : op == RCMD_POWER_UP ? SEQ_POWER_UP : SEQ_MOVE,
          slice, bucket, 4);
      while (exp_start) @(posedge clk);
    end else begin
      automatic int refused0 = got_refused;
      automatic int rejected0 = got_rejected;
      repeat (4) @(posedge clk);
      checks++;
      if (op == RCMD_MOVE) begin
        if (got_rejected != rejected0 + 1 || got_refused != refused0)
          fail("move not rejected once");
      end else if (got_refused != refused0 + 1 || got_rejected != rejected0) begin
        fail($sformatf("power command %0d of slice %0d not refused once", op, slice));
      end
    end
  endtask

  task automatic fw_walk(walk_op_e op, walk_filter_e filter, int slice, logic expect_accept);
    automatic int refused0 = got_refused;
    automatic int walk_refused0 = got_walk_refused[slice];
    @(posedge clk);
    rif.walk_valid <= 1'b1;
    rif.walk_op <= op;
    rif.walk_filter <= filter;
    rif.walk_slice <= slice_idx_t'(slice);
    rif.walk_steal <= STEAL_W'(slice + 2);
    rif.walk_base <= walk_base_of(slice);
    rif.walk_limit <= walk_limit_of(slice);
    rif.walk_buckets <= {8{32'h0F0F_0000 | 32'(slice)}};
    if (expect_accept) begin
      fw_walk_expected[slice] = 1'b1;
      fw_walk_op[slice] = op;
      fw_walk_filter[slice] = filter;
      fw_walk_steal[slice] = STEAL_W'(slice + 2);
    end
    @(posedge clk);
    rif.walk_valid <= 1'b0;
    @(posedge clk);
    rif.walk_base <= line_addr_t'($urandom);
    rif.walk_limit <= line_addr_t'($urandom);
    rif.walk_buckets <= {8{$urandom}};
    repeat (3) @(posedge clk);
    checks++;
    if (expect_accept) begin
      if (fw_walk_expected[slice])
        fail($sformatf("firmware walk on slice %0d did not start", slice));
    end else if (got_walk_refused[slice] != walk_refused0 + 1 || got_refused != refused0 + 1) begin
      fail($sformatf("walk on slice %0d not refused once", slice));
    end
  endtask

  // the limits were set for one walk per handoff, and a handoff now runs two
  task automatic wait_idle(int limit);
    automatic longint unsigned start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > 2 * longint'(limit)) begin
        fail($sformatf("sequence did not finish in %0d cycles", 2 * limit));
        return;
      end
    end while (rif.seq_busy || exp_start || sb_kind != SB_IDLE);
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_in_service(int limit);
    automatic longint unsigned start = cycle;
    while (ref_in_service != {SLICES{1'b1}}) begin
      @(posedge clk);
      if (cycle - start > longint'(limit)) begin
        fail($sformatf("slices did not come into service: %h powered %h", ref_in_service, powered));
        return;
      end
    end
  endtask


  // A command placed in the cycle in which the policy starts a power-down of a cold slice, or in
  // the cycle after it, is taken after that power-down. Offsets count from that cycle at the
  // command checks. From HoldFirst to -1 the policy holds the sequencer, so power commands and
  // moves are refused but walks go ahead, and one cycle earlier a command comes before the
  // decision, which then finds a sequence running. kind 0 powers another slice down, kind 1
  // moves a bucket of another slice to the cold slice, kind 2 walks the cold slice and kind 3
  // powers the cold slice down.
  task automatic policy_race(int cold, int kind, int offset);
    automatic int another = (cold + 1) % SLICES;
    automatic int bucket = -1;
    automatic int refused0;
    automatic int rejected0;
    automatic int walk_refused0;
    automatic logic held = offset >= HoldFirst && offset < 0;
    automatic logic early = offset < HoldFirst;
    automatic logic walk_accept = (kind == 2) && (held || early);
    for (int b = NUM_BUCKETS - 1; b >= 0; b--) begin
      if (m_slice[b] == another && m_state[b] == BKT_NORMAL) bucket = b;
    end
    for (int s = 0; s < SLICES; s++) usage_quota[s] = (s == cold) ? 0 : 10;
    quota_mode = 1'b1;
    hysteresis = 4'd1;
    min_live = 5'd1;
    wait_period_pos(0);
    wait_period_pos(100);
    policy_enable = 1'b1;
    wait_period_pos(RemapPeriod - 1);
    repeat (DecisionAfterEnd - 1 + offset) @(posedge clk);
    refused0 = got_refused;
    rejected0 = got_rejected;
    walk_refused0 = got_walk_refused[cold];
    if (early && kind != 2) begin
      expect_start(kind == 1 ? SEQ_MOVE : SEQ_POWER_DOWN, kind == 0 ? another : cold,
                   kind == 1 ? bucket : 0, 4);
    end
    if (walk_accept) begin
      fw_walk_expected[cold] = 1'b1;
      fw_walk_op[cold] = WALK_CLEAN;
      fw_walk_filter[cold] = WFILT_ALL;
      fw_walk_steal[cold] = rif.walk_steal;
    end
    unique case (kind)
      0, 3: begin
        rif.cmd_valid <= 1'b1;
        rif.cmd_op <= RCMD_POWER_DOWN;
        rif.cmd_slice <= slice_idx_t'(kind == 0 ? another : cold);
      end
      1: begin
        rif.cmd_valid <= 1'b1;
        rif.cmd_op <= RCMD_MOVE;
        rif.cmd_slice <= slice_idx_t'(cold);
        rif.cmd_bucket <= bucket_t'(bucket);
      end
      default: begin
        rif.walk_valid <= 1'b1;
        rif.walk_op <= WALK_CLEAN;
        rif.walk_filter <= WFILT_ALL;
        rif.walk_slice <= slice_idx_t'(cold);
      end
    endcase
    @(posedge clk);
    rif.cmd_valid  <= 1'b0;
    rif.walk_valid <= 1'b0;
    repeat (6 + ((offset < 0) ? -offset : 0)) @(posedge clk);
    policy_enable = 1'b0;
    checks++;
    if (early && kind != 2) begin
      if (exp_start) fail($sformatf("command %0d at offset %0d did not start", kind, offset));
      if (got_refused != refused0 || got_rejected != rejected0)
        fail($sformatf("command %0d at offset %0d refused", kind, offset));
    end else if (!rif.seq_busy || rif.seq_kind != SEQ_POWER_DOWN || int'(rif.seq_slice) != cold) begin
      fail($sformatf("policy race %0d at offset %0d: power-down of slice %0d not running", kind,
                     offset, cold));
    end
    if (early && kind != 2) begin
    end else if (kind == 1) begin
      if (got_rejected != rejected0 + 1 || got_refused != refused0)
        fail($sformatf("move at offset %0d from the decision not rejected once", offset));
    end else if (walk_accept) begin
      if (got_refused != refused0 || got_walk_refused[cold] != walk_refused0)
        fail($sformatf("walk at offset %0d from the decision refused", offset));
      if (fw_walk_expected[cold]) fail($sformatf("walk at offset %0d did not start", offset));
    end else if (got_refused != refused0 + 1 || got_rejected != rejected0) begin
      fail($sformatf("command %0d at offset %0d from the decision not refused once", kind, offset));
    end else if (kind == 2 && got_walk_refused[cold] != walk_refused0 + 1) begin
      fail("walk of the slice that the policy powers down not refused");
    end
    wait_idle(40000);
    quota_mode = 1'b0;
    if (early && kind == 1) begin
      fw_command(RCMD_MOVE, another, bucket);
      wait_idle(40000);
    end
    power_all_up();
    wait_in_service(4000);
  endtask

  // With no cold slice the policy decides nothing, yet it holds the sequencer all the same, so a
  // power command in the last cycle of the hold is refused and one in the decision cycle is not.
  task automatic policy_hold_idle(int offset);
    automatic int refused0;
    for (int s = 0; s < SLICES; s++) usage_quota[s] = 10;
    quota_mode = 1'b1;
    hysteresis = 4'd1;
    min_live = 5'd1;
    wait_period_pos(0);
    wait_period_pos(100);
    policy_enable = 1'b1;
    wait_period_pos(RemapPeriod - 1);
    repeat (DecisionAfterEnd - 1 + offset) @(posedge clk);
    refused0 = got_refused;
    if (offset >= 0) expect_start(SEQ_POWER_DOWN, 1, 0, 4);
    rif.cmd_valid <= 1'b1;
    rif.cmd_op <= RCMD_POWER_DOWN;
    rif.cmd_slice <= slice_idx_t'(1);
    @(posedge clk);
    rif.cmd_valid <= 1'b0;
    repeat (6 + ((offset < 0) ? -offset : 0)) @(posedge clk);
    policy_enable = 1'b0;
    checks++;
    if (offset < 0) begin
      if (got_refused != refused0 + 1 || rif.seq_busy)
        fail($sformatf("power command at offset %0d of an empty decision not refused", offset));
    end else if (exp_start || got_refused != refused0) begin
      fail($sformatf("power command at offset %0d of an empty decision not taken", offset));
    end
    wait_idle(40000);
    quota_mode = 1'b0;
    power_all_up();
  endtask

  task automatic power_all_up();
    for (int s = 0; s < SLICES; s++) begin
      if (!powered[s]) begin
        fw_command(RCMD_POWER_UP, s, 0);
        wait_idle(40000);
      end
    end
    wait_in_service(4000);
  endtask

  task automatic wait_period_pos(int pos);
    do @(posedge clk); while (period_pos != pos);
  endtask

  // a REMAP_PERIOD write as the registers pass it on, taken at the next edge
  task automatic restart_period();
    @(negedge clk);
    remap_restart = 1'b1;
    @(negedge clk);
    remap_restart = 1'b0;
  endtask

  // test
  initial begin
    automatic int last = SLICES - 1;
    automatic int down = (SLICES > 2) ? 3 : 1;
    automatic int other = (SLICES > 2) ? 6 : 0;
    automatic int target = (SLICES > 2) ? 2 : 0;
    automatic int moved = (SLICES > 2) ? 7 : 1;

    cycle = 0;
    errors = 0;
    checks = 0;
    exp_start = 1'b0;
    got_refused = 0;
    got_rejected = 0;
    periods_checked = 0;
    restarts_seen = 0;
    remap_restart = 1'b0;
    policy_decisions = 0;
    holds_checked = 0;
    pc_off_count = 0;
    pc_deny_count = 0;
    downs_done = 0;
    returns_done = 0;
    moves_done = 0;
    denies_seen = 0;
    fw_walks_done = 0;
    walk_max = 300;
    map_ready_pct = 70;
    remap_period = PERIOD_W'(RemapPeriod);
    holds_at_period_end = 0;
    holds_at_start = 1'b0;
    quota_swap = 1'b0;
    answer_delay = 0;
    fw_walk_expected = '0;
    for (int s = 0; s < SLICES; s++) begin
      usage_pct[s] = 100 + 40 * s;
      deny_pct[s] = 0;
      got_walk_refused[s] = 0;
      fw_walk_done_due[s] = 0;
    end
    policy_enable = 1'b0;
    quota_mode = 1'b0;
    low_pct = 8'd4;
    high_pct = 8'd20;
    hysteresis = 4'd2;
    min_live = 5'(SLICES / 2);
    rif.cmd_valid = 1'b0;
    rif.cmd_op = RCMD_POWER_DOWN;
    rif.cmd_slice = '0;
    rif.cmd_bucket = '0;
    rif.walk_valid = 1'b0;
    rif.walk_op = WALK_CLEAN;
    rif.walk_filter = WFILT_ALL;
    rif.walk_slice = '0;
    rif.walk_steal = '0;
    rif.walk_base = '0;
    rif.walk_limit = '0;
    rif.walk_buckets = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_in_service(2000);

    // a firmware walk is never cut short: the walk of a power-down, a move or a return waits for it
    walk_max = 1500;
    fw_walk(WALK_CLEAN, WFILT_ALL, other, 1'b1);
    walk_max = 300;
    fw_command(RCMD_POWER_DOWN, other, 0);
    wait_idle(80000);
    fw_command(RCMD_POWER_UP, other, 0);
    wait_idle(80000);
    walk_max = 1500;
    fw_walk(WALK_CLEAN_INV, WFILT_RANGE, int'(m_slice[moved]), 1'b1);
    walk_max = 300;
    fw_command(RCMD_MOVE, target, moved);
    wait_idle(80000);
    fw_command(RCMD_POWER_DOWN, down, 0);
    wait_idle(80000);
    fw_command(RCMD_POWER_UP, down, 0);
    begin
      automatic int host = down;
      for (int b = down; b < NUM_BUCKETS; b += SLICES) begin
        if (m_slice[b] != down) host = int'(m_slice[b]);
      end
      repeat (10) @(posedge clk);
      walk_max = 1500;
      fw_walk(WALK_CLEAN, WFILT_BUCKET, host, walk_allowed(host));
      walk_max = 300;
    end
    wait_idle(80000);
    wait_in_service(4000);

    // a power command during a move is refused, for the move's target and its host
    walk_max = 1500;
    fw_command(RCMD_MOVE, target, moved);
    fw_command(RCMD_POWER_DOWN, target, 0);
    fw_command(RCMD_POWER_DOWN, int'(m_slice[moved]), 0);
    wait_idle(20000);
    walk_max = 300;
    power_all_up();

    // the return after a deny is a sequence until its last bucket is back
    deny_pct[other] = 100;
    fw_command(RCMD_POWER_DOWN, other, 0);
    while (!(rif.seq_busy && rif.seq_kind == SEQ_POWER_UP)) @(posedge clk);
    repeat (30) @(posedge clk);
    fw_command(RCMD_POWER_DOWN, down, 0);
    fw_command(RCMD_MOVE, target, moved);
    fw_walk(WALK_CLEAN, WFILT_ALL, other, 1'b0);
    wait_idle(80000);
    deny_pct[other] = 0;
    wait_in_service(4000);

    // a REMAP_PERIOD write takes effect from the next period, also below the cycles elapsed
    wait_period_pos(1200);
    remap_period = PERIOD_W'(1100);
    wait_period_pos(600);
    wait_period_pos(600);
    remap_period = PERIOD_W'(700);
    wait_period_pos(100);
    wait_period_pos(100);
    remap_period = PERIOD_W'(RemapPeriod);
    wait_period_pos(1100);

    // a command or walk in the policy's decision cycle is taken after the policy's power-down
    policy_race(0, 0, 0);
    policy_race(0, 1, 0);
    policy_race(0, 2, 0);
    policy_race(0, 3, 0);
    policy_race(0, 0, 1);
    policy_race(0, 2, 1);
    policy_race(0, 3, 1);

    // commands while the policy holds the sequencer, and in the cycle before the hold
    policy_race(0, 0, HoldFirst);
    policy_race(0, 3, HoldFirst);
    policy_race(0, 1, -1);
    policy_race(0, 2, HoldFirst);
    policy_race(0, 2, -1);
    policy_race(0, 0, HoldFirst - 1);
    policy_race(0, 1, HoldFirst - 1);
    policy_race(0, 3, HoldFirst - 1);
    policy_hold_idle(-1);
    policy_hold_idle(0);

    // a deny clears the cold streak, so the slice is not powered down again next period
    remap_period = PERIOD_W'(SLICES > 2 ? 12000 : 40000);
    walk_max = 60;
    for (int s = 0; s < SLICES; s++) usage_quota[s] = (s == other) ? 0 : 10;
    quota_mode = 1'b1;
    hysteresis = 4'd2;
    min_live = 5'd1;
    deny_pct[other] = 100;
    wait_period_pos(0);
    wait_period_pos(100);
    policy_enable = 1'b1;
    wait_period_pos(0);
    wait_period_pos(0);
    wait_period_pos(0);
    wait_period_pos(100);
    policy_enable = 1'b0;
    wait_idle(20000);
    deny_pct[other] = 0;
    quota_mode = 1'b0;
    remap_period = PERIOD_W'(RemapPeriod);
    walk_max = 300;
    wait_in_service(4000);

    // A restart cuts the period: the counts restart from zero and the cut period ends without a
    // decision, also where the restart falls in its last or first cycle.
    // wait_period_pos(n) returns in the cycle after position n.
    remap_period = PERIOD_W'(1300);
    wait_period_pos(0);
    wait_period_pos(700);
    restart_period();
    wait_period_pos(900);
    restart_period();
    wait_period_pos(1298);
    restart_period();
    wait_period_pos(1299);
    restart_period();
    wait_period_pos(1299);
    for (int s = 0; s < SLICES; s++) usage_quota[s] = (s == other) ? 0 : 10;
    quota_mode = 1'b1;
    hysteresis = 4'd1;
    min_live = 5'd1;
    wait_period_pos(100);
    policy_enable = 1'b1;
    wait_period_pos(1298);
    restart_period();
    wait_period_pos(100);
    policy_enable = 1'b0;
    wait_period_pos(0);
    quota_mode = 1'b0;
    hysteresis = 4'd2;
    remap_period = PERIOD_W'(RemapPeriod);
    wait_period_pos(0);
    if (restarts_seen != 5) fail($sformatf("%0d period restarts taken, expected 5", restarts_seen));

    // a power-down whose holds wait across period ends, while the least used slice alternates
    if (SLICES > 2) begin
      for (int s = 0; s < SLICES; s++) usage_quota[s] = (s == 0) ? 3 : (s == 1) ? 5 : 10;
      quota_mode = 1'b1;
      quota_swap = 1'b1;
      holds_at_start = 1'b1;
      remap_period = PERIOD_W'(1024);
      wait_period_pos(0);
      wait_period_pos(0);
      fw_command(RCMD_POWER_DOWN, down, 0);
      wait_idle(40000);
      holds_at_start = 1'b0;
      fw_command(RCMD_POWER_UP, down, 0);
      wait_idle(40000);
      quota_swap = 1'b0;
      quota_mode = 1'b0;
      remap_period = PERIOD_W'(RemapPeriod);
      wait_period_pos(0);
      if (holds_at_period_end < HomeCount) fail("power-down holds not taken after period ends");
    end

    // a power-down, then the commands it makes illegal
    fw_command(RCMD_POWER_DOWN, down, 0);
    fw_command(RCMD_MOVE, target, moved);
    fw_command(RCMD_POWER_UP, down, 0);
    wait_idle(40000);
    fw_command(RCMD_POWER_DOWN, down, 0);
    fw_command(RCMD_POWER_UP, other, 0);
    fw_command(RCMD_MOVE, down, moved);
    fw_command(RCMD_MOVE, int'(m_slice[moved]), moved);
    fw_command(reconfig_cmd_e'(2'd3), 0, 0);
    fw_walk(WALK_CLEAN, WFILT_ALL, down, 1'b0);
    fw_walk(WALK_INIT, WFILT_ALL, other, 1'b0);

    // firmware walks, and a walk on a slice whose walk runs
    fw_walk(WALK_CLEAN, WFILT_RANGE, other, 1'b1);
    fw_walk(WALK_CLEAN_INV, WFILT_ALL, other, 1'b0);
    fw_walk(WALK_CLEAN_INV, WFILT_BUCKET, last, SLICES > 2);
    repeat (400) @(posedge clk);

    // a move, with commands refused while it runs
    fw_command(RCMD_MOVE, target, moved);
    fw_command(RCMD_POWER_DOWN, other, 0);
    fw_walk(WALK_CLEAN, WFILT_ALL, target, walk_allowed(target));
    wait_idle(20000);

    // power-up with the return of the home buckets
    fw_command(RCMD_POWER_UP, down, 0);
    repeat (20) @(posedge clk);
    fw_walk(WALK_CLEAN, WFILT_ALL, down, 1'b0);
    wait_idle(60000);

    // a power-down that the power controller denies, then its return
    deny_pct[other] = 100;
    fw_command(RCMD_POWER_DOWN, other, 0);
    wait_idle(80000);
    deny_pct[other] = 0;
    fw_command(RCMD_MOVE, moved % SLICES, moved);
    wait_idle(20000);
    fw_command(RCMD_MOVE, 1, 0);
    wait_idle(20000);
    fw_command(RCMD_MOVE, 0, 0);
    wait_idle(20000);
    wait_in_service(2000);

    // exact thresholds: 100 c equal to LOW_PCT T is not cold, equal to HIGH_PCT T is not hot
    hysteresis = 4'd1;
    min_live   = 5'd1;
    for (int s = 0; s < SLICES; s++) begin
      usage_quota[s] = (s == 0) ? 4 : (s == 1) ? 96 - 6 * (SLICES - 2) : 6;
    end
    quota_mode = 1'b1;
    repeat (2 * RemapPeriod) @(posedge clk);
    policy_enable = 1'b1;
    repeat (3 * RemapPeriod) @(posedge clk);
    policy_enable = 1'b0;
    if (SLICES > 2) begin
      fw_command(RCMD_POWER_DOWN, 5, 0);
      wait_idle(40000);
      for (int s = 0; s < SLICES; s++) begin
        usage_quota[s] = (s == 2) ? 20 : (s == 5) ? 0 : (s < 12) ? 6 : 5;
      end
      hysteresis = 4'd0;
      repeat (2 * RemapPeriod) @(posedge clk);
      policy_enable = 1'b1;
      repeat (3 * RemapPeriod) @(posedge clk);
      policy_enable = 1'b0;
      fw_command(RCMD_POWER_UP, 5, 0);
      wait_idle(40000);

      // two cold slices with equal counts, the lower number goes first
      for (int s = 0; s < SLICES; s++) begin
        usage_quota[s] = (s == 3 || s == 4) ? 2 : (s < 14) ? 7 : 6;
      end
      hysteresis = 4'd1;
      repeat (2 * RemapPeriod) @(posedge clk);
      policy_enable = 1'b1;
      repeat (RemapPeriod) @(posedge clk);
      policy_enable = 1'b0;
      wait_idle(40000);
      if (powered[3] || !powered[4])
        fail("tie of two cold slices not broken toward the lower number");
      fw_command(RCMD_POWER_UP, 3, 0);
      wait_idle(40000);
    end
    quota_mode = 1'b0;
    hysteresis = 4'd2;
    min_live   = 5'(SLICES > 2 ? 13 : 1);

    // the policy: cold slices go down to the live minimum, then a hot slice brings one back
    for (int s = 0; s < SLICES; s++) begin
      usage_pct[s] = (s % 4 == 1) ? 2 : 300;
    end
    walk_max = 120;
    policy_enable = 1'b1;
    repeat (SLICES > 2 ? 14 : 6) begin
      repeat (RemapPeriod) @(posedge clk);
    end
    wait_idle(60000);
    for (int s = 0; s < SLICES; s++) begin
      usage_pct[s] = (s == 0) ? 900 : 30;
    end
    repeat (6) begin
      repeat (RemapPeriod) @(posedge clk);
    end
    policy_enable = 1'b0;
    wait_idle(80000);

    // random commands with random denies
    for (int s = 0; s < SLICES; s++) begin
      usage_pct[s] = $urandom_range(20, 600);
      deny_pct[s]  = 30;
    end
    for (int step = 0; step < (SLICES > 2 ? 40 : 20); step++) begin
      automatic int pick = $urandom_range(99);
      automatic int slice = $urandom_range(SLICES - 1);
      automatic int bucket = $urandom_range(NUM_BUCKETS - 1);
      if (pick < 30) fw_command(RCMD_POWER_DOWN, slice, 0);
      else if (pick < 55) fw_command(RCMD_POWER_UP, slice, 0);
      else if (pick < 90) fw_command(RCMD_MOVE, slice, bucket);
      else if (!m_walk_busy[slice] && !fw_walk_running[slice]) begin
        fw_walk(WALK_CLEAN, WFILT_ALL, slice, walk_allowed(slice));
      end
      wait_idle(80000);
      repeat ($urandom_range(0, 50)) @(posedge clk);
    end
    repeat (400) @(posedge clk);

    // reset in the middle of a power-down, with a command in the first cycle after it
    for (int s = 0; s < SLICES; s++) deny_pct[s] = 0;
    for (int s = 0; s < SLICES; s++) begin
      if (!powered[s]) begin
        fw_command(RCMD_POWER_UP, s, 0);
        wait_idle(40000);
      end
    end
    wait_in_service(4000);
    fw_command(RCMD_POWER_DOWN, 1, 0);
    repeat ($urandom_range(20, 400)) @(posedge clk);
    rst_n <= 1'b0;
    exp_start = 1'b0;
    repeat (3) @(posedge clk);
    begin
      automatic int refused0 = got_refused;
      rst_n <= 1'b1;
      rif.cmd_valid <= 1'b1;
      rif.cmd_op <= RCMD_POWER_DOWN;
      rif.cmd_slice <= slice_idx_t'(1);
      @(posedge clk);
      rif.cmd_valid <= 1'b0;
      repeat (4) @(posedge clk);
      checks++;
      if (got_refused != refused0 + 1 || rif.seq_busy)
        fail("command in the first cycle after reset not refused");
      if (qreqn != '1 || qactive != '1 || powered != '1)
        fail("Q-channels not in Q_RUN after reset");
      checks++;
      if (rif.usage_total_last != '0 || rif.usage_last != '0)
        fail("usage of the last period not zero after reset");
    end
    wait_in_service(4000);

    // reset in step 5 before the power controller answers, and reset with a slice stopped
    answer_delay = 5000;
    fw_command(RCMD_POWER_DOWN, 1, 0);
    while (qreqn[1]) @(posedge clk);
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    exp_start = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    answer_delay = 0;
    repeat (2) @(posedge clk);
    if (qreqn != '1 || powered != '1) fail("Q-channels not in Q_RUN after a reset in step 5");
    wait_in_service(4000);
    fw_command(RCMD_POWER_DOWN, 1, 0);
    wait_idle(40000);
    if (powered[1]) fail("slice 1 not stopped before the reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (qreqn != '1 || powered != '1) fail("Q-channels not in Q_RUN after a reset in Q_STOPPED");
    wait_in_service(4000);
    fw_command(RCMD_POWER_DOWN, 1, 0);
    wait_idle(40000);

    $display(
        "tb_reconfig: %0d slices, %0d periods checked, %0d policy decisions, %0d holds checked",
        SLICES, periods_checked, policy_decisions, holds_checked);
    $display("tb_reconfig: %0d power-downs, %0d returns, %0d moves, %0d denies, %0d firmware walks",
             downs_done, returns_done, moves_done, denies_seen, fw_walks_done);
    if (downs_done < 2 || returns_done < 2 || moves_done < (SLICES > 2 ? 2 : 1) || denies_seen < 1 || fw_walks_done < 2 ||
        policy_decisions < 2 || holds_checked < 2 * HomeCount) begin
      fail("the test did not reach every sequence kind");
    end
    if (errors != 0) $fatal(1, "tb_reconfig: %0d errors", errors);
    $display("PASS %0d checks", checks);
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "tb_reconfig: timeout");
  end

endmodule
