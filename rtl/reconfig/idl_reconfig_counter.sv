module idl_reconfig_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ADD_W = 1,
    parameter int unsigned SEGMENT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             clear,
    input logic [ADD_W-1:0] add,

    output logic [WIDTH-1:0] count,
    output logic [WIDTH-1:0] count_next
);

  localparam int unsigned Segments = WIDTH / SEGMENT_W;

  if (WIDTH % SEGMENT_W != 0 || Segments < 2 || ADD_W >= SEGMENT_W) begin : g_shape_check
    $error(
        "idl_reconfig_counter needs whole segments, at least two, and an addend narrower than one"
    );
  end

  // Each upper segment keeps a registered all-ones flag, so a carry crosses the upper segments
  // through one AND per segment instead of a carry chain over the whole width.
  logic [Segments-1:1] segment_ones;
  logic [Segments-1:1] carry_in;
  logic low_carry;

  assign {low_carry, count_next[SEGMENT_W-1:0]} =
      (SEGMENT_W + 1)'(count[SEGMENT_W-1:0]) + (SEGMENT_W + 1)'(add);

  assign carry_in[1] = low_carry;
  for (genvar k = 2; k < Segments; k++) begin : g_carry
    assign carry_in[k] = low_carry && (&segment_ones[k-1:1]);
  end

  for (genvar k = 1; k < Segments; k++) begin : g_segment
    assign count_next[k*SEGMENT_W+:SEGMENT_W] =
        count[k*SEGMENT_W+:SEGMENT_W] + SEGMENT_W'(carry_in[k]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= '0;
      segment_ones <= '0;
    end else begin
      count <= count_next;
      for (int k = 1; k < Segments; k++) begin
        segment_ones[k] <= &count_next[k*SEGMENT_W+:SEGMENT_W];
      end
    end
  end

endmodule
