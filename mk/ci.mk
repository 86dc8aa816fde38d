# CI jobs in one schedule, longest first, for make -k -j$(nproc) -Otarget ci-jobs

CI_LOGS ?= $(BUILD)/ci

# Units whose suites run a minute or more, started ahead of the short ones
CI_LONG_UNITS := $(filter ifft_core rtt_unit fpdet_path,$(UNSHARDED))
CI_SHORT_UNITS := $(filter-out $(CI_LONG_UNITS),$(UNSHARDED))

# The deal gives shard 0 of each suite its longest test, so those shards lead,
# the performance suite first because it holds the longest test of all
CI_SUITES := $(filter top_perf,$(SHARDED)) $(filter-out top_perf,$(SHARDED))
CI_FIRST_SHARDS := $(foreach suite,$(CI_SUITES),test-$(suite)-0)
CI_FIRST_COV_SHARDS := $(foreach suite,$(filter $(COV_SHARDED),$(CI_SUITES)),coverage-$(suite)-0)
CI_JOBS := $(CI_FIRST_SHARDS) formal \
	$(addprefix coverage-model-,$(filter $(COV_SHARDED),$(CI_SUITES))) $(CI_FIRST_COV_SHARDS) \
	$(filter-out $(CI_FIRST_SHARDS),$(TEST_SHARDS)) \
	$(filter-out $(CI_FIRST_COV_SHARDS),$(COV_SHARDS)) \
	$(addprefix test-,$(CI_LONG_UNITS)) $(addprefix coverage-,$(CI_LONG_UNITS)) \
	$(MUTANT_RUNS) test-model \
	$(addprefix test-,$(CI_SHORT_UNITS)) $(addprefix coverage-,$(CI_SHORT_UNITS)) \
	lint elab
CI_RUNS := $(addprefix ci-,$(CI_JOBS))

.PHONY: ci-jobs ci-report $(CI_RUNS)

ci-jobs: $(CI_RUNS)

# A coverage shard waits for its suite's model and does not build it again
$(foreach shard,$(call cov_shard_names),$(eval ci-coverage-$(shard): ci-coverage-model-$(call shard_suite,$(shard))))

$(CI_RUNS): ci-%:
	@.ci/job $(CI_LOGS) $* $(MAKE) --no-print-directory $(if $(filter $(COV_SHARDS),$*),COV_MODEL_BUILT=1) $*

# Read every job's results, then list the jobs by time
ci-report:
	@status=0; \
	echo "== test results"; $(MAKE) --no-print-directory test-report || status=1; \
	echo "== coverage"; $(MAKE) --no-print-directory coverage-report || status=1; \
	echo "== mutants"; $(MAKE) --no-print-directory mutants-report || status=1; \
	echo "== job times, longest first (seconds, exit status, job)"; \
	sort -rn $(CI_LOGS)/times.txt | awk '{ printf "%6d %3d %s\n", $$1, $$2, $$3 }' || status=1; \
	for job in $(CI_JOBS); do \
	  grep -q " $$job " $(CI_LOGS)/times.txt || { echo "job $$job did not run"; status=1; }; \
	done; \
	exit $$status
