# Streaming-scan network reference model library and self-test

SSN_MODEL_DIR := dv/ssn/model
SSN_MODEL_BUILD ?= build/ssn_model
SSN_MODEL_CC ?= gcc
SSN_MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Werror -fPIC -I$(SSN_MODEL_DIR)
SSN_MODEL_SVDPI := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
SSN_MODEL_HEADERS := $(wildcard $(SSN_MODEL_DIR)/*.h)
SSN_MODEL_SOURCES := $(SSN_MODEL_DIR)/rlb_ssn_model.c $(SSN_MODEL_DIR)/rlb_ssn_core.c
SSN_MODEL_OBJECTS := $(patsubst $(SSN_MODEL_DIR)/%.c,$(SSN_MODEL_BUILD)/%.o,$(SSN_MODEL_SOURCES))

# Testbenches import SSN_MODEL_PKG and pass SSN_MODEL_LIB (an absolute path,
# because Verilator links from its own folder) to Verilator.
SSN_MODEL_PKG := $(SSN_MODEL_DIR)/rlb_ssn_model_pkg.sv
SSN_MODEL_LIB := $(abspath $(SSN_MODEL_BUILD)/librlb_ssn_model.a)

.PHONY: ssn-model-lib ssn-model-test

ssn-model-lib: $(SSN_MODEL_LIB)

$(SSN_MODEL_BUILD)/%.o: $(SSN_MODEL_DIR)/%.c $(SSN_MODEL_HEADERS)
	@mkdir -p $(SSN_MODEL_BUILD)
	$(SSN_MODEL_CC) $(SSN_MODEL_CFLAGS) -c $< -o $@

$(SSN_MODEL_BUILD)/rlb_ssn_model_dpi.o: $(SSN_MODEL_DIR)/rlb_ssn_model_dpi.c $(SSN_MODEL_HEADERS)
	@mkdir -p $(SSN_MODEL_BUILD)
	$(SSN_MODEL_CC) $(SSN_MODEL_CFLAGS) -I$(SSN_MODEL_SVDPI) -c $< -o $@

$(SSN_MODEL_LIB): $(SSN_MODEL_OBJECTS) $(SSN_MODEL_BUILD)/rlb_ssn_model_dpi.o
	rm -f $@
	ar rcs $@ $^

# Build the library and run the self-test inside the check so that a build
# error fails it
ssn-model-test:
	@mkdir -p $(SSN_MODEL_BUILD)
	@$(CHECK) ssn-model-test sh -c '$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(SSN_MODEL_LIB) && \
	  $(SSN_MODEL_CC) -O2 -std=gnu11 -Wall -Wextra -Werror -I$(SSN_MODEL_DIR) \
	  -o $(SSN_MODEL_BUILD)/test_ssn_model $(SSN_MODEL_DIR)/test_ssn_model.c \
	  $(SSN_MODEL_LIB) && $(SSN_MODEL_BUILD)/test_ssn_model'
	@tail -n 1 $(CHECK_LOGS)/ssn-model-test.log
