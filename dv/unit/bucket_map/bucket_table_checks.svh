// included in the bucket map and crossbar testbenches, whose models, flip state and step task it uses

  // readback, mask bit and the flip deadline of one bucket
  task automatic check_bucket(input int b, input bit mask_bit, input int settle, input int flip_limit);
    checks++;
    if (ctl.state[b] != model_state[b] || ctl.slice[b] != model_slice[b]) begin
      fail($sformatf(
           "bucket %0d reads state %0d slice %0d, expected state %0d slice %0d",
           b,
           ctl.state[b],
           ctl.slice[b],
           model_state[b],
           model_slice[b]
           ));
    end
    if (mask_bit != model_mask[b]) begin
      fail($sformatf("bucket %0d mask bit %0b, expected %0b", b, mask_bit, model_mask[b]));
    end

    // a HELD bucket with nothing in flight must flip soon
    if (model_state[b] == BKT_HELD && !model_flipped[b] && model[b] == 0) begin
      if (flip_wait[b] < 0) begin
        flip_wait[b] = (cycle > hold_cycle[b] + settle) ? cycle : hold_cycle[b] + settle;
      end
      if (cycle > flip_wait[b] + flip_limit && !(flip_seen && flip_seen_bucket == b)) begin
        fail($sformatf("bucket %0d held with nothing in flight since cycle %0d", b, flip_wait[b]));
        flip_wait[b] = cycle;
      end
    end else begin
      flip_wait[b] = -1;
    end
  endtask

  // a flip only from a settled hold with nothing in flight
  task automatic check_flip();
    if (!flip_seen) begin
      return;
    end
    checks++;
    if (model_state[flip_seen_bucket] != BKT_HELD || model_flipped[flip_seen_bucket]) begin
      fail($sformatf("bucket %0d flipped without a hold", flip_seen_bucket));
    end else if (model[flip_seen_bucket] != 0) begin
      fail($sformatf("bucket %0d flipped with %0d in flight", flip_seen_bucket, model[flip_seen_bucket]));
    end else if (cycle - hold_cycle[flip_seen_bucket] < int'(LATENCY)) begin
      fail($sformatf(
           "bucket %0d flipped %0d cycles after its hold",
           flip_seen_bucket,
           cycle - hold_cycle[flip_seen_bucket]
           ));
    end
  endtask

  // A random legal command: a slice drain, a drain of a NORMAL bucket or a hold of a DRAINING one.
  // With hot_moves nonzero, that share of the moves tries a hot bucket first.
  task automatic random_command(input int drain_slice_percent, input int hot_moves);
    int choice;
    int start;
    bucket_t bucket;
    bit found;

    choice = $urandom_range(99, 0);
    if (choice < drain_slice_percent) begin
      ctl.cmd_valid = 1'b1;
      ctl.cmd_op = BCMD_DRAIN_SLICE;
      return;
    end

    found = 1'b0;
    if (hot_moves > 0 && int'($urandom_range(99, 0)) < hot_moves) begin
      bucket = hot[$urandom_range($size(hot) - 1, 0)];
      found  = (choice < 45) ? (model_state[bucket] == BKT_NORMAL) : (model_state[bucket] == BKT_DRAINING);
    end
    start = $urandom_range(NUM_BUCKETS - 1, 0);
    for (int k = 0; k < NUM_BUCKETS && !found; k++) begin
      bucket = bucket_t'(start + k);
      if ((choice < 45 && model_state[bucket] == BKT_NORMAL) ||
          (choice >= 45 && model_state[bucket] == BKT_DRAINING)) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      return;
    end
    ctl.cmd_valid  = 1'b1;
    ctl.cmd_op     = (choice < 45) ? BCMD_DRAIN : BCMD_HOLD;
    ctl.cmd_bucket = bucket;
    if (ctl.cmd_op == BCMD_HOLD) begin
      ctl.cmd_slice =
          slice_idx_t'((int'(model_slice[bucket]) + $urandom_range(SLICES - 1, 1)) % SLICES);
    end
  endtask

  task automatic run(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      step(1'b0);
    end
  endtask

  task automatic reset_for(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      step(1'b1);
    end
  endtask

  // cycle watchdog
  initial begin
    int watchdog;
    watchdog = 0;
    forever begin
      @(posedge clk);
      watchdog++;
      if (watchdog > WATCHDOG_CYCLES) begin
        $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
        $finish;
      end
    end
  end
