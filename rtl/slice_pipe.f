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
