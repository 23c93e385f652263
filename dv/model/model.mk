TESTS += model-test model-test-interp model-test-coarse

MODEL_DIR := dv/model
MODEL_OUT := $(BUILD)/model
MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic -fPIC
MODEL_DEMOD_SRC ?= $(MODEL_DIR)/cbd_model_demod.c
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)
MODEL_OBJECTS := $(addprefix $(MODEL_OUT)/,cbd_model.o cbd_model_scan.o cbd_model_alloc.o cbd_model_demod.o)

.PHONY: model model-test model-test-interp model-test-coarse

# Static library for C programs, shared object for the simulator's DPI
model: $(MODEL_OUT)/libcbd_model.a $(MODEL_OUT)/cbd_model.so

$(MODEL_OUT)/cbd_model_demod.o: $(MODEL_DEMOD_SRC) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -c -o $@ $<

$(MODEL_OUT)/%.o: $(MODEL_DIR)/%.c $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -c -o $@ $<

$(MODEL_OUT)/libcbd_model.a: $(MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_OUT)/cbd_model.so: $(MODEL_OBJECTS)
	$(MODEL_CC) -shared -o $@ $^ -lm

$(MODEL_OUT)/cbd_model_test: $(MODEL_DIR)/cbd_model_test.c $(MODEL_OUT)/libcbd_model.a $(CHAN_OUT)/cbd_channel.o
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -Idv/channel -o $@ $^ -lm

model-test: $(MODEL_OUT)/cbd_model_test
	$<

# Interpolation error over a whole bin, against the 0.115-bin bias of the method plus margin
model-test-interp: $(MODEL_OUT)/cbd_model_test
	$< interp

# Coarse words of 32 carriers against the range of the frequency estimate
model-test-coarse: $(MODEL_OUT)/cbd_model_test
	$< coarse
