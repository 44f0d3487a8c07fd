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

  // the grant pointer moves past the winner only when the grant is used
  logic [N-1:0] priority_mask;
  logic [N-1:0] masked;
  logic [IdxW-1:0] masked_idx;
  logic [IdxW-1:0] plain_idx;
  logic masked_any;

  assign masked = request & priority_mask;
  assign masked_any = |masked;
  assign grant_valid = |request;

  always_comb begin
    masked_idx = '0;
    plain_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked[i]) begin
        masked_idx = IdxW'(i);
      end
      if (request[i]) begin
        plain_idx = IdxW'(i);
      end
    end
    grant_idx = masked_any ? masked_idx : plain_idx;
    grant = grant_valid ? (N'(1) << grant_idx) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= ~((N'(2) << grant_idx) - N'(1));
    end
  end

endmodule
