module idl_ram_1rw #(
    parameter  int unsigned WIDTH = 64,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             powered,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Left undriven, so that the proof script makes the read data a free value in every cycle. The
  // data array then returns any word, with any ECC outcome, and a proof holds whatever it stores.
  logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
