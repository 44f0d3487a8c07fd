.PHONY: unit-mem_port

unit-mem_port:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/memport.f -f rtl/idl_base_chk.f -f rtl/memport_chk.f dv/unit/mem_port/tb_mem_port.sv $(SV_SIM_TOP) tb_mem_port $(SV_SIM_SEED) 1
