# Layouts of the small LBIST build, the large at 256 chains and both builds of each companion block, outside CI

PNR_DIR := build/pnr
PNR_BUILDS := small large_256 mbist_small mbist_soc ssn_small ssn_soc
PNR_VARIANT := pnr
PNR_CORES ?= $(shell nproc)
# Wall-clock limit of the flow in seconds: the large build at 256 chains took
# three hours on six cores of a loaded machine
PNR_TIMEOUT ?= 21600
PNR_FLOW = $(FLOW_CALL) WORK_HOME=$(CURDIR)/$(PNR_DIR) FLOW_VARIANT=$(PNR_VARIANT) \
  NUM_CORES=$(PNR_CORES)

.PHONY: pnr $(addprefix pnr-,$(PNR_BUILDS))

pnr: $(addprefix pnr-,$(PNR_BUILDS))

# Run the stock flow to the final layout, then time it and check the route
$(addprefix pnr-,$(PNR_BUILDS)): pnr-%:
	@echo "[pnr] $* with the stock flow on $(PNR_CORES) cores, log in $(PNR_DIR)/$*.log"
	@rm -rf $(foreach stage,results logs reports objects,$(PNR_DIR)/$(stage)/asap7/rlb_$*/$(PNR_VARIANT))
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); \
	if ! timeout $(PNR_TIMEOUT) $(PNR_FLOW) finish >$(PNR_DIR)/$*.log 2>&1; then \
	  tail -n 20 $(PNR_DIR)/$*.log; echo "[pnr] FAIL $* in the flow"; exit 1; \
	fi; \
	echo "[pnr] $* flow took $$(($$(date +%s) - start)) s"
	@echo "[pnr] $* figures, log in $(PNR_DIR)/$*_report.log"
	@if ! $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=6_rlb_layout \
	  >$(PNR_DIR)/$*_report.log 2>&1; then \
	  tail -n 20 $(PNR_DIR)/$*_report.log; echo "[pnr] FAIL $*"; \
	  cat $(PNR_DIR)/reports/asap7/rlb_$*/$(PNR_VARIANT)/6_rlb_layout.rpt 2>/dev/null; exit 1; \
	fi
	@cat $(PNR_DIR)/reports/asap7/rlb_$*/$(PNR_VARIANT)/6_rlb_layout.rpt
	@echo "[pnr] PASS $*"
