.PHONY: unit-bucket_map

# handoff properties shared with the formal proof, bound into the crossbar testbench
HANDOFF_PROPS := rtl/check/idl_handoff_prop.sv rtl/check/idl_hold_queue_prop.sv dv/unit/bucket_map/handoff_props.sv

# the bucket map alone, then the two crossbars with the bucket map at full and at the formal size
unit-bucket_map:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/fabric.f -f rtl/idl_base_chk.f -f rtl/fabric_chk.f dv/unit/bucket_map/tb_bucket_map.sv $(SV_SIM_TOP) tb_bucket_map $(SV_SIM_SEED) 1
	$(SV_SIM) -f rtl/idl_base.f -f rtl/fabric.f -f rtl/idl_base_chk.f -f rtl/fabric_chk.f $(HANDOFF_PROPS) dv/unit/bucket_map/tb_xbar.sv $(SV_SIM_TOP) tb_xbar $(SV_SIM_SEED) 1
	$(SV_SIM) -f rtl/idl_base.f -f rtl/fabric.f -f rtl/idl_base_chk.f -f rtl/fabric_chk.f $(HANDOFF_PROPS) dv/unit/bucket_map/tb_xbar.sv $(SV_SIM_TOP) tb_xbar -G SLICES=2 $(SV_SIM_SEED) 1
