# Line, branch and cover-point coverage of every cocotb test on Verilator

BUILD ?= build
SEED ?= 1
PYTHON ?= python3
COV_BUILD ?= $(BUILD)/coverage
COV_BUILD_JOBS ?= 2
COV_ALL_TESTS := $(sort $(notdir $(wildcard dv/tests/*)))
COV_TESTS ?= $(COV_ALL_TESTS)

# The suites that the simulator runs in shards are shared out the same way here
COV_SHARDED := $(filter $(SHARDED),$(COV_TESTS))
cov_shard_names = $(foreach suite,$(COV_SHARDED),$(foreach index,$(call shard_indices,$(SHARDS_$(suite))),$(suite)-$(index)))
COV_MODELS := $(addprefix coverage-model-,$(COV_TESTS))
COV_WHOLE := $(addprefix coverage-,$(COV_TESTS))
COV_SHARDS := $(addprefix coverage-,$(call cov_shard_names))
COV_RUNS := $(addprefix coverage-,$(filter-out $(COV_SHARDED),$(COV_TESTS))) $(COV_SHARDS)
COV_FOLDERS := $(filter-out $(COV_SHARDED),$(COV_TESTS)) \
	$(foreach shard,$(call cov_shard_names),$(call shard_folder,$(shard)))

.PHONY: coverage coverage-report $(COV_MODELS) $(COV_WHOLE) $(COV_SHARDS)

coverage:
	@for tool in verilator verilator_coverage cocotb-config; do \
	  command -v $$tool >/dev/null || { echo "coverage: missing tool $$tool"; exit 1; }; \
	done
	@echo "coverage: $(words $(COV_TESTS)) tests on Verilator, $(words $(COV_RUNS)) runs, seed $(SEED)"
	@status=0; $(MAKE) --no-print-directory $(COV_RUNS) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; exit $$status

# Build each testbench's model once, for the whole suite and for its shards
$(COV_MODELS): coverage-model-%:
	@COV_BUILD_JOBS=$(COV_BUILD_JOBS) scripts/coverage_test.sh build $(COV_BUILD)/$* $*

$(COV_WHOLE): coverage-%: coverage-model-%
	@scripts/coverage_test.sh run $(COV_BUILD)/$* $(COV_BUILD)/$* $* $(SEED)

$(foreach shard,$(call cov_shard_names),$(eval coverage-$(shard): coverage-model-$(call shard_suite,$(shard))))
$(COV_SHARDS): coverage-%:
	@SWR_SHARD=$(call shard_index,$*)/$(SHARDS_$(call shard_suite,$*)) scripts/coverage_test.sh run \
	  $(COV_BUILD)/$(call shard_suite,$*) $(COV_BUILD)/$(call shard_folder,$*) $(call shard_suite,$*) $(SEED)

# One suite's model and then its shards, in a make of their own that shares the job slots
COV_LANES := $(addprefix coverage-shards-,$(COV_SHARDED))

.PHONY: $(COV_LANES)

$(COV_LANES): coverage-shards-%:
	@$(MAKE) --no-print-directory $(filter coverage-$*-%,$(COV_SHARDS))

# Results of every run, then the merged counters against the target
coverage-report:
	@status=0; mkdir -p $(COV_BUILD); \
	echo "coverage: test results on Verilator"; \
	$(PYTHON) dv/check_results.py --complete --known dv/known_failures.txt \
	  $(addsuffix /results.xml,$(addprefix $(COV_BUILD)/,$(COV_FOLDERS))) >$(COV_BUILD)/results.txt || status=1; \
	grep -v '^PASS' $(COV_BUILD)/results.txt; \
	data=""; for folder in $(COV_FOLDERS); do \
	  if [ -s $(COV_BUILD)/$$folder/coverage.dat ]; then data="$$data $(COV_BUILD)/$$folder/coverage.dat"; \
	  else echo "coverage: no data from $$folder"; status=1; fi; \
	done; \
	echo "coverage: merging$$data" | sed "s| $(COV_BUILD)/| |g"; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $$data || status=1; \
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  >/dev/null || status=1; \
	$(PYTHON) scripts/coverage_report.py $(COV_BUILD)/merged.dat || status=1; \
	echo "coverage: annotated sources in $(COV_BUILD)/annotated"; \
	exit $$status
