# Rancocas-LBIST build and checks

SHELL := /bin/bash
PYTHON ?= python3
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
CHECK := scripts/check.sh
# Folder of the check logs, which scripts/check.sh reads from the environment
CHECK_LOGS ?= build/logs
export CHECK_LOGS

# Runs of a test list, each named <build>/<test>/<seed>: every line, and the lines
# marked known
list_runs = $(shell awk '!/^[[:space:]]*(\#|$$)/ {print $$1 "/" $$2 "/" $$3}' $(1))
list_known_runs = $(shell awk '!/^[[:space:]]*(\#|$$)/ && $$4 == "known" \
  {print $$1 "/" $$2 "/" $$3}' $(1))

# Field of a run, the name of its check, and the checks of the runs not marked known
run_field = $(word $(2),$(subst /, ,$(1)))
run_check = $(1)-$(subst /,-,$(2))
list_checks = $(foreach run,$(filter-out $(3),$(2)),$(call run_check,$(1),$(run)))

# Drop a finished Verilator build's precompiled headers in make ci, where they take
# most of the disk space. Elsewhere they stay, because a later build of the same
# folder would recompile every object without them.
drop_pch = $(if $(filter 1,$(DROP_PCH)),rm -f $(1)/*.gch,true)

# Start every flop of a testbench from a random value drawn from the run's seed
random_init = +verilator+rand+reset+2 +verilator+seed+$(1)

# Checks of one test list: a build check per testbench build, a coverage clean, one
# check per line named <prefix>-run/<build>/<test>/<seed>, and the group target.
# $(1) is the check prefix, $(2) the list's variable prefix and $(3) the group target.
# The list's make file sets $(2)_LIST, _BUILDS, _TIMEOUT, _BINARY (the testbench, %
# for the build), _COVERAGE_DATA, _COVERAGE_CLEAN, _RESULT (the log line that each run
# shows) and optionally _RUN_ARGS, and this sets $(2)_RUNS and $(2)_KNOWN_RUNS. Set
# _COVERAGE_DATA and _RUN_ARGS with =, because the coverage folders are defined later
# and $* is known only in the recipe.
define test_list_checks
$(2)_RUNS := $$(call list_runs,$$($(2)_LIST))
$(2)_KNOWN_RUNS := $$(call list_known_runs,$$($(2)_LIST))

# Build each testbench inside a check, so that a build error fails every test of the build
$(1)-build-%: shared-libraries
	@$$(CHECK) $(1)-build-$$* $$(MAKE) --no-print-directory $$(patsubst %,$$($(2)_BINARY),$$*)

$(1)-coverage-clean:
	@mkdir -p $$($(2)_COVERAGE_DATA) && rm -f $$($(2)_COVERAGE_DATA)/$$($(2)_COVERAGE_CLEAN)

# Start each run as soon as its build is done. Every run names its coverage file,
# because a run without one writes coverage.dat into the work tree.
$$(foreach run,$$($(2)_RUNS),$$(eval $(1)-run/$$(run): $(1)-build-$$(call run_field,$$(run),1)))

.PHONY: $(3) $(1)-coverage-clean $$(addprefix $(1)-run/,$$($(2)_RUNS))

$$(addprefix $(1)-run/,$$($(2)_RUNS)): $(1)-run/%: $(1)-coverage-clean
	@$$(CHECK) $$(if $$(filter $$*,$$($(2)_KNOWN_RUNS)),--known) $$(call run_check,$(1),$$*) \
	  timeout $$($(2)_TIMEOUT) $$(patsubst %,$$($(2)_BINARY),$$(call run_field,$$*,1)) \
	  +test=$$(call run_field,$$*,2) +seed=$$(call run_field,$$*,3) $$($(2)_RUN_ARGS) \
	  $$(call random_init,$$(call run_field,$$*,3)) \
	  $$(call coverage_file,$$(call run_check,$(1),$$*),$$($(2)_COVERAGE_DATA))
	@grep -h "$$($(2)_RESULT)" $$(CHECK_LOGS)/$$(call run_check,$(1),$$*).log || true

# Need the list, and start the builds first, longest first
$(3): $$($(2)_LIST) $$(addprefix $(1)-build-,$$($(2)_BUILDS)) $$(addprefix $(1)-run/,$$($(2)_RUNS))
endef

# Parameter sets: the shipped builds and the corners of every range. Lint and
# elaboration read the behavioural RAM macro models, synthesis the platform macros.
SIM_MODELS := -f rtl/rlb_sim_models.f
PARAMS_small := -f rtl/rlb_small.f $(SIM_MODELS)
PARAMS_large := -f rtl/rlb_large.f $(SIM_MODELS)
PARAMS_min := +incdir+rtl -f rtl/rlb_files.f $(SIM_MODELS) -GNUM_CHAINS=16 -GMAX_CHAIN_LENGTH=1 \
  -GLONGEST_CHAIN=1 -GNUM_CHANNELS=1 -GPRPG_WIDTH=16 -GDECOMP_WIDTH=16 -GMISR_WIDTH=16 \
  -GNUM_DOMAINS=1 -GNUM_GROUPS=1 -GSEED_ENTRIES=1 -GMASK_ENTRIES=1
PARAMS_max := +incdir+rtl -f rtl/rlb_files.f $(SIM_MODELS) -GNUM_CHAINS=2048 -GMAX_CHAIN_LENGTH=4096 \
  -GLONGEST_CHAIN=4096 -GNUM_CHANNELS=32 -GPRPG_WIDTH=64 -GDECOMP_WIDTH=64 -GMISR_WIDTH=64 \
  -GNUM_DOMAINS=8 -GNUM_GROUPS=32 -GSEED_ENTRIES=16 -GMASK_ENTRIES=64
PARAMS_deep := +incdir+rtl -f rtl/rlb_files.f $(SIM_MODELS) -GNUM_CHAINS=2048 -GMAX_CHAIN_LENGTH=64 \
  -GLONGEST_CHAIN=64 -GNUM_CHANNELS=1 -GPRPG_WIDTH=16 -GDECOMP_WIDTH=64 -GMISR_WIDTH=16 \
  -GNUM_DOMAINS=3 -GNUM_GROUPS=5 -GSEED_ENTRIES=3 -GMASK_ENTRIES=7
PARAMS_fold := +incdir+rtl -f rtl/rlb_files.f $(SIM_MODELS) -GNUM_CHAINS=100 -GMAX_CHAIN_LENGTH=4096 \
  -GLONGEST_CHAIN=17 -GNUM_CHANNELS=32 -GPRPG_WIDTH=17 -GDECOMP_WIDTH=17 -GMISR_WIDTH=16 \
  -GNUM_DOMAINS=8 -GNUM_GROUPS=32 -GSEED_ENTRIES=16 -GMASK_ENTRIES=64
BUILDS := small large min max deep fold
CHECKERS := -f rtl/checkers/rlb_checkers.f

.PHONY: all ci checks coverage-after-test shared-libraries lint elab test encode-check format \
  results-reset summary clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: ci

# Checks run side by side, one per core. A group of checks given alone as the goal runs
# the same way, unless a job count is given.
CI_JOBS ?= $(shell nproc)
CI_GOALS := checks lint elab test coverage formal mutants lbist-mutants top-test unit-test \
  mbist-% ssn-% formal-%
ifeq ($(MAKELEVEL)$(filter -j%,$(MAKEFLAGS))$(filter-out $(CI_GOALS),$(or $(MAKECMDGOALS),all)),0)
MAKEFLAGS += -j$(CI_JOBS) --output-sync=target
endif

# Run every check, record a build step that fails outside a check, then summarize
ci: results-reset
	@$(MAKE) --no-print-directory -k -j$(CI_JOBS) --output-sync=target checks DROP_PCH=1 || \
	  echo "FAIL make-checks" >>build/results.txt
	@scripts/summary.sh

# Start the groups with the longest builds first. Coverage reads the data that the
# test runs leave, so it follows them.
checks: test formal mutants lint elab coverage-after-test

coverage-after-test: test
	@$(MAKE) --no-print-directory coverage

results-reset:
	@mkdir -p build/logs && rm -f build/results.txt

# Build the libraries that many checks link before those checks start, so that no two
# checks build one at the same time. A library that does not build here fails each
# check that links it.
SHARED_LIBRARIES = $(MODEL_LIB) $(MODEL_SO) $(HEADER_LIB) $(MBIST_MODEL_LIB) $(MBIST_UNIT_VLT) \
  $(SSN_MODEL_LIB) $(SSN_UNIT_VLT)

shared-libraries:
	@mkdir -p build/logs
	@$(MAKE) --no-print-directory -k $(SHARED_LIBRARIES) >build/logs/shared-libraries.log 2>&1 || \
	  echo "[make] a shared library did not build (build/logs/shared-libraries.log)"

model-test galois-check encode-check mbist-model-test ssn-model-test ssn-unit-test ssn-top-test: \
  shared-libraries

summary:
	@scripts/summary.sh

# Lint every build with Verilator -Wall and slang
lint: $(addprefix lint-,$(BUILDS)) mbist-lint ssn-lint

$(addprefix lint-,$(BUILDS)): lint-%:
	@$(CHECK) verilator-lint-$* $(VERILATOR) --lint-only -Wall --top-module rlb_top \
	  $(PARAMS_$*) $(CHECKERS)
	@$(CHECK) slang-lint-$* $(SLANG) --top rlb_top $(PARAMS_$*) $(CHECKERS)

# Elaborate every build in Yosys and reject latches, loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(BUILDS)) mbist-elab ssn-elab

$(addprefix elab-,$(BUILDS)): elab-%:
	@$(CHECK) yosys-elab-$* env TMPDIR=/tmp $(YOSYS) -q -p \
	  "read_slang --top rlb_top $(PARAMS_$*); hierarchy -top rlb_top; proc; flatten; \
	  check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# Self-checking tests
test: top-test mbist-test ssn-test unit-test model-test galois-check icarus-test-small encode-check

# Encoding rate of random cubes through the decompressor
encode-check:
	@$(CHECK) encode-rate $(MAKE) --no-print-directory encode-rate
	@grep -h "^small\|^large" build/logs/encode-rate.log || true

include dv/model/model.mk
include dv/unit/unit.mk
include dv/tb/tb.mk
include dv/cut/cut.mk
include dv/cut/topup.mk
include dv/mbist/mbist.mk
include dv/ssn/ssn.mk
include dv/mutants.mk
include dv/icarus/icarus.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk

# Synthesis, timing, layout and gate-level checks, outside CI
include syn/syn.mk
include syn/pnr.mk
include dv/gate/gate.mk

# The galois check runs the unit and top-level testbenches that these targets build
galois-check: unit-pattern_small unit-pattern_large top-build-small1 top-build-large8
	@$(CHECK) galois-check $(PYTHON) scripts/galois_check.py

# Verible formatting of the RTL
format:
	verible-verilog-format --inplace rtl/*.sv rtl/checkers/*.sv rtl/mbist/*.sv rtl/mbist/checkers/*.sv \
	  rtl/ssn/*.sv rtl/ssn/checkers/*.sv

clean:
	rm -rf build
