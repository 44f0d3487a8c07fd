.PHONY: unit-reconfig

# the controller against models of the bucket map, the slices and the power controllers, at 16 and 2
# slices, and once from a random initial state
unit-reconfig:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/reconfig.f -f rtl/idl_base_chk.f -f rtl/reconfig_chk.f dv/unit/reconfig/tb_reconfig.sv $(SV_SIM_TOP) tb_reconfig $(SV_SIM_SEED) 1
	$(SV_SIM) -f rtl/idl_base.f -f rtl/reconfig.f -f rtl/idl_base_chk.f -f rtl/reconfig_chk.f dv/unit/reconfig/tb_reconfig.sv $(SV_SIM_TOP) tb_reconfig -G SLICES=2 $(SV_SIM_SEED) 2
	$(SV_SIM) -f rtl/idl_base.f -f rtl/reconfig.f -f rtl/idl_base_chk.f -f rtl/reconfig_chk.f dv/unit/reconfig/tb_reconfig.sv $(SV_SIM_TOP) tb_reconfig $(SV_SIM_SEED) 3 $(call SV_SIM_RANDOM_INIT,7,idl_reconfig)
