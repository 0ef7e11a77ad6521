# LAYOUT, UNIT BY UNIT: synthesis, the stock flow on laypnr, eqcheck of the routed netlist
PNR_UNITS := out_timeout ref_timeout ccm regs align merge out ref_dma tone stats fe sdn demosaic tnr
UNITS     ?= $(PNR_UNITS)
NUM_CORES ?= 4
PNR_STEPS ?= synth flow eq

pnr:
	@mkdir -p $(BUILD)/pnr
	@bash $(REPO)/tools/check_tools.sh
	@start=$$(date +%s); failed=""; \
	for unit in $(UNITS); do \
	  echo "$$unit: $(PNR_STEPS)"; \
	  NUM_CORES=$(NUM_CORES) bash $(REPO)/tools/pnr_unit.sh $$unit $(PNR_STEPS) > $(BUILD)/pnr/$$unit.log 2>&1 \
	    || failed="$$failed $$unit"; \
	done; \
	echo "$(UNITS): $$(( $$(date +%s) - start )) s" >> $(BUILD)/pnr/wall.txt; \
	tail -n 1 $(BUILD)/pnr/wall.txt; \
	python3 $(REPO)/syn/unit_summary.py $(BUILD)/pnr $(UNITS) || failed="$$failed summary"; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi

.PHONY: pnr
