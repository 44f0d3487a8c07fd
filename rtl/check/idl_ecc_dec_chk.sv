module idl_ecc_dec_chk
  import idl_pkg::*;
(
    input logic [ECC_WORD_W-1:0] data_in,
    input logic [ECC_WORD_W-1:0] data_out,
    input logic                  corrected,
    input logic                  uncorrectable
);

  // a clean or uncorrectable word passes unchanged, a corrected one differs in at most one bit
  always_comb begin
    if (!$isunknown({corrected, uncorrectable, data_in, data_out})) begin
      one_outcome : assert (!(corrected && uncorrectable));
      data_kept : assert (corrected || (data_out == data_in));
      one_bit_fixed : assert ($countones(data_out ^ data_in) <= 1);
    end
  end

endmodule

bind idl_ecc_dec idl_ecc_dec_chk u_ecc_dec_chk (
    .data_in      (data_in),
    .data_out     (data_out),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
