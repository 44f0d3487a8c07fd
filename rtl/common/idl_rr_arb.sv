module idl_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] request,
    input  logic            advance,
    output logic [   N-1:0] grant,
    output logic [IdxW-1:0] grant_idx,
    output logic            grant_valid
);

  // The winner is found one-hot from prefix ORs, and the pointer past it is the same prefix OR,
  // so no index is decoded back into a mask on the way to the pointer register.
  function automatic logic [N-1:0] lower_any(input logic [N-1:0] bits);
    logic [N-1:0] spread;
    spread = bits << 1;
    for (int step = 1; step < N; step *= 2) begin
      spread |= spread << step;
    end
    return spread;
  endfunction

  // the grant pointer moves past the winner only when the grant is used
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked;
  logic [N-1:0] masked_lower;
  logic [N-1:0] request_lower;
  logic [N-1:0] next_mask;
  logic masked_any;

  assign masked = request & priority_mask;
  assign masked_any = |masked;
  assign grant_valid = |request;
  assign masked_lower = lower_any(masked);
  assign request_lower = lower_any(request);

  assign grant = masked_any ? (masked & ~masked_lower) : (request & ~request_lower);
  assign next_mask = masked_any ? masked_lower : request_lower;

  always_comb begin
    grant_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_idx |= IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= next_mask;
    end
  end

endmodule
