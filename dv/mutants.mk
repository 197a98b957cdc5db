# Mutation testing of the RTL

MUTANT_DIR ?= build/mutants
MUTANT_TIMEOUT ?= 300
MUTANT_BUILD_TIMEOUT ?= 900
MUTANT_PROOF_TIMEOUT ?= 300
MUTANT_RUN := $(PYTHON) scripts/run_mutants.py

# Compile the top-level testbenches of the mutants without optimization. Their tests end
# within seconds, so the compile is nearly all of a row's time.
MUTANT_TOP_CFLAGS ?= -CFLAGS -O0

# Testbenches that the table can name. Paths are relative to a folder that holds a
# copy of rtl/ and a link to dv/, so every mutant builds against its own copy.
MUTANT_TB_top_small := $(TB_VFLAGS) $(MUTANT_TOP_CFLAGS) $(TB_PARAMS_small) \
  -f rtl/checkers/rlb_checkers.f $(MODEL_PKG) $(TB_SOURCES) $(MODEL_LIB) $(HEADER_LIB)
MUTANT_TB_top_tree2 := $(TB_VFLAGS) $(MUTANT_TOP_CFLAGS) $(TB_PARAMS_small) -GNUM_CHAINS=128 \
  -GNUM_CHANNELS=1 -f rtl/checkers/rlb_checkers.f $(MODEL_PKG) $(TB_SOURCES) $(MODEL_LIB) \
  $(HEADER_LIB)
MUTANT_TB_unit_pattern_small := $(UNIT_VFLAGS) --top-module tb_pattern_gen \
  $(call pattern_gparams,pattern_small) $(PATTERN_SOURCES) $(MODEL_LIB)
MUTANT_TB_unit_capture_d8 := $(UNIT_VFLAGS) --top-module tb_capture_seq \
  -GNUM_DOMAINS=$(PARAMS_capture_d8) $(CAPTURE_SOURCES) $(MODEL_LIB)
export MUTANT_TB_top_small MUTANT_TB_top_tree2 MUTANT_TB_unit_pattern_small \
  MUTANT_TB_unit_capture_d8 MUTANT_DIR MUTANT_TIMEOUT MUTANT_BUILD_TIMEOUT MUTANT_PROOF_TIMEOUT

.PHONY: mutants lbist-mutants mutant-checks

mutants: lbist-mutants mbist-mutants ssn-mutants

# One block's rows, given by the caller: every testbench is checked on the unchanged RTL
# first, then each row is one check, and the rows of all blocks share the job slots
MUTANT_PREFIX ?= mutant
MUTANT_BENCHES ?=
MUTANT_ROWS ?=

mutant-checks: $(addprefix mutant-row-,$(MUTANT_ROWS))

mutant-bench-%:
	@$(CHECK) $(MUTANT_PREFIX)s-baseline-$* $(MUTANT_RUN) baseline $*

$(addprefix mutant-row-,$(MUTANT_ROWS)): mutant-row-%: $(addprefix mutant-bench-,$(MUTANT_BENCHES))
	@$(CHECK) $(MUTANT_PREFIX)-$* $(MUTANT_RUN) run $*
	@tail -n 1 $(CHECK_LOGS)/$(MUTANT_PREFIX)-$*.log

# Run a block's rows in a make of their own, which reads the table only when the rows run.
# Arguments: check prefix and the environment that names the table and the folders.
mutant_block = env $(2) $(MAKE) --no-print-directory mutant-checks MUTANT_PREFIX=$(1) \
  MUTANT_BENCHES="$$(env $(2) $(MUTANT_RUN) testbenches)" \
  MUTANT_ROWS="$$(env $(2) $(MUTANT_RUN) ids)"

