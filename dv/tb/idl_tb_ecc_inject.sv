module idl_tb_ecc_inject
  import idl_pkg::*;
  import idl_data_array_pkg::*;
#(
    parameter int unsigned SETS = 1024
);

  localparam int unsigned SetBits = $clog2(SETS);
  localparam int unsigned LineIdxW = SetBits + WAY_W - 1;

  // Flips bit_a, and bit_b unless it is negative, of codeword word (0 to 7) of the line at
  // (set, way). Bits 0 to 63 are data and 64 to 71 the check bits. The flips stay in the stored
  // line until it is written again, and a move carries them along. The C++ harness sets the scope
  // to this instance before the call.
  export "DPI-C" function idl_inject_error;

  function automatic void idl_inject_error(input int set, input int way, input int word,
                                           input int bit_a, input int bit_b);
    line_ecc_t flips;
    logic [LineIdxW-1:0] index;
    flips = '0;
    flips[word*CODEWORD_W+bit_a] = 1'b1;
    if (bit_b >= 0) begin
      flips[word*CODEWORD_W+bit_b] = 1'b1;
    end
    index = {set[SetBits-1:0], way[WAY_W-1:1]};
    if (way % DA_BANKS == 0) begin
      idl_data_array.gen_bank[0].u_bank.u_ram.flip_bits(index, flips);
    end else begin
      idl_data_array.gen_bank[1].u_bank.u_ram.flip_bits(index, flips);
    end
  endfunction

endmodule

bind idl_data_array idl_tb_ecc_inject #(.SETS(SETS)) u_ecc_inject ();
