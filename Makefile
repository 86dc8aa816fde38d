# Scrubwren FTM

include tools/flow.mk
-include tools/synth.mk
-include mk/coverage.mk
-include mk/formal.mk

BUILD ?= build
SEED ?= 1
PYTHON ?= python3
FLIST := $(PYTHON) scripts/flist.py

TESTS := $(sort $(notdir $(wildcard dv/tests/*)))
RAM_MODELS := $(sort $(wildcard rtl/ram/*.sv))

# Lint and elaboration units, as top:file list
BUILD_TOPS := swr_ftm_full:rtl/swr_ftm_full.f swr_ftm_lite:rtl/swr_ftm_lite.f
COMMON_UNITS := swr_fifo:rtl/common/common.f swr_fifo_ram:rtl/common/common.f \
	swr_ram_sp:rtl/common/common.f swr_ram_1r1w:rtl/common/common.f
LINT_UNITS := $(BUILD_TOPS) $(COMMON_UNITS)

.PHONY: all lint elab test test-model model check-tools mutants accuracy

all: lint elab test

lint:
	@set -e; for unit in $(LINT_UNITS); do \
	  top=$${unit%%:*}; list=$${unit#*:}; \
	  files=$$($(FLIST) $$list); \
	  echo "lint $$top: Verilator -Wall"; \
	  verilator --lint-only -Wall rtl/lint.vlt $$files $(RAM_MODELS) --top-module $$top; \
	  echo "lint $$top: slang"; \
	  slang -q $$files $(RAM_MODELS) --top $$top; \
	done; echo "lint passed"

elab:
	@set -e; for unit in $(LINT_UNITS); do \
	  top=$${unit%%:*}; list=$${unit#*:}; \
	  echo "elab $$top"; \
	  $(call elab_check,$$top,$$($(FLIST) $$list),$(RAM_MODELS)); \
	done; echo "elab passed"

test: test-model $(addprefix test-,$(TESTS))

# Reference model self-tests, results written like the simulator's
test-model:
	@echo "reference model self-tests"
	@mkdir -p $(BUILD)/test/model
	@$(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=$(BUILD)/test/model/results.xml dv/model/tests

test-%:
	@$(SIM_COCOTB) $(BUILD)/test/$* tb_$* test_$* dv/tests/$*/files.f $(SEED)

check-tools:
	@for tool in $(SIM_AND_SYNTH_TOOLS) cocotb-config; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Accuracy on the 60 target channels through both tops, outside CI (about 20 minutes each)
accuracy:
	@SWR_WATCHDOG_MS=200 $(SIM_COCOTB) $(BUILD)/accuracy/full tb_top_full test_accuracy_top dv/accuracy/files_top.f $(SEED)
	@SWR_WATCHDOG_MS=200 ACCURACY_CHAINS=2 $(SIM_COCOTB) $(BUILD)/accuracy/lite tb_top_lite test_accuracy_top \
	  dv/accuracy/files_top_lite.f $(SEED)

mutants:
	@$(PYTHON) scripts/mutants.py run

# Protocol models, outside CI
model:
	@model/murphi/run.sh
