# Gate-level checks of the LBIST, SRAM BIST and streaming-scan netlists, outside CI

GATE_DIR := dv/gate
GATE_BUILD := build/gate
GATE_LBIST_BUILDS := small large_256
GATE_MBIST_BUILDS := mbist_small mbist_soc
GATE_SSN_BUILDS := ssn_small ssn_soc
GATE_BUILDS := $(GATE_LBIST_BUILDS) $(GATE_MBIST_BUILDS) $(GATE_SSN_BUILDS)
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS := $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_TEST ?= lbist_random
GATE_SEED ?= 1
GATE_TIMEOUT ?= 3600

# Cell models under Verilator: the platform's combinational cells and the plain flop
# model of rlb_gate_dff.sv in place of its sequential cells. Verilator 5.052 evaluates
# the platform's sequential UDP out of order, so every Verilator run takes the plain
# model, and a flop cell that the model lacks stops the build. Icarus keeps the
# platform's own models.
GATE_VERILATOR_CELLS := $(foreach cell,$(GATE_CELLS),$(if $(findstring _SEQ_,$(cell)),,$(cell))) \
  $(GATE_DIR)/rlb_gate_dff.sv

# Netlist, top module, RTL, testbench parameters and wrapper define of each build
gate_netlist = $(SYN_DIR)/results/asap7/rlb_$(1)/$(SYN_VARIANT)/1_2_yosys.v
# Date a netlist by the clock-period file, which the flow writes before it reads
# the RTL, because an RTL file saved while synthesis runs is older than the
# netlist but not in it.
gate_synth_start = $(SYN_DIR)/results/asap7/rlb_$(1)/$(SYN_VARIANT)/clock_period.txt
gate_top = $(if $(filter mbist_%,$(1)),rlb_mbist_top,$(if $(filter ssn_%,$(1)),rlb_ssn_top,rlb_top))
gate_rtl = $(if $(filter mbist_%,$(1)),rtl/mbist/*.sv rtl/mbist/*.f,$(if $(filter ssn_%,$(1)), \
  rtl/ssn/*.sv rtl/ssn/*.f,rtl/*.sv rtl/*.svh rtl/*.f))
GATE_PARAMS_small := $(filter -G%,$(file < rtl/rlb_small.f))
GATE_PARAMS_large_256 := $(filter -G%,$(file < rtl/rlb_large.f)) -GNUM_CHAINS=256
GATE_DEFINES_large_256 := -DRLB_GATE_LARGE_256
GATE_MODELS_large_256 := $(filter %.sv,$(file < rtl/rlb_sim_models.f))

# Verilator flags of a testbench build on a netlist, given its top module
gate_vflags = --binary --timing --assert --top-module $(1) --build-jobs 2 -Wno-fatal \
  -Wno-lint -Wno-style --timescale 1ns/1ps -CFLAGS -O1 --x-initial unique --x-assign unique

GATE_VFLAGS := $(call gate_vflags,tb_top) +incdir+$(TB_DIR) +incdir+$(HEADER_DIR)
GATE_TB_SOURCES := $(filter-out $(TB_DIR)/tb_top.sv,$(TB_SOURCES)) $(GATE_DIR)/rlb_top_gate.sv \
  $(TB_DIR)/tb_top.sv

.PHONY: gate-test $(addprefix gate-test-,$(GATE_BUILDS)) $(addprefix gate-netlist-,$(GATE_BUILDS)) \
  $(addprefix gate-sim-,$(GATE_BUILDS)) $(addprefix gate-reset-x-,$(GATE_BUILDS))

gate-test: $(addprefix gate-sim-,$(GATE_BUILDS)) $(addprefix gate-reset-x-,$(GATE_BUILDS))

# Run both checks of one build
$(addprefix gate-test-,$(GATE_BUILDS)): gate-test-%: gate-sim-% gate-reset-x-%

# Rename the netlist's top so that the wrapper can take the RTL top's name
$(addprefix gate-netlist-,$(GATE_BUILDS)): gate-netlist-%:
	@if [ ! -f $(call gate_netlist,$*) ]; then \
	  echo "[gate] FAIL no netlist at $(call gate_netlist,$*), run make synth-$* first"; exit 1; \
	fi
	@if [ "$(words $(GATE_CELLS))" -lt 6 ]; then \
	  echo "[gate] FAIL no ASAP7 RVT cell models in $(GATE_CELL_DIR)"; exit 1; \
	fi
	@if [ ! -f $(call gate_synth_start,$*) ]; then \
	  echo "[gate] FAIL no $(call gate_synth_start,$*) to date the netlist, run make synth-$* again"; \
	  exit 1; \
	fi
	@if [ -n "$$(find $(call gate_rtl,$*) syn/config.mk -newer $(call gate_synth_start,$*))" ]; then \
	  echo "[gate] FAIL the RTL changed after make synth-$* started, run it again"; exit 1; \
	fi
	@mkdir -p $(GATE_BUILD)/$*
	@sed 's/^module $(call gate_top,$*)(/module $(subst _top,_gate_netlist,$(call gate_top,$*))(/' \
	  $(call gate_netlist,$*) >$(GATE_BUILD)/$*/rlb_gate_netlist.v.new
	@grep -q '^module $(subst _top,_gate_netlist,$(call gate_top,$*))(' \
	  $(GATE_BUILD)/$*/rlb_gate_netlist.v.new || \
	  { echo "[gate] FAIL no module $(call gate_top,$*) in $(call gate_netlist,$*)"; exit 1; }
	@cmp -s $(GATE_BUILD)/$*/rlb_gate_netlist.v.new $(GATE_BUILD)/$*/rlb_gate_netlist.v || \
	  mv $(GATE_BUILD)/$*/rlb_gate_netlist.v.new $(GATE_BUILD)/$*/rlb_gate_netlist.v
	@rm -f $(GATE_BUILD)/$*/rlb_gate_netlist.v.new

$(GATE_BUILD)/%/tb_top/Vtb_top: $(GATE_BUILD)/%/rlb_gate_netlist.v $(GATE_DIR)/rlb_top_gate.sv \
  $(GATE_DIR)/rlb_gate_dff.sv $(TB_DEPS)
	@mkdir -p $(@D)
	@echo "[gate] building the $* testbench on the netlist, log in $(@D)/build.log"
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(VERILATOR) $(GATE_VFLAGS) $(GATE_PARAMS_$*) $(GATE_DEFINES_$*) \
	  $(MODEL_PKG) $(GATE_TB_SOURCES) $(GATE_BUILD)/$*/rlb_gate_netlist.v $(GATE_MODELS_$*) \
	  $(GATE_VERILATOR_CELLS) $(MODEL_LIB) $(HEADER_LIB) --Mdir $(@D) -o Vtb_top >$(@D)/build.log 2>&1 || \
	  { tail -n 30 $(@D)/build.log; echo "[gate] FAIL building the $* testbench"; exit 1; }; \
	echo "[gate] $* testbench built in $$(($$(date +%s) - start)) s"

# Run one top-level test on the netlist from random flop values
$(addprefix gate-sim-,$(GATE_LBIST_BUILDS)): gate-sim-%: gate-netlist-%
	@$(MAKE) --no-print-directory $(MODEL_LIB) $(HEADER_LIB) $(GATE_BUILD)/$*/tb_top/Vtb_top
	@echo "[gate] $* $(GATE_TEST) seed $(GATE_SEED) on the netlist, log in $(GATE_BUILD)/$*/$(GATE_TEST)_$(GATE_SEED).log"
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $(GATE_BUILD)/$*/tb_top/Vtb_top +verilator+rand+reset+2 \
	  +verilator+seed+$(GATE_SEED) +test=$(GATE_TEST) +seed=$(GATE_SEED) \
	  >$(GATE_BUILD)/$*/$(GATE_TEST)_$(GATE_SEED).log 2>&1; \
	seconds=$$(($$(date +%s) - start)); \
	grep -h "signature\|sessions accepted\|^TEST" $(GATE_BUILD)/$*/$(GATE_TEST)_$(GATE_SEED).log; \
	if grep -q "^TEST PASSED" $(GATE_BUILD)/$*/$(GATE_TEST)_$(GATE_SEED).log; then \
	  echo "[gate] PASS $* $(GATE_TEST) in $$seconds s"; \
	else \
	  tail -n 15 $(GATE_BUILD)/$*/$(GATE_TEST)_$(GATE_SEED).log; \
	  echo "[gate] FAIL $* $(GATE_TEST) in $$seconds s"; exit 1; \
	fi

# Leave reset from X in four-state simulation with the platform's own flop models
# $(1) is the reset testbench, which includes the task files of $(GATE_DIR), and $(2)
# the netlist wrapper.
define gate_reset_x
@echo "[gate] $* reset from X in Icarus, log in $(GATE_BUILD)/$*/reset_x.log"
@start=$$(date +%s); \
  $(IVERILOG) -g2012 -I$(GATE_DIR) $(GATE_DEFINES_$*) -o $(GATE_BUILD)/$*/$(1).vvp \
  $(GATE_DIR)/$(1).sv $(GATE_DIR)/$(2) $(GATE_BUILD)/$*/rlb_gate_netlist.v \
  $(GATE_MODELS_$*) $(GATE_CELLS) >$(GATE_BUILD)/$*/reset_x.log 2>&1 && \
  timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_BUILD)/$*/$(1).vvp >>$(GATE_BUILD)/$*/reset_x.log 2>&1; \
  seconds=$$(($$(date +%s) - start)); \
  grep -v "sorry: ifnone" $(GATE_BUILD)/$*/reset_x.log | tail -n 25; \
  if grep -q "^TEST PASSED" $(GATE_BUILD)/$*/reset_x.log; then \
    echo "[gate] PASS $* reset from X in $$seconds s"; \
  else \
    echo "[gate] FAIL $* reset from X in $$seconds s"; exit 1; \
  fi
