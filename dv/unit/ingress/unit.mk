.PHONY: unit-ingress
unit-ingress:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/ingress.f -f rtl/idl_base_chk.f -f rtl/ingress_chk.f dv/unit/atomic/atomic_model_pkg.sv dv/unit/ingress/tb_ingress.sv $(SV_SIM_TOP) tb_ingress $(SV_SIM_SEED) 1
