rtl/slice/idl_mshr.sv
rtl/slice/idl_wbb.sv
rtl/slice/idl_walker.sv
