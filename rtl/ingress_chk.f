rtl/check/idl_ingress_chk.sv
rtl/check/idl_ingress_order_chk.sv
rtl/check/idl_ingress_rdb_chk.sv
rtl/check/idl_ingress_wr_gather_chk.sv
rtl/check/idl_ingress_bresp_chk.sv
rtl/check/idl_ingress_rd_split_chk.sv
