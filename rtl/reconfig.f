rtl/reconfig/idl_qch_ctrl.sv
rtl/reconfig/idl_reconfig_counter.sv
rtl/reconfig/idl_reconfig_usage.sv
rtl/reconfig/idl_reconfig_target.sv
rtl/reconfig/idl_reconfig_cmd.sv
rtl/reconfig/idl_reconfig_seq.sv
rtl/reconfig/idl_reconfig.sv
