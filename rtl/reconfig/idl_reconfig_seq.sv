module idl_reconfig_seq
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = MAX_SLICES,
    parameter int unsigned MASK_DELAY = 4
) (
    input logic clk,
    input logic rst_n,

    // sequence start, checked by the command unit
    input logic       start_valid,
    input seq_kind_e  start_kind,
    input slice_idx_t start_slice,
    input bucket_t    start_bucket,

    // bucket map
    output logic                            bcmd_valid,
    output bucket_cmd_e                     bcmd_op,
    output bucket_t                         bcmd_bucket,
    output slice_idx_t                      bcmd_slice,
    input  logic                            bcmd_ready,
    input  slice_idx_t    [NUM_BUCKETS-1:0] table_slice,
    input  bucket_state_e [NUM_BUCKETS-1:0] table_state,

    // slices
    input  logic [NUM_SLICES-1:0] tags_ready,
    input  logic [NUM_SLICES-1:0] idle,
    input  logic [NUM_SLICES-1:0] marked_clear,
    input  logic [NUM_SLICES-1:0] walk_done,
    output logic [NUM_SLICES-1:0] mshr_mark,

    // walks of the sequence, through the walk arbiter
    output logic         walk_req_valid,
    output slice_idx_t   walk_req_slice,
    output walk_filter_e walk_req_filter,
    output walk_op_e     walk_req_op,
    output bucket_t      walk_req_bucket,
    input  logic         walk_req_grant,

    // flip target of a power-down
    input logic       target_valid,
    input slice_idx_t target_slice,

    // Q-channel controllers
    output logic [NUM_SLICES-1:0] stop_req,
    output logic [NUM_SLICES-1:0] start_req,
    input  logic [NUM_SLICES-1:0] qch_running,
    input  logic [NUM_SLICES-1:0] qch_stopped,
    input  logic [NUM_SLICES-1:0] qch_denied,

    // status
    output logic                        busy,
    output seq_kind_e                   kind,
    output slice_idx_t                  seq_slice,
    output bucket_t                     seq_bucket,
    output logic                        denied,
    output logic                        done,
    output logic       [NUM_SLICES-1:0] locked,
    output logic       [NUM_SLICES-1:0] involved,
    output logic       [NUM_SLICES-1:0] slice_draining,
    output logic       [NUM_SLICES-1:0] deny_clear
);

  localparam int unsigned MaskW = $clog2(MASK_DELAY + 1);
  localparam int unsigned HomeW = BUCKET_W + 1;
  localparam int unsigned HoldSettle = 4;
  localparam int unsigned PickGroupSize = 16;
  localparam int unsigned PickGroups = NUM_BUCKETS / PickGroupSize;
  localparam int unsigned PickGroupW = $clog2(PickGroupSize);
  localparam int unsigned HoldSettleW = $clog2(HoldSettle + 1);

  typedef enum logic [4:0] {
    S_IDLE        = 5'd0,
    S_PD_DRAIN    = 5'd1,
    S_PD_MASK     = 5'd2,
    S_PD_WALK_REQ = 5'd3,
    S_PD_WALK     = 5'd4,
    S_PD_MSHR     = 5'd5,
    S_PD_HOLD     = 5'd6,
    S_PD_FLIPS    = 5'd7,
    S_PD_QREQ     = 5'd8,
    S_PD_QWAIT    = 5'd9,
    S_PU_EXIT     = 5'd10,
    S_PU_TAGS     = 5'd11,
    S_RT_CONTINUE = 5'd12,
    S_RT_NEXT     = 5'd13,
    S_MV_DRAIN    = 5'd14,
    S_MV_MASK     = 5'd15,
    S_MV_WALK_REQ = 5'd16,
    S_MV_WALK     = 5'd17,
    S_MV_HOLD     = 5'd18,
    S_MV_FLIP     = 5'd19
  } seq_state_e;

  function automatic logic [NUM_SLICES-1:0] slice_onehot(slice_idx_t slice);
    logic [NUM_SLICES-1:0] onehot;
    for (int s = 0; s < NUM_SLICES; s++) begin
      onehot[s] = (slice == slice_idx_t'(s));
    end
    return onehot;
  endfunction

  seq_state_e state;
  logic bcmd_valid_q;
  slice_idx_t bcmd_slice_q;
  logic deny_seen;
  slice_idx_t host;
  slice_idx_t dest;
  logic host_valid;
  logic [MaskW-1:0] mask_wait;
  logic invalidating;
  logic [HomeW-1:0] home;
  logic [NUM_SLICES-1:0] seq_onehot;
  logic [NUM_SLICES-1:0] host_onehot;

  assign seq_onehot  = slice_onehot(seq_slice);
  assign host_onehot = slice_onehot(host);

  // buckets of the sequence slice, three register stages behind the table
  logic [NUM_BUCKETS-1:0] issued;
  logic [NUM_BUCKETS-1:0] bucket_match;
  logic [NUM_BUCKETS-1:0] hold_candidate;
  logic [PickGroups-1:0] group_valid;
  logic [PickGroupW-1:0] group_first[PickGroups];
  logic has_bucket;
  logic any_held;
  logic pick_valid;
  bucket_t pick_bucket;
  logic [HoldSettleW-1:0] hold_settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_match <= '0;
      hold_candidate <= '0;
      has_bucket <= 1'b1;
      any_held <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        bucket_match[b] <= (table_slice[b] == seq_slice);
        hold_candidate[b] <= (table_slice[b] == seq_slice) && (table_state[b] == BKT_DRAINING) &&
            !issued[b];
      end
      has_bucket <= |bucket_match;
      any_held <= 1'b0;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        if (table_state[b] == BKT_HELD) begin
          any_held <= 1'b1;
        end
      end
    end
  end

  // lowest candidate, first within groups of 16, then across the groups
  for (genvar group = 0; group < PickGroups; group++) begin : g_pick
    logic [PickGroupSize-1:0] members;
    logic [PickGroupW-1:0] first;

    assign members = hold_candidate[group*PickGroupSize+:PickGroupSize];

    always_comb begin
      first = '0;
      for (int m = PickGroupSize - 1; m >= 0; m--) begin
        if (members[m]) begin
          first = PickGroupW'(m);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group_valid[group] <= 1'b0;
        group_first[group] <= '0;
      end else begin
        group_valid[group] <= |members;
        group_first[group] <= first;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid  <= 1'b0;
      pick_bucket <= '0;
    end else begin
      pick_valid  <= |group_valid;
      pick_bucket <= '0;
      for (int group = PickGroups - 1; group >= 0; group--) begin
        if (group_valid[group]) begin
          pick_bucket <= bucket_t'(group * PickGroupSize) + bucket_t'(group_first[group]);
        end
      end
    end
  end

  // the current return or move
  bucket_state_e home_state;
  slice_idx_t home_slice;
  bucket_state_e moving_state;
  slice_idx_t moving_slice;

  assign home_state   = table_state[home[BUCKET_W-1:0]];
  assign home_slice   = table_slice[home[BUCKET_W-1:0]];
  assign moving_state = table_state[seq_bucket];
  assign moving_slice = table_slice[seq_bucket];

  // sequence state
  // A return shows its first home bucket from the start, so the bucket field of the status never
  // goes back during a return.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      kind <= SEQ_NONE;
      seq_slice <= '0;
      seq_bucket <= '0;
      host <= '0;
      dest <= '0;
      host_valid <= 1'b0;
      denied <= 1'b0;
      done <= 1'b0;
      locked <= '0;
      slice_draining <= '0;
      issued <= '0;
      mask_wait <= '0;
      invalidating <= 1'b0;
      hold_settle <= '0;
      home <= '0;
      mshr_mark <= '0;
      deny_seen <= 1'b0;
      bcmd_valid_q <= 1'b0;
      bcmd_op <= BCMD_DRAIN;
      bcmd_bucket <= '0;
      bcmd_slice_q <= '0;
    end else begin
      done <= 1'b0;
      mshr_mark <= '0;
      deny_seen <= 1'b0;
      if (bcmd_valid && bcmd_ready) begin
        bcmd_valid_q <= 1'b0;
      end
      if (hold_settle != '0) begin
        hold_settle <= hold_settle - HoldSettleW'(1);
      end
      if (mask_wait != '0) begin
        mask_wait <= mask_wait - MaskW'(1);
      end

      unique case (state)
        S_IDLE: begin
          if (start_valid) begin
            kind <= start_kind;
            seq_slice <= start_slice;
            seq_bucket <= start_bucket;
            issued <= '0;
            unique case (start_kind)
              SEQ_POWER_DOWN: begin
                locked <= locked | slice_onehot(start_slice);
                bcmd_valid_q <= 1'b1;
                bcmd_op <= BCMD_DRAIN_SLICE;
                bcmd_slice_q <= start_slice;
                state <= S_PD_DRAIN;
              end
              SEQ_POWER_UP: begin
                locked <= locked | slice_onehot(start_slice);
                seq_bucket <= bucket_t'(start_slice);
                state <= S_PU_EXIT;
              end
              SEQ_MOVE: begin
                host <= table_slice[start_bucket];
                dest <= start_slice;
                host_valid <= 1'b1;
                bcmd_valid_q <= 1'b1;
                bcmd_op <= BCMD_DRAIN;
                bcmd_bucket <= start_bucket;
                bcmd_slice_q <= start_slice;
                state <= S_MV_DRAIN;
              end
              default: state <= S_IDLE;
            endcase
          end
        end

        // power-down steps 1 and 2
        S_PD_DRAIN: begin
          if (bcmd_ready) begin
            mshr_mark <= seq_onehot;
            slice_draining <= slice_draining | seq_onehot;
            mask_wait <= MaskW'(MASK_DELAY);
            state <= S_PD_MASK;
          end
        end
        S_PD_MASK: begin
          if (mask_wait == '0) begin
            invalidating <= 1'b0;
            state <= S_PD_WALK_REQ;
          end
        end
        S_PD_WALK_REQ: begin
          if (walk_req_grant) begin
            state <= S_PD_WALK;
          end
        end
        // a cleaning walk, then a clean and invalidate
        S_PD_WALK: begin
          if (|(walk_done & seq_onehot)) begin
            invalidating <= 1'b1;
            state <= invalidating ? S_PD_MSHR : S_PD_WALK_REQ;
          end
        end

        // step 3
        S_PD_MSHR: begin
          if (|(marked_clear & seq_onehot)) begin
            hold_settle <= HoldSettleW'(HoldSettle);
            state <= S_PD_HOLD;
          end
        end

        // step 4, the map refuses a hold while four buckets are held
        S_PD_HOLD: begin
          if (bcmd_valid_q) begin
            if (bcmd_valid && bcmd_ready) begin
              issued[bcmd_bucket] <= 1'b1;
              hold_settle <= HoldSettleW'(HoldSettle);
            end
          end else if (hold_settle == '0) begin
            if (!pick_valid) begin
              state <= S_PD_FLIPS;
            end else begin
              bcmd_valid_q <= 1'b1;
              bcmd_op <= BCMD_HOLD;
              bcmd_bucket <= pick_bucket;
              seq_bucket <= pick_bucket;
            end
          end
        end
        // the power-down ends with its buckets NORMAL in their new slices
        S_PD_FLIPS: begin
          if (hold_settle == '0 && !has_bucket && !any_held && |(idle & seq_onehot)) begin
            state <= S_PD_QREQ;
          end
        end

        // step 5
        S_PD_QREQ: begin
          if (!(|(qch_running & seq_onehot))) begin
            state <= S_PD_QWAIT;
          end
        end
        S_PD_QWAIT: begin
          if (|(qch_stopped & seq_onehot)) begin
            done <= 1'b1;
            denied <= 1'b0;
            locked <= locked & ~seq_onehot;
            slice_draining <= slice_draining & ~seq_onehot;
            kind <= SEQ_NONE;
            state <= S_IDLE;
          end else if (|(qch_denied & seq_onehot)) begin
            denied <= 1'b1;
            deny_seen <= 1'b1;
            seq_bucket <= bucket_t'(seq_slice);
            slice_draining <= slice_draining & ~seq_onehot;
            kind <= SEQ_POWER_UP;
            state <= S_RT_CONTINUE;
          end
        end

        // power-up
        S_PU_EXIT: begin
          if (|(qch_running & seq_onehot)) begin
            state <= S_PU_TAGS;
          end
        end
        S_PU_TAGS: begin
          if (|(tags_ready & seq_onehot)) begin
            home  <= HomeW'(seq_slice);
            state <= S_RT_NEXT;
          end
        end
        S_RT_CONTINUE: begin
          if (|(qch_running & seq_onehot)) begin
            home  <= HomeW'(seq_slice);
            state <= S_RT_NEXT;
          end
        end

        // home buckets in increasing number
        S_RT_NEXT: begin
          if (home >= HomeW'(NUM_BUCKETS)) begin
            done   <= 1'b1;
            locked <= locked & ~seq_onehot;
            kind   <= SEQ_NONE;
            state  <= S_IDLE;
          end else if (home_slice == seq_slice) begin
            home <= home + HomeW'(NUM_SLICES);
          end else if (home_state == BKT_NORMAL) begin
            host <= home_slice;
            dest <= seq_slice;
            host_valid <= 1'b1;
            seq_bucket <= home[BUCKET_W-1:0];
            bcmd_valid_q <= 1'b1;
            bcmd_op <= BCMD_DRAIN;
            bcmd_bucket <= home[BUCKET_W-1:0];
            bcmd_slice_q <= seq_slice;
            state <= S_MV_DRAIN;
          end
        end

        // one bucket out of its host
        S_MV_DRAIN: begin
          if (bcmd_ready) begin
            mask_wait <= MaskW'(MASK_DELAY);
            state <= S_MV_MASK;
          end
        end
        S_MV_MASK: begin
          if (mask_wait == '0) begin
            invalidating <= 1'b0;
            state <= S_MV_WALK_REQ;
          end
        end
        S_MV_WALK_REQ: begin
          if (walk_req_grant) begin
            state <= S_MV_WALK;
          end
        end
        // the bucket is held only after its lines are gone from the host
        S_MV_WALK: begin
          if (|(walk_done & host_onehot) && !invalidating) begin
            invalidating <= 1'b1;
            state <= S_MV_WALK_REQ;
          end else if (|(walk_done & host_onehot)) begin
            bcmd_valid_q <= 1'b1;
            bcmd_op <= BCMD_HOLD;
            bcmd_bucket <= seq_bucket;
            bcmd_slice_q <= dest;
            state <= S_MV_HOLD;
          end
        end
        S_MV_HOLD: begin
          if (bcmd_ready) begin
            state <= S_MV_FLIP;
          end
        end
        S_MV_FLIP: begin
          if (moving_state == BKT_NORMAL && moving_slice == dest) begin
            host_valid <= 1'b0;
            if (kind == SEQ_MOVE) begin
              done  <= 1'b1;
              kind  <= SEQ_NONE;
              state <= S_IDLE;
            end else begin
              home  <= home + HomeW'(NUM_SLICES);
              state <= S_RT_NEXT;
            end
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // A power-down hold takes its target in the cycle the map accepts it, from the usage of that
  // cycle, so the command is withheld while the target is settling.
  logic pd_hold;

  assign pd_hold = (state == S_PD_HOLD);
  assign bcmd_valid = bcmd_valid_q && (!pd_hold || target_valid);
  assign bcmd_slice = pd_hold ? target_slice : bcmd_slice_q;
  assign deny_clear = deny_seen ? seq_onehot : '0;

  assign busy = (state != S_IDLE);
  assign involved = busy ? (seq_onehot | (host_valid ? host_onehot : '0)) : '0;

  // walks
  assign walk_req_valid = (state == S_PD_WALK_REQ) || (state == S_MV_WALK_REQ);
  assign walk_req_slice = (state == S_PD_WALK_REQ) ? seq_slice : host;
  assign walk_req_filter = (state == S_PD_WALK_REQ) ? WFILT_ALL : WFILT_BUCKET;
  assign walk_req_bucket = seq_bucket;
  assign walk_req_op = invalidating ? WALK_CLEAN_INV : WALK_CLEAN;

  // Q-channel requests
  assign stop_req = (state == S_PD_QREQ) ? seq_onehot : '0;
  assign start_req = (state == S_PU_EXIT) ? seq_onehot : '0;

endmodule
