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
