.PHONY: unit-data_array
unit-data_array:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/slice_data.f -f rtl/idl_base_chk.f -f rtl/slice_data_chk.f dv/tb/idl_tb_ecc_inject.sv dv/unit/atomic/atomic_model_pkg.sv dv/unit/data_array/tb_data_array.sv $(SV_SIM_TOP) tb_data_array $(SV_SIM_SEED) 1
