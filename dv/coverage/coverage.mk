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
coverage_file = +verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat
else
COVERAGE_VFLAGS :=
coverage_file =
endif

# Every run that must have left data: unit tests and top-level tests not marked known
COVERAGE_UNIT_RUNS := \
  $(foreach b,$(PATTERN_BUILDS),$(foreach t,$(PATTERN_TESTS),$(b)/$(t))) \
  $(foreach b,$(CAPTURE_BUILDS),$(foreach t,$(CAPTURE_TESTS),$(b)/$(t)))
COVERAGE_EXPECTED = $(addprefix unit-,$(subst /,-,$(filter-out $(UNIT_KNOWN),$(COVERAGE_UNIT_RUNS)))) \
  $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$4 != "known" {print "top-" $$1 "-" $$2 "-" $$3}' $(TB_LIST))

.PHONY: coverage mbist-coverage mbist-coverage-build mbist-coverage-run

# Merge the LBIST data of the last make test, report per unit and check the figures, then
# measure the SRAM BIST block
coverage:
	@mkdir -p $(COVERAGE_BUILD)
	@echo $(COVERAGE_EXPECTED) | tr ' ' '\n' > $(COVERAGE_BUILD)/expected.txt
	@$(CHECK) coverage $(PYTHON) scripts/coverage_report.py --data $(COVERAGE_DATA) \
	  --expected $(COVERAGE_BUILD)/expected.txt --exclusions $(COVERAGE_EXCLUSIONS) \
	  --out $(COVERAGE_BUILD) --minimum $(COVERAGE_MIN)
	@sed -n '/^unit /,/^excluded/p; /^cover points/p; /^unhit/p' build/logs/coverage.log | \
	  sed 's/^/  /'
	@$(MAKE) --no-print-directory mbist-coverage

# SRAM BIST block, measured apart from the LBIST units. make test builds its testbench
# without coverage, so this target builds its own copies of three testbench builds and
# runs every listed test of them. As for the LBIST block, a run marked known counts when
# it leaves data but is not required to. The SoC build is left out to keep CI short. Its
# build and runs take about 160 s, and in one run over every build and test it hit no
# line or branch that small, multi3 and multi2 together miss.
MBIST_COVERAGE_BUILD := $(COVERAGE_BUILD)/mbist
MBIST_COVERAGE_DATA := $(MBIST_COVERAGE_BUILD)/data
MBIST_COVERAGE_EXCLUSIONS := $(COVERAGE_DIR)/mbist_exclusions.tsv
MBIST_COVERAGE_BUILDS := small multi3 multi2
MBIST_COVERAGE_UNITS := regfile ctrl seq port bira fail_log
MBIST_COVERAGE_JOBS ?= 2
MBIST_COVERAGE_TB = $(MBIST_COVERAGE_BUILD)/tb/$(1)/Vtb_mbist_top
MBIST_COVERAGE_RUNS = $(shell awk -v builds=" $(MBIST_COVERAGE_BUILDS) " \
  '!/^[[:space:]]*(\#|$$)/ && index(builds, " " $$1 " ") \
  {print $$1, $$2, $$3, ($$4 == "known") ? "known" : "-"}' $(MBIST_TB_LIST))

# Build, run, merge and check the SRAM BIST units
mbist-coverage: mbist-coverage-run
	@mkdir -p $(MBIST_COVERAGE_BUILD) && rm -f $(MBIST_COVERAGE_BUILD)/report.txt
	@echo "$(MBIST_COVERAGE_RUNS)" | xargs -n 4 | awk '$$4 != "known" {print "top-" $$1 "-" $$2 "-" $$3}' \
	  >$(MBIST_COVERAGE_BUILD)/expected.txt
	@$(CHECK) mbist-coverage $(PYTHON) scripts/coverage_report.py --data $(MBIST_COVERAGE_DATA) \
	  --expected $(MBIST_COVERAGE_BUILD)/expected.txt --exclusions $(MBIST_COVERAGE_EXCLUSIONS) \
	  --out $(MBIST_COVERAGE_BUILD) --minimum $(COVERAGE_MIN) --covers rtl/mbist/checkers \
	  --rtl rtl/mbist --units "$(addprefix mbist_,$(MBIST_COVERAGE_UNITS))"
	@sed -n '/^unit /,/^excluded/p; /^unhit/p' build/logs/mbist-coverage.log | sed 's/^/  /'
	@sed 's/^/    /' $(MBIST_COVERAGE_BUILD)/unhit.txt 2>/dev/null || true

# Build each testbench in turn on two jobs, with the testbench's own rule
mbist-coverage-build:
	@$(MAKE) --no-print-directory $(MBIST_MODEL_LIB)
	@$(foreach b,$(MBIST_COVERAGE_BUILDS),$(CHECK) mbist-coverage-build-$(b) $(MAKE) \
	  --no-print-directory MBIST_TB_BUILD=$(MBIST_COVERAGE_BUILD)/tb \
	  MBIST_TB_EXTRA_VFLAGS="$(COVERAGE_ON_VFLAGS)" $(call MBIST_COVERAGE_TB,$(b));)

# Run the tests two at a time, each into its own data file
mbist-coverage-run: mbist-coverage-build
	@mkdir -p $(MBIST_COVERAGE_DATA) && rm -f $(MBIST_COVERAGE_DATA)/*.dat
	@echo "$(MBIST_COVERAGE_RUNS)" | xargs -n 4 | $(call mbist_tb_run,mbist-coverage,\
	  $(MBIST_COVERAGE_BUILD)/tb,$(MBIST_COVERAGE_JOBS),\
	  +verilator+coverage+file+$(MBIST_COVERAGE_DATA)/top-$$0-$$1-$$2.dat)
