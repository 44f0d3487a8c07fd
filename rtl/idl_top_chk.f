rtl/check/idl_fifo_chk.sv
rtl/check/idl_fifo_ram_chk.sv
rtl/check/idl_rr_arb_chk.sv
rtl/check/idl_rr_arb_grouped_chk.sv
rtl/check/idl_ingress_chk.sv
rtl/check/idl_ingress_order_chk.sv
rtl/check/idl_ingress_rdb_chk.sv
rtl/check/idl_ingress_wr_gather_chk.sv
rtl/check/idl_ingress_bresp_chk.sv
rtl/check/idl_ingress_rd_split_chk.sv
rtl/check/idl_bucket_map_chk.sv
rtl/check/idl_hold_queue_chk.sv
rtl/check/idl_xbar_req_chk.sv
rtl/check/idl_xbar_rsp_chk.sv
rtl/check/idl_mem_port_chk.sv
rtl/check/idl_mem_port_track_chk.sv
rtl/check/idl_mem_port_issue_chk.sv
rtl/check/idl_regs_chk.sv
rtl/check/idl_mem_port_rsp_chk.sv
rtl/check/idl_tag_pipe_chk.sv
rtl/check/idl_slice_rsp_chk.sv
rtl/check/idl_slice_retire_chk.sv
rtl/check/idl_tag_pipe_replay_chk.sv
rtl/check/idl_tag_pipe_lock_chk.sv
rtl/check/idl_tag_pipe_walk_chk.sv
rtl/check/idl_slice_chk.sv
rtl/check/idl_mshr_chk.sv
rtl/check/idl_wbb_chk.sv
rtl/check/idl_walker_chk.sv
rtl/check/idl_ecc_dec_chk.sv
rtl/check/idl_data_array_bank_chk.sv
rtl/check/idl_data_array_chk.sv
rtl/check/idl_atomic_chk.sv
rtl/check/idl_qch_ctrl_chk.sv
rtl/check/idl_reconfig_chk.sv
rtl/check/idl_reconfig_counter_chk.sv
rtl/check/idl_reconfig_usage_chk.sv
rtl/check/idl_rsv_store_chk.sv
rtl/check/idl_mem_order_prop.sv
rtl/check/idl_mem_order_chk.sv
rtl/check/idl_handoff_prop.sv
rtl/check/idl_handoff_chk.sv
rtl/check/idl_place_chk.sv
