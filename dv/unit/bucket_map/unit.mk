.PHONY: unit-bucket_map

# the bucket map alone, then the two crossbars with the bucket map at full and at the formal size
unit-bucket_map:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/fabric.f -f rtl/idl_base_chk.f -f rtl/fabric_chk.f dv/unit/bucket_map/tb_bucket_map.sv $(SV_SIM_TOP) tb_bucket_map $(SV_SIM_SEED) 1
	$(SV_SIM) -f rtl/idl_base.f -f rtl/fabric.f -f rtl/idl_base_chk.f -f rtl/fabric_chk.f dv/unit/bucket_map/tb_xbar.sv $(SV_SIM_TOP) tb_xbar $(SV_SIM_SEED) 1
	$(SV_SIM) -f rtl/idl_base.f -f rtl/fabric.f -f rtl/idl_base_chk.f -f rtl/fabric_chk.f dv/unit/bucket_map/tb_xbar.sv $(SV_SIM_TOP) tb_xbar -G SLICES=2 $(SV_SIM_SEED) 1
