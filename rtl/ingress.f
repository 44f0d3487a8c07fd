rtl/front/idl_ingress_decode.sv
rtl/front/idl_ingress_order.sv
rtl/front/idl_ingress_rd_split.sv
rtl/front/idl_ingress_rdb.sv
rtl/front/idl_ingress_wr_gather.sv
rtl/front/idl_ingress_bresp.sv
rtl/front/idl_ingress.sv
