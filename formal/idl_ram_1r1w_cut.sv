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

  // Left undriven, so that the proof script makes the read data a free value in every cycle and a
  // proof holds whatever the array holds.
  logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
