# the ram fifo against a queue model and the flip-flop fifo, as behavioural models and as macro tiles
FIFO_SOURCES := rtl/common/idl_fifo.sv rtl/common/idl_fifo_ram.sv rtl/common/idl_ram_1r1w.sv \
  rtl/check/idl_fifo_chk.sv rtl/check/idl_fifo_ram_chk.sv dv/unit/fifo/tb_fifo_ram.sv

.PHONY: unit-fifo
unit-fifo:
	$(SV_SIM) $(FIFO_SOURCES) $(SV_SIM_TOP) tb_fifo_ram $(SV_SIM_SEED) 1
	$(SV_SIM) -DIDL_RAM_MACROS -f rtl/ram_macros.f $(FIFO_SOURCES) $(SV_SIM_TOP) tb_fifo_ram $(SV_SIM_SEED) 2
