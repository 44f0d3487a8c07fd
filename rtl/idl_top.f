rtl/idl_pkg.sv
rtl/if/idl_cfg_if.sv
rtl/if/idl_da_cmd_if.sv
rtl/if/idl_da_merge_if.sv
rtl/if/idl_event_if.sv
rtl/if/idl_fill_if.sv
rtl/if/idl_line_req_if.sv
rtl/if/idl_line_rsp_if.sv
rtl/if/idl_mem_req_if.sv
rtl/if/idl_mem_rsp_if.sv
rtl/if/idl_mshr_cmd_if.sv
rtl/if/idl_retire_if.sv
rtl/if/idl_slice_rsp_if.sv
rtl/if/idl_walk_slot_if.sv
rtl/if/idl_walker_ctl_if.sv
rtl/if/idl_wbb_alloc_if.sv
rtl/if/idl_wbb_data_if.sv
rtl/if/idl_bucket_ctl_if.sv
rtl/if/idl_slice_ctl_if.sv
rtl/if/idl_reconfig_regs_if.sv
rtl/common/idl_clock_gate.sv
rtl/common/idl_fifo.sv
rtl/common/idl_fifo_ram.sv
rtl/common/idl_ram_1r1w.sv
rtl/common/idl_ram_1rw.sv
rtl/common/idl_rr_arb.sv
rtl/common/idl_rr_arb_grouped.sv
rtl/common/idl_sync.sv
rtl/front/idl_ingress_decode.sv
rtl/front/idl_ingress_order.sv
rtl/front/idl_ingress_rd_split.sv
rtl/front/idl_ingress_rdb.sv
rtl/front/idl_ingress_wr_gather.sv
rtl/front/idl_ingress_bresp.sv
rtl/front/idl_ingress.sv
rtl/front/idl_bucket_map.sv
rtl/front/idl_hold_queue.sv
rtl/front/idl_xbar_req.sv
rtl/front/idl_xbar_rsp.sv
rtl/front/idl_mem_port_take.sv
rtl/front/idl_mem_port_track.sv
rtl/front/idl_mem_port_chan.sv
rtl/front/idl_mem_port_rsp.sv
rtl/front/idl_mem_port.sv
rtl/front/idl_regs_status.sv
rtl/front/idl_regs.sv
rtl/slice/idl_tag_pipe_pkg.sv
rtl/slice/idl_rsv_store_pkg.sv
rtl/slice/idl_rsv_store.sv
rtl/slice/idl_rsv_store_walk.sv
rtl/slice/idl_tag_pipe_rsv.sv
rtl/slice/idl_tag_pipe_hazard.sv
rtl/slice/idl_tag_pipe_replay.sv
rtl/slice/idl_tag_pipe_lock.sv
rtl/slice/idl_tag_pipe_decide.sv
rtl/slice/idl_tag_pipe_walk.sv
rtl/slice/idl_tag_pipe_arb.sv
rtl/slice/idl_tag_pipe_lookup.sv
rtl/slice/idl_tag_pipe_issue.sv
rtl/slice/idl_tag_pipe.sv
rtl/slice/idl_slice_rsp.sv
rtl/slice/idl_slice_retire.sv
rtl/slice/idl_slice.sv
rtl/slice/idl_mshr.sv
rtl/slice/idl_wbb.sv
rtl/slice/idl_walker.sv
rtl/slice/idl_data_array_pkg.sv
rtl/slice/idl_ecc_enc.sv
rtl/slice/idl_ecc_dec.sv
rtl/slice/idl_data_array_bank.sv
rtl/slice/idl_data_array.sv
rtl/slice/idl_atomic.sv
rtl/reconfig/idl_qch_ctrl.sv
rtl/reconfig/idl_reconfig_counter.sv
rtl/reconfig/idl_reconfig_usage.sv
rtl/reconfig/idl_reconfig_target.sv
rtl/reconfig/idl_reconfig_cmd.sv
rtl/reconfig/idl_reconfig_seq.sv
rtl/reconfig/idl_reconfig.sv
rtl/idl_top.sv
