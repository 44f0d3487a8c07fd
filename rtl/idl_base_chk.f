rtl/check/idl_fifo_chk.sv
rtl/check/idl_fifo_ram_chk.sv
rtl/check/idl_rr_arb_chk.sv
rtl/check/idl_rr_arb_grouped_chk.sv
