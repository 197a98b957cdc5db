# SRAM BIST reference model library and self-test

MBIST_MODEL_DIR := dv/mbist/model
MBIST_MODEL_BUILD ?= build/mbist_model
MBIST_MODEL_CC ?= gcc
MBIST_MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Werror -fPIC -I$(MBIST_MODEL_DIR)
MBIST_MODEL_SVDPI := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
MBIST_MODEL_HEADERS := $(wildcard $(MBIST_MODEL_DIR)/*.h)
MBIST_MODEL_SOURCES := $(MBIST_MODEL_DIR)/rlb_mbist_model.c $(MBIST_MODEL_DIR)/rlb_mbist_sram.c \
  $(MBIST_MODEL_DIR)/rlb_mbist_repair.c
MBIST_MODEL_OBJECTS := $(patsubst $(MBIST_MODEL_DIR)/%.c,$(MBIST_MODEL_BUILD)/%.o,$(MBIST_MODEL_SOURCES))

# Testbenches import MBIST_MODEL_PKG and pass MBIST_MODEL_LIB (an absolute
# path, because Verilator links from its own folder) to Verilator.
MBIST_MODEL_PKG := $(MBIST_MODEL_DIR)/rlb_mbist_model_pkg.sv
MBIST_MODEL_LIB := $(abspath $(MBIST_MODEL_BUILD)/librlb_mbist_model.a)

.PHONY: mbist-model-lib mbist-model-test

mbist-model-lib: $(MBIST_MODEL_LIB)

$(MBIST_MODEL_BUILD)/%.o: $(MBIST_MODEL_DIR)/%.c $(MBIST_MODEL_HEADERS)
	@mkdir -p $(MBIST_MODEL_BUILD)
	$(MBIST_MODEL_CC) $(MBIST_MODEL_CFLAGS) -c $< -o $@

$(MBIST_MODEL_BUILD)/rlb_mbist_model_dpi.o: $(MBIST_MODEL_DIR)/rlb_mbist_model_dpi.c $(MBIST_MODEL_HEADERS)
	@mkdir -p $(MBIST_MODEL_BUILD)
	$(MBIST_MODEL_CC) $(MBIST_MODEL_CFLAGS) -I$(MBIST_MODEL_SVDPI) -c $< -o $@

$(MBIST_MODEL_LIB): $(MBIST_MODEL_OBJECTS) $(MBIST_MODEL_BUILD)/rlb_mbist_model_dpi.o
	rm -f $@
	ar rcs $@ $^

# Build the library and run the self-test inside the check so that a build
# error fails it
mbist-model-test:
	@mkdir -p $(MBIST_MODEL_BUILD)
	@$(CHECK) mbist-model-test sh -c '$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(MBIST_MODEL_LIB) && \
	  $(MBIST_MODEL_CC) -O2 -std=gnu11 -Wall -Wextra -Werror -I$(MBIST_MODEL_DIR) \
	  -o $(MBIST_MODEL_BUILD)/test_mbist_model $(MBIST_MODEL_DIR)/test_mbist_model.c \
	  $(MBIST_MODEL_LIB) && $(MBIST_MODEL_BUILD)/test_mbist_model'
	@tail -n 1 $(CHECK_LOGS)/mbist-model-test.log
