# Reference model library and self-test

MODEL_DIR := dv/model
MODEL_BUILD ?= build/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Werror -fPIC -I$(MODEL_DIR)
MODEL_SVDPI := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
MODEL_HEADERS := $(MODEL_DIR)/rlb_model.h $(MODEL_DIR)/rlb_poly_table.h
MODEL_SOURCES := $(MODEL_DIR)/rlb_model.c $(MODEL_DIR)/rlb_encode.c $(MODEL_DIR)/rlb_control.c
MODEL_OBJECTS := $(MODEL_BUILD)/rlb_model.o $(MODEL_BUILD)/rlb_encode.o \
  $(MODEL_BUILD)/rlb_control.o

# Testbenches import MODEL_PKG and pass MODEL_LIB (an absolute path, because
# Verilator links from its own folder) to Verilator. The model is
# compiled here with gcc because Verilator builds .c sources as C++, which
# rejects the array designators of the generated polynomial header.
MODEL_PKG := $(MODEL_DIR)/rlb_model_pkg.sv
MODEL_LIB := $(abspath $(MODEL_BUILD)/librlb_model_dpi.a)
MODEL_SO := $(abspath $(MODEL_BUILD)/librlb_model.so)

.PHONY: model-lib model-test encode-rate

model-lib: $(MODEL_LIB) $(MODEL_SO)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.c $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(MODEL_BUILD)/rlb_model_dpi.o: $(MODEL_DIR)/rlb_model_dpi.c $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_SVDPI) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJECTS) $(MODEL_BUILD)/rlb_model_dpi.o
	rm -f $@
	ar rcs $@ $^

# Shared library for Python through ctypes. The galois check asks for it by its
# relative name, which make does not match to the absolute one.
$(MODEL_SO) $(MODEL_BUILD)/librlb_model.so: $(MODEL_OBJECTS)
	$(MODEL_CC) -shared -o $@ $^

# Build and run the self-test inside the check so that a build error fails it. It links
# the library's own objects, so the model is compiled once.
model-test:
	@mkdir -p $(MODEL_BUILD)
	@$(CHECK) model-test sh -c '$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  $(MODEL_OBJECTS) && $(MODEL_CC) -O2 -std=gnu11 -Wall -Wextra -Werror \
	  -I$(MODEL_DIR) -o $(MODEL_BUILD)/test_model $(MODEL_DIR)/test_model.c \
	  $(MODEL_OBJECTS) && $(MODEL_BUILD)/test_model'
	@tail -n 1 $(CHECK_LOGS)/model-test.log

# Encoding rate of random cubes at 90% care bits, both builds, W from the rule
encode-rate: $(MODEL_BUILD)/encode_rate
	$(MODEL_BUILD)/encode_rate

$(MODEL_BUILD)/encode_rate: $(MODEL_DIR)/encode_rate.c $(MODEL_OBJECTS) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) -O2 -std=gnu11 -Wall -Wextra -Werror -I$(MODEL_DIR) -o $@ \
	  $(MODEL_DIR)/encode_rate.c $(MODEL_OBJECTS)
