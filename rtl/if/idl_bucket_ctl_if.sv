interface idl_bucket_ctl_if;
  import idl_pkg::*;

  // handoff command from the sequencer
  logic cmd_valid;
  logic cmd_ready;
  bucket_cmd_e cmd_op;
  bucket_t cmd_bucket;
  slice_idx_t cmd_slice;

  // table readback
  slice_idx_t [NUM_BUCKETS-1:0] slice;
  bucket_state_e [NUM_BUCKETS-1:0] state;
  logic [NUM_BUCKETS-1:0] draining;
  logic flip_valid;
  bucket_t flip_bucket;

  modport ctl(
      output cmd_valid,
      output cmd_op,
      output cmd_bucket,
      output cmd_slice,
      input cmd_ready,
      input slice,
      input state,
      input draining,
      input flip_valid,
      input flip_bucket
  );
  modport map(
      input cmd_valid,
      input cmd_op,
      input cmd_bucket,
      input cmd_slice,
      output cmd_ready,
      output slice,
      output state,
      output draining,
      output flip_valid,
      output flip_bucket
  );
endinterface
