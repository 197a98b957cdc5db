# Line, branch and cover-point coverage

COVERAGE_DIR := dv/coverage
COVERAGE_BUILD := build/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_EXCLUSIONS := $(COVERAGE_DIR)/exclusions.tsv
COVERAGE_MIN ?= 90

# The test binaries are built with coverage, so every test run of make test leaves one data
# file and make coverage only merges them. COVERAGE=0 builds and runs without it.
COVERAGE ?= 1

# The constructor registers one coverage point per line of every chain's generate block
# (about 16,000 with 2,048 chains). Split it into small functions, because gcc takes
# many minutes over one function of that size.
COVERAGE_ON_VFLAGS := --coverage-line --coverage-user $(COVERAGE_DIR)/coverage.vlt \
  --output-split-cfuncs 2000
ifeq ($(COVERAGE),1)
COVERAGE_VFLAGS := $(COVERAGE_ON_VFLAGS)
coverage_file = +verilator+coverage+file+$(or $(2),$(COVERAGE_DATA))/$(1).dat
else
COVERAGE_VFLAGS :=
coverage_file =
endif

# Merge one block's data, report per unit and check the figures. Arguments: check name,
# data folder, report folder holding expected.txt, exclusions and further report options.
coverage_check = $(CHECK) $(1) $(PYTHON) scripts/coverage_report.py --data $(2) \
  --expected $(3)/expected.txt --exclusions $(4) --out $(3) --minimum $(COVERAGE_MIN) $(5)

# Every run that must have left data: unit tests and top-level tests not marked known
COVERAGE_UNIT_RUNS := \
  $(foreach b,$(PATTERN_BUILDS),$(foreach t,$(PATTERN_TESTS),$(b)/$(t))) \
  $(foreach b,$(CAPTURE_BUILDS),$(foreach t,$(CAPTURE_TESTS),$(b)/$(t)))
COVERAGE_EXPECTED = $(addprefix unit-,$(subst /,-,$(filter-out $(UNIT_KNOWN),$(COVERAGE_UNIT_RUNS)))) \
  $(call list_checks,top,$(TB_RUNS),$(TB_KNOWN_RUNS))

# Blocks measured apart from the LBIST units, each by its own <block>-coverage target. A
# block's make file can add its name before or after this file is read.
COVERAGE_BLOCKS += mbist ssn

.PHONY: coverage mbist-coverage ssn-coverage

# Merge the LBIST data of the last make test, report per unit and check the figures, then
# check every other block's data the same way. No test runs here.
coverage:
	@mkdir -p $(COVERAGE_BUILD)
	@echo $(COVERAGE_EXPECTED) | tr ' ' '\n' > $(COVERAGE_BUILD)/expected.txt
	@$(call coverage_check,coverage,$(COVERAGE_DATA),$(COVERAGE_BUILD),$(COVERAGE_EXCLUSIONS))
	@sed -n '/^unit /,/^excluded/p; /^cover points/p; /^unhit/p' $(CHECK_LOGS)/coverage.log | \
	  sed 's/^/  /'
	@$(foreach block,$(COVERAGE_BLOCKS),$(MAKE) --no-print-directory $(block)-coverage;)

# SRAM BIST block, from the runs of its top-level testbench in make test (small, soc,
# multi3 and multi2 builds). As for the LBIST block, a run marked known counts when it
# leaves data but is not required to.
MBIST_COVERAGE_BUILD := $(COVERAGE_BUILD)/mbist
MBIST_COVERAGE_DATA := $(MBIST_COVERAGE_BUILD)/data
MBIST_COVERAGE_EXCLUSIONS := $(COVERAGE_DIR)/mbist_exclusions.tsv
MBIST_COVERAGE_UNITS := regfile ctrl seq port bira fail_log
MBIST_COVERAGE_EXPECTED = $(call list_checks,mbist,$(MBIST_TB_RUNS),$(MBIST_TB_KNOWN_RUNS))

mbist-coverage:
	@mkdir -p $(MBIST_COVERAGE_BUILD) && rm -f $(MBIST_COVERAGE_BUILD)/report.txt \
	  $(MBIST_COVERAGE_BUILD)/unhit.txt
	@echo $(MBIST_COVERAGE_EXPECTED) | tr ' ' '\n' >$(MBIST_COVERAGE_BUILD)/expected.txt
	@$(call coverage_check,mbist-coverage,$(MBIST_COVERAGE_DATA),$(MBIST_COVERAGE_BUILD),\
	  $(MBIST_COVERAGE_EXCLUSIONS),--covers rtl/mbist/checkers --rtl rtl/mbist \
	  --units "$(addprefix mbist_,$(MBIST_COVERAGE_UNITS))")
	@sed -n '/^unit /,/^excluded/p; /^cover points/p; /^unhit/p' $(CHECK_LOGS)/mbist-coverage.log | \
	  sed 's/^/  /'
	@sed 's/^/    /' $(MBIST_COVERAGE_BUILD)/unhit.txt 2>/dev/null || true

# Streaming-scan network, from the runs of its top-level testbench in make test, every
# build of SSN_TB_BUILDS
SSN_COVERAGE_BUILD ?= $(COVERAGE_BUILD)/ssn
SSN_COVERAGE_DATA := $(SSN_COVERAGE_BUILD)/data
SSN_COVERAGE_EXCLUSIONS := $(COVERAGE_DIR)/ssn_exclusions.tsv
SSN_COVERAGE_UNITS := regfile ctrl node scan hop
SSN_COVERAGE_EXPECTED = $(call list_checks,ssn,$(SSN_TB_RUNS),$(SSN_TB_KNOWN_RUNS))

ssn-coverage:
	@mkdir -p $(SSN_COVERAGE_BUILD) && rm -f $(SSN_COVERAGE_BUILD)/report.txt \
	  $(SSN_COVERAGE_BUILD)/unhit.txt
	@echo $(SSN_COVERAGE_EXPECTED) | tr ' ' '\n' >$(SSN_COVERAGE_BUILD)/expected.txt
	@$(call coverage_check,ssn-coverage,$(SSN_COVERAGE_DATA),$(SSN_COVERAGE_BUILD),\
	  $(SSN_COVERAGE_EXCLUSIONS),--covers rtl/ssn/checkers --rtl rtl/ssn \
	  --units "$(addprefix ssn_,$(SSN_COVERAGE_UNITS))")
	@sed -n '/^unit /,/^excluded/p; /^cover points/p; /^unhit/p' \
	  $(CHECK_LOGS)/ssn-coverage.log | sed 's/^/  /'
	@sed 's/^/    /' $(SSN_COVERAGE_BUILD)/unhit.txt 2>/dev/null || true
