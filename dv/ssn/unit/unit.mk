# Host node unit testbench

SSN_UNIT_DIR := dv/ssn/unit
SSN_UNIT_BUILD ?= build/ssn_unit
SSN_UNIT_JOBS ?= 2
SSN_UNIT_SEEDS ?= 1 2 3
SSN_UNIT_TESTS ?= node_stream node_reset node_idle_reset node_armed_marker
SSN_UNIT_TIMEOUT ?= 900
SSN_UNIT_VFLAGS := --binary --timing --assert -Wall --build-jobs $(SSN_UNIT_JOBS) \
  --x-initial unique -CFLAGS -O1

SSN_NODE_SOURCES := rtl/ssn/rlb_ssn_pkg.sv rtl/ssn/rlb_ssn_cfg_if.sv rtl/ssn/rlb_ssn_ctl_if.sv \
  rtl/ssn/rlb_ssn_bus_if.sv rtl/ssn/rlb_ssn_scan_if.sv rtl/ssn/rlb_ssn_node.sv \
  rtl/ssn/checkers/rlb_ssn_node_checker.sv $(SSN_UNIT_DIR)/tb_ssn_node.sv

# Configuration classes: bus width, lanes in and out, and the host's place among
# NUM_HOSTS, whose other shadow fields are random. Packets go to 4,096 bits in every one.
SSN_NODE_BUILDS := bw8 bw13 bw32 bw64
SSN_NODE_GPARAMS_bw8 := BUS_WIDTH=8 IN_LANES=32 OUT_LANES=32 NUM_HOSTS=1 HOST_INDEX=0
SSN_NODE_GPARAMS_bw13 := BUS_WIDTH=13 IN_LANES=32 OUT_LANES=32 NUM_HOSTS=3 HOST_INDEX=2
SSN_NODE_GPARAMS_bw32 := BUS_WIDTH=32 IN_LANES=5 OUT_LANES=3 NUM_HOSTS=4 HOST_INDEX=1
SSN_NODE_GPARAMS_bw64 := BUS_WIDTH=64 IN_LANES=32 OUT_LANES=32 NUM_HOSTS=16 HOST_INDEX=15

# Repeater hop builds on a 13-bit bus: a plain connection, one stage and two stages
SSN_HOP_SOURCES := rtl/ssn/rlb_ssn_pkg.sv rtl/ssn/rlb_ssn_bus_if.sv rtl/ssn/rlb_ssn_hop.sv \
  rtl/ssn/checkers/rlb_ssn_hop_checker.sv \
  $(SSN_UNIT_DIR)/tb_ssn_hop.sv
SSN_HOP_BUILDS := hop_s0 hop_s1 hop_s2
SSN_HOP_GPARAMS_hop_s0 := BUS_WIDTH=13 STAGES=0
SSN_HOP_GPARAMS_hop_s1 := BUS_WIDTH=13 STAGES=1
SSN_HOP_GPARAMS_hop_s2 := BUS_WIDTH=13 STAGES=2
SSN_HOP_TESTS ?= hop_stream

# Failing runs kept in the suite as listed known issues, as build/test/seed
SSN_UNIT_KNOWN :=

.PHONY: ssn-unit-test ssn-unit-all ssn-unit-build ssn-unit-summary \
  $(addprefix ssn-unit-,$(SSN_NODE_BUILDS) $(SSN_HOP_BUILDS))

# Build and run the configuration classes side by side, then show the totals
ssn-unit-test: ssn-unit-all
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) ssn-unit-summary

ssn-unit-all: $(addprefix ssn-unit-,$(SSN_NODE_BUILDS) $(SSN_HOP_BUILDS))

ssn-unit-build: $(foreach b,$(SSN_NODE_BUILDS) $(SSN_HOP_BUILDS),$(SSN_UNIT_BUILD)/$(b)/Vtb)

# Lint waivers of the unit builds, written by this rule. The package and the
# interfaces serve every unit, so a unit build leaves most of them unused, and
# the lint target covers them in the shipped builds.
SSN_UNIT_VLT := $(SSN_UNIT_BUILD)/unit_waivers.vlt

$(SSN_UNIT_VLT): $(MAKEFILE_LIST)
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' \
	  'lint_off -rule UNUSEDPARAM -file "*rtl/ssn/rlb_ssn_pkg.sv"' \
	  'lint_off -rule UNUSEDSIGNAL -file "*rtl/ssn/rlb_ssn_pkg.sv"' \
	  'lint_off -rule UNUSEDSIGNAL -file "*rtl/ssn/rlb_ssn_*_if.sv"' >$@

