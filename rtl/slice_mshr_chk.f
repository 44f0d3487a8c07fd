rtl/check/idl_mshr_chk.sv
rtl/check/idl_wbb_chk.sv
rtl/check/idl_walker_chk.sv
