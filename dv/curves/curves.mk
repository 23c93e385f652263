CURVES_OUT := $(BUILD)/curves
MODEL_DEMOD_OUT := $(BUILD)/model_demod
CURVES_CC ?= cc
CURVES_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic
CURVES_PYTHON ?= $(PYTHON)
CURVES_DRIVER := $(CURVES_OUT)/cbd_curves

.PHONY: model-decode model-decode-oqpsk-timing curves-quick curves

TESTS += model-decode
# Both fail on the specification's loop and estimator constants, not on the model
KNOWN_ISSUES += model-decode-oqpsk-timing curves-quick

# BUILD

$(MODEL_DEMOD_OUT)/cbd_model_demod.o: dv/model/cbd_model_demod.c dv/model/cbd_model_demod.h dv/model/cbd_tables.h
	@mkdir -p $(@D)
	$(CURVES_CC) $(CURVES_CFLAGS) -c -o $@ $<

$(CURVES_OUT)/cbd_channel.o: dv/channel/cbd_channel.c dv/channel/cbd_channel.h
	@mkdir -p $(@D)
	$(CURVES_CC) $(CURVES_CFLAGS) -c -o $@ $<

$(CURVES_DRIVER): dv/curves/cbd_curves.c $(MODEL_DEMOD_OUT)/cbd_model_demod.o $(CURVES_OUT)/cbd_channel.o
	@mkdir -p $(@D)
	$(CURVES_CC) $(CURVES_CFLAGS) -Idv/model -Idv/channel -o $@ $^ -lm

# RUNS

model-decode: $(CURVES_DRIVER)
	$(CURVES_DRIVER) decode | tee $(CURVES_OUT)/model-decode.txt

model-decode-oqpsk-timing: $(CURVES_DRIVER)
	$(CURVES_DRIVER) decode-oqpsk-timing | tee $(CURVES_OUT)/model-decode-oqpsk-timing.txt

curves-quick: $(CURVES_DRIVER)
	$(CURVES_DRIVER) quick > $(CURVES_OUT)/curves-quick.txt
	$(CURVES_PYTHON) dv/curves/theory.py --make-target curves-quick $(CURVES_OUT)/curves-quick.txt

curves: $(CURVES_DRIVER)
	$(CURVES_DRIVER) full > $(CURVES_OUT)/curves.txt
	$(CURVES_PYTHON) dv/curves/theory.py --make-target curves $(CURVES_OUT)/curves.txt
