# SRAM BIST top-level testbench builds and test list

MBIST_TB_DIR := dv/mbist/tb
MBIST_TB_LIST := dv/tests/cases/mbist_tests.list
MBIST_TB_BUILD ?= build/mbist_tb
MBIST_TB_BUILDS := soc multi3 small multi2
MBIST_TB_TIMEOUT ?= 600

# Reference model package and library, as the model's make fragment names them
MBIST_MODEL_PKG ?= dv/mbist/model/rlb_mbist_model_pkg.sv
MBIST_MODEL_LIB ?= $(abspath build/mbist_model/librlb_mbist_model.a)

# Bound checkers: their file list once it exists, else every checker file
MBIST_TB_CHECKERS := $(if $(wildcard rtl/mbist/checkers/rlb_mbist_checkers.f), \
  -f rtl/mbist/checkers/rlb_mbist_checkers.f,$(wildcard rtl/mbist/checkers/*.sv))

MBIST_TB_SOURCES := $(MBIST_MODEL_PKG) $(MBIST_TB_DIR)/rlb_mbist_tb_if.sv \
  $(MBIST_TB_DIR)/rlb_mbist_tb_sram.sv $(MBIST_TB_DIR)/rlb_mbist_tb_pkg.sv \
  $(MBIST_TB_DIR)/tb_mbist_top.sv
MBIST_TB_DEPS := $(MBIST_TB_SOURCES) $(wildcard $(MBIST_TB_DIR)/*.svh) $(MBIST_MODEL_LIB) \
  $(wildcard rtl/mbist/*.sv) $(wildcard rtl/mbist/*.f) $(wildcard rtl/mbist/checkers/*)

# Shipped builds
MBIST_TB_PARAMS_small := -f rtl/mbist/rlb_mbist_small.f
MBIST_TB_PARAMS_soc := -f rtl/mbist/rlb_mbist_soc.f

# multi3: 16x2x64 spares 2/2 RL 2, 8x8x39 no spares RL 1, 37x1x16 spares 2/1 RL 2
MBIST_TB_PARAMS_multi3 := -f rtl/mbist/rlb_mbist_files.f -GNUM_MEMS=3 \
  -GMEM_ROWS=128\'h002500080010 -GMEM_COL_MUX=128\'h000100080002 \
  -GMEM_DATA_WIDTH=128\'h001000270040 -GMEM_SPARE_ROWS=128\'h000200000002 \
  -GMEM_SPARE_IOS=128\'h000100000002 -GMEM_READ_LATENCY=128\'h000200010002

# multi2: 5x4x8 spares 1/2 RL 1 beside 64x1x4 spares 2/0 RL 2
MBIST_TB_PARAMS_multi2 := -f rtl/mbist/rlb_mbist_files.f -GNUM_MEMS=2 \
  -GMEM_ROWS=128\'h00400005 -GMEM_COL_MUX=128\'h00010004 -GMEM_DATA_WIDTH=128\'h00040008 \
  -GMEM_SPARE_ROWS=128\'h00020001 -GMEM_SPARE_IOS=128\'h00000002 \
  -GMEM_READ_LATENCY=128\'h00020001

MBIST_TB_VFLAGS := --binary --timing --assert -Wall --top-module tb_mbist_top --build-jobs 2 \
  --x-initial unique -Wno-fatal --timescale 1ns/1ps -CFLAGS -O1 +incdir+$(MBIST_TB_DIR)

.PHONY: mbist-top-build mbist-tb-force
.PRECIOUS: $(MBIST_TB_BUILD)/%/coverage.txt

mbist-top-build: $(addprefix $(MBIST_TB_BUILD)/,$(addsuffix /Vtb_mbist_top,$(MBIST_TB_BUILDS)))

# Record the coverage setting, so that a build made under the other one is rebuilt
$(MBIST_TB_BUILD)/%/coverage.txt: mbist-tb-force
	@mkdir -p $(@D)
	@echo "COVERAGE=$(COVERAGE)" | cmp -s - $@ || echo "COVERAGE=$(COVERAGE)" >$@

# Build with coverage unless COVERAGE=0, so that every test run leaves its data. Verilator
# leaves the binary untouched when its inputs have not changed, so it is marked current.
$(MBIST_TB_BUILD)/%/Vtb_mbist_top: $(MBIST_TB_DEPS) $(MBIST_TB_BUILD)/%/coverage.txt
	@mkdir -p $(MBIST_TB_BUILD)/$*
	timeout 900 $(VERILATOR) $(MBIST_TB_VFLAGS) $(COVERAGE_VFLAGS) $(MBIST_TB_PARAMS_$*) \
	  $(MBIST_TB_CHECKERS) \
	  $(MBIST_TB_SOURCES) $(MBIST_MODEL_LIB) --Mdir $(MBIST_TB_BUILD)/$* \
	  -o Vtb_mbist_top >$(MBIST_TB_BUILD)/$*/build.log 2>&1 || \
	  (tail -n 30 $(MBIST_TB_BUILD)/$*/build.log; exit 1)
	@! grep '%Warning[^:]*: $(MBIST_TB_DIR)/' $(MBIST_TB_BUILD)/$*/build.log
	@$(call drop_pch,$(MBIST_TB_BUILD)/$*)
	@touch $@

# Test list checks, each run told its build
MBIST_TB_BINARY := $(MBIST_TB_BUILD)/%/Vtb_mbist_top
MBIST_TB_COVERAGE_DATA = $(MBIST_COVERAGE_DATA)
MBIST_TB_COVERAGE_CLEAN := *.dat
MBIST_TB_RESULT := ^PASS_CYCLES
MBIST_TB_RUN_ARGS = +build=$(call run_field,$*,1)
$(eval $(call test_list_checks,mbist,MBIST_TB,mbist-top-test))
