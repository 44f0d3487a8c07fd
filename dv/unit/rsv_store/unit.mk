.PHONY: unit-rsv_store

unit-rsv_store:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/slice_pipe.f -f rtl/idl_base_chk.f -f rtl/slice_pipe_chk.f dv/unit/rsv_store/tb_rsv_store.sv $(SV_SIM_TOP) tb_rsv_store $(SV_SIM_SEED) 1
	$(SV_SIM) -f rtl/idl_base.f -f rtl/slice_pipe.f -f rtl/idl_base_chk.f -f rtl/slice_pipe_chk.f dv/unit/rsv_store/tb_rsv_store_walk.sv $(SV_SIM_TOP) tb_rsv_store_walk $(SV_SIM_SEED) 1
