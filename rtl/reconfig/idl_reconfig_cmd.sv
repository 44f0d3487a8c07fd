module idl_reconfig_cmd
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES
) (
    input logic clk,
    input logic rst_n,

    // firmware command, one cycle
    input logic          cmd_valid,
    input reconfig_cmd_e cmd_op,
    input slice_idx_t    cmd_slice,
    input bucket_t       cmd_bucket,

    // sequencer held for the policy, and its decision, one cycle
    input logic       policy_hold,
    input logic       policy_valid,
    input logic       policy_power_up,
    input slice_idx_t policy_slice,

    // firmware walk, one cycle
    input logic                           fw_walk_valid,
    input walk_op_e                       fw_walk_op,
    input walk_filter_e                   fw_walk_filter,
    input slice_idx_t                     fw_walk_slice,
    input logic         [    STEAL_W-1:0] fw_walk_steal,
    input line_addr_t                     fw_walk_base,
    input line_addr_t                     fw_walk_limit,
    input logic         [NUM_BUCKETS-1:0] fw_walk_buckets,

    // walks of the sequencer
    input  logic                       seq_walk_valid,
    input  slice_idx_t                 seq_walk_slice,
    input  walk_filter_e               seq_walk_filter,
    input  walk_op_e                   seq_walk_op,
    input  bucket_t                    seq_walk_bucket,
    input  logic         [STEAL_W-1:0] seq_steal,
    output logic                       seq_walk_grant,

    // state
    input logic                            seq_busy,
    input logic          [ NUM_SLICES-1:0] involved,
    input logic          [ NUM_SLICES-1:0] in_service,
    input logic          [ NUM_SLICES-1:0] powered,
    input slice_idx_t    [NUM_BUCKETS-1:0] table_slice,
    input bucket_state_e [NUM_BUCKETS-1:0] table_state,

    // sequence start
    output logic       start_valid,
    output seq_kind_e  start_kind,
    output slice_idx_t start_slice,
    output bucket_t    start_bucket,

    // slice walk ports
    input  logic         [ NUM_SLICES-1:0] slice_walk_busy,
    input  logic         [ NUM_SLICES-1:0] slice_walk_done,
    output logic         [ NUM_SLICES-1:0] walk_start,
    output walk_op_e     [ NUM_SLICES-1:0] walk_op,
    output walk_filter_e [ NUM_SLICES-1:0] walk_filter,
    output line_addr_t                     walk_base      [NUM_SLICES],
    output line_addr_t                     walk_limit     [NUM_SLICES],
    output logic         [NUM_BUCKETS-1:0] walk_buckets   [NUM_SLICES],
    output logic         [    STEAL_W-1:0] walk_steal     [NUM_SLICES],
    output logic         [ NUM_SLICES-1:0] walk_running,

    // interrupt causes, one cycle
    output logic [MAX_SLICES-1:0] walk_done,
    output logic [MAX_SLICES-1:0] walk_refused,
    output logic                  move_rejected,
    output logic                  cmd_refused
);

  function automatic logic [NUM_SLICES-1:0] slice_onehot(slice_idx_t slice);
    logic [NUM_SLICES-1:0] onehot;
    for (int s = 0; s < NUM_SLICES; s++) begin
      onehot[s] = (slice == slice_idx_t'(s));
    end
    return onehot;
  endfunction

  // firmware walk
  logic fw_q_valid;
  walk_op_e fw_q_op;
  walk_filter_e fw_q_filter;
  slice_idx_t fw_q_slice;
  logic [STEAL_W-1:0] fw_q_steal;
  logic [NUM_SLICES-1:0] fw_q_onehot;
  logic fw_accept;
  logic fw_refused;

  // command register stage
  logic cmd_q_valid;
  reconfig_cmd_e cmd_q_op;
  slice_idx_t cmd_q_slice;
  bucket_t cmd_q_bucket;
  logic policy_q_valid;
  logic policy_q_power_up;
  slice_idx_t policy_q_slice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q_valid <= 1'b0;
      cmd_q_op <= RCMD_POWER_DOWN;
      cmd_q_slice <= '0;
      cmd_q_bucket <= '0;
      policy_q_valid <= 1'b0;
      policy_q_power_up <= 1'b0;
      policy_q_slice <= '0;
    end else begin
      cmd_q_valid <= cmd_valid;
      cmd_q_op <= cmd_op;
      cmd_q_slice <= cmd_slice;
      cmd_q_bucket <= cmd_bucket;
      policy_q_valid <= policy_valid;
      policy_q_power_up <= policy_power_up;
      policy_q_slice <= policy_slice;
    end
  end

  // acceptance rules
  // A firmware command in the cycle of a policy decision is taken after it, and a start
  // still on its way to the sequencer counts as a running sequence. While the policy holds
  // the sequencer every command is refused as if a sequence ran, but walks are checked only
  // against slices that a sequence names.
  logic busy_any;
  logic [NUM_SLICES-1:0] start_involved;
  logic [NUM_SLICES-1:0] policy_onehot;
  logic policy_down_ok;
  logic policy_up_ok;
  logic policy_start;
  logic cmd_busy;
  logic [NUM_SLICES-1:0] cmd_onehot;
  logic cmd_down;
  logic cmd_up;
  logic cmd_move;
  logic cmd_other;
  logic down_ok;
  logic up_ok;
  logic move_ok;
  logic cmd_start;
  slice_idx_t move_host;
  logic [NUM_SLICES-1:0] host_onehot;
  logic [NUM_SLICES-1:0] new_involved;

  assign busy_any = seq_busy || start_valid;

  // policy
  assign policy_onehot = slice_onehot(policy_q_slice);
  assign policy_down_ok = !busy_any && |(in_service & policy_onehot) &&
      |(in_service & ~policy_onehot);
  assign policy_up_ok = !busy_any && (policy_onehot != '0) && !(|(powered & policy_onehot));
  assign policy_start = policy_q_valid && (policy_q_power_up ? policy_up_ok : policy_down_ok);

  // firmware, behind the policy
  assign cmd_busy = busy_any || policy_start || policy_hold;
  assign cmd_onehot = slice_onehot(cmd_q_slice);
  assign cmd_down = cmd_q_valid && (cmd_q_op == RCMD_POWER_DOWN);
  assign cmd_up = cmd_q_valid && (cmd_q_op == RCMD_POWER_UP);
  assign cmd_move = cmd_q_valid && (cmd_q_op == RCMD_MOVE);
  assign cmd_other = cmd_q_valid && !(cmd_q_op inside {RCMD_POWER_DOWN, RCMD_POWER_UP, RCMD_MOVE});
  assign move_host = table_slice[cmd_q_bucket];
  assign host_onehot = slice_onehot(move_host);

  assign down_ok = !cmd_busy && |(in_service & cmd_onehot) && |(in_service & ~cmd_onehot);
  assign up_ok = !cmd_busy && (cmd_onehot != '0) && !(|(powered & cmd_onehot));
  assign move_ok = !cmd_busy && (table_state[cmd_q_bucket] == BKT_NORMAL) &&
      |(in_service & host_onehot) && |(in_service & cmd_onehot) && (move_host != cmd_q_slice);
  assign cmd_start = (cmd_down && down_ok) || (cmd_up && up_ok) || (cmd_move && move_ok);

  // slices of a sequence accepted in this cycle
  always_comb begin
    new_involved = '0;
    if (policy_start) begin
      new_involved = policy_onehot;
    end else if (cmd_start) begin
      new_involved = cmd_onehot | (cmd_move ? host_onehot : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
      start_kind <= SEQ_NONE;
      start_slice <= '0;
      start_bucket <= '0;
      start_involved <= '0;
      move_rejected <= 1'b0;
      cmd_refused <= 1'b0;
    end else begin
      start_valid <= policy_start || cmd_start;
      start_involved <= new_involved;
      start_bucket <= cmd_q_bucket;
      move_rejected <= cmd_move && !move_ok;
      cmd_refused <= fw_refused || cmd_other || (cmd_down && !down_ok) || (cmd_up && !up_ok);
      if (policy_start) begin
        start_kind  <= policy_q_power_up ? SEQ_POWER_UP : SEQ_POWER_DOWN;
        start_slice <= policy_q_slice;
      end else begin
        start_kind  <= cmd_move ? SEQ_MOVE : cmd_up ? SEQ_POWER_UP : SEQ_POWER_DOWN;
        start_slice <= cmd_q_slice;
      end
    end
  end

  // firmware walk register stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_q_valid <= 1'b0;
      fw_q_op <= WALK_INIT;
      fw_q_filter <= WFILT_ALL;
      fw_q_slice <= '0;
      fw_q_steal <= '0;
    end else begin
      fw_q_valid <= fw_walk_valid;
      fw_q_op <= fw_walk_op;
      fw_q_filter <= fw_walk_filter;
      fw_q_slice <= fw_walk_slice;
      fw_q_steal <= fw_walk_steal;
    end
  end

  // walk ownership per slice
  logic [NUM_SLICES-1:0] fw_owner;
  logic [NUM_SLICES-1:0] seq_owner;
  logic [NUM_SLICES-1:0] seq_req_onehot;
  logic [NUM_SLICES-1:0] seq_grant_onehot;

  assign walk_running = slice_walk_busy | fw_owner | seq_owner | walk_start;
  assign fw_q_onehot = slice_onehot(fw_q_slice);
  assign fw_accept = fw_q_valid && (fw_q_op != WALK_INIT) && |(in_service & fw_q_onehot) &&
      !(|((involved | (start_valid ? start_involved : '0) | new_involved) & fw_q_onehot)) &&
      !(|(walk_running & fw_q_onehot));
  assign fw_refused = fw_q_valid && !fw_accept;

  // The sequencer only walks slices of its own sequence, which firmware walks cannot start on,
  // so the two never start on one slice in the same cycle.
  assign seq_req_onehot = slice_onehot(seq_walk_slice);
  assign seq_grant_onehot = (seq_walk_valid && !(|(walk_running & seq_req_onehot))) ?
      seq_req_onehot : '0;
  assign seq_walk_grant = |seq_grant_onehot;

  // fields stay put until the next start on the slice
  logic [NUM_SLICES-1:0] start_next;

  assign start_next = (fw_accept ? fw_q_onehot : '0) | seq_grant_onehot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fw_owner <= '0;
      seq_owner <= '0;
      walk_start <= '0;
      walk_done <= '0;
      walk_refused <= '0;
    end else begin
      walk_start <= start_next;
      fw_owner <= (fw_owner & ~slice_walk_done) | (fw_accept ? fw_q_onehot : '0);
      seq_owner <= (seq_owner & ~slice_walk_done) | seq_grant_onehot;
      walk_done <= MAX_SLICES'(fw_owner & slice_walk_done);
      walk_refused <= fw_refused ? (MAX_SLICES'(1) << fw_q_slice) : '0;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_walk
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        walk_op[s] <= WALK_CLEAN;
        walk_filter[s] <= WFILT_ALL;
        walk_base[s] <= '0;
        walk_limit[s] <= '0;
        walk_buckets[s] <= '0;
        walk_steal[s] <= '0;
      end else if (seq_grant_onehot[s]) begin
        walk_op[s] <= seq_walk_op;
        walk_filter[s] <= seq_walk_filter;
        walk_buckets[s] <= NUM_BUCKETS'(1) << seq_walk_bucket;
        walk_steal[s] <= seq_steal;
      end else if (fw_accept && fw_q_onehot[s]) begin
        walk_op[s] <= fw_q_op;
        walk_filter[s] <= fw_q_filter;
        walk_base[s] <= fw_walk_base;
        walk_limit[s] <= fw_walk_limit;
        walk_buckets[s] <= fw_walk_buckets;
        walk_steal[s] <= fw_q_steal;
      end
    end
  end

endmodule