endef

$(addprefix gate-reset-x-,$(GATE_LBIST_BUILDS)): gate-reset-x-%: gate-netlist-%
	$(call gate_reset_x,tb_gate_reset,rlb_top_gate.sv)

# SRAM BIST netlists under the top-level testbench
# The bound checkers name units that a flat netlist no longer has, so these builds
# leave them out. The testbench's own checks and the reference model still
# decide every run. RLB_GATE_MBIST_SOC selects the SoC build in the wrapper and
# the reset testbench, and the small build is the default.
GATE_MBIST_TESTS ?= repair_parallel gonogo_faults reset_mid
GATE_PARAMS_mbist_small := $(filter -G%,$(file < rtl/mbist/rlb_mbist_small.f))
GATE_PARAMS_mbist_soc := $(filter -G%,$(file < rtl/mbist/rlb_mbist_soc.f))
GATE_DEFINES_mbist_soc := -DRLB_GATE_MBIST_SOC
GATE_MBIST_VFLAGS := $(call gate_vflags,tb_mbist_top) +incdir+$(MBIST_TB_DIR)
GATE_MBIST_TB_FILES = rtl/mbist/rlb_mbist_pkg.sv $(MBIST_TB_SOURCES)

# Build the top-level testbench $(2) of block $(1) on the netlist
# $(3) is the Verilator flags, $(4) the package and testbench sources and $(5) the model library.
define gate_block_testbench
@mkdir -p $(@D)
@echo "[gate] building the $(1)_$* testbench on the netlist, log in $(@D)/build.log"
@start=$$(date +%s); \
  timeout $(GATE_TIMEOUT) $(VERILATOR) $(3) $(GATE_PARAMS_$(1)_$*) \
  $(GATE_DEFINES_$(1)_$*) $(4) \
  $(GATE_DIR)/rlb_$(1)_top_gate.sv $(GATE_BUILD)/$(1)_$*/rlb_gate_netlist.v \
  $(GATE_VERILATOR_CELLS) $(5) \
  --Mdir $(@D) -o V$(2) >$(@D)/build.log 2>&1 || \
  { tail -n 30 $(@D)/build.log; echo "[gate] FAIL building the $(1)_$* testbench"; exit 1; }; \
  echo "[gate] $(1)_$* testbench built in $$(($$(date +%s) - start)) s"
