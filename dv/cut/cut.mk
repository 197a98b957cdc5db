# Demonstration CUT: netlist, chain map and LBIST fault coverage

CUT_DIR := dv/cut
CUT_BUILD := build/cut
CUT_SOURCES := $(CUT_DIR)/rlb_cut_pkg.sv $(CUT_DIR)/rlb_cut_logic.sv $(CUT_DIR)/rlb_cut_core.sv
CUT_NETLIST := $(CUT_BUILD)/cut_netlist.v
CUT_CHAIN_MAP := $(CUT_BUILD)/chain_map.txt
CUT_PYTHON ?= $(PYTHON)

# Longest chain of the chain map, checked when the map is written
CUT_LONGEST_CHAIN := 13

.PHONY: cut-netlist

cut-netlist: $(CUT_NETLIST) $(CUT_CHAIN_MAP)

# Map the core to simple gates named after kyupy's GSC180 cells
$(CUT_NETLIST) $(CUT_BUILD)/cut_netlist.json &: $(CUT_SOURCES) $(CUT_DIR)/rlb_cut_gates_map.v \
  scripts/cut_netlist.ys
	@mkdir -p $(CUT_BUILD)
	env TMPDIR=/tmp timeout 600 $(YOSYS) -q -l $(CUT_BUILD)/netlist.log scripts/cut_netlist.ys

$(CUT_CHAIN_MAP): $(CUT_BUILD)/cut_netlist.json scripts/cut_chain_map.py
	$(CUT_PYTHON) scripts/cut_chain_map.py --json $< --out $@ | tee $(CUT_BUILD)/chain_map.log
	@grep -qx 'LONGEST_CHAIN=$(CUT_LONGEST_CHAIN)' $(CUT_BUILD)/chain_map.log || \
	  { echo "chain map: longest chain is not CUT_LONGEST_CHAIN = $(CUT_LONGEST_CHAIN)"; rm -f $@; exit 1; }

# Signatures of the LBIST session from the netlist's responses, for the RTL tests
CUT_SESSION := $(CUT_BUILD)/lbist_session.txt
CUT_FAULTSIM = $(CUT_PYTHON) scripts/faultsim.py --netlist $(CUT_NETLIST) \
  --chain-map $(CUT_CHAIN_MAP) --model $(MODEL_SO) --patterns 8192
CUT_SAMPLE ?= 2000

.PHONY: cut-session coverage-lbist coverage-lbist-sample

cut-session: $(CUT_SESSION)

$(CUT_SESSION): $(CUT_NETLIST) $(CUT_CHAIN_MAP) $(MODEL_SO) scripts/faultsim.py
	timeout 900 $(CUT_FAULTSIM) --sample -1 --session-out $@.tmp && mv $@.tmp $@

# LBIST stuck-at coverage of every collapsed fault, and of a fixed sample for CI
coverage-lbist: $(CUT_NETLIST) $(CUT_CHAIN_MAP) shared-libraries
	@$(CHECK) coverage-lbist timeout 1800 $(CUT_FAULTSIM) --report $(CUT_BUILD)/coverage_lbist.txt \
	  --undetected $(CUT_BUILD)/undetected_lbist.txt
	@grep -h "coverage\|faults:" $(CHECK_LOGS)/coverage-lbist.log || true

coverage-lbist-sample: $(CUT_NETLIST) $(CUT_CHAIN_MAP) shared-libraries
	@$(CHECK) coverage-lbist-sample timeout 900 $(CUT_FAULTSIM) --sample $(CUT_SAMPLE) \
	  --report $(CUT_BUILD)/coverage_lbist_sample.txt --session-out $(CUT_SESSION) \
	  --undetected $(CUT_BUILD)/undetected_lbist_sample.txt
	@grep -h "coverage\|faults:" $(CHECK_LOGS)/coverage-lbist-sample.log || true

# Testbench build with the demonstration CUT; its tests read the chain map and the session
TB_BUILDS += smallcut
TB_PARAMS_smallcut := -f rtl/rlb_small.f $(TB_MODELS) -GLONGEST_CHAIN=$(CUT_LONGEST_CHAIN) -GDEMO_CUT=1

# The sample run in test also writes the session file for the tests of the CUT build. It
# runs inside a check, so a failure is recorded and the tests still report.
.PHONY: cut-session-check
test: coverage-lbist-sample
$(filter top-run/smallcut/%,$(addprefix top-run/,$(TB_RUNS))): cut-session-check

cut-session-check: coverage-lbist-sample
	@$(CHECK) cut-session sh -c 'test -s $(CUT_SESSION) && test $(CUT_SESSION) -nt $(CUT_NETLIST)'

# Lint the CUT core as synthesized
.PHONY: cut-lint
lint: cut-lint

cut-lint:
	@$(CHECK) verilator-lint-cut $(VERILATOR) --lint-only -Wall --top-module rlb_cut_core $(CUT_SOURCES)
	@$(CHECK) slang-lint-cut $(SLANG) --top rlb_cut_core $(CUT_SOURCES)
