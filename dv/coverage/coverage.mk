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
ifeq ($(COVERAGE),1)
COVERAGE_VFLAGS := --coverage-line --coverage-user $(COVERAGE_DIR)/coverage.vlt \
  --output-split-cfuncs 2000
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

.PHONY: coverage

# Merge the data of the last make test, report per unit and check the figures
coverage:
	@mkdir -p $(COVERAGE_BUILD)
	@echo $(COVERAGE_EXPECTED) | tr ' ' '\n' > $(COVERAGE_BUILD)/expected.txt
	@$(CHECK) coverage $(PYTHON) scripts/coverage_report.py --data $(COVERAGE_DATA) \
	  --expected $(COVERAGE_BUILD)/expected.txt --exclusions $(COVERAGE_EXCLUSIONS) \
	  --out $(COVERAGE_BUILD) --minimum $(COVERAGE_MIN)
	@sed -n '/^unit /,/^excluded/p; /^cover points/p; /^unhit/p' build/logs/coverage.log | \
	  sed 's/^/  /'
