module idl_ram_1rw #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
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

`ifdef IDL_RAM_MACROS
  idl_ram_1rw_macro #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`else
  // behavioural model
  // A word written before the last power-off reads back as noise, because the
  // macros keep nothing once the slice supply is switched off.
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
    if (powered && en && we) begin
      fresh[addr] <= 1'b1;
    end
  end

  // a plain always block, because flip_bits() also writes the array
  always @(posedge clk) begin
    if (powered && en && we) begin
      store[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (powered && en && !we) begin
      rdata <= fresh[addr] ? store[addr] : noise;
    end
  end

`ifndef SYNTHESIS
  // Testbenches flip stored bits through this function to model upset cells. A flip stays until
  // the word is written again.
  function automatic void flip_bits(input logic [AddrW-1:0] flip_addr,
                                    input logic [WIDTH-1:0] flip_mask);
    store[flip_addr] = store[flip_addr] ^ flip_mask;
  endfunction
`endif
`endif

endmodule
