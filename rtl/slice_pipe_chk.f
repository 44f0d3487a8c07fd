rtl/check/idl_tag_pipe_chk.sv
rtl/check/idl_slice_rsp_chk.sv
rtl/check/idl_slice_retire_chk.sv
rtl/check/idl_tag_pipe_replay_chk.sv
rtl/check/idl_tag_pipe_lock_chk.sv
rtl/check/idl_tag_pipe_walk_chk.sv
rtl/check/idl_slice_chk.sv
rtl/check/idl_rsv_store_chk.sv
