# Scrubwren FTM

include tools/flow.mk
-include tools/synth.mk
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

.PHONY: all lint elab test test-model test-report model check-tools mutants mutants-report mutants-check accuracy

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

# Long suites run as shards side by side, each a share of the suite dealt by dv/shard.py
SHARDED := top_full top_lite top_perf
SHARDS_top_full ?= 6
SHARDS_top_lite ?= 4
SHARDS_top_perf ?= 2
shard_indices = $(wordlist 1,$(1),0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15)
shard_names = $(foreach suite,$(SHARDED),$(foreach index,$(call shard_indices,$(SHARDS_$(suite))),$(suite)-$(index)))
shard_suite = $(firstword $(subst -, ,$(1)))
shard_index = $(lastword $(subst -, ,$(1)))
shard_folder = $(call shard_suite,$(1))/shard$(call shard_index,$(1))

UNSHARDED := $(filter-out $(SHARDED),$(TESTS))
TEST_SHARDS := $(addprefix test-,$(call shard_names))

# Power-up from a random start state with a one-edge reset, one run per build and seed
POWERUP_SEEDS ?= 1 2 3 4 5 6
POWERUP_NAMES := $(foreach build,full lite,$(foreach seed,$(POWERUP_SEEDS),$(build)-$(seed)))
POWERUP_RUNS := $(addprefix test-powerup-,$(POWERUP_NAMES))

TEST_RUNS := test-model $(addprefix test-,$(UNSHARDED)) $(TEST_SHARDS) $(POWERUP_RUNS)
TEST_RESULTS := $(foreach run,model $(UNSHARDED),$(BUILD)/test/$(run)/results.xml) \
	$(foreach shard,$(call shard_names),$(BUILD)/test/$(call shard_folder,$(shard))/results.xml) \
	$(foreach name,$(POWERUP_NAMES),$(BUILD)/test/powerup/$(name)/results.xml)

.PHONY: $(TEST_SHARDS) $(POWERUP_RUNS) test-powerup

test: $(TEST_RUNS)
	@$(MAKE) --no-print-directory test-report

# Every results file, with each sharded test run exactly once
test-report:
	@mkdir -p $(BUILD)/test; $(PYTHON) dv/check_results.py --complete --known dv/known_failures.txt $(TEST_RESULTS) \
	  >$(BUILD)/test/summary.txt; status=$$?; grep -v '^PASS' $(BUILD)/test/summary.txt; exit $$status

# Reference model self-tests, results written like the simulator's
test-model:
	@echo "reference model self-tests"
	@mkdir -p $(BUILD)/test/model
	@$(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=$(BUILD)/test/model/results.xml dv/model/tests; \
	  status=$$?; [ $$status -le 1 ] || { echo "pytest exit $$status"; exit 1; }; \
	  $(PYTHON) dv/check_results.py $(BUILD)/test/model/results.xml --known dv/known_failures.txt

# A whole suite in one simulator process
test-%:
	@$(SIM_COCOTB) $(BUILD)/test/$* tb_$* test_$* dv/tests/$*/files.f $(SEED)

$(TEST_SHARDS): test-%:
	@SWR_SHARD=$(call shard_index,$*)/$(SHARDS_$(call shard_suite,$*)) $(SIM_COCOTB) \
	  $(BUILD)/test/$(call shard_folder,$*) tb_$(call shard_suite,$*) test_$(call shard_suite,$*) \
	  dv/tests/$(call shard_suite,$*)/files.f $(SEED)

test-powerup: $(POWERUP_RUNS)

$(POWERUP_RUNS): test-powerup-%:
	@build=$(firstword $(subst -, ,$*)); seed=$(lastword $(subst -, ,$*)); \
	COCOTB_TEST_FILTER=top_$${build}_one_edge_reset $(SIM_COCOTB) $(BUILD)/test/powerup/$* \
	  tb_top_$$build test_top_$$build dv/tests/top_$$build/files.f $$seed \
	  $(call random_start,$$seed,swr_ftm_$$build)

include mk/coverage.mk

check-tools:
	@for tool in $(SIM_AND_SYNTH_TOOLS) cocotb-config; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Accuracy on the 60 target channels through both tops, outside CI. Both tops run whatever
# the first gives, and the target fails if either does.
accuracy:
	@status=0; \
	SWR_WATCHDOG_MS=200 $(SIM_COCOTB) $(BUILD)/accuracy/full tb_top_full test_accuracy_top \
	  dv/accuracy/files_top.f $(SEED) || status=1; \
	SWR_WATCHDOG_MS=200 ACCURACY_CHAINS=2 $(SIM_COCOTB) $(BUILD)/accuracy/lite tb_top_lite test_accuracy_top \
	  dv/accuracy/files_top_lite.f $(SEED) || status=1; \
	exit $$status

# Each mutant in a copy of its own, side by side under make -j
MUTANT_RUNS := $(addprefix mutant-,$(shell $(PYTHON) scripts/mutants.py ids))

.PHONY: $(MUTANT_RUNS)

mutants: $(MUTANT_RUNS)
	@$(MAKE) --no-print-directory mutants-report

mutants-report:
	@$(PYTHON) scripts/mutants.py report --build $(BUILD)/mutants

# Every row's old text on its line, without a run
mutants-check:
	@$(PYTHON) scripts/mutants.py check

$(MUTANT_RUNS): mutant-%:
	@$(PYTHON) scripts/mutants.py one $* --build $(BUILD)/mutants

# Protocol models, outside CI
model:
	@model/murphi/run.sh

include mk/ci.mk
