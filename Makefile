# Scrubwren FTM

include tools/flow.mk

BUILD ?= build
SEED ?= 1
TESTS := $(sort $(notdir $(wildcard dv/tests/*)))

.PHONY: all test lint elab model
all: lint elab test

test: $(addprefix test-,$(TESTS))

test-%:
	@$(SIM_COCOTB) $(BUILD)/test/$* tb_$* test_$* dv/tests/$*/files.f $(SEED)