$(addprefix $(SSN_UNIT_BUILD)/,$(addsuffix /Vtb,$(SSN_HOP_BUILDS))): \
  $(SSN_UNIT_BUILD)/%/Vtb: $(SSN_HOP_SOURCES) $(SSN_UNIT_VLT)
	@mkdir -p $(@D) && rm -f $@
	timeout 1200 $(VERILATOR) $(SSN_UNIT_VFLAGS) --top-module tb_ssn_hop \
	  $(addprefix -G,$(SSN_HOP_GPARAMS_$*)) --Mdir $(@D) -o Vtb \
	  $(SSN_UNIT_VLT) $(SSN_HOP_SOURCES) > $(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)
	@$(call drop_pch,$(@D))

$(SSN_UNIT_BUILD)/%/Vtb: $(SSN_NODE_SOURCES) $(SSN_UNIT_VLT)
	@mkdir -p $(@D) && rm -f $@
	timeout 1200 $(VERILATOR) $(SSN_UNIT_VFLAGS) --top-module tb_ssn_node \
	  $(addprefix -G,$(SSN_NODE_GPARAMS_$*)) -GMAX_PACKET_BITS=4096 --Mdir $(@D) -o Vtb \
	  $(SSN_UNIT_VLT) $(SSN_NODE_SOURCES) > $(@D)/build.log 2>&1 || (tail -n 30 $(@D)/build.log; exit 1)
	@$(call drop_pch,$(@D))

# Build inside the check, so that a build error fails every run of the build
ssn_unit_known_flag = $(if $(filter $(1),$(SSN_UNIT_KNOWN)),--known)

define ssn_unit_run
ssn-unit-$(1): shared-libraries
	@$(CHECK) ssn-unit-$(1)-build $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(SSN_UNIT_BUILD)/$(1)/Vtb
	@$(foreach t,$(SSN_UNIT_TESTS),$(foreach s,$(SSN_UNIT_SEEDS), \
	  $(CHECK) $(call ssn_unit_known_flag,$(1)/$(t)/$(s)) ssn-unit-$(1)-$(t)-$(s) \
	  timeout $(SSN_UNIT_TIMEOUT) $(SSN_UNIT_BUILD)/$(1)/Vtb +TEST=$(t) +SEED=$(s) +BUILD=$(1) \
	  +verilator+rand+reset+2 +verilator+seed+$(s);))
endef

define ssn_hop_run
ssn-unit-$(1): shared-libraries
	@$(CHECK) ssn-unit-$(1)-build $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(SSN_UNIT_BUILD)/$(1)/Vtb
	@$(foreach t,$(SSN_HOP_TESTS),$(foreach s,$(SSN_UNIT_SEEDS), \
	  $(CHECK) $(call ssn_unit_known_flag,$(1)/$(t)/$(s)) ssn-unit-$(1)-$(t)-$(s) \
	  timeout $(SSN_UNIT_TIMEOUT) $(SSN_UNIT_BUILD)/$(1)/Vtb +TEST=$(t) +SEED=$(s) +BUILD=$(1) \
	  +verilator+rand+reset+2 +verilator+seed+$(s);))
endef

$(foreach b,$(SSN_NODE_BUILDS),$(eval $(call ssn_unit_run,$(b))))
$(foreach b,$(SSN_HOP_BUILDS),$(eval $(call ssn_hop_run,$(b))))

# Show the packet, slice and word counts of every run
ssn-unit-summary:
	@echo "host node unit runs"
	@grep -h "^NODE_SUMMARY" $(foreach b,$(SSN_NODE_BUILDS),$(foreach t,$(SSN_UNIT_TESTS), \
	  $(foreach s,$(SSN_UNIT_SEEDS),$(CHECK_LOGS)/ssn-unit-$(b)-$(t)-$(s).log))) \
	  2>/dev/null || echo "no NODE_SUMMARY lines found"
	@grep -h "^HOP_SUMMARY" $(foreach b,$(SSN_HOP_BUILDS),$(foreach t,$(SSN_HOP_TESTS), \
	  $(foreach s,$(SSN_UNIT_SEEDS),$(CHECK_LOGS)/ssn-unit-$(b)-$(t)-$(s).log))) \
	  2>/dev/null || echo "no HOP_SUMMARY lines found"
