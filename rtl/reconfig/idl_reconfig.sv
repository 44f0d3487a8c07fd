module idl_reconfig
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned MIN_PERIOD = 1024,
    // wait between a drain command and its walk, so that the mask has reached every slice
    parameter int unsigned MASK_DELAY = 4
) (
    input logic clk,
    input logic rst_n,

    idl_bucket_ctl_if.ctl         bucket_ctl,
    idl_slice_ctl_if.ctl          slice_ctl [NUM_SLICES],
    idl_reconfig_regs_if.reconfig regs,

    // slices
    input  logic [NUM_SLICES-1:0] usage_access,
    output logic [NUM_SLICES-1:0] powered,
    output logic [NUM_SLICES-1:0] slice_draining,

    // Q-channels, one per slice
    output logic [NUM_SLICES-1:0] qreqn,
    output logic [NUM_SLICES-1:0] qactive,
    input  logic [NUM_SLICES-1:0] qacceptn,
    input  logic [NUM_SLICES-1:0] qdeny
);

  // slice ports
  logic [NUM_SLICES-1:0] tags_ready;
  logic [NUM_SLICES-1:0] idle;
  logic [NUM_SLICES-1:0] marked_clear;
  logic [NUM_SLICES-1:0] slice_walk_busy;
  logic [NUM_SLICES-1:0] slice_walk_done;
  logic [NUM_SLICES-1:0] mshr_mark;
  logic [NUM_SLICES-1:0] walk_start;
  walk_op_e [NUM_SLICES-1:0] walk_op;
  walk_filter_e [NUM_SLICES-1:0] walk_filter;
  line_addr_t walk_base[NUM_SLICES];
  line_addr_t walk_limit[NUM_SLICES];
  logic [NUM_BUCKETS-1:0] walk_buckets[NUM_SLICES];
  logic [STEAL_W-1:0] walk_steal[NUM_SLICES];

  // Q-channel controllers
  logic [NUM_SLICES-1:0] stop_req;
  logic [NUM_SLICES-1:0] start_req;
  logic [NUM_SLICES-1:0] qch_running;
  logic [NUM_SLICES-1:0] qch_stopped;
  logic [NUM_SLICES-1:0] qch_denied;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    logic qacceptn_sync;
    logic qdeny_sync;

    assign tags_ready[s] = slice_ctl[s].tags_ready;
    assign idle[s] = slice_ctl[s].idle;
    assign marked_clear[s] = slice_ctl[s].mshr_marked_clear;
    assign slice_walk_busy[s] = slice_ctl[s].walk_busy;
    assign slice_walk_done[s] = slice_ctl[s].walk_done;
    assign slice_ctl[s].mshr_mark = mshr_mark[s];
    assign slice_ctl[s].walk_start = walk_start[s];
    assign slice_ctl[s].walk_op = walk_op[s];
    assign slice_ctl[s].walk_filter = walk_filter[s];
    assign slice_ctl[s].walk_base = walk_base[s];
    assign slice_ctl[s].walk_limit = walk_limit[s];
    assign slice_ctl[s].walk_buckets = walk_buckets[s];
    assign slice_ctl[s].walk_steal = walk_steal[s];

    idl_sync #(
        .WIDTH      (2),
        .RESET_VALUE(2'b10)
    ) u_qch_sync (
        .clk     (clk),
        .rst_n   (rst_n),
        .async_in({qacceptn[s], qdeny[s]}),
        .sync_out({qacceptn_sync, qdeny_sync})
    );

    idl_qch_ctrl u_qch (
        .clk      (clk),
        .rst_n    (rst_n),
        .stop_req (stop_req[s]),
        .start_req(start_req[s]),
        .running  (qch_running[s]),
        .stopped  (qch_stopped[s]),
        .denied   (qch_denied[s]),
        .qreqn    (qreqn[s]),
        .qactive  (qactive[s]),
        .qacceptn (qacceptn_sync),
        .qdeny    (qdeny_sync)
    );
  end

  assign powered = ~qch_stopped;

  // service state
  logic [NUM_SLICES-1:0] locked;
  logic [NUM_SLICES-1:0] involved;
  logic [NUM_SLICES-1:0] in_service;
  logic [NUM_SLICES-1:0] walk_running;

  assign in_service = powered & tags_ready & ~locked;

  // usage and policy
  logic [NUM_SLICES-1:0][USAGE_W-1:0] usage_current;
  logic [NUM_SLICES-1:0][USAGE_W-1:0] usage_last;
  logic period_end;
  logic seq_active;
  logic policy_hold;
  logic policy_valid;
  logic policy_power_up;
  slice_idx_t policy_slice;
  logic seq_busy;
  logic [NUM_SLICES-1:0] deny_clear;

  idl_reconfig_usage #(
      .NUM_SLICES(NUM_SLICES),
      .MIN_PERIOD(MIN_PERIOD)
  ) u_usage (
      .clk              (clk),
      .rst_n            (rst_n),
      .usage_access     (usage_access),
      .policy_enable    (regs.policy_enable),
      .policy_low_pct   (regs.policy_low_pct),
      .policy_high_pct  (regs.policy_high_pct),
      .policy_hysteresis(regs.policy_hysteresis),
      .policy_min_live  (regs.policy_min_live),
      .remap_period     (regs.remap_period),
      .remap_restart    (regs.remap_restart),
      .in_service       (in_service),
      .powered          (powered),
      .seq_busy         (seq_active),
      .deny_clear       (deny_clear),
      .usage_current    (usage_current),
      .usage_last       (usage_last),
      .usage_total_last (regs.usage_total_last),
      .period_end       (period_end),
      .policy_hold      (policy_hold),
      .policy_valid     (policy_valid),
      .policy_power_up  (policy_power_up),
      .policy_slice     (policy_slice)
  );

  // flip target
  logic target_valid;
  slice_idx_t target_slice;

  idl_reconfig_target #(
      .NUM_SLICES(NUM_SLICES)
  ) u_target (
      .clk         (clk),
      .rst_n       (rst_n),
      .usage_last  (usage_last),
      .in_service  (in_service),
      .usage_update(period_end),
      .target_valid(target_valid),
      .target_slice(target_slice)
  );

  // commands and walks
  logic start_valid;
  seq_kind_e start_kind;
  slice_idx_t start_slice;
  bucket_t start_bucket;
  logic seq_walk_valid;
  slice_idx_t seq_walk_slice;
  walk_filter_e seq_walk_filter;
  walk_op_e seq_walk_op;
  bucket_t seq_walk_bucket;
  logic seq_walk_grant;

  idl_reconfig_cmd #(
      .NUM_SLICES(NUM_SLICES)
  ) u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (regs.cmd_valid),
      .cmd_op         (regs.cmd_op),
      .cmd_slice      (regs.cmd_slice),
      .cmd_bucket     (regs.cmd_bucket),
      .policy_hold    (policy_hold),
      .policy_valid   (policy_valid),
      .policy_power_up(policy_power_up),
      .policy_slice   (policy_slice),
      .fw_walk_valid  (regs.walk_valid),
      .fw_walk_op     (regs.walk_op),
      .fw_walk_filter (regs.walk_filter),
      .fw_walk_slice  (regs.walk_slice),
      .fw_walk_steal  (regs.walk_steal),
      .fw_walk_base   (regs.walk_base),
      .fw_walk_limit  (regs.walk_limit),
      .fw_walk_buckets(regs.walk_buckets),
      .seq_walk_valid (seq_walk_valid),
      .seq_walk_slice (seq_walk_slice),
      .seq_walk_filter(seq_walk_filter),
      .seq_walk_op    (seq_walk_op),
      .seq_walk_bucket(seq_walk_bucket),
      .seq_steal      (regs.seq_steal),
      .seq_walk_grant (seq_walk_grant),
      .seq_busy       (seq_busy),
      .involved       (involved),
      .in_service     (in_service),
      .powered        (powered),
      .table_slice    (bucket_ctl.slice),
      .table_state    (bucket_ctl.state),
      .start_valid    (start_valid),
      .start_kind     (start_kind),
      .start_slice    (start_slice),
      .start_bucket   (start_bucket),
      .slice_walk_busy(slice_walk_busy),
      .slice_walk_done(slice_walk_done),
      .walk_start     (walk_start),
      .walk_op        (walk_op),
      .walk_filter    (walk_filter),
      .walk_base      (walk_base),
      .walk_limit     (walk_limit),
      .walk_buckets   (walk_buckets),
      .walk_steal     (walk_steal),
      .walk_running   (walk_running),
      .walk_done      (regs.walk_done),
      .walk_refused   (regs.walk_refused),
      .move_rejected  (regs.move_rejected),
      .cmd_refused    (regs.cmd_refused)
  );

  assign seq_active = seq_busy || start_valid;

  // sequencer
  idl_reconfig_seq #(
      .NUM_SLICES(NUM_SLICES),
      .MASK_DELAY(MASK_DELAY)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_valid),
      .start_kind     (start_kind),
      .start_slice    (start_slice),
      .start_bucket   (start_bucket),
      .bcmd_valid     (bucket_ctl.cmd_valid),
      .bcmd_op        (bucket_ctl.cmd_op),
      .bcmd_bucket    (bucket_ctl.cmd_bucket),
      .bcmd_slice     (bucket_ctl.cmd_slice),
      .bcmd_ready     (bucket_ctl.cmd_ready),
      .table_slice    (bucket_ctl.slice),
      .table_state    (bucket_ctl.state),
      .tags_ready     (tags_ready),
      .idle           (idle),
      .marked_clear   (marked_clear),
      .walk_done      (slice_walk_done),
      .mshr_mark      (mshr_mark),
      .walk_req_valid (seq_walk_valid),
      .walk_req_slice (seq_walk_slice),
      .walk_req_filter(seq_walk_filter),
      .walk_req_op    (seq_walk_op),
      .walk_req_bucket(seq_walk_bucket),
      .walk_req_grant (seq_walk_grant),
      .target_valid   (target_valid),
      .target_slice   (target_slice),
      .stop_req       (stop_req),
      .start_req      (start_req),
      .qch_running    (qch_running),
      .qch_stopped    (qch_stopped),
      .qch_denied     (qch_denied),
      .busy           (seq_busy),
      .kind           (regs.seq_kind),
      .seq_slice      (regs.seq_slice),
      .seq_bucket     (regs.seq_bucket),
      .denied         (regs.seq_denied),
      .done           (regs.seq_done),
      .locked         (locked),
      .involved       (involved),
      .slice_draining (slice_draining),
      .deny_clear     (deny_clear)
  );

  // register status, sized for the largest build
  assign regs.seq_busy = seq_busy;
  assign regs.slice_powered = MAX_SLICES'(powered);
  assign regs.slice_tags_ready = MAX_SLICES'(tags_ready);
  assign regs.slice_in_service = MAX_SLICES'(in_service);
  assign regs.walk_busy = MAX_SLICES'(walk_running);

  for (genvar s = 0; s < MAX_SLICES; s++) begin : g_usage
    if (s < NUM_SLICES) begin : g_used
      assign regs.usage_current[s] = usage_current[s];
      assign regs.usage_last[s] = usage_last[s];
    end else begin : g_unused
      assign regs.usage_current[s] = '0;
      assign regs.usage_last[s] = '0;
    end
  end

endmodule
