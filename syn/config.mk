# Rancocas-LBIST on ASAP7

RLB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Select the build
# large and small are the shipped LBIST builds, which make synth times. large_256
# is the large build at 256 chains for layout: the same 16 channels, 64-stage
# ring and PRPG, 64-bit MISR, 32 groups and history, with one mask-table macro
# instead of four. mbist_soc and mbist_small are the SRAM BIST builds.
RLB_BUILD ?= large
RLB_PARAM_FILE_large := rtl/rlb_large.f
RLB_PARAM_FILE_large_256 := rtl/rlb_large.f
RLB_PARAM_FILE_small := rtl/rlb_small.f
RLB_PARAM_FILE_mbist_soc := rtl/mbist/rlb_mbist_soc.f
RLB_PARAM_FILE_mbist_small := rtl/mbist/rlb_mbist_small.f
RLB_OVERRIDES_large_256 := NUM_CHAINS 256
RLB_PARAMS := $(subst ",,$(subst =, ,$(patsubst -G%,%,$(filter -G%,$(file < $(RLB_ROOT)/$(RLB_PARAM_FILE_$(RLB_BUILD)))))))

# Top, sources and constraints of the block that the build belongs to
RLB_MBIST := $(filter mbist_%,$(RLB_BUILD))
RLB_TOP := $(if $(RLB_MBIST),rlb_mbist_top,rlb_top)
RLB_FILE_LIST := $(if $(RLB_MBIST),rtl/mbist/rlb_mbist_files.f,rtl/rlb_files.f)
RLB_SDC := $(if $(RLB_MBIST),syn/mbist_constraint.sdc,syn/constraint.sdc)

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
# full-adder cells. The small build's mask table is flops, and the SRAM BIST
# block has no RAM.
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
# The output ports are timed against the port clock's fixed latency, so an
# earlier clock at a launching flop after routing costs their hold slack in
# full, where a path between flops sees both ends move. make pnr-large_256
# with a margin of 20 ps repaired every output to +20 ps on the global
# route's parasitics and ended at -23.7 ps at the fast corner once routed.
# Of its flop inputs, 140 had less than 50 ps of hold slack and 5,267 less
# than 55 ps, so 50 ps covers the ports for a small cost.
export HOLD_SLACK_MARGIN = 50
