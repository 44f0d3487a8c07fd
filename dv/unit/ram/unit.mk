# the wrappers against a reference, as behavioural models and as macro tiles
RAM_SOURCES := rtl/common/idl_ram_1rw.sv rtl/common/idl_ram_1r1w.sv dv/unit/ram/tb_ram.sv

.PHONY: unit-ram
unit-ram:
	$(SV_SIM) $(RAM_SOURCES) $(SV_SIM_TOP) tb_ram $(SV_SIM_SEED) 1
	$(SV_SIM) -DIDL_RAM_MACROS -f rtl/ram_macros.f $(RAM_SOURCES) $(SV_SIM_TOP) tb_ram $(SV_SIM_SEED) 1
