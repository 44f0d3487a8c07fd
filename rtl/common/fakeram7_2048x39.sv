module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  // Plain always, not always_ff, because flip_bits writes the array from the testbench.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // rd_out keeps the last word read through writes and idle cycles
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

`ifndef SYNTHESIS
  function automatic void flip_bits(input logic [10:0] addr, input logic [38:0] mask);
    mem[addr] = mem[addr] ^ mask;
  endfunction
`endif

endmodule
