rtl/check/idl_mem_port_chk.sv
rtl/check/idl_mem_port_track_chk.sv
rtl/check/idl_mem_port_issue_chk.sv
rtl/check/idl_regs_chk.sv
rtl/check/idl_mem_port_rsp_chk.sv
rtl/check/idl_mem_order_prop.sv
rtl/check/idl_mem_order_chk.sv
