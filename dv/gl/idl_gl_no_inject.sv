// The netlist has no data array to inject errors into, so a test that injects one stops here.
module idl_gl_no_inject;

  export "DPI-C" function idl_inject_error;

  function automatic void idl_inject_error(input int set, input int way, input int word,
                                           input int bit_a, input int bit_b);
    $fatal(1, "error injection at set %0d way %0d word %0d bits %0d %0d needs the RTL data array",
           set, way, word, bit_a, bit_b);
  endfunction

endmodule

bind idl_top idl_gl_no_inject u_no_inject ();
