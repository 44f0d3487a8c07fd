# layout of the units at reduced sizes, each alone from pnr/config.mk and pnr/idl.sdc; not part of check

PNR_CONFIG := pnr/config.mk
PNR_DIR := $(BUILD)/pnr
PNR_BLOCKS := hold_queue reconfig regs bucket_map ingress xbar_rsp xbar_req mem_port slice

.PHONY: pnr $(addprefix pnr-,$(PNR_BLOCKS))

# one block at a time, whatever -j says, and the summary over all of them even when one has failed
pnr: synth-check-flow
	@mkdir -p $(PNR_DIR)
	failed=0; for block in $(PNR_BLOCKS); do $(MAKE) --no-print-directory pnr-$$block || failed=1; done; \
	  set -o pipefail; python3 pnr/summary.py $(PNR_DIR) $(PNR_BLOCKS) | tee $(PNR_DIR)/summary.txt && exit $$failed

# every stage is run afresh, then the routed netlist is proved against the RTL
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%: synth-check-flow
	rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@date +%s >$(PNR_DIR)/$*/start
	$(call PNR_SYNTH,$*,$(PNR_DIR)/$*)
	$(call PNR_REFERENCE,$*,$(PNR_DIR)/$*)
	$(call PNR_RUN,$*,$(PNR_DIR)/$*)
	$(call PNR_EQUIV,$*,$(PNR_DIR)/$*)
	@echo $$(( $$(date +%s) - $$(cat $(PNR_DIR)/$*/start) )) >$(PNR_DIR)/$*/seconds
	python3 pnr/summary.py $(PNR_DIR) $*
