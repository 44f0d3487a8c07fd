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

  // The data array reads back zero. The ECC decoder's cut gives every outcome whatever the word,
  // so the control paths still see any error the drain can meet, and no register downstream has to
  // carry a free word that no property reads.
  logic unused;

  assign unused = ^{clk, powered, en, we, addr, wdata};
  assign rdata = '0;

endmodule
