rtl/front/idl_mem_port_take.sv
rtl/front/idl_mem_port_track.sv
rtl/front/idl_mem_port_chan.sv
rtl/front/idl_mem_port_rsp.sv
rtl/front/idl_mem_port.sv
rtl/front/idl_regs_status.sv
rtl/front/idl_regs.sv
