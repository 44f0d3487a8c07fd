rtl/front/idl_bucket_map.sv
rtl/front/idl_hold_queue.sv
rtl/front/idl_xbar_req.sv
rtl/front/idl_xbar_rsp.sv
