.PHONY: unit-tag_pipe

unit-tag_pipe:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/slice_pipe.f -f rtl/idl_base_chk.f -f rtl/slice_pipe_chk.f dv/unit/tag_pipe/tb_tag_pipe.sv $(SV_SIM_TOP) tb_tag_pipe $(SV_SIM_SEED) 1
