# Top-level testbench builds and test list

TB_DIR := dv/tb
TB_LIST := dv/tests/cases/top_tests.list
TB_BUILDS := large large8 c2048x1 c2048 small small300 small1 c16 fold4096
TB_TIMEOUT ?= 600

# Register header layer: compiled against the shipped header, read by the header test
HEADER_DIR := dv/header
HEADER_INCLUDE ?= sw
HEADER_BUILD ?= build/header
HEADER_LIB := $(abspath $(HEADER_BUILD)/librlb_header_dpi.a)
TB_SOURCES := $(TB_DIR)/rlb_tb_if.sv $(TB_DIR)/rlb_tb_clock_gate.sv $(TB_DIR)/rlb_tb_cut.sv \
  dv/cut/rlb_cut_pkg.sv dv/cut/rlb_cut_logic.sv dv/cut/rlb_tb_demo_cut.sv \
  $(HEADER_DIR)/rlb_header_pkg.sv $(TB_DIR)/rlb_tb_pkg.sv $(TB_DIR)/tb_top.sv
TB_DEPS := $(TB_SOURCES) $(wildcard $(TB_DIR)/*.svh) $(wildcard $(HEADER_DIR)/*.svh) $(MODEL_PKG) \
  $(MODEL_LIB) $(HEADER_LIB) $(wildcard rtl/*.sv) \
  $(wildcard rtl/*.svh) $(wildcard rtl/checkers/*.sv) $(wildcard rtl/*.f) \
  $(wildcard dv/models/*.sv)

# Parameters of each testbench build; small300 lowers LONGEST_CHAIN below MAX_CHAIN_LENGTH
TB_MODELS := -f rtl/rlb_sim_models.f
TB_PARAMS_small := -f rtl/rlb_small.f $(TB_MODELS)
TB_PARAMS_large := -f rtl/rlb_large.f $(TB_MODELS)
TB_PARAMS_small300 := -f rtl/rlb_small.f $(TB_MODELS) -GLONGEST_CHAIN=300

# small1 has one-flop chains, so shift length 1 is allowed
TB_PARAMS_small1 := -f rtl/rlb_small.f $(TB_MODELS) -GLONGEST_CHAIN=1

# large8 serves the galois check of the deterministic map at short shift lengths, and
# long history sessions of the large build
TB_PARAMS_large8 := -f rtl/rlb_large.f $(TB_MODELS) -GLONGEST_CHAIN=8

# Corners of the parameter ranges, kept short so that the builds stay small
TB_CORNER := +incdir+rtl -f rtl/rlb_files.f $(TB_MODELS)

# Corner sessions are short, so their C++ is compiled at -O0 to shorten the build
TB_CFLAGS_c16 := -CFLAGS -O0
TB_CFLAGS_c2048 := -CFLAGS -O0
TB_CFLAGS_c2048x1 := -CFLAGS -O0
TB_CFLAGS_fold4096 := -CFLAGS -O0

# c16: the smallest build, one channel, one domain, one seed and one mask entry
TB_PARAMS_c16 := $(TB_CORNER) -GNUM_CHAINS=16 -GMAX_CHAIN_LENGTH=32 -GLONGEST_CHAIN=32 \
  -GNUM_CHANNELS=1 -GPRPG_WIDTH=16 -GDECOMP_WIDTH=16 -GMISR_WIDTH=16 -GNUM_DOMAINS=1 \
  -GNUM_GROUPS=1 -GSEED_ENTRIES=1 -GMASK_ENTRIES=1

# c2048: the widest build with short chains, one 64-input tree per channel
TB_PARAMS_c2048 := $(TB_CORNER) -GNUM_CHAINS=2048 -GMAX_CHAIN_LENGTH=8 -GLONGEST_CHAIN=8 \
  -GNUM_CHANNELS=32 -GPRPG_WIDTH=64 -GDECOMP_WIDTH=64 -GMISR_WIDTH=64 -GNUM_DOMAINS=8 \
  -GNUM_GROUPS=32 -GSEED_ENTRIES=16 -GMASK_ENTRIES=64

# c2048x1: 2,048 chains into one channel through the two-stage tree
TB_PARAMS_c2048x1 := $(TB_CORNER) -GNUM_CHAINS=2048 -GMAX_CHAIN_LENGTH=8 -GLONGEST_CHAIN=8 \
  -GNUM_CHANNELS=1 -GPRPG_WIDTH=16 -GDECOMP_WIDTH=64 -GMISR_WIDTH=16 -GNUM_DOMAINS=3 \
  -GNUM_GROUPS=5 -GSEED_ENTRIES=3 -GMASK_ENTRIES=7

# fold4096: 32 channels folded onto a 16-bit MISR, chains of 4,096 beside chains of 1
TB_PARAMS_fold4096 := $(TB_CORNER) -GNUM_CHAINS=100 -GMAX_CHAIN_LENGTH=4096 \
  -GLONGEST_CHAIN=4096 -GNUM_CHANNELS=32 -GPRPG_WIDTH=17 -GDECOMP_WIDTH=17 -GMISR_WIDTH=16 \
  -GNUM_DOMAINS=8 -GNUM_GROUPS=32 -GSEED_ENTRIES=16 -GMASK_ENTRIES=64

TB_VFLAGS := --binary --timing --assert -Wall --top-module tb_top --build-jobs 2 --x-initial unique \
  -Wno-fatal --timescale 1ns/1ps -CFLAGS -O1 +incdir+$(TB_DIR) +incdir+$(HEADER_DIR)

# The header must compile as plain C99 with every warning an error
$(HEADER_LIB): $(HEADER_DIR)/rlb_header_dpi.c $(HEADER_INCLUDE)/rlb_regs.h
	@mkdir -p $(HEADER_BUILD)
	$(MODEL_CC) -std=c99 -pedantic -O1 -Wall -Wextra -Werror -fPIC -I$(HEADER_INCLUDE) \
	  -I$(MODEL_SVDPI) -c $< -o $(HEADER_BUILD)/rlb_header_dpi.o
	rm -f $@
	ar rcs $@ $(HEADER_BUILD)/rlb_header_dpi.o

.PHONY: top-build $(addprefix tb-build-,$(TB_BUILDS))

top-build: $(addprefix build/tb_,$(addsuffix /Vtb_top,$(TB_BUILDS)))

$(addprefix tb-build-,$(TB_BUILDS)): tb-build-%: build/tb_%/Vtb_top

# Bound checkers, which a run against a planted fault can leave out
TB_CHECKERS ?= -f rtl/checkers/rlb_checkers.f

build/tb_%/Vtb_top: $(TB_DEPS)
	@mkdir -p build/tb_$*
	timeout 900 $(VERILATOR) $(TB_VFLAGS) $(COVERAGE_VFLAGS) $(TB_CFLAGS_$*) $(TB_PARAMS_$*) \
	  $(TB_CHECKERS) \
	  $(MODEL_PKG) $(TB_SOURCES) $(abspath $(MODEL_LIB)) $(HEADER_LIB) --Mdir build/tb_$* -o Vtb_top \
	  >build/tb_$*/build.log 2>&1 || (tail -n 30 build/tb_$*/build.log; exit 1)
	@! grep '%Warning[^:]*: \($(TB_DIR)\|dv/cut\|$(HEADER_DIR)\)/' build/tb_$*/build.log
	@$(call drop_pch,build/tb_$*)

# Test list checks
TB_BINARY := build/tb_%/Vtb_top
TB_COVERAGE_DATA = $(COVERAGE_DATA)
TB_COVERAGE_CLEAN := top-*.dat
TB_RESULT := ^PERIOD
$(eval $(call test_list_checks,top,TB,top-test))
