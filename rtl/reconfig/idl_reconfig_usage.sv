module idl_reconfig_usage
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned MIN_PERIOD = 1024
) (
    input logic clk,
    input logic rst_n,

    // accepted line requests, one pulse per slice
    input logic [NUM_SLICES-1:0] usage_access,

    // settings
    input logic                policy_enable,
    input logic [   PCT_W-1:0] policy_low_pct,
    input logic [   PCT_W-1:0] policy_high_pct,
    input logic [  HYST_W-1:0] policy_hysteresis,
    input logic [   SLICE_W:0] policy_min_live,
    input logic [PERIOD_W-1:0] remap_period,
    input logic                remap_restart,

    // slice and sequencer state, a sequence counting as busy from its start pulse
    input logic [NUM_SLICES-1:0] in_service,
    input logic [NUM_SLICES-1:0] powered,
    input logic                  seq_busy,
    input logic [NUM_SLICES-1:0] deny_clear,

    // counts
    output logic [NUM_SLICES-1:0][USAGE_W-1:0] usage_current,
    output logic [NUM_SLICES-1:0][USAGE_W-1:0] usage_last,
    output logic [   USAGE_W-1:0]              usage_total_last,
    output logic                               period_end,

    // sequencer held for the decision, and the decision, one cycle
    output logic       policy_hold,
    output logic       policy_valid,
    output logic       policy_power_up,
    output slice_idx_t policy_slice
);

  localparam int unsigned AccessSumW = $clog2(NUM_SLICES + 1);
  localparam int unsigned LiveW = SLICE_W + 1;
  localparam int unsigned ProductW = USAGE_W + PCT_W;
  localparam int unsigned HalfW = USAGE_W / 2;
  localparam int unsigned HalfProductW = HalfW + PCT_W;
  localparam int unsigned ScanW = $clog2(NUM_SLICES + 1);
  localparam int unsigned IndexW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam logic [HYST_W-1:0] StreakMax = '1;
  localparam logic [PERIOD_W-1:0] MinPeriodLimit = PERIOD_W'(MIN_PERIOD - 1);

  // access pulses, registered twice so that the sum has a cycle of its own
  logic [NUM_SLICES-1:0] access_q;
  logic [NUM_SLICES-1:0] access_qq;
  logic [AccessSumW-1:0] access_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q <= '0;
      access_qq <= '0;
      access_sum_q <= '0;
    end else begin
      access_q <= usage_access;
      access_qq <= access_q;
      access_sum_q <= AccessSumW'($countones(access_q));
    end
  end

  // period timer
  // The length is loaded in the first cycle of each period. A restart starts a period in the
  // next cycle, whether or not the current one ends, and that period never ends in its first
  // cycle, because the length is at least 1,024.
  // The last cycle is known a cycle ahead and registered once per slice counter, because its
  // enable reaches every bit of the counters and their snapshots.
  logic [PERIOD_W-1:0] period_early;
  logic [PERIOD_W-1:0] period_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PERIOD_W-1:0] period_count_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic period_first;
  logic period_last_cycle;
  logic period_next_last;
  logic [NUM_SLICES-1:0] slice_last_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_early <= MinPeriodLimit - PERIOD_W'(1);
    end else if (period_first) begin
      if (remap_period <= MinPeriodLimit) begin
        period_early <= MinPeriodLimit - PERIOD_W'(1);
      end else begin
        period_early <= remap_period - PERIOD_W'(2);
      end
    end
  end

  assign period_next_last = !period_last_cycle && (period_count >= period_early);

  idl_reconfig_counter #(
      .WIDTH(PERIOD_W),
      .ADD_W(1)
  ) u_period_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (remap_restart || period_last_cycle),
      .add       (1'b1),
      .count     (period_count),
      .count_next(period_count_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_end <= 1'b0;
      period_first <= 1'b1;
      period_last_cycle <= 1'b0;
      slice_last_cycle <= '0;
    end else if (remap_restart) begin
      period_end <= 1'b0;
      period_first <= 1'b1;
      period_last_cycle <= 1'b0;
      slice_last_cycle <= '0;
    end else begin
      period_end <= period_last_cycle;
      period_first <= period_last_cycle;
      period_last_cycle <= period_next_last;
      slice_last_cycle <= {NUM_SLICES{period_next_last}};
    end
  end

  // per-slice counters
  // The counters are built in 8-bit segments with registered all-ones flags, so that no 32-bit
  // carry chain lies between two registers, whatever form synthesis gives the adders.
  logic [USAGE_W-1:0] total_current;
  logic [USAGE_W-1:0] total_next;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_count
    logic [USAGE_W-1:0] count_next;

    idl_reconfig_counter #(
        .WIDTH(USAGE_W),
        .ADD_W(1)
    ) u_counter (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (remap_restart || slice_last_cycle[s]),
        .add       (access_qq[s]),
        .count     (usage_current[s]),
        .count_next(count_next)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        usage_last[s] <= '0;
      end else if (!remap_restart && slice_last_cycle[s]) begin
        usage_last[s] <= count_next;
      end
    end
  end

  idl_reconfig_counter #(
      .WIDTH(USAGE_W),
      .ADD_W(AccessSumW)
  ) u_total (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (remap_restart || period_last_cycle),
      .add       (access_sum_q),
      .count     (total_current),
      .count_next(total_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      usage_total_last <= '0;
    end else if (!remap_restart && period_last_cycle) begin
      usage_total_last <= total_next;
    end
  end

  // settings at the period end
  logic period_end_q;
  logic snap_enable;
  logic snap_total_zero;
  logic [HYST_W-1:0] snap_hysteresis;
  logic [SLICE_W:0] snap_min_live;
  logic [ProductW-1:0] low_product;
  logic [ProductW-1:0] high_product;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_enable <= 1'b0;
      snap_total_zero <= 1'b1;
      snap_hysteresis <= HYST_W'(1);
      snap_min_live <= '0;
    end else if (period_end) begin
      snap_enable <= policy_enable;
      snap_total_zero <= (usage_total_last == '0);
      snap_hysteresis <= (policy_hysteresis == '0) ? HYST_W'(1) : policy_hysteresis;
      snap_min_live <= policy_min_live;
    end
  end

  // thresholds times the total, over two cycles
  // Each half of the total is multiplied at the period end and the halves are added in the
  // next cycle. The scan compares against the products no earlier than three cycles after the
  // period end, so the second cycle costs the decision nothing.
  logic [HalfProductW-1:0] low_part_lo;
  logic [HalfProductW-1:0] low_part_hi;
  logic [HalfProductW-1:0] high_part_lo;
  logic [HalfProductW-1:0] high_part_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_part_lo  <= '0;
      low_part_hi  <= '0;
      high_part_lo <= '0;
      high_part_hi <= '0;
    end else if (period_end) begin
      low_part_lo <= HalfProductW'(policy_low_pct) * HalfProductW'(usage_total_last[0+:HalfW]);
      low_part_hi <= HalfProductW'(policy_low_pct) * HalfProductW'(usage_total_last[HalfW+:HalfW]);
      high_part_lo <= HalfProductW'(policy_high_pct) * HalfProductW'(usage_total_last[0+:HalfW]);
      high_part_hi <= HalfProductW'(policy_high_pct) * HalfProductW'(usage_total_last[HalfW+:HalfW]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_product  <= '0;
      high_product <= '0;
    end else if (period_end_q) begin
      low_product  <= ProductW'(low_part_lo) + (ProductW'(low_part_hi) << HalfW);
      high_product <= ProductW'(high_part_lo) + (ProductW'(high_part_hi) << HalfW);
    end
  end

  // slice and sequence state, two cycles after the period end
  // A CMD write completed in the period's last cycle has raised seq_busy by then, so the
  // decision sees its sequence. The scan and the decision use only this sample,
  // so a sequence that ends during the scan cannot mix two views of the slices.
  logic state_sample;
  logic snap_seq_busy;
  logic [NUM_SLICES-1:0] snap_in_service;
  logic [NUM_SLICES-1:0] snap_powered;
  logic [LiveW-1:0] snap_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_end_q <= 1'b0;
      state_sample <= 1'b0;
    end else begin
      period_end_q <= period_end;
      state_sample <= period_end_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_seq_busy <= 1'b0;
      snap_in_service <= '0;
      snap_powered <= '0;
      snap_live <= '0;
    end else if (state_sample) begin
      snap_seq_busy <= seq_busy;
      snap_in_service <= in_service;
      snap_powered <= powered;
      snap_live <= LiveW'($countones(in_service));
    end
  end

  // sequencer hold
  // From the sample to the decision no command may start a sequence, because the decision
  // already counts the sequencer as free. A slice is named only at the decision.
  logic hold_start;
  logic hold_active;
  logic decide_q;

  assign hold_start  = state_sample && snap_enable && !seq_busy;
  assign policy_hold = hold_start || hold_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_active <= 1'b0;
    end else if (hold_start) begin
      hold_active <= 1'b1;
    end else if (decide_q) begin
      hold_active <= 1'b0;
    end
  end

  // scan, one slice per cycle
  logic scan_active;
  logic [ScanW-1:0] scan_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_active <= 1'b0;
      scan_index  <= '0;
    end else if (period_end) begin
      scan_active <= policy_enable;
      scan_index  <= '0;
    end else if (scan_active) begin
      scan_active <= (scan_index != ScanW'(NUM_SLICES - 1));
      scan_index  <= scan_index + ScanW'(1);
    end
  end

  // scan read stage
  logic read_valid;
  logic read_last;
  logic [IndexW-1:0] read_index;
  logic [USAGE_W-1:0] read_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_last  <= 1'b0;
      read_index <= '0;
      read_count <= '0;
    end else begin
      read_valid <= scan_active;
      read_last  <= scan_active && (scan_index == ScanW'(NUM_SLICES - 1));
      read_index <= scan_index[IndexW-1:0];
      read_count <= usage_last[scan_index[IndexW-1:0]];
    end
  end

  // scan stage a: scale the count by 100
  logic stage_a_valid;
  logic stage_a_last;
  slice_idx_t stage_a_slice;
  logic [IndexW-1:0] stage_a_index;
  logic [USAGE_W-1:0] stage_a_count;
  logic [ProductW-1:0] stage_a_scaled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_a_valid <= 1'b0;
      stage_a_last  <= 1'b0;
      stage_a_slice <= '0;
      stage_a_index <= '0;
      stage_a_count <= '0;
    end else begin
      stage_a_valid <= read_valid;
      stage_a_last  <= read_valid && read_last;
      stage_a_slice <= SLICE_W'(read_index);
      stage_a_index <= read_index;
      stage_a_count <= read_count;
    end
  end

  // data only, read together with stage_a_valid
  always_ff @(posedge clk) begin
    stage_a_scaled <= (ProductW'(read_count) << 6) + (ProductW'(read_count) << 5) +
        (ProductW'(read_count) << 2);
  end

  // scan stage b: streaks and candidates
  logic [HYST_W-1:0] cold_streak[NUM_SLICES];
  logic [HYST_W-1:0] hot_streak[NUM_SLICES];
  logic [HYST_W-1:0] cold_next;
  logic [HYST_W-1:0] hot_next;
  logic scan_cold;
  logic scan_hot;
  logic scan_in_service;
  logic candidate_valid;
  slice_idx_t candidate_slice;
  logic [USAGE_W-1:0] candidate_count;
  logic any_hot;
  logic decide;

  assign scan_cold = (stage_a_scaled < low_product);
  assign scan_hot = (stage_a_scaled > high_product);
  assign scan_in_service = snap_in_service[stage_a_index];

  always_comb begin
    cold_next = cold_streak[stage_a_index];
    hot_next  = hot_streak[stage_a_index];
    if (!scan_in_service) begin
      cold_next = '0;
      hot_next  = '0;
    end else if (!snap_total_zero) begin
      cold_next = !scan_cold ? '0 : (cold_next == StreakMax) ? cold_next : cold_next + HYST_W'(1);
      hot_next  = !scan_hot ? '0 : (hot_next == StreakMax) ? hot_next : hot_next + HYST_W'(1);
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_streak
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cold_streak[s] <= '0;
        hot_streak[s]  <= '0;
      end else begin
        if (stage_a_valid && stage_a_slice == slice_idx_t'(s)) begin
          cold_streak[s] <= cold_next;
          hot_streak[s]  <= hot_next;
        end
        if (deny_clear[s]) begin
          cold_streak[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
      candidate_slice <= '0;
      candidate_count <= '0;
      any_hot <= 1'b0;
      decide <= 1'b0;
      decide_q <= 1'b0;
    end else begin
      decide   <= stage_a_valid && stage_a_last;
      decide_q <= decide;
      if (period_end) begin
        candidate_valid <= 1'b0;
        any_hot <= 1'b0;
      end else if (stage_a_valid) begin
        if (scan_in_service && cold_next >= snap_hysteresis &&
            (!candidate_valid || stage_a_count < candidate_count)) begin
          candidate_valid <= 1'b1;
          candidate_slice <= stage_a_slice;
          candidate_count <= stage_a_count;
        end
        if (scan_in_service && hot_next >= snap_hysteresis) begin
          any_hot <= 1'b1;
        end
      end
    end
  end

  // decision: a power-up for a hot slice goes ahead of a power-down
  logic off_valid;
  slice_idx_t off_slice;

  always_comb begin
    off_valid = 1'b0;
    off_slice = '0;
    for (int s = NUM_SLICES - 1; s >= 0; s--) begin
      if (!snap_powered[s]) begin
        off_valid = 1'b1;
        off_slice = slice_idx_t'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      policy_valid <= 1'b0;
      policy_power_up <= 1'b0;
      policy_slice <= '0;
    end else begin
      policy_valid <= 1'b0;
      if (decide && snap_enable && !snap_seq_busy) begin
        if (any_hot && off_valid) begin
          policy_valid <= 1'b1;
          policy_power_up <= 1'b1;
          policy_slice <= off_slice;
        end else if (candidate_valid && LiveW'(snap_live) > LiveW'(snap_min_live)) begin
          policy_valid <= 1'b1;
          policy_power_up <= 1'b0;
          policy_slice <= candidate_slice;
        end
      end
    end
  end

endmodule
