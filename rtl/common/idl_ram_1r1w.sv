module idl_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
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

`ifdef IDL_RAM_MACROS
  idl_ram_1r1w_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macro (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );
`else
  // behavioural model
  // A read of the address being written returns the old word, as the register
  // file macros do, so callers forward the new row themselves.
  logic [WIDTH-1:0] store[DEPTH];
  logic [DEPTH-1:0] fresh;
  logic was_powered;
  logic [WIDTH-1:0] noise;

`ifdef SYNTHESIS
  assign noise = '0;
`else
  always_comb begin
    noise = WIDTH'({(WIDTH + 31) / 32{$urandom}});
  end
`endif

  always_ff @(posedge clk) begin
    was_powered <= powered;
    if (powered && !was_powered) begin
      fresh <= '0;
    end
    if (powered && wen) begin
      store[waddr] <= wdata;
      fresh[waddr] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (powered && ren) begin
      rdata <= fresh[raddr] ? store[raddr] : noise;
    end
  end
`endif

endmodule
