module idl_qch_ctrl (
    input logic clk,
    input logic rst_n,

    // sequencer side
    input  logic stop_req,
    input  logic start_req,
    output logic running,
    output logic stopped,
    output logic denied,

    // Q-channel, inputs already synchronized
    output logic qreqn,
    output logic qactive,
    input  logic qacceptn,
    input  logic qdeny
);

  typedef enum logic [2:0] {
    Q_RUN      = 3'd0,
    Q_REQUEST  = 3'd1,
    Q_STOPPED  = 3'd2,
    Q_EXIT     = 3'd3,
    Q_DENIED   = 3'd4,
    Q_CONTINUE = 3'd5
  } qch_state_e;

  qch_state_e state;
  qch_state_e state_next;
  logic qreqn_q;
  logic qactive_q;
  logic stopped_q;

  // channel state
  always_comb begin
    state_next = state;
    unique case (state)
      Q_RUN: begin
        if (stop_req && qacceptn && !qdeny) begin
          state_next = Q_REQUEST;
        end
      end
      Q_REQUEST: begin
        if (!qacceptn) begin
          state_next = Q_STOPPED;
        end else if (qdeny) begin
          state_next = Q_DENIED;
        end
      end
      Q_STOPPED: begin
        if (start_req) begin
          state_next = Q_EXIT;
        end
      end
      Q_EXIT: begin
        if (qacceptn) begin
          state_next = Q_RUN;
        end
      end
      Q_DENIED: begin
        state_next = Q_CONTINUE;
      end
      Q_CONTINUE: begin
        if (!qdeny) begin
          state_next = Q_RUN;
        end
      end
      default: state_next = Q_RUN;
    endcase
  end

  // outputs leave flops, because the power controller samples them asynchronously
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= Q_RUN;
      qreqn_q   <= 1'b1;
      qactive_q <= 1'b1;
      stopped_q <= 1'b0;
    end else begin
      state     <= state_next;
      qreqn_q   <= !(state_next == Q_REQUEST || state_next == Q_STOPPED || state_next == Q_DENIED);
      qactive_q <= (state_next != Q_STOPPED);
      stopped_q <= (state_next == Q_STOPPED) || (state_next == Q_EXIT);
    end
  end

  // The synchronous reset would leave a low qreqn in place until the first edge of reset,
  // so reset forces both high at once. Neither flop can fall in the cycle that rst_n rises.
  assign qreqn   = qreqn_q || !rst_n;
  assign qactive = qactive_q || !rst_n;

  assign running = (state == Q_RUN);
  assign denied  = (state == Q_DENIED);

  // The slice stays in reset until the power controller confirms the exit. The flag has a flop
  // of its own because it becomes the slice's powered input, which gates its reset, clock and
  // response path, and the state decode would add to that path.
  assign stopped = stopped_q;

endmodule