endef

# Run the tests $(1) with the testbench $(2) on the netlist from random flop values
# $(3) is the build that the testbench takes.
define gate_block_tests
@failed=0; \
  for test in $(1); do \
    log=$(GATE_BUILD)/$*/$${test}_$(GATE_SEED).log; \
    echo "[gate] $* $$test seed $(GATE_SEED) on the netlist, log in $$log"; \
    start=$$(date +%s); \
    timeout $(GATE_TIMEOUT) $(2) +verilator+rand+reset+2 \
      +verilator+seed+$(GATE_SEED) +test=$$test +seed=$(GATE_SEED) +build=$(3) >$$log 2>&1; \
    seconds=$$(($$(date +%s) - start)); \
    grep -h "^TEST" $$log; \
    if grep -q "^TEST PASSED" $$log; then \
      echo "[gate] PASS $* $$test in $$seconds s"; \
    else \
      tail -n 15 $$log; echo "[gate] FAIL $* $$test in $$seconds s"; failed=1; \
    fi; \
  done; \
  exit $$failed
endef

$(GATE_BUILD)/mbist_%/tb/Vtb_mbist_top: $(GATE_BUILD)/mbist_%/rlb_gate_netlist.v \
  $(GATE_DIR)/rlb_mbist_top_gate.sv $(GATE_DIR)/rlb_gate_dff.sv $(MBIST_TB_DEPS)
	$(call gate_block_testbench,mbist,tb_mbist_top,$(GATE_MBIST_VFLAGS),$(GATE_MBIST_TB_FILES),$(MBIST_MODEL_LIB))

