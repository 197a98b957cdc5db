# Four-state masking check in Icarus Verilog

ICARUS_DIR := dv/icarus
ICARUS_BUILD ?= build/icarus
IVERILOG ?= iverilog
VVP ?= vvp

# Testbench parameters of each build: NUM_CHAINS NUM_CHANNELS SHIFT_LENGTH UNLOAD_LATENCY
ICARUS_BUILDS := small large
ICARUS_PARAMS_small := 64 4 512 3
ICARUS_PARAMS_large := 1024 16 256 3

icarus_params = $(shell set -- $(ICARUS_PARAMS_$(1)); echo -Ptb_mask_x.NUM_CHAINS=$$1 \
  -Ptb_mask_x.NUM_CHANNELS=$$2 -Ptb_mask_x.SHIFT_LENGTH=$$3 -Ptb_mask_x.UNLOAD_LATENCY=$$4)

.PHONY: icarus-test $(addprefix icarus-test-,$(ICARUS_BUILDS))

icarus-test: $(addprefix icarus-test-,$(ICARUS_BUILDS))

# Icarus 13 rejects interface ports and array parameters, so the check runs on each
# build as Yosys elaborates it (proc and flatten only, no optimization), which keeps
# every X path of the RTL. The large build reads the behavioural RAM macro models.
$(ICARUS_BUILD)/rlb_top_%.v: $(wildcard rtl/*.sv) $(wildcard rtl/*.svh) $(wildcard rtl/*.f) \
  $(wildcard dv/models/*.sv)
	@mkdir -p $(@D)
	env TMPDIR=/tmp $(YOSYS) -q -p "read_slang --top rlb_top -f rtl/rlb_$*.f $(SIM_MODELS); \
	  hierarchy -top rlb_top; proc; flatten; opt_clean; write_verilog -noattr $@"

$(addprefix icarus-test-,$(ICARUS_BUILDS)): icarus-test-%:
	@$(CHECK) icarus-mask-x-$* sh -c '$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(ICARUS_BUILD)/rlb_top_$*.v && $(IVERILOG) -g2012 $(call icarus_params,$*) \
	  -o $(ICARUS_BUILD)/tb_mask_x_$*.vvp $(ICARUS_DIR)/tb_mask_x.sv $(ICARUS_BUILD)/rlb_top_$*.v && \
	  timeout 900 $(VVP) -n $(ICARUS_BUILD)/tb_mask_x_$*.vvp | tee $(ICARUS_BUILD)/tb_mask_x_$*.log && \
	  grep -q "^TEST PASSED" $(ICARUS_BUILD)/tb_mask_x_$*.log'
	@grep -h "^TEST" $(CHECK_LOGS)/icarus-mask-x-$*.log || true
