# Self-test of the angle-of-arrival reference model
BUILD ?= ../../../../build/aoa_models
CC ?= gcc
CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic
MODELS := ../../../models
SOURCES := sfu_aoa_ref_test.c ../sfu_aoa_ref.c $(MODELS)/sfu_models.c

.PHONY: test
test: $(BUILD)/sfu_aoa_ref_test
	$(BUILD)/sfu_aoa_ref_test

$(BUILD)/sfu_aoa_ref_test: $(SOURCES) ../sfu_aoa_ref.h $(MODELS)/sfu_models.h
	mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -I.. -I$(MODELS) -o $@ $(SOURCES) -lm
