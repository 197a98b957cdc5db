# Repair analyzer unit testbench

MBIST_UNIT_DIR := dv/mbist/unit
MBIST_BUILD ?= build/mbist
MBIST_UNIT_JOBS ?= 2
MBIST_UNIT_SEED ?= 1
MBIST_UNIT_VFLAGS := --binary --timing --assert -Wall --build-jobs $(MBIST_UNIT_JOBS) -O2 \
  --x-initial unique -CFLAGS -O1
MBIST_UNIT_SHARED := rtl/mbist/rlb_mbist_pkg.sv rtl/mbist/rlb_mbist_mem_if.sv \
  rtl/mbist/rlb_mbist_bira_if.sv

# The analyzer's checker and the bind file, where they exist
MBIST_BIRA_SOURCES := $(MBIST_UNIT_SHARED) rtl/mbist/rlb_mbist_bira.sv \
  $(wildcard rtl/mbist/checkers/rlb_mbist_bira_checker.sv) \
  $(wildcard rtl/mbist/checkers/rlb_mbist_bind.sv) $(MBIST_UNIT_DIR)/tb_mbist_bira.sv

# Every spare configuration at two widths, with few rows so that rows repeat:
# ROWS DATA_WIDTH SPARE_ROWS SPARE_IOS
MBIST_SPARE_SETS := 0 1 2
MBIST_BIRA_BUILDS := $(foreach r,$(MBIST_SPARE_SETS),$(foreach i,$(MBIST_SPARE_SETS), \
  bira_r$(r)i$(i)_w64 bira_r$(r)i$(i)_w39))
mbist_bira_params = $(shell echo $(1) | sed -E \
  's/bira_r([0-9])i([0-9])_w64/13 64 \1 \2/; s/bira_r([0-9])i([0-9])_w39/6 39 \1 \2/')
mbist_bira_gparams = $(shell set -- $(call mbist_bira_params,$(1)); echo -GROWS=$$1 \
  -GDATA_WIDTH=$$2 -GSPARE_ROWS=$$3 -GSPARE_IOS=$$4)
MBIST_BIRA_TESTS := bira_random bira_exact bira_idle_events bira_reset

# Failing cases kept in the suite as listed known issues, as build/test
MBIST_UNIT_KNOWN :=

.PHONY: mbist-unit-test mbist-unit-all mbist-unit-build mbist-unit-maps \
  $(addprefix mbist-unit-,$(MBIST_BIRA_BUILDS))

# Build and run the configurations side by side, then show the map counts
mbist-unit-test: mbist-unit-all
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) mbist-unit-maps

mbist-unit-all: $(addprefix mbist-unit-,$(MBIST_BIRA_BUILDS))

mbist-unit-build: $(foreach b,$(MBIST_BIRA_BUILDS),$(MBIST_BUILD)/unit_$(b)/Vtb)

# Lint waivers of the unit builds, written by this rule. The package and the
# interfaces serve every unit, so a unit build leaves most of them unused, and
# the lint target covers them in the shipped builds. Testbench integers used as
# array indices or narrowed into event fields leave their upper bits unused.
MBIST_UNIT_VLT := $(MBIST_BUILD)/unit_waivers.vlt

$(MBIST_UNIT_VLT): $(MAKEFILE_LIST)
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' \
	  'lint_off -rule UNUSEDPARAM -file "*rtl/mbist/rlb_mbist_pkg.sv"' \
	  'lint_off -rule UNUSEDSIGNAL -file "*rtl/mbist/rlb_mbist_pkg.sv"' \
	  'lint_off -rule UNUSEDSIGNAL -file "*rtl/mbist/rlb_mbist_*_if.sv"' \
	  'lint_off -rule UNUSEDSIGNAL -file "*dv/mbist/unit/*"' >$@

$(MBIST_BUILD)/unit_bira_%/Vtb: $(MBIST_BIRA_SOURCES) $(MBIST_UNIT_VLT)
	@mkdir -p $(@D) && rm -f $@
	timeout 1200 $(VERILATOR) $(MBIST_UNIT_VFLAGS) --top-module tb_mbist_bira \
	  $(call mbist_bira_gparams,bira_$*) --Mdir $(@D) -o Vtb $(MBIST_UNIT_VLT) $(MBIST_BIRA_SOURCES) \
	  > $(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)
	@$(call drop_pch,$(@D))

# Build inside the check, so that a build error fails every test of the build
mbist_unit_known_flag = $(if $(filter $(1),$(MBIST_UNIT_KNOWN)),--known)

define mbist_unit_run
mbist-unit-$(1): shared-libraries
	@$(CHECK) mbist-unit-$(1)-build $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(MBIST_BUILD)/unit_$(1)/Vtb
	@$(foreach t,$(2),$(CHECK) $(call mbist_unit_known_flag,$(1)/$(t)) mbist-unit-$(1)-$(t) \
	  timeout 900 $(MBIST_BUILD)/unit_$(1)/Vtb +TEST=$(t) +SEED=$(MBIST_UNIT_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(MBIST_UNIT_SEED);)
endef

$(foreach b,$(MBIST_BIRA_BUILDS),$(eval $(call mbist_unit_run,$(b),$(MBIST_BIRA_TESTS))))

# Show the map counts of every configuration
mbist-unit-maps:
	@echo "repair analysis maps per configuration"
	@grep -h "^BIRA_MAPS" $(foreach b,$(MBIST_BIRA_BUILDS),$(CHECK_LOGS)/mbist-unit-$(b)-bira_random.log) \
	  2>/dev/null || echo "no BIRA_MAPS lines found"
