# Streaming-scan network lint, elaboration and tests

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
CHECK ?= scripts/check.sh
SSN_BUILD ?= build/ssn

# Shipped builds and three corner builds. Each per-host parameter holds one 8-bit
# lane per host, host h in bits 8h+7:8h, written here from the highest lane down.
# The corner file lists are written into the build folder, so that every tool
# reads the 128-bit values from a file as it does for the shipped builds. Each
# override is double-quoted there, because slang takes a single quote in a
# command file as the start of a quoted string.
SSN_PARAMS_soc := -f rtl/ssn/rlb_ssn_soc.f
SSN_PARAMS_small := -f rtl/ssn/rlb_ssn_small.f
SSN_PARAMS_c1 := -f $(SSN_BUILD)/rlb_ssn_c1.f
SSN_PARAMS_c16 := -f $(SSN_BUILD)/rlb_ssn_c16.f
SSN_PARAMS_c13 := -f $(SSN_BUILD)/rlb_ssn_c13.f

# One host on the narrowest bus, with the largest packet and two repeater stages
SSN_GPARAMS_c1 := BUS_WIDTH=8 NUM_HOSTS=1 HOST_IN_LANES=128'h01 HOST_OUT_LANES=128'h01 \
  HOP_STAGES=128'h02 MAX_PACKET_BITS=4096

# Sixteen hosts on the widest bus, 32/32 and 1/1 lanes in turn, two stages on every hop
SSN_GPARAMS_c16 := BUS_WIDTH=64 NUM_HOSTS=16 \
  HOST_IN_LANES=128'h01200120012001200120012001200120 \
  HOST_OUT_LANES=128'h01200120012001200120012001200120 \
  HOP_STAGES=128'h02020202020202020202020202020202 MAX_PACKET_BITS=4096

# A bus width that is not a power of two, lanes 1/32, 32/1 and 5/7, hops 2, 1 and 0
SSN_GPARAMS_c13 := BUS_WIDTH=13 NUM_HOSTS=3 HOST_IN_LANES=128'h052001 \
  HOST_OUT_LANES=128'h070120 HOP_STAGES=128'h000102 MAX_PACKET_BITS=200

$(SSN_BUILD)/rlb_ssn_%.f: $(MAKEFILE_LIST)
	@mkdir -p $(@D)
	@printf '%s\n' "-f rtl/ssn/rlb_ssn_files.f" $(foreach p,$(SSN_GPARAMS_$*),"\"-G$(p)\"") >$@

SSN_BUILDS := soc small c1 c16 c13
SSN_CORNER_FILES := $(SSN_BUILD)/rlb_ssn_c1.f $(SSN_BUILD)/rlb_ssn_c16.f $(SSN_BUILD)/rlb_ssn_c13.f
SSN_CHECKERS := -f rtl/ssn/checkers/rlb_ssn_checkers.f

.PHONY: ssn-lint ssn-elab ssn-test $(addprefix ssn-lint-,$(SSN_BUILDS)) \
  $(addprefix ssn-elab-,$(SSN_BUILDS))

# Lint every build with Verilator -Wall and slang, bound checkers included
ssn-lint: $(addprefix ssn-lint-,$(SSN_BUILDS))

$(addprefix ssn-lint-,$(SSN_BUILDS)): ssn-lint-%: $(SSN_CORNER_FILES)
	@$(CHECK) ssn-verilator-lint-$* $(VERILATOR) --lint-only -Wall --top-module rlb_ssn_top \
	  $(SSN_PARAMS_$*) $(SSN_CHECKERS)
	@$(CHECK) ssn-slang-lint-$* $(SLANG) --top rlb_ssn_top $(SSN_PARAMS_$*) $(SSN_CHECKERS)

# Elaborate every build in Yosys and reject latches, loops, undriven and multiply driven nets
# The hierarchy is kept while reading, as the synthesis flow reads it, so that two
# units driving parts of one interface signal show as conflicting drivers.
ssn-elab: $(addprefix ssn-elab-,$(SSN_BUILDS))

$(addprefix ssn-elab-,$(SSN_BUILDS)): ssn-elab-%: $(SSN_CORNER_FILES)
	@$(CHECK) ssn-yosys-elab-$* env TMPDIR=/tmp $(YOSYS) -q -e 'conflicting drivers' -p \
	  "read_slang --keep-hierarchy --top rlb_ssn_top $(SSN_PARAMS_$*); \
	  hierarchy -top rlb_ssn_top; proc; flatten; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# Reference model, unit and top-level tests
ssn-test: ssn-model-test ssn-unit-test ssn-top-test

-include dv/ssn/model/model.mk
-include dv/ssn/tb/tb.mk
-include dv/ssn/unit/unit.mk
