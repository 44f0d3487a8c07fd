package idl_place_formal_pkg;

  // upstream ports that carry requests, and the line range they draw from
  localparam int unsigned ACTIVE_PORTS = 2;
  localparam int unsigned LINE_BITS = 4;

endpackage
