.PHONY: unit-atomic
unit-atomic:
	$(SV_SIM) rtl/idl_pkg.sv rtl/slice/idl_atomic.sv rtl/check/idl_atomic_chk.sv dv/unit/atomic/atomic_model_pkg.sv dv/unit/atomic/tb_atomic.sv $(SV_SIM_TOP) tb_atomic $(SV_SIM_SEED) 1
