module idl_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

  // The proofs run on one clock, so the gate passes the clock through. An unpowered slice holds
  // every register in its reset instead, which is the state it restarts from after the gate opens.
  logic unused;

  assign unused = enable || test_enable;
  assign gated_clk = clk;

endmodule
