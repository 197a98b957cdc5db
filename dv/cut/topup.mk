# Deterministic top-up of the demonstration CUT: ATPG, encoding and coverage

TOPUP_BUILD := build/topup
TOPUP_SESSION := $(TOPUP_BUILD)/topup_session.txt
TOPUP = $(CUT_PYTHON) scripts/topup.py --netlist $(CUT_NETLIST) --chain-map $(CUT_CHAIN_MAP) \
  --model $(MODEL_SO) --session-out $(TOPUP_SESSION)

.PHONY: atpg-check coverage-topup coverage-topup-sample topup-session-check

# ATPG on a small netlist, each cube checked by kyupy and each undetectable fault exhaustively
test: atpg-check

atpg-check:
	@mkdir -p $(TOPUP_BUILD)
	@$(CHECK) atpg-check timeout 300 $(CUT_PYTHON) scripts/atpg.py dv/tests/cases/atpg_small.v \
	  --self-check --out $(TOPUP_BUILD)/atpg_small.json

# Top-up of every fault that the full LBIST run leaves
coverage-topup: coverage-lbist
	@mkdir -p $(TOPUP_BUILD)
	@$(CHECK) coverage-topup timeout 1800 $(TOPUP) --report $(TOPUP_BUILD)/coverage_topup.txt \
	  --undetected $(CUT_BUILD)/undetected_lbist.txt --lbist-report $(CUT_BUILD)/coverage_lbist.txt
	@grep -h "LBIST:\|top-up:\|coverage of" $(CHECK_LOGS)/coverage-topup.log || true

# The same on the LBIST run's fixed fault sample, for CI
# Reuse the sampled LBIST run of coverage-lbist-sample, which top-test runs first
coverage-topup-sample: $(CUT_NETLIST) $(CUT_CHAIN_MAP) shared-libraries
	@mkdir -p $(TOPUP_BUILD)
	@test -s $(CUT_BUILD)/undetected_lbist_sample.txt || \
	  $(MAKE) --no-print-directory coverage-lbist-sample
	@$(CHECK) coverage-topup-sample timeout 900 $(TOPUP) \
	  --report $(TOPUP_BUILD)/coverage_topup_sample.txt \
	  --undetected $(CUT_BUILD)/undetected_lbist_sample.txt \
	  --lbist-report $(CUT_BUILD)/coverage_lbist_sample.txt
	@grep -h "LBIST:\|top-up:\|coverage of" $(CHECK_LOGS)/coverage-topup-sample.log || true

# The cut_topup test reads the session of whichever top-up run came last. The sampled
# top-up waits for the sampled LBIST run, which it reuses.
$(filter top-run/smallcut/%,$(addprefix top-run/,$(TB_RUNS))): topup-session-check

topup-session-check: cut-session-check
	@test -s $(TOPUP_SESSION) || $(MAKE) --no-print-directory coverage-topup-sample
