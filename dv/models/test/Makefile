# Self-test of the outside-device models
BUILD ?= ../../../build/models
CC ?= gcc
CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic

.PHONY: test
test: $(BUILD)/sfu_models_test
	$(BUILD)/sfu_models_test

$(BUILD)/sfu_models_test: sfu_models_test.c ../sfu_models.c ../sfu_models.h
	mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -o $@ sfu_models_test.c ../sfu_models.c -lm
