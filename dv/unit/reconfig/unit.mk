.PHONY: unit-reconfig

# the reconfiguration controller against models of the bucket map, the slices and the power controllers
unit-reconfig:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/reconfig.f -f rtl/idl_base_chk.f -f rtl/reconfig_chk.f dv/unit/reconfig/tb_reconfig.sv $(SV_SIM_TOP) tb_reconfig $(SV_SIM_SEED) 1
	$(SV_SIM) -f rtl/idl_base.f -f rtl/reconfig.f -f rtl/idl_base_chk.f -f rtl/reconfig_chk.f dv/unit/reconfig/tb_reconfig.sv $(SV_SIM_TOP) tb_reconfig -G SLICES=2 $(SV_SIM_SEED) 2
