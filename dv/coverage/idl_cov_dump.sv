// writes the coverage counts of a run when the harness ends the model
module idl_cov_dump;
  import "DPI-C" function void idl_cov_write();

  final idl_cov_write();
endmodule

bind idl_top idl_cov_dump u_cov_dump ();
