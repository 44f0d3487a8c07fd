.PHONY: unit-slice

SLICE_RTL_F := -f rtl/slice_data.f -f rtl/slice_mshr.f -f rtl/slice_pipe.f
SLICE_CHK_F := -f rtl/slice_data_chk.f -f rtl/slice_mshr_chk.f -f rtl/slice_pipe_chk.f

unit-slice:
	$(SV_SIM) -f rtl/idl_base.f $(SLICE_RTL_F) -f rtl/idl_base_chk.f $(SLICE_CHK_F) dv/unit/atomic/atomic_model_pkg.sv dv/unit/slice/tb_slice.sv $(SV_SIM_TOP) tb_slice $(SV_SIM_SEED) 1
