# Rancocas-LBIST on ASAP7

RLB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Select the build
# large and small are the shipped LBIST builds, which make synth times. large_256
# is the large build at 256 chains for layout: the same 16 channels, 64-stage
# ring and PRPG, 64-bit MISR, 32 groups and history, with one mask-table macro
# instead of four. mbist_soc and mbist_small are the SRAM BIST builds, and
# ssn_soc and ssn_small the streaming-scan network's.
RLB_BUILD ?= large
RLB_PARAM_FILE_large := rtl/rlb_large.f
RLB_PARAM_FILE_large_256 := rtl/rlb_large.f
RLB_PARAM_FILE_small := rtl/rlb_small.f
RLB_PARAM_FILE_mbist_soc := rtl/mbist/rlb_mbist_soc.f
RLB_PARAM_FILE_mbist_small := rtl/mbist/rlb_mbist_small.f
RLB_PARAM_FILE_ssn_soc := rtl/ssn/rlb_ssn_soc.f
RLB_PARAM_FILE_ssn_small := rtl/ssn/rlb_ssn_small.f
RLB_OVERRIDES_large_256 := NUM_CHAINS 256
RLB_PARAMS := $(subst ",,$(subst =, ,$(patsubst -G%,%,$(filter -G%,$(file < $(RLB_ROOT)/$(RLB_PARAM_FILE_$(RLB_BUILD)))))))

# Top, sources and constraints of the block that the build belongs to
RLB_BLOCK := $(or $(filter mbist ssn,$(firstword $(subst _, ,$(RLB_BUILD)))),lbist)
RLB_TOP_lbist := rlb_top
RLB_TOP_mbist := rlb_mbist_top
RLB_TOP_ssn := rlb_ssn_top
RLB_FILE_LIST_lbist := rtl/rlb_files.f
RLB_FILE_LIST_mbist := rtl/mbist/rlb_mbist_files.f
RLB_FILE_LIST_ssn := rtl/ssn/rlb_ssn_files.f
RLB_SDC_lbist := syn/constraint.sdc
RLB_SDC_mbist := syn/mbist_constraint.sdc
RLB_SDC_ssn := syn/ssn_constraint.sdc
RLB_TOP := $(RLB_TOP_$(RLB_BLOCK))
RLB_FILE_LIST := $(RLB_FILE_LIST_$(RLB_BLOCK))
RLB_SDC := $(RLB_SDC_$(RLB_BLOCK))

export PLATFORM = asap7
export DESIGN_NAME = $(RLB_TOP)
export DESIGN_NICKNAME = rlb_$(RLB_BUILD)

# Read the sources and the build's parameters from the file lists
# A later override of a parameter takes precedence over the file list's value.
export VERILOG_FILES = $(addprefix $(RLB_ROOT)/,$(filter %.sv,$(file < $(RLB_ROOT)/$(RLB_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(RLB_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(RLB_PARAMS) $(RLB_OVERRIDES_$(RLB_BUILD))
export SDC_FILE = $(RLB_ROOT)/$(RLB_SDC)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Bind the mask-table macros
# The flow black-boxes every cell of ADDITIONAL_LIBS, so the macros come from
# the platform's LEF and Liberty and never from a behavioural model. The adder
# map is left empty, so adders map to simple gates rather than the platform's
# full-adder cells. The small build's mask table is flops, and neither the SRAM
# BIST block nor the streaming-scan network has a RAM.
ifneq ($(filter large large_256,$(RLB_BUILD)),)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The large build at 256 chains has the most ports for its size, and the hold
# repair at its ports needs the extra room.
RLB_UTILIZATION_large_256 := 40
export CORE_UTILIZATION = $(or $(RLB_UTILIZATION_$(RLB_BUILD)),50)
export PLACE_DENSITY = 0.60

# Repair hold with a margin for the difference between the estimated and the
# routed design
# When the ports were timed against a fixed clock latency, the routed clock
# tree cost the large build's outputs up to 44 ps of the global route's
# estimate. The ports now move with the block's own tree, and 30 ps keeps ten
# ps above the margin that met hold in release 1.0's small layout.
export HOLD_SLACK_MARGIN = 30
