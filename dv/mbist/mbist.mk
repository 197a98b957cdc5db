# SRAM BIST engine lint, elaboration and tests

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
CHECK ?= scripts/check.sh
MBIST_BUILD ?= build/mbist

# Shipped builds and two corner builds. Each parameter holds one 16-bit lane per
# memory, memory m in bits 16m+15:16m, written here from lane 7 down to lane 0.
# The corner file lists are written into the build folder, so that every tool
# reads the 128-bit values from a file as it does for the shipped builds. Each
# override is double-quoted there, because slang takes a single quote in a
# command file as the start of a quoted string.
MBIST_PARAMS_soc := -f rtl/mbist/rlb_mbist_soc.f
MBIST_PARAMS_small := -f rtl/mbist/rlb_mbist_small.f
MBIST_PARAMS_c8 := -f $(MBIST_BUILD)/rlb_mbist_c8.f
MBIST_PARAMS_c1 := -f $(MBIST_BUILD)/rlb_mbist_c1.f

# Eight memories over the ranges (ROWS x COL_MUX x DW, spare rows/IOs, latency):
# 2x1x4 0/0 1, 4096x8x64 2/2 2, 100x2x39 1/2 1, 4096x1x4 2/2 2,
# 2x8x64 2/2 1, 37x4x17 0/1 2, 3x8x5 1/0 1, 4095x2x64 0/0 2
MBIST_GPARAMS_c8 := NUM_MEMS=8 \
  MEM_ROWS=128'h0FFF0003002500021000006410000002 \
  MEM_COL_MUX=128'h00020008000400080001000200080001 \
  MEM_DATA_WIDTH=128'h00400005001100400004002700400004 \
  MEM_SPARE_ROWS=128'h00000001000000020002000100020000 \
  MEM_SPARE_IOS=128'h00000000000100020002000200020000 \
  MEM_READ_LATENCY=128'h00020001000200010002000100020001

# One memory at every upper limit: 4096x8x64, 2/2, latency 2
MBIST_GPARAMS_c1 := NUM_MEMS=1 MEM_ROWS=128'h1000 MEM_COL_MUX=128'h8 MEM_DATA_WIDTH=128'h40 \
  MEM_SPARE_ROWS=128'h2 MEM_SPARE_IOS=128'h2 MEM_READ_LATENCY=128'h2

$(MBIST_BUILD)/rlb_mbist_%.f: $(MAKEFILE_LIST)
	@mkdir -p $(@D)
	@printf '%s\n' "-f rtl/mbist/rlb_mbist_files.f" $(foreach p,$(MBIST_GPARAMS_$*),"\"-G$(p)\"") >$@

MBIST_BUILDS := soc small c8 c1
MBIST_CHECKERS := $(if $(wildcard rtl/mbist/checkers/rlb_mbist_checkers.f), \
  -f rtl/mbist/checkers/rlb_mbist_checkers.f)

.PHONY: mbist-lint mbist-elab mbist-test $(addprefix mbist-lint-,$(MBIST_BUILDS)) \
  $(addprefix mbist-elab-,$(MBIST_BUILDS))

# Lint every build with Verilator -Wall and slang, bound checkers included
mbist-lint: $(addprefix mbist-lint-,$(MBIST_BUILDS))

$(addprefix mbist-lint-,$(MBIST_BUILDS)): mbist-lint-%: $(MBIST_BUILD)/rlb_mbist_c8.f \
  $(MBIST_BUILD)/rlb_mbist_c1.f
	@$(CHECK) mbist-verilator-lint-$* $(VERILATOR) --lint-only -Wall --top-module rlb_mbist_top \
	  $(MBIST_PARAMS_$*) $(MBIST_CHECKERS)
	@$(CHECK) mbist-slang-lint-$* $(SLANG) --top rlb_mbist_top $(MBIST_PARAMS_$*) $(MBIST_CHECKERS)

# Elaborate every build in Yosys and reject latches, loops, undriven and multiply driven nets
# The hierarchy is kept while reading, as the synthesis flow reads it, so that two
# units driving parts of one interface signal show as conflicting drivers.
mbist-elab: $(addprefix mbist-elab-,$(MBIST_BUILDS))

$(addprefix mbist-elab-,$(MBIST_BUILDS)): mbist-elab-%: $(MBIST_BUILD)/rlb_mbist_c8.f \
  $(MBIST_BUILD)/rlb_mbist_c1.f
	@$(CHECK) mbist-yosys-elab-$* env TMPDIR=/tmp $(YOSYS) -q -e 'conflicting drivers' -p \
	  "read_slang --keep-hierarchy --top rlb_mbist_top $(MBIST_PARAMS_$*); \
	  hierarchy -top rlb_mbist_top; proc; flatten; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# Reference model, unit and top-level tests
mbist-test: mbist-model-test mbist-unit-test mbist-top-test

-include dv/mbist/model/model.mk
-include dv/mbist/tb/tb.mk
-include dv/mbist/unit/unit.mk
