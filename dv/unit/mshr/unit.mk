.PHONY: unit-mshr
unit-mshr:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/slice_mshr.f -f rtl/idl_base_chk.f -f rtl/slice_mshr_chk.f rtl/slice/idl_atomic.sv rtl/check/idl_atomic_chk.sv dv/unit/atomic/atomic_model_pkg.sv dv/unit/mshr/tb_mshr.sv $(SV_SIM_TOP) tb_mshr $(SV_SIM_SEED) 1
