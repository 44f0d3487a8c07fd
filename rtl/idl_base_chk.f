rtl/check/idl_fifo_chk.sv