# Run each listed top-level test on the netlist from random flop values
$(addprefix gate-sim-,$(GATE_MBIST_BUILDS)): gate-sim-%: gate-netlist-%
	@$(MAKE) --no-print-directory $(MBIST_MODEL_LIB) $(GATE_BUILD)/$*/tb/Vtb_mbist_top
	$(call gate_block_tests,$(GATE_MBIST_TESTS),$(GATE_BUILD)/$*/tb/Vtb_mbist_top,$*)

# Leave reset from X in Icarus with every flop unknown, then read the status and the empty log
$(addprefix gate-reset-x-,$(GATE_MBIST_BUILDS)): gate-reset-x-%: gate-netlist-%
	$(call gate_reset_x,tb_mbist_gate_reset,rlb_mbist_top_gate.sv)

# Streaming-scan netlists under the top-level testbench
# As in the SRAM BIST builds, the bound checkers are left out, and the
# testbench's own checks and the reference model decide every run.
# RLB_GATE_SSN_SOC selects the SoC build in the wrapper and the reset
# testbench, and the small build is the default.
GATE_SSN_TESTS ?= compare_basic mixed_modes abort_phases reset_mid
GATE_PARAMS_ssn_small := $(filter -G%,$(file < rtl/ssn/rlb_ssn_small.f))
GATE_PARAMS_ssn_soc := $(filter -G%,$(file < rtl/ssn/rlb_ssn_soc.f))
GATE_DEFINES_ssn_soc := -DRLB_GATE_SSN_SOC
GATE_SSN_VFLAGS := $(call gate_vflags,tb_ssn_top) +incdir+$(SSN_TB_DIR)
GATE_SSN_TB_FILES = rtl/ssn/rlb_ssn_pkg.sv $(SSN_TB_SOURCES)

