module idl_reconfig_chk
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES
) (
    input logic clk,
    input logic rst_n,

    input logic       start_valid,
    input logic       seq_busy,
    input seq_kind_e  seq_kind,
    input slice_idx_t seq_slice,

    input logic                            bcmd_valid,
    input logic                            bcmd_ready,
    input bucket_cmd_e                     bcmd_op,
    input bucket_t                         bcmd_bucket,
    input slice_idx_t                      bcmd_slice,
    input slice_idx_t    [NUM_BUCKETS-1:0] table_slice,
    input bucket_state_e [NUM_BUCKETS-1:0] table_state,
    input logic                            flip_valid,
    input bucket_t                         flip_bucket,

    input logic [NUM_SLICES-1:0] in_service,
    input logic [NUM_SLICES-1:0] powered,
    input logic [NUM_SLICES-1:0] tags_ready,
    input logic [NUM_SLICES-1:0] locked,
    input logic [NUM_SLICES-1:0] idle,
    input logic [NUM_SLICES-1:0] stop_req,
    input logic [NUM_SLICES-1:0] walk_start,
    input logic [NUM_SLICES-1:0] slice_walk_busy
);

  function automatic logic slice_bit(logic [NUM_SLICES-1:0] vector, slice_idx_t slice);
    logic value;
    value = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (slice == slice_idx_t'(s)) begin
        value = vector[s];
      end
    end
    return value;
  endfunction

  // slices that own a bucket
  logic [NUM_SLICES-1:0] maps_bucket;

  always_comb begin
    maps_bucket = '0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (table_slice[b] == slice_idx_t'(s)) begin
          maps_bucket[s] = 1'b1;
        end
      end
    end
  end

  // buckets held at once
  int unsigned held_count;

  always_comb begin
    held_count = 0;
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      held_count += (table_state[b] == BKT_HELD) ? 1 : 0;
    end
  end

  // target of every hold, for the flip
  slice_idx_t hold_target[NUM_BUCKETS];

  always_ff @(posedge clk) begin
    if (bcmd_valid && bcmd_ready && bcmd_op == BCMD_HOLD) begin
      hold_target[bcmd_bucket] <= bcmd_slice;
    end
  end

  // sequences
  one_sequence_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !seq_busy);

  bucket_command_only_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) bcmd_valid |-> seq_busy);

  // a power-down hold follows the least used slice until the map takes it
  bucket_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcmd_valid && !bcmd_ready && !(bcmd_op == BCMD_HOLD && seq_kind == SEQ_POWER_DOWN) |=>
        bcmd_valid && $stable(
      bcmd_op
  ) && $stable(
      bcmd_bucket
  ) && $stable(
      bcmd_slice
  ));

  drain_slice_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcmd_valid && bcmd_op == BCMD_DRAIN_SLICE |-> slice_bit(
      locked, bcmd_slice
  ));

  drain_of_normal_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcmd_valid && bcmd_op == BCMD_DRAIN |-> table_state[bcmd_bucket] == BKT_NORMAL &&
        table_slice[bcmd_bucket] != bcmd_slice);

  hold_of_draining_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcmd_valid && bcmd_op == BCMD_HOLD |-> table_state[bcmd_bucket] == BKT_DRAINING &&
        table_slice[bcmd_bucket] != bcmd_slice);

  // A return targets the powering-up slice, which is out of service until its last home
  // bucket is back, so the target is in service or is that slice with its tags ready.
  hold_target_in_service :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcmd_valid && bcmd_op == BCMD_HOLD |-> slice_bit(
      in_service, bcmd_slice
  ) || (seq_kind == SEQ_POWER_UP && bcmd_slice == seq_slice && slice_bit(
      tags_ready & powered, bcmd_slice
  )));

  flip_target_in_service :
  assert property (@(posedge clk) disable iff (!rst_n) flip_valid |-> slice_bit(
      in_service, hold_target[flip_bucket]
  ) || (seq_kind == SEQ_POWER_UP && hold_target[flip_bucket] == seq_slice && slice_bit(
      tags_ready & powered, seq_slice
  )));

  at_most_four_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= MAX_HOLD_QUEUES);

  // cases the tests must reach
  hold_refused_while_four_held :
  cover property (@(posedge clk) disable iff (!rst_n)
    bcmd_valid && !bcmd_ready && bcmd_op == BCMD_HOLD && held_count == MAX_HOLD_QUEUES);

  return_after_deny :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(
      seq_kind
  ) && $past(
      seq_kind
  ) == SEQ_POWER_DOWN && seq_kind == SEQ_POWER_UP);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    no_power_off_with_bucket :
    assert property (@(posedge clk) disable iff (!rst_n) !powered[s] |-> !maps_bucket[s]);

    quiescence_only_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      stop_req[s] |-> !maps_bucket[s] && locked[s]);

    quiescence_after_idle :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(stop_req[s]) |-> $past(idle[s]));

    in_service_only_when_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_service[s] |-> powered[s] && tags_ready[s] && !locked[s]);

    slice_powered_off :
    cover property (@(posedge clk) disable iff (!rst_n) $fell(powered[s]));

    walk_start_on_idle_walker :
    assert property (@(posedge clk) disable iff (!rst_n) walk_start[s] |-> !slice_walk_busy[s]);

  end

endmodule

bind idl_reconfig idl_reconfig_chk #(
    .NUM_SLICES(NUM_SLICES)
) u_reconfig_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_valid    (start_valid),
    .seq_busy       (seq_busy),
    .seq_kind       (regs.seq_kind),
    .seq_slice      (regs.seq_slice),
    .bcmd_valid     (bucket_ctl.cmd_valid),
    .bcmd_ready     (bucket_ctl.cmd_ready),
    .bcmd_op        (bucket_ctl.cmd_op),
    .bcmd_bucket    (bucket_ctl.cmd_bucket),
    .bcmd_slice     (bucket_ctl.cmd_slice),
    .table_slice    (bucket_ctl.slice),
    .table_state    (bucket_ctl.state),
    .flip_valid     (bucket_ctl.flip_valid),
    .flip_bucket    (bucket_ctl.flip_bucket),
    .in_service     (in_service),
    .powered        (powered),
    .tags_ready     (tags_ready),
    .locked         (locked),
    .idle           (idle),
    .stop_req       (stop_req),
    .walk_start     (walk_start),
    .slice_walk_busy(slice_walk_busy)
);
