interface idl_reconfig_regs_if;
  import idl_pkg::*;

  // policy and sequencer settings
  logic policy_enable;
  logic [PCT_W-1:0] policy_low_pct;
  logic [PCT_W-1:0] policy_high_pct;
  logic [HYST_W-1:0] policy_hysteresis;
  logic [SLICE_W:0] policy_min_live;
  logic [PERIOD_W-1:0] remap_period;
  logic remap_restart;
  logic [STEAL_W-1:0] seq_steal;

  // firmware command, one cycle per register write
  logic cmd_valid;
  reconfig_cmd_e cmd_op;
  slice_idx_t cmd_slice;
  bucket_t cmd_bucket;

  // firmware walk, one cycle per register write
  logic walk_valid;
  walk_op_e walk_op;
  walk_filter_e walk_filter;
  slice_idx_t walk_slice;
  logic [STEAL_W-1:0] walk_steal;
  line_addr_t walk_base;
  line_addr_t walk_limit;
  logic [NUM_BUCKETS-1:0] walk_buckets;

  // slice state
  logic [MAX_SLICES-1:0] slice_powered;
  logic [MAX_SLICES-1:0] slice_tags_ready;
  logic [MAX_SLICES-1:0] slice_in_service;
  logic [MAX_SLICES-1:0] walk_busy;

  // sequencer state
  logic seq_busy;
  seq_kind_e seq_kind;
  slice_idx_t seq_slice;
  bucket_t seq_bucket;
  logic seq_denied;

  // usage of the current and the last remap period
  logic [MAX_SLICES-1:0][USAGE_W-1:0] usage_current;
  logic [MAX_SLICES-1:0][USAGE_W-1:0] usage_last;
  logic [USAGE_W-1:0] usage_total_last;

  // interrupt causes, one cycle each
  logic [MAX_SLICES-1:0] walk_done;
  logic [MAX_SLICES-1:0] walk_refused;
  logic seq_done;
  logic move_rejected;
  logic cmd_refused;

  modport regs(
      output policy_enable,
      output policy_low_pct,
      output policy_high_pct,
      output policy_hysteresis,
      output policy_min_live,
      output remap_period,
      output remap_restart,
      output seq_steal,
      output cmd_valid,
      output cmd_op,
      output cmd_slice,
      output cmd_bucket,
      output walk_valid,
      output walk_op,
      output walk_filter,
      output walk_slice,
      output walk_steal,
      output walk_base,
      output walk_limit,
      output walk_buckets,
      input slice_powered,
      input slice_tags_ready,
      input slice_in_service,
      input walk_busy,
      input seq_busy,
      input seq_kind,
      input seq_slice,
      input seq_bucket,
      input seq_denied,
      input usage_current,
      input usage_last,
      input usage_total_last,
      input walk_done,
      input walk_refused,
      input seq_done,
      input move_rejected,
      input cmd_refused
  );
  modport reconfig(
      input policy_enable,
      input policy_low_pct,
      input policy_high_pct,
      input policy_hysteresis,
      input policy_min_live,
      input remap_period,
      input remap_restart,
      input seq_steal,
      input cmd_valid,
      input cmd_op,
      input cmd_slice,
      input cmd_bucket,
      input walk_valid,
      input walk_op,
      input walk_filter,
      input walk_slice,
      input walk_steal,
      input walk_base,
      input walk_limit,
      input walk_buckets,
      output slice_powered,
      output slice_tags_ready,
      output slice_in_service,
      output walk_busy,
      output seq_busy,
      output seq_kind,
      output seq_slice,
      output seq_bucket,
      output seq_denied,
      output usage_current,
      output usage_last,
      output usage_total_last,
      output walk_done,
      output walk_refused,
      output seq_done,
      output move_rejected,
      output cmd_refused
  );
endinterface
