# Unit testbenches for the pattern generator and the capture sequencer

UNIT_DIR := dv/unit
UNIT_JOBS ?= 2
UNIT_VFLAGS := --binary --timing --assert -Wall --build-jobs $(UNIT_JOBS) -O2 --x-initial unique \
  -CFLAGS -O1 +incdir+rtl $(UNIT_DIR)/unit.vlt
UNIT_SHARED := rtl/rlb_pkg.sv rtl/rlb_cfg_if.sv rtl/rlb_ctl_if.sv rtl/rlb_scan_if.sv

# Checkers of a unit and the bind file, where they exist
unit_checkers = $(wildcard rtl/checkers/rlb_$(1)_checker.sv) $(wildcard rtl/checkers/rlb_$(1)_cover.sv) \
  $(wildcard rtl/checkers/rlb_bind.sv)

# Pattern generator builds: NUM_CHAINS NUM_CHANNELS PRPG_WIDTH DECOMP_WIDTH NUM_GROUPS SEED_ENTRIES
PATTERN_BUILDS := pattern_small pattern_large pattern_w16 pattern_g1
PARAMS_pattern_small := 64 4 32 64 8 16
PARAMS_pattern_large := 1024 16 64 64 32 16
PARAMS_pattern_w16 := 2048 32 16 16 32 3
PARAMS_pattern_g1 := 16 1 17 64 1 1
PATTERN_TESTS := pg_poly pg_weight pg_low_toggle pg_reseed pg_clear pg_reset pg_zero_guard \
  pg_det_zero_seed pg_random
PATTERN_SOURCES := $(UNIT_SHARED) rtl/rlb_pattern_gen.sv $(call unit_checkers,pattern) \
  $(MODEL_PKG) $(UNIT_DIR)/pattern_gen/tb_pattern_gen.sv

pattern_gparams = $(shell set -- $(PARAMS_$(1)); echo -GNUM_CHAINS=$$1 -GNUM_CHANNELS=$$2 \
  -GPRPG_WIDTH=$$3 -GDECOMP_WIDTH=$$4 -GNUM_GROUPS=$$5 -GSEED_ENTRIES=$$6)

# Capture sequencer builds: NUM_DOMAINS
CAPTURE_BUILDS := capture_d8 capture_d1
PARAMS_capture_d8 := 8
PARAMS_capture_d1 := 1
CAPTURE_TESTS := cap_settle cap_shift_rate cap_pulses cap_stagger_gap cap_domains \
  cap_four_pulses_staggered cap_clear cap_reset cap_reset_one_cycle cap_random
CAPTURE_SOURCES := $(UNIT_SHARED) rtl/rlb_capture_seq.sv $(call unit_checkers,capture) \
  $(MODEL_PKG) $(UNIT_DIR)/capture_seq/capture_timeline_pkg.sv \
  $(UNIT_DIR)/capture_seq/tb_capture_seq.sv

# Failing cases kept in the suite as listed known issues
UNIT_KNOWN :=

.PHONY: unit-test unit-build unit-pattern unit-capture

unit-test: unit-pattern unit-capture

unit-build: $(foreach b,$(PATTERN_BUILDS),build/unit_$(b)/Vtb) \
  $(foreach b,$(CAPTURE_BUILDS),build/unit_$(b)/Vtb)

build/unit_pattern_%/Vtb: $(PATTERN_SOURCES) $(MODEL_LIB) $(UNIT_DIR)/unit.vlt
	@mkdir -p $(@D) && rm -f $@
	timeout 1200 $(VERILATOR) $(UNIT_VFLAGS) $(COVERAGE_VFLAGS) --top-module tb_pattern_gen \
	  $(call pattern_gparams,pattern_$*) --Mdir $(@D) -o Vtb $(PATTERN_SOURCES) $(MODEL_LIB) \
	  > $(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)
	@$(call drop_pch,$(@D))

build/unit_capture_%/Vtb: $(CAPTURE_SOURCES) $(MODEL_LIB) $(UNIT_DIR)/unit.vlt
	@mkdir -p $(@D) && rm -f $@
	timeout 1200 $(VERILATOR) $(UNIT_VFLAGS) $(COVERAGE_VFLAGS) --top-module tb_capture_seq \
	  -GNUM_DOMAINS=$(PARAMS_capture_$*) --Mdir $(@D) -o Vtb $(CAPTURE_SOURCES) $(MODEL_LIB) \
	  > $(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)
	@$(call drop_pch,$(@D))

# Build inside the check, so that a build error fails every test of the build
unit_known_flag = $(if $(filter $(1),$(UNIT_KNOWN)),--known)

define unit_run
unit-$(1): shared-libraries
	@$(CHECK) unit-$(1)-build $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  build/unit_$(1)/Vtb
	@mkdir -p $$(COVERAGE_DATA) && rm -f $$(COVERAGE_DATA)/unit-$(1)-*.dat
	@$(foreach t,$(2),$(CHECK) $(call unit_known_flag,$(1)/$(t)) unit-$(1)-$(t) \
	  timeout 900 build/unit_$(1)/Vtb +TEST=$(t) +SEED=$(UNIT_SEED) \
	  +verilator+rand+reset+2 +verilator+seed+$(UNIT_SEED) $$(call coverage_file,unit-$(1)-$(t));)
endef

UNIT_SEED ?= 1
$(foreach b,$(PATTERN_BUILDS),$(eval $(call unit_run,$(b),$(PATTERN_TESTS))))
$(foreach b,$(CAPTURE_BUILDS),$(eval $(call unit_run,$(b),$(CAPTURE_TESTS))))

unit-pattern: $(addprefix unit-,$(PATTERN_BUILDS))
unit-capture: $(addprefix unit-,$(CAPTURE_BUILDS))
