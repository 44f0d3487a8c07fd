package idl_data_array_pkg;
  import idl_pkg::*;

  localparam int unsigned CODEWORD_W = ECC_WORD_W + ECC_CHECK_W;

  // hsiao (72,64) data columns
  // The 56 weight-3 bytes in ascending order, then the eight rotations of 8'h1f, so every check bit
  // covers 26 data bits. Check bit j has the column 1 << j.
  localparam logic [ECC_CHECK_W-1:0] ECC_COLUMNS[ECC_WORD_W] = '{
      8'h07,
      8'h0b,
      8'h0d,
      8'h0e,
      8'h13,
      8'h15,
      8'h16,
      8'h19,
      8'h1a,
      8'h1c,
      8'h23,
      8'h25,
      8'h26,
      8'h29,
      8'h2a,
      8'h2c,
      8'h31,
      8'h32,
      8'h34,
      8'h38,
      8'h43,
      8'h45,
      8'h46,
      8'h49,
      8'h4a,
      8'h4c,
      8'h51,
      8'h52,
      8'h54,
      8'h58,
      8'h61,
      8'h62,
      8'h64,
      8'h68,
      8'h70,
      8'h83,
      8'h85,
      8'h86,
      8'h89,
      8'h8a,
      8'h8c,
      8'h91,
      8'h92,
      8'h94,
      8'h98,
      8'ha1,
      8'ha2,
      8'ha4,
      8'ha8,
      8'hb0,
      8'hc1,
      8'hc2,
      8'hc4,
      8'hc8,
      8'hd0,
      8'he0,
      8'h1f,
      8'h3e,
      8'h7c,
      8'hf8,
      8'hf1,
      8'he3,
      8'hc7,
      8'h8f
  };

  // A lost word is stored with check bits encode(data) ^ ECC_POISON. Its syndrome is then all ones,
  // an even weight that no single-bit error gives, so every later decode reports it uncorrectable
  // whatever the data bits hold.
  localparam logic [ECC_CHECK_W-1:0] ECC_POISON = 8'hff;

  // outputs that an issued command drives, each a fixed number of cycles after issue
  // The read answer comes one cycle after issue, eviction data and the merge outcome two. Two
  // commands that share an output never issue in the same cycle.
  typedef struct packed {
    logic rsp;
    logic wbb;
    logic merge;
  } da_out_t;

  // ecc event of one line, either flag or both
  typedef struct packed {
    logic corrected;
    logic uncorrectable;
    line_addr_t line;
  } da_ecc_event_t;

  // bank queue entry
  // A move between banks is queued in both banks. The source entry reads the line and the
  // destination entry (move_dest) writes it once the source has handed the codewords over.
  typedef struct packed {
    logic move_dest;
    da_cmd_t cmd;
  } da_entry_t;

endpackage
