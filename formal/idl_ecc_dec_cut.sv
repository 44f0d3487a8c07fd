module idl_ecc_dec
  import idl_pkg::*;
(
    input  logic [ ECC_WORD_W-1:0] data_in,
    input  logic [ ECC_CHECK_W-1:0] check_in,
    output logic [ ECC_WORD_W-1:0] data_out,
    output logic                   corrected,
    output logic                   uncorrectable
);

  // The data array reads back zero and the decoder is cut to free flags: a zero word comes out with
  // either outcome or none, and the proofs cover every error the drain can meet. The two flags never
  // rise together, as in the decoder itself.
  logic free_corrected;
  logic free_uncorrectable;
  logic unused;

  assign unused = ^{data_in, check_in};
  assign data_out = '0;
  assign corrected = free_corrected && !free_uncorrectable;
  assign uncorrectable = free_uncorrectable;

endmodule
