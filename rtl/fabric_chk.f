rtl/check/idl_bucket_map_chk.sv
rtl/check/idl_hold_queue_chk.sv
rtl/check/idl_xbar_req_chk.sv
rtl/check/idl_xbar_rsp_chk.sv
