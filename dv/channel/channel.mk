_chan_goal := $(.DEFAULT_GOAL)
BUILD      ?= build
CHAN_SRC   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
CHAN_OUT   := $(BUILD)/channel
CHAN_CC    ?= cc
CHAN_FLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic
CHAN_DEPS  := $(CHAN_SRC)/cbd_channel.h $(CHAN_SRC)/cbd_channel.c

TESTS += chan-selftest

.PHONY: chan chan-selftest
chan: $(CHAN_OUT)/cbd_chan $(CHAN_OUT)/libcbd_channel.a $(CHAN_OUT)/cbd_chan_selftest

$(CHAN_OUT)/cbd_channel.o: $(CHAN_DEPS)
	@mkdir -p $(@D)
	$(CHAN_CC) $(CHAN_FLAGS) -fPIC -c -o $@ $(CHAN_SRC)/cbd_channel.c

$(CHAN_OUT)/libcbd_channel.a: $(CHAN_OUT)/cbd_channel.o
	ar rcs $@ $<

$(CHAN_OUT)/cbd_chan: $(CHAN_SRC)/cbd_chan_main.c $(CHAN_OUT)/cbd_channel.o
	$(CHAN_CC) $(CHAN_FLAGS) -I$(CHAN_SRC) -o $@ $^ -lm

$(CHAN_OUT)/cbd_chan_selftest: $(CHAN_SRC)/cbd_chan_selftest.c $(CHAN_OUT)/cbd_channel.o
	$(CHAN_CC) $(CHAN_FLAGS) -I$(CHAN_SRC) -o $@ $^ -lm

chan-selftest: $(CHAN_OUT)/cbd_chan_selftest
	$(CHAN_OUT)/cbd_chan_selftest

.DEFAULT_GOAL := $(_chan_goal)
