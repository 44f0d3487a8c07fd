module idl_ecc_enc
  import idl_pkg::*;
  import idl_data_array_pkg::*;
(
    input  logic [ ECC_WORD_W-1:0] data,
    output logic [ECC_CHECK_W-1:0] check
);

  always_comb begin
    check = '0;
    for (int bit_idx = 0; bit_idx < ECC_WORD_W; bit_idx++) begin
      check ^= ECC_COLUMNS[bit_idx] & {ECC_CHECK_W{data[bit_idx]}};
    end
  end

endmodule
