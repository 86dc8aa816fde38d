# CI jobs in one schedule, longest first, for make -k -j$(nproc) -Otarget ci-jobs

CI_LOGS ?= $(BUILD)/ci

# Units whose suites run a minute or more, started ahead of the short ones
CI_LONG_UNITS := $(filter ifft_core rtt_unit fpdet_path,$(UNSHARDED))
CI_SHORT_UNITS := $(filter-out $(CI_LONG_UNITS),$(UNSHARDED))

# The deal gives shard 0 of each suite its longest test, so those shards lead,
# the performance suite first because it holds the longest test of all. The
# coverage of each sharded suite is one job, its model and then its shards,
# because make starts a job that waits on another only after the rest of the list.
CI_SUITES := $(filter top_perf,$(SHARDED)) $(filter-out top_perf,$(SHARDED))
CI_FIRST_SHARDS := $(foreach suite,$(CI_SUITES),test-$(suite)-0)
CI_JOBS := $(firstword $(CI_FIRST_SHARDS)) \
	$(addprefix coverage-shards-,$(filter $(COV_SHARDED),$(CI_SUITES))) formal \
	$(wordlist 2,$(words $(CI_FIRST_SHARDS)),$(CI_FIRST_SHARDS)) \
	$(filter-out $(CI_FIRST_SHARDS),$(TEST_SHARDS)) \
	$(addprefix test-,$(CI_LONG_UNITS)) $(addprefix coverage-,$(CI_LONG_UNITS)) \
	$(MUTANT_RUNS) test-model $(POWERUP_RUNS) \
	$(addprefix test-,$(CI_SHORT_UNITS)) $(addprefix coverage-,$(CI_SHORT_UNITS)) \
	lint elab
CI_RUNS := $(addprefix ci-,$(CI_JOBS))

.PHONY: ci-jobs ci-report $(CI_RUNS)

ci-jobs: $(CI_RUNS)

$(CI_RUNS): ci-%:
	@.ci/job $(CI_LOGS) $* $(MAKE) --no-print-directory $*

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
