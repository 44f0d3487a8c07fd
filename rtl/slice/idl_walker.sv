module idl_walker
  import idl_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    parameter int unsigned PIPE_STAGES = 5
) (
    input logic clk,
    input logic rst_n,

    idl_walk_slot_if.walker  slot_if,
    idl_walker_ctl_if.walker ctl_if,

    input logic [STEAL_W-1:0] steal,

    // filter of the running walk, held for the pipe
    output line_addr_t                   filter_base,
    output line_addr_t                   filter_limit,
    output logic       [NUM_BUCKETS-1:0] filter_buckets,

    // outcome of the last slot at stage 5, and its write-backs still being issued
    input logic result_valid,
    input logic result_replay,
    input logic evicting,

    // write-back buffer occupancy for the fence
    input logic [WBB_ENTRIES-1:0] wbb_valid,

    output logic tags_ready
);

  localparam int unsigned Groups = (SETS > GROUP_SETS) ? SETS / GROUP_SETS : 1;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned RowW = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned DrainW = $clog2(PIPE_STAGES + 1);
  localparam int unsigned MemberW = $clog2(GROUP_SETS + 1);

  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_NORMAL  = 3'd1,
    WALK_RESERVE = 3'd2,
    WALK_DRAIN   = 3'd3,
    WALK_FINISH  = 3'd4,
    WALK_PRESENT = 3'd5,
    WALK_WAIT    = 3'd6,
    WALK_FENCE   = 3'd7
  } walk_state_e;

  walk_state_e state;
  logic [RowW-1:0] row;
  logic [DrainW-1:0] drain;
  logic by_command;
  logic slot_fire;
  logic last_row;
  logic start_init;
  logic start_walk;

  // maintenance walk position: member GROUP_SETS is the reserve row of the group
  walk_op_e op;
  walk_filter_e filter;
  logic [GroupW-1:0] group;
  logic [MemberW-1:0] member;
  logic [STEAL_W-1:0] steal_wait;
  logic [STEAL_W-1:0] steal_load;
  logic last_slot;
  logic settled;
  logic [WBB_ENTRIES-1:0] fence;

  assign slot_fire = slot_if.valid && slot_if.ready;
  assign last_row = (state == WALK_NORMAL) ? (row == RowW'(SETS - 1)) : (row == RowW'(Groups - 1));
  assign start_init = ctl_if.start && (state == WALK_IDLE) && (ctl_if.op == WALK_INIT);
  assign start_walk = ctl_if.start && (state == WALK_IDLE) && (ctl_if.op != WALK_INIT);
  assign last_slot = (group == GroupW'(Groups - 1)) && (member == MemberW'(GROUP_SETS));
  assign steal_load = (steal == '0) ? '0 : steal - 1'b1;

  // the initialization walk starts on its own after every reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_NORMAL;
      row <= '0;
      drain <= '0;
      by_command <= 1'b0;
      tags_ready <= 1'b0;
      op <= WALK_INIT;
      filter <= WFILT_ALL;
      group <= '0;
      member <= '0;
      steal_wait <= '0;
      settled <= 1'b0;
      fence <= '0;
    end else begin
      if (slot_fire) begin
        steal_wait <= steal_load;
      end else if (steal_wait != '0) begin
        steal_wait <= steal_wait - 1'b1;
      end

      unique case (state)
        WALK_IDLE: begin
          if (start_init) begin
            state <= WALK_NORMAL;
            row <= '0;
            by_command <= 1'b1;
            tags_ready <= 1'b0;
            op <= WALK_INIT;
          end else if (start_walk) begin
            state <= WALK_PRESENT;
            by_command <= 1'b1;
            op <= ctl_if.op;
            filter <= ctl_if.filter;
            group <= '0;
            member <= (ctl_if.op == WALK_RSV_DISABLE) ? MemberW'(GROUP_SETS) : '0;
          end
        end
        WALK_NORMAL, WALK_RESERVE: begin
          if (slot_fire) begin
            if (last_row) begin
              row <= '0;
              if (state == WALK_NORMAL) begin
                state <= WALK_RESERVE;
              end else begin
                state <= WALK_DRAIN;
                drain <= DrainW'(PIPE_STAGES);
              end
            end else begin
              row <= row + 1'b1;
            end
          end
        end
        WALK_DRAIN: begin
          if (drain == '0) begin
            state <= WALK_FINISH;
            tags_ready <= 1'b1;
          end else begin
            drain <= drain - 1'b1;
          end
        end
        WALK_FINISH: begin
          state <= WALK_IDLE;
          by_command <= 1'b0;
        end

        // one slot in flight at a time, presented again until it passes
        WALK_PRESENT: begin
          if (slot_fire) begin
            state <= WALK_WAIT;
          end
        end
        WALK_WAIT: begin
          if (result_valid) begin
            if (result_replay) begin
              state <= WALK_PRESENT;
            end else if (last_slot) begin
              state   <= WALK_FENCE;
              settled <= 1'b0;
            end else begin
              state <= WALK_PRESENT;
              if (member == MemberW'(GROUP_SETS)) begin
                group  <= group + 1'b1;
                member <= (op == WALK_RSV_DISABLE) ? MemberW'(GROUP_SETS) : '0;
              end else begin
                member <= member + 1'b1;
              end
            end
          end
        end

        // The fence covers every entry present once the last slot has issued its
        // write-backs. An entry leaves the fence when it is seen free, and it cannot be
        // freed and taken again in one cycle.
        WALK_FENCE: begin
          if (!settled) begin
            if (!evicting) begin
              settled <= 1'b1;
              fence   <= wbb_valid;
            end
          end else if ((fence & wbb_valid) == '0) begin
            state <= WALK_FINISH;
          end else begin
            fence <= fence & wbb_valid;
          end
        end
        default: state <= WALK_IDLE;
      endcase
    end
  end

  // filter of the running walk
  always_ff @(posedge clk) begin
    if (start_walk) begin
      filter_base <= ctl_if.range_base;
      filter_limit <= ctl_if.range_limit;
      filter_buckets <= ctl_if.bucket_mask;
    end
  end

  // slot
  logic [RowW-1:0] member_row;
  logic [RowW-1:0] group_row;
  logic [RowW-1:0] walk_row;
  set_idx_t walk_set;

  assign group_row  = RowW'(group);
  assign member_row = RowW'(RowW'(member) * RowW'(Groups));
  assign walk_row   = (member == MemberW'(GROUP_SETS)) ? group_row : (member_row | group_row);
  assign walk_set   = set_idx_t'(walk_row);

  always_comb begin
    slot_if.valid = 1'b0;
    slot_if.slot.op = WALK_INIT;
    slot_if.slot.set = set_idx_t'(row);
    slot_if.slot.rsv_row = (state == WALK_RESERVE);
    slot_if.slot.filter = WFILT_ALL;
    if ((state == WALK_NORMAL) || (state == WALK_RESERVE)) begin
      slot_if.valid = 1'b1;
    end else if (state == WALK_PRESENT) begin
      slot_if.valid = (steal_wait == '0);
      slot_if.slot.op = op;
      slot_if.slot.set = walk_set;
      slot_if.slot.rsv_row = (member == MemberW'(GROUP_SETS));
      slot_if.slot.filter = filter;
    end
  end

  assign ctl_if.busy = (state != WALK_IDLE);
  assign ctl_if.done = (state == WALK_FINISH) && by_command;

endmodule
