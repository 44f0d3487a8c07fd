module idl_mem_port_rsp
  import idl_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16
) (
    input logic clk,
    input logic rst_n,

    // read data held per downstream port
    input  logic       [NUM_MEM_PORTS-1:0] fill_valid,
    input  slice_idx_t                     fill_slice[NUM_MEM_PORTS],
    input  mem_rsp_t                       fill_rsp  [NUM_MEM_PORTS],
    output logic       [NUM_MEM_PORTS-1:0] fill_take,

    // one fill per slice per cycle
    output logic     [NUM_SLICES-1:0] rsp_valid,
    output mem_rsp_t                  rsp      [NUM_SLICES]
);

  logic [NUM_MEM_PORTS-1:0] request[NUM_SLICES];
  logic [NUM_MEM_PORTS-1:0] grant[NUM_SLICES];
  mem_port_idx_t grant_idx[NUM_SLICES];
  logic [NUM_SLICES-1:0] grant_valid;

  // ports that hold data for each slice
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned p = 0; p < NUM_MEM_PORTS; p++) begin
        request[s][p] = fill_valid[p] && (fill_slice[p] == slice_idx_t'(s));
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    idl_rr_arb #(
        .N(NUM_MEM_PORTS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request[s]),
        .advance    (1'b1),
        .grant      (grant[s]),
        .grant_idx  (grant_idx[s]),
        .grant_valid(grant_valid[s])
    );
  end

  always_comb begin
    fill_take = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      fill_take = fill_take | grant[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
    end else begin
      rsp_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (grant_valid[s]) begin
        rsp[s] <= fill_rsp[grant_idx[s]];
      end
    end
  end

endmodule
