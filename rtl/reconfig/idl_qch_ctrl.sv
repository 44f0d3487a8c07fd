module idl_qch_ctrl (
    input logic clk,
    input logic rst_n,

    // sequencer side
    input  logic stop_req,
    input  logic start_req,
    output logic stopped,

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Q_RUN;
    end else begin
      unique case (state)
        Q_RUN: begin
          if (stop_req && qacceptn && !qdeny) begin
            state <= Q_REQUEST;
          end
        end
        Q_REQUEST: begin
          if (!qacceptn) begin
            state <= Q_STOPPED;
          end else if (qdeny) begin
            state <= Q_DENIED;
          end
        end
        Q_STOPPED: begin
          if (start_req) begin
            state <= Q_EXIT;
          end
        end
        Q_EXIT: begin
          if (qacceptn) begin
            state <= Q_RUN;
          end
        end
        Q_DENIED: begin
          state <= Q_CONTINUE;
        end
        Q_CONTINUE: begin
          if (!qdeny) begin
            state <= Q_RUN;
          end
        end
        default: state <= Q_RUN;
      endcase
    end
  end

  assign qreqn = !(state == Q_REQUEST || state == Q_STOPPED);
  assign qactive = (state != Q_STOPPED);
  assign stopped = (state == Q_STOPPED) || (state == Q_EXIT);

endmodule
