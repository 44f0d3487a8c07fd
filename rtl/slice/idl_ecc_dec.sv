module idl_ecc_dec
  import idl_pkg::*;
  import idl_data_array_pkg::*;
(
    input  logic [ ECC_WORD_W-1:0] data_in,
    input  logic [ECC_CHECK_W-1:0] check_in,
    output logic [ ECC_WORD_W-1:0] data_out,
    output logic                   corrected,
    output logic                   uncorrectable
);

  logic [ECC_CHECK_W-1:0] recomputed;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_WORD_W-1:0] data_flip;
  logic                   check_flip;

  // syndrome
  idl_ecc_enc u_enc (
      .data (data_in),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check_in;

  // single-bit match
  always_comb begin
    for (int bit_idx = 0; bit_idx < ECC_WORD_W; bit_idx++) begin
      data_flip[bit_idx] = (syndrome == ECC_COLUMNS[bit_idx]);
    end
  end

  assign check_flip = $onehot(syndrome);

  assign data_out = data_in ^ data_flip;
  assign corrected = (|data_flip) || check_flip;
  assign uncorrectable = (|syndrome) && !corrected;

endmodule
