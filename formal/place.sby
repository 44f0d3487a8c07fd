[tasks]
bmc
cover
reach
prove
induct

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 60
reach: mode cover
reach: depth 14
prove: mode prove
prove: depth 4
induct: mode prove
induct: depth 2
timeout 600

[engines]
bmc: smtbmc yices
cover: smtbmc yices
reach: smtbmc yices
prove: abc pdr
induct: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DIDL_FORMAL_SIZES --no-implicit-memories --top idl_place_formal idl_pkg.sv idl_place_formal_pkg.sv idl_cfg_if.sv idl_da_cmd_if.sv idl_da_merge_if.sv idl_event_if.sv idl_fill_if.sv idl_line_req_if.sv idl_line_rsp_if.sv idl_mem_req_if.sv idl_mem_rsp_if.sv idl_mshr_cmd_if.sv idl_retire_if.sv idl_slice_rsp_if.sv idl_walk_slot_if.sv idl_walker_ctl_if.sv idl_wbb_alloc_if.sv idl_wbb_data_if.sv idl_bucket_ctl_if.sv idl_slice_ctl_if.sv idl_reconfig_regs_if.sv idl_fifo.sv idl_fifo_ram.sv idl_ram_1r1w.sv idl_rr_arb.sv idl_rr_arb_grouped.sv idl_sync.sv idl_bucket_map.sv idl_hold_queue.sv idl_xbar_req.sv idl_xbar_rsp.sv idl_mem_port_take.sv idl_mem_port_track.sv idl_mem_port_chan.sv idl_mem_port_rsp.sv idl_mem_port.sv idl_tag_pipe_pkg.sv idl_rsv_store_pkg.sv idl_rsv_store.sv idl_rsv_store_walk.sv idl_tag_pipe_rsv.sv idl_tag_pipe_hazard.sv idl_tag_pipe_replay.sv idl_tag_pipe_lock.sv idl_tag_pipe_decide.sv idl_tag_pipe_walk.sv idl_tag_pipe_arb.sv idl_tag_pipe_lookup.sv idl_tag_pipe_issue.sv idl_tag_pipe.sv idl_slice_rsp.sv idl_slice_retire.sv idl_slice.sv idl_mshr.sv idl_wbb.sv idl_walker.sv idl_data_array_pkg.sv idl_ecc_enc.sv idl_data_array_bank.sv idl_data_array.sv idl_atomic.sv idl_qch_ctrl.sv idl_reconfig_counter.sv idl_reconfig_usage.sv idl_reconfig_target.sv idl_reconfig_cmd.sv idl_reconfig_seq.sv idl_reconfig.sv idl_top.sv idl_ingress_cut.sv idl_regs_cut.sv idl_ecc_dec_cut.sv idl_ram_1rw_cut.sv idl_clock_gate_formal.sv idl_hold_queue_prop.sv idl_handoff_prop.sv idl_place_formal.sv
hierarchy -top idl_place_formal
proc
cutpoint w:*.g_store.noise
cutpoint w:*.u_mshr.new_rdata w:*.u_mshr.memory_rdata w:*.u_mshr.overlay_rdata w:*.u_mshr.operand_rdata w:*.u_mshr.result_rdata
cutpoint w:*.u_mshr.atomic_line w:*.u_mshr.atomic_mask w:*.u_mshr.atomic_old_line
cutpoint w:*.u_data_array.atomic_new_line w:*.u_data_array.atomic_new_mask w:*.u_data_array.atomic_old_line
cutpoint w:*.u_wbb.alloc_rdata w:*.u_wbb.evict_row w:*.u_rsp.read_ram_data w:*.u_rsp.mshr_ram_data w:*.u_chan.wr_store_out
opt_clean
setundef -undriven -anyseq

[files]
../rtl/idl_pkg.sv
idl_place_formal_pkg.sv
../rtl/if/idl_cfg_if.sv
../rtl/if/idl_da_cmd_if.sv
../rtl/if/idl_da_merge_if.sv
../rtl/if/idl_event_if.sv
../rtl/if/idl_fill_if.sv
../rtl/if/idl_line_req_if.sv
../rtl/if/idl_line_rsp_if.sv
../rtl/if/idl_mem_req_if.sv
../rtl/if/idl_mem_rsp_if.sv
../rtl/if/idl_mshr_cmd_if.sv
../rtl/if/idl_retire_if.sv
../rtl/if/idl_slice_rsp_if.sv
../rtl/if/idl_walk_slot_if.sv
../rtl/if/idl_walker_ctl_if.sv
../rtl/if/idl_wbb_alloc_if.sv
../rtl/if/idl_wbb_data_if.sv
../rtl/if/idl_bucket_ctl_if.sv
../rtl/if/idl_slice_ctl_if.sv
../rtl/if/idl_reconfig_regs_if.sv
../rtl/common/idl_fifo.sv
../rtl/common/idl_fifo_ram.sv
../rtl/common/idl_ram_1r1w.sv
../rtl/common/idl_rr_arb.sv
../rtl/common/idl_rr_arb_grouped.sv
../rtl/common/idl_sync.sv
../rtl/front/idl_bucket_map.sv
../rtl/front/idl_hold_queue.sv
../rtl/front/idl_xbar_req.sv
../rtl/front/idl_xbar_rsp.sv
../rtl/front/idl_mem_port_take.sv
../rtl/front/idl_mem_port_track.sv
../rtl/front/idl_mem_port_chan.sv
../rtl/front/idl_mem_port_rsp.sv
../rtl/front/idl_mem_port.sv
../rtl/slice/idl_tag_pipe_pkg.sv
../rtl/slice/idl_rsv_store_pkg.sv
../rtl/slice/idl_rsv_store.sv
../rtl/slice/idl_rsv_store_walk.sv
../rtl/slice/idl_tag_pipe_rsv.sv
../rtl/slice/idl_tag_pipe_hazard.sv
../rtl/slice/idl_tag_pipe_replay.sv
../rtl/slice/idl_tag_pipe_lock.sv
../rtl/slice/idl_tag_pipe_decide.sv
../rtl/slice/idl_tag_pipe_walk.sv
../rtl/slice/idl_tag_pipe_arb.sv
../rtl/slice/idl_tag_pipe_lookup.sv
../rtl/slice/idl_tag_pipe_issue.sv
../rtl/slice/idl_tag_pipe.sv
../rtl/slice/idl_slice_rsp.sv
../rtl/slice/idl_slice_retire.sv
../rtl/slice/idl_slice.sv
../rtl/slice/idl_mshr.sv
../rtl/slice/idl_wbb.sv
../rtl/slice/idl_walker.sv
../rtl/slice/idl_data_array_pkg.sv
../rtl/slice/idl_ecc_enc.sv
../rtl/slice/idl_data_array_bank.sv
../rtl/slice/idl_data_array.sv
../rtl/slice/idl_atomic.sv
../rtl/reconfig/idl_qch_ctrl.sv
../rtl/reconfig/idl_reconfig_counter.sv
../rtl/reconfig/idl_reconfig_usage.sv
../rtl/reconfig/idl_reconfig_target.sv
../rtl/reconfig/idl_reconfig_cmd.sv
../rtl/reconfig/idl_reconfig_seq.sv
../rtl/reconfig/idl_reconfig.sv
../rtl/idl_top.sv
idl_ingress_cut.sv
idl_regs_cut.sv
idl_ecc_dec_cut.sv
idl_ram_1rw_cut.sv
idl_clock_gate_formal.sv
../rtl/check/idl_hold_queue_prop.sv
../rtl/check/idl_handoff_prop.sv
idl_place_formal.sv
