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
    output logic                    tags_ready
);

  localparam int unsigned Groups = (SETS > GROUP_SETS) ? SETS / GROUP_SETS : 1;
  localparam int unsigned RowW = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int unsigned DrainW = $clog2(PIPE_STAGES + 1);

  typedef enum logic [2:0] {
    WALK_IDLE    = 3'd0,
    WALK_NORMAL  = 3'd1,
    WALK_RESERVE = 3'd2,
    WALK_DRAIN   = 3'd3,
    WALK_FINISH  = 3'd4
  } walk_state_e;

  walk_state_e state;
  logic [RowW-1:0] row;
  logic [DrainW-1:0] drain;
  logic by_command;
  logic slot_fire;
  logic last_row;
  logic start_init;

  assign slot_fire = slot_if.valid && slot_if.ready;
  assign last_row = (state == WALK_NORMAL) ? (row == RowW'(SETS - 1)) : (row == RowW'(Groups - 1));
  assign start_init = ctl_if.start && (state == WALK_IDLE) && (ctl_if.op == WALK_INIT);

  // the initialization walk starts on its own after every reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_NORMAL;
      row <= '0;
      drain <= '0;
      by_command <= 1'b0;
      tags_ready <= 1'b0;
    end else begin
      unique case (state)
        WALK_IDLE: begin
          if (start_init) begin
            state <= WALK_NORMAL;
            row <= '0;
            by_command <= 1'b1;
            tags_ready <= 1'b0;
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
        default: state <= WALK_IDLE;
      endcase
    end
  end

  assign slot_if.valid = (state == WALK_NORMAL) || (state == WALK_RESERVE);
  assign slot_if.slot.op = WALK_INIT;
  assign slot_if.slot.set = set_idx_t'(row);
  assign slot_if.slot.rsv_row = (state == WALK_RESERVE);
  assign slot_if.slot.filter = WFILT_ALL;

  assign ctl_if.busy = (state != WALK_IDLE);
  assign ctl_if.done = (state == WALK_FINISH) && by_command;

endmodule
