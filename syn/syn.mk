# Synthesis and timing of the shipped builds

FLOW_HOME ?= /opt/orfs/flow
SYN_DIR := build/syn
SYN_BUILDS := large small mbist_soc mbist_small ssn_soc ssn_small
# The large build at 256 chains is synthesized for its gate-level checks
SYN_EXTRA_BUILDS := large_256
SYN_VARIANT := base
SYN_STAGES := results logs reports objects
SYN_REPORTS = $(SYN_DIR)/reports/asap7/rlb_$*/$(SYN_VARIANT)
# Call the stock flow on the build of a pattern rule's stem
FLOW_CALL = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk RLB_BUILD=$*
SYN_FLOW = $(FLOW_CALL) WORK_HOME=$(CURDIR)/$(SYN_DIR) FLOW_VARIANT=$(SYN_VARIANT) NUM_CORES=2

.PHONY: synth $(addprefix synth-,$(SYN_BUILDS) $(SYN_EXTRA_BUILDS))

synth: $(addprefix synth-,$(SYN_BUILDS))

# Run the stock flow from a clean folder, then time the netlist at both corners
$(addprefix synth-,$(SYN_BUILDS) $(SYN_EXTRA_BUILDS)): synth-%:
	@echo "[synth] $* build with the stock flow, log in $(SYN_DIR)/synth_$*.log"
	@rm -rf $(foreach stage,$(SYN_STAGES),$(SYN_DIR)/$(stage)/asap7/rlb_$*/$(SYN_VARIANT))
	@mkdir -p $(SYN_REPORTS)
	@start=$$(date +%s); \
	if ! timeout 3600 $(SYN_FLOW) synth >$(SYN_DIR)/synth_$*.log 2>&1; then \
	  tail -n 20 $(SYN_DIR)/synth_$*.log; echo "[synth] FAIL $* in synthesis"; exit 1; \
	fi; \
	echo "synth_seconds $$(($$(date +%s) - start))" >$(SYN_REPORTS)/synth_time.txt
	@echo "[synth] $* timing at the slow and fast corners, log in $(SYN_DIR)/timing_$*.log"
	@start=$$(date +%s); \
	if ! timeout 1800 $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  RUN_LOG_NAME_STEM=synth_timing >$(SYN_DIR)/timing_$*.log 2>&1; then \
	  grep -v STA-1111 $(SYN_DIR)/timing_$*.log | tail -n 20; echo "[synth] FAIL $* in timing"; \
	  cat $(SYN_REPORTS)/1_synth_timing.rpt 2>/dev/null; exit 1; \
	fi; \
	echo "timing_seconds $$(($$(date +%s) - start))" >>$(SYN_REPORTS)/synth_time.txt
	@cat $(SYN_REPORTS)/synth_time.txt $(SYN_REPORTS)/1_synth_timing.rpt
	@echo "[synth] PASS $*, reports in $(SYN_REPORTS)"
