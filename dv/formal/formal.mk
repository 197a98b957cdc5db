# SymbiYosys proofs at small sizes

FORMAL_DIR := dv/formal
FORMAL_BUILD ?= build/formal
FORMAL_TIMEOUT ?= 1500
SBY ?= sby
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof side by side; an empty set of proofs is a failure
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@if [ -z "$(FORMAL_PROOFS)" ]; then \
	  echo "FAIL formal-none" >>build/results.txt; echo "[formal] no proofs found"; fi

# A proof passes only when sby ends with PASS; UNKNOWN, FAIL, ERROR and a time-out fail
# A file with tasks runs each task in its own folder, $(FORMAL_BUILD)/<proof>_<task>, and
# passes only when every task passes.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@$(CHECK) formal-$* timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(FORMAL_BUILD)/$* $(FORMAL_DIR)/$*.sby
	@grep -h "summary: engine\|DONE (" $(FORMAL_BUILD)/$*/logfile.txt \
	  $(FORMAL_BUILD)/$*_*/logfile.txt 2>/dev/null | sed 's/^/  /' || true