lbist-mutants: shared-libraries
	@mkdir -p $(MUTANT_DIR) && rm -f $(MUTANT_DIR)/*.result && date +%s > $(MUTANT_DIR)/start
	@$(call mutant_block,mutant,MUTANT_DIR=$(MUTANT_DIR))
	@$(CHECK) mutants-summary $(MUTANT_RUN) summary
	@tail -n 1 $(CHECK_LOGS)/mutants-summary.log

# SRAM BIST mutants: their own table, unit folder and work folder, run by the same script
MBIST_MUTANT_DIR ?= build/mbist_mutants
MBIST_MUTANT_ENV := MUTANT_TABLE=dv/tests/cases/mbist_mutants.tsv MUTANT_UNIT_DIR=rtl/mbist \
  MUTANT_DIR=$(MBIST_MUTANT_DIR)
MUTANT_TB_top_mbist_small = $(MBIST_TB_VFLAGS) $(MUTANT_TOP_CFLAGS) $(MBIST_TB_PARAMS_small) \
  $(MBIST_TB_CHECKERS) $(MBIST_TB_SOURCES) $(MBIST_MODEL_LIB)
MUTANT_TB_top_mbist_multi3 = $(MBIST_TB_VFLAGS) $(MUTANT_TOP_CFLAGS) $(MBIST_TB_PARAMS_multi3) \
  $(MBIST_TB_CHECKERS) $(MBIST_TB_SOURCES) $(MBIST_MODEL_LIB)
MUTANT_TB_unit_bira_r2i2_w64 = $(MBIST_UNIT_VFLAGS) --top-module tb_mbist_bira \
  $(call mbist_bira_gparams,bira_r2i2_w64) $(abspath $(MBIST_UNIT_VLT)) $(MBIST_BIRA_SOURCES)
export MUTANT_TB_top_mbist_small MUTANT_TB_top_mbist_multi3 MUTANT_TB_unit_bira_r2i2_w64

.PHONY: mbist-mutants

mbist-mutants: shared-libraries
	@mkdir -p $(MBIST_MUTANT_DIR) && rm -f $(MBIST_MUTANT_DIR)/*.result && \
	  date +%s > $(MBIST_MUTANT_DIR)/start
	@$(call mutant_block,mbist-mutant,$(MBIST_MUTANT_ENV))
	@env $(MBIST_MUTANT_ENV) $(CHECK) mbist-mutants-summary $(MUTANT_RUN) summary
	@tail -n 1 $(CHECK_LOGS)/mbist-mutants-summary.log

# Streaming-scan mutants: their own table, unit folder and work folder, run by the same script
SSN_MUTANT_DIR ?= build/ssn_mutants
SSN_MUTANT_ENV := MUTANT_TABLE=dv/tests/cases/ssn_mutants.tsv MUTANT_UNIT_DIR=rtl/ssn \
  MUTANT_DIR=$(SSN_MUTANT_DIR)
MUTANT_TB_top_ssn_small = $(SSN_TB_VFLAGS) $(MUTANT_TOP_CFLAGS) $(SSN_TB_PARAMS_small) \
  $(SSN_TB_CHECKERS) $(SSN_TB_SOURCES) $(SSN_MODEL_LIB)
MUTANT_TB_unit_ssn_node_bw13 = $(SSN_UNIT_VFLAGS) --top-module tb_ssn_node \
  $(addprefix -G,$(SSN_NODE_GPARAMS_bw13)) -GMAX_PACKET_BITS=4096 $(abspath $(SSN_UNIT_VLT)) \
  $(SSN_NODE_SOURCES)
MUTANT_TB_unit_ssn_hop_s2 = $(SSN_UNIT_VFLAGS) --top-module tb_ssn_hop \
  $(addprefix -G,$(SSN_HOP_GPARAMS_hop_s2)) $(abspath $(SSN_UNIT_VLT)) $(SSN_HOP_SOURCES)
export MUTANT_TB_top_ssn_small MUTANT_TB_unit_ssn_node_bw13 MUTANT_TB_unit_ssn_hop_s2

.PHONY: ssn-mutants

ssn-mutants: shared-libraries
	@mkdir -p $(SSN_MUTANT_DIR) && rm -f $(SSN_MUTANT_DIR)/*.result && \
	  date +%s > $(SSN_MUTANT_DIR)/start
	@$(call mutant_block,ssn-mutant,$(SSN_MUTANT_ENV))
	@env $(SSN_MUTANT_ENV) $(CHECK) ssn-mutants-summary $(MUTANT_RUN) summary
	@tail -n 1 $(CHECK_LOGS)/ssn-mutants-summary.log
