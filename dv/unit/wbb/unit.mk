.PHONY: unit-wbb
unit-wbb:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/slice_mshr.f -f rtl/idl_base_chk.f -f rtl/slice_mshr_chk.f dv/unit/wbb/tb_wbb.sv $(SV_SIM_TOP) tb_wbb $(SV_SIM_SEED) 1