GATE_SSN_TB_DEPS := rtl/ssn/rlb_ssn_pkg.sv $(SSN_TB_SOURCES) $(wildcard $(SSN_TB_DIR)/*.svh) \
  $(SSN_MODEL_LIB)

$(GATE_BUILD)/ssn_%/tb/Vtb_ssn_top: $(GATE_BUILD)/ssn_%/rlb_gate_netlist.v \
  $(GATE_DIR)/rlb_ssn_top_gate.sv $(GATE_DIR)/rlb_gate_dff.sv $(GATE_SSN_TB_DEPS)
	$(call gate_block_testbench,ssn,tb_ssn_top,$(GATE_SSN_VFLAGS),$(GATE_SSN_TB_FILES),$(SSN_MODEL_LIB))

# Run each listed top-level test on the netlist from random flop values
$(addprefix gate-sim-,$(GATE_SSN_BUILDS)): gate-sim-%: gate-netlist-%
	@$(MAKE) --no-print-directory $(SSN_MODEL_LIB) $(GATE_BUILD)/$*/tb/Vtb_ssn_top
	$(call gate_block_tests,$(GATE_SSN_TESTS),$(GATE_BUILD)/$*/tb/Vtb_ssn_top,$(patsubst ssn_%,%,$*))

# Leave reset from X in Icarus, then read the registers and pass words at idle
$(addprefix gate-reset-x-,$(GATE_SSN_BUILDS)): gate-reset-x-%: gate-netlist-%
	$(call gate_reset_x,tb_ssn_gate_reset,rlb_ssn_top_gate.sv)

# Compare the plain flop model with the platform's own in Icarus
# One netlist runs the same stimulus under each model and writes every output in
# every cycle, X included. The two traces must be equal line by line.
GATE_FLOP_BUILD := mbist_small
GATE_FLOP_MODELS := platform plain
GATE_FLOP_CELLS_platform := $(GATE_CELLS)
GATE_FLOP_CELLS_plain := $(GATE_VERILATOR_CELLS)

.PHONY: gate-flop-compare

gate-flop-compare: gate-netlist-$(GATE_FLOP_BUILD)
	@failed=0; \
	for model in $(GATE_FLOP_MODELS); do \
	  log=$(GATE_BUILD)/$(GATE_FLOP_BUILD)/trace_$$model.log; \
	  echo "[gate] $(GATE_FLOP_BUILD) trace with the $$model flop model in Icarus, log in $$log"; \
	  start=$$(date +%s); \
	  cells="$(GATE_FLOP_CELLS_platform)"; [ $$model = plain ] && cells="$(GATE_FLOP_CELLS_plain)"; \
	  $(IVERILOG) -g2012 -I$(GATE_DIR) $(GATE_DEFINES_$(GATE_FLOP_BUILD)) \
	    -o $(GATE_BUILD)/$(GATE_FLOP_BUILD)/tb_trace_$$model.vvp $(GATE_DIR)/tb_mbist_gate_trace.sv \
	    $(GATE_DIR)/rlb_mbist_top_gate.sv $(GATE_BUILD)/$(GATE_FLOP_BUILD)/rlb_gate_netlist.v \
	    $$cells >$$log 2>&1 && \
	  timeout $(GATE_TIMEOUT) $(VVP) -n $(GATE_BUILD)/$(GATE_FLOP_BUILD)/tb_trace_$$model.vvp \
	    +trace=$(GATE_BUILD)/$(GATE_FLOP_BUILD)/trace_$$model.txt >>$$log 2>&1; \
	  grep -q "^TRACE DONE" $$log || { tail -n 15 $$log; failed=1; }; \
	  echo "[gate] $$model run ended in $$(($$(date +%s) - start)) s"; \
	done; \
	[ $$failed -eq 0 ] || { echo "[gate] FAIL a trace run did not finish"; exit 1; }; \
	grep -h "session\|STATUS\|FAILS\|REPAIR" $(GATE_BUILD)/$(GATE_FLOP_BUILD)/trace_platform.log; \
	if cmp $(GATE_BUILD)/$(GATE_FLOP_BUILD)/trace_platform.txt \
	    $(GATE_BUILD)/$(GATE_FLOP_BUILD)/trace_plain.txt; then \
	  echo "[gate] PASS $(GATE_FLOP_BUILD) traces equal in all" \
	    "$$(wc -l <$(GATE_BUILD)/$(GATE_FLOP_BUILD)/trace_plain.txt) cycles"; \
	else \
	  echo "[gate] FAIL $(GATE_FLOP_BUILD) traces differ"; exit 1; \
	fi
