# Streaming-scan network top-level testbench builds and test list

SSN_TB_DIR := dv/ssn/tb
SSN_TB_LIST := dv/tests/cases/ssn_tests.list
SSN_TB_BUILD ?= build/ssn_tb
SSN_TB_BUILDS := c16 soc odd small wide
SSN_TB_TIMEOUT ?= 600
CHECK ?= scripts/check.sh
VERILATOR ?= verilator

# Reference model package and library, as the model's make fragment names them
SSN_MODEL_PKG ?= dv/ssn/model/rlb_ssn_model_pkg.sv
SSN_MODEL_LIB ?= $(abspath build/ssn_model/librlb_ssn_model.a)

# Bound checkers, once their file list exists
SSN_TB_CHECKERS := $(if $(wildcard rtl/ssn/checkers/rlb_ssn_checkers.f), \
  -f rtl/ssn/checkers/rlb_ssn_checkers.f)

SSN_TB_SOURCES := $(SSN_MODEL_PKG) $(SSN_TB_DIR)/rlb_ssn_tb_if.sv \
  $(SSN_TB_DIR)/rlb_ssn_tb_pkg.sv $(SSN_TB_DIR)/tb_ssn_top.sv
SSN_TB_DEPS := $(SSN_TB_SOURCES) $(wildcard $(SSN_TB_DIR)/*.svh) $(SSN_MODEL_LIB) \
  $(wildcard rtl/ssn/*.sv) $(wildcard rtl/ssn/*.f) $(wildcard rtl/ssn/checkers/*)

# Shipped builds
SSN_TB_PARAMS_small ?= -f rtl/ssn/rlb_ssn_small.f
SSN_TB_PARAMS_soc ?= -f rtl/ssn/rlb_ssn_soc.f

# odd: BW 13, lanes in/out 5/3, 32/32, 1/1, two repeater stages on every hop, packets to 4,096
# wide: BW 64, one host of 32/32 lanes, one repeater stage
SSN_TB_GPARAMS_odd := BUS_WIDTH=13 NUM_HOSTS=3 HOST_IN_LANES=128'h012005 \
  HOST_OUT_LANES=128'h012003 HOP_STAGES=128'h020202 MAX_PACKET_BITS=4096
SSN_TB_GPARAMS_wide := BUS_WIDTH=64 NUM_HOSTS=1 HOST_IN_LANES=128'h20 HOST_OUT_LANES=128'h20 \
  HOP_STAGES=128'h01 MAX_PACKET_BITS=512

# c16: the c16 lint build, 16 hosts of 32/32 and 1/1 lanes in turn on a 64-bit bus,
# two repeater stages on every hop. Only two host shapes, to bound its compile time.
SSN_TB_GPARAMS_c16 := BUS_WIDTH=64 NUM_HOSTS=16 \
  HOST_IN_LANES=128'h01200120012001200120012001200120 \
  HOST_OUT_LANES=128'h01200120012001200120012001200120 \
  HOP_STAGES=128'h02020202020202020202020202020202 MAX_PACKET_BITS=4096
SSN_TB_FILES ?= rtl/ssn/rlb_ssn_files.f
SSN_TB_PARAMS_odd := -f $(SSN_TB_BUILD)/rlb_ssn_odd.f
SSN_TB_PARAMS_wide := -f $(SSN_TB_BUILD)/rlb_ssn_wide.f
SSN_TB_PARAMS_c16 := -f $(SSN_TB_BUILD)/rlb_ssn_c16.f

# Each override is double-quoted in the file, as in the shipped lists. The file is
# rewritten only when its text changes, so that an edit elsewhere rebuilds nothing.
$(SSN_TB_BUILD)/rlb_ssn_%.f: ssn-tb-force
	@mkdir -p $(@D)
	@tmp=$@.$$$$; printf '%s\n' "-f $(SSN_TB_FILES)" \
	  $(foreach p,$(SSN_TB_GPARAMS_$*),"\"-G$(p)\"") >$$tmp; \
	  cmp -s $$tmp $@ || mv $$tmp $@; rm -f $$tmp

SSN_TB_VFLAGS := --binary --timing --assert -Wall --top-module tb_ssn_top --build-jobs 2 \
  --x-initial unique -Wno-fatal --timescale 1ns/1ps -CFLAGS -O1 +incdir+$(SSN_TB_DIR)

.PHONY: ssn-top-build ssn-tb-force
.PRECIOUS: $(SSN_TB_BUILD)/%/coverage.txt

ssn-top-build: $(addprefix $(SSN_TB_BUILD)/,$(addsuffix /Vtb_ssn_top,$(SSN_TB_BUILDS)))

# Record the coverage setting, so that a build made under the other one is rebuilt
$(SSN_TB_BUILD)/%/coverage.txt: ssn-tb-force
	@mkdir -p $(@D)
	@echo "COVERAGE=$(COVERAGE)" | cmp -s - $@ || echo "COVERAGE=$(COVERAGE)" >$@

# Build with coverage unless COVERAGE=0, so that every test run leaves its data. Verilator
# leaves the binary untouched when its inputs have not changed, so it is marked current.
$(SSN_TB_BUILD)/%/Vtb_ssn_top: $(SSN_TB_DEPS) $(SSN_TB_BUILD)/%/coverage.txt \
  $(SSN_TB_BUILD)/rlb_ssn_odd.f $(SSN_TB_BUILD)/rlb_ssn_wide.f $(SSN_TB_BUILD)/rlb_ssn_c16.f
	@mkdir -p $(SSN_TB_BUILD)/$*
	timeout 900 $(VERILATOR) $(SSN_TB_VFLAGS) $(COVERAGE_VFLAGS) $(SSN_TB_PARAMS_$*) \
	  $(SSN_TB_CHECKERS) \
	  $(SSN_TB_SOURCES) $(SSN_MODEL_LIB) --Mdir $(SSN_TB_BUILD)/$* \
	  -o Vtb_ssn_top >$(SSN_TB_BUILD)/$*/build.log 2>&1 || \
	  (tail -n 30 $(SSN_TB_BUILD)/$*/build.log; exit 1)
	@! grep '%Warning[^:]*: $(SSN_TB_DIR)/' $(SSN_TB_BUILD)/$*/build.log
	@$(call drop_pch,$(SSN_TB_BUILD)/$*)
	@touch $@

# Test list checks, each run told its build
SSN_TB_BINARY := $(SSN_TB_BUILD)/%/Vtb_ssn_top
SSN_TB_COVERAGE_DATA = $(SSN_COVERAGE_DATA)
SSN_TB_COVERAGE_CLEAN := *.dat
SSN_TB_RESULT := ^TARGET
SSN_TB_RUN_ARGS = +build=$(call run_field,$*,1)
$(eval $(call test_list_checks,ssn,SSN_TB,ssn-top-test))
