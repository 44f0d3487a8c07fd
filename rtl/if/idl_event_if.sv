interface idl_event_if;
  import idl_pkg::*;

  logic [NUM_EVENTS-1:0] pulse;
  logic ecc_valid;
  line_addr_t ecc_line;
  logic ecc_uncorrectable;

  modport src(output pulse, output ecc_valid, output ecc_line, output ecc_uncorrectable);
  modport dst(input pulse, input ecc_valid, input ecc_line, input ecc_uncorrectable);
endinterface
