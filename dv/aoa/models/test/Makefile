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

# the same model through DPI-C in the simulator
ROOT := ../../../..
.PHONY: sim
sim:
	cd $(ROOT) && tools/sim.sh build/aoa_models/tb sfu_aoa_ref_tb 1 \
	  dv/aoa/models/test/sfu_aoa_ref_tb.f dv/aoa/models/sfu_aoa_ref.c dv/models/sfu_models.c
