module idl_ram_1r1w #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             powered,
    input  logic             ren,
    input  logic [AddrW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             wen,
    input  logic [AddrW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

  // Rows are plain registers, so that a proof can read the stored tags by name. The block powers
  // up with no row written, and a row not written since the supply returned reads as a free value.
  logic [DEPTH-1:0][WIDTH-1:0] rows;
  logic [DEPTH-1:0] fresh = '0;
  logic was_powered = 1'b0;
  logic [WIDTH-1:0] noise;

  always_ff @(posedge clk) begin
    if (powered && wen) begin
      rows[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    was_powered <= powered;
    if (powered && !was_powered) begin
      fresh <= '0;
    end
    if (powered && wen) begin
      fresh[waddr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (powered && ren) begin
      rdata <= (32'(raddr) < DEPTH && fresh[raddr]) ? rows[raddr] : noise;
    end
  end

endmodule
