rtl/check/idl_qch_ctrl_chk.sv
rtl/check/idl_reconfig_chk.sv
rtl/check/idl_reconfig_counter_chk.sv
rtl/check/idl_reconfig_usage_chk.sv
