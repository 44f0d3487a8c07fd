.PHONY: unit-regs

unit-regs:
	$(SV_SIM) -f rtl/idl_base.f -f rtl/memport.f -f rtl/idl_base_chk.f -f rtl/memport_chk.f dv/unit/regs/tb_regs.sv $(SV_SIM_TOP) tb_regs $(SV_SIM_SEED) 1
