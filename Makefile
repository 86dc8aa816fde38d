# Scrubwren FTM

include tools/flow.mk

BUILD ?= build
SEED ?= 1
PYTHON ?= python3
FLIST := $(PYTHON) scripts/flist.py

TESTS := $(sort $(notdir $(wildcard dv/tests/*)))
RAM_MODELS := $(sort $(wildcard rtl/ram/*.sv))

# Lint and elaboration units: top:file list
BUILD_TOPS := $(foreach top,swr_ftm_full swr_ftm_lite,$(if $(wildcard rtl/$(top).f),$(top):rtl/$(top).f))
COMMON_UNITS := swr_fifo:rtl/common/common.f swr_fifo_ram:rtl/common/common.f \
	swr_ram_sp:rtl/common/common.f swr_ram_1r1w:rtl/common/common.f
LINT_UNITS := $(BUILD_TOPS) $(COMMON_UNITS)

unit_top = $(word 1,$(subst :, ,$(1)))
unit_list = $(word 2,$(subst :, ,$(1)))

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

test-check-tools:
	@for tool in $(SIM_AND_SYNTH_TOOLS) cocotb-config; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Accuracy on the 60 target channels through both tops, outside CI (about 20 minutes each)
accuracy:
	@$(SIM_COCOTB) $(BUILD)/accuracy/full tb_top_full test_accuracy_top dv/accuracy/files_top.f $(SEED)
	@ACCURACY_CHAINS=2 $(SIM_COCOTB) $(BUILD)/accuracy/lite tb_top_lite test_accuracy_top \
	  dv/accuracy/files_top_lite.f $(SEED)

mutants:
	@$(PYTHON) scripts/mutants.py run

model:
	@if [ -d dv/model/tests ]; then \
	  echo "reference model self-tests"; \
	  $(PYTHON) -m pytest -q dv/model/tests; \
	fi

test-%:
	@$(SIM_COCOTB) $(BUILD)/test/$* tb_$* test_$* dv/tests/$*/files.f $(SEED)

check-tools:
	@for tool in $(SIM_AND_SYNTH_TOOLS) cocotb-config; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Accuracy on the 60 target channels through both tops, outside CI (about 20 minutes each)
accuracy:
	@$(SIM_COCOTB) $(BUILD)/accuracy/full tb_top_full test_accuracy_top dv/accuracy/files_top.f $(SEED)
	@ACCURACY_CHAINS=2 $(SIM_COCOTB) $(BUILD)/accuracy/lite tb_top_lite test_accuracy_top \
	  dv/accuracy/files_top_lite.f $(SEED)

mutants:
	@$(PYTHON) scripts/mutants.py run

model:
	@model/murphi/run.sh
