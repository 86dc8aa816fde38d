# Line, branch and cover-point coverage of every cocotb test on Verilator

BUILD ?= build
SEED ?= 1
PYTHON ?= python3
COV_BUILD ?= $(BUILD)/coverage
COV_JOBS ?= 4
COV_BUILD_JOBS ?= 2
COV_ALL_TESTS := $(sort $(notdir $(wildcard dv/tests/*)))
COV_TESTS ?= $(filter top_%,$(COV_ALL_TESTS)) $(filter-out top_%,$(COV_ALL_TESTS))

.PHONY: coverage

coverage:
	@start=$$(date +%s); status=0; \
	for tool in verilator verilator_coverage cocotb-config; do \
	  command -v $$tool >/dev/null || { echo "coverage: missing tool $$tool"; exit 1; }; \
	done; \
	rm -rf $(COV_BUILD); mkdir -p $(COV_BUILD); \
	echo "coverage: $(words $(COV_TESTS)) tests on Verilator, $(COV_JOBS) at a time, seed $(SEED)"; \
	printf '%s\n' $(COV_TESTS) | COV_BUILD_JOBS=$(COV_BUILD_JOBS) xargs -P $(COV_JOBS) -I{} \
	  sh -c 'scripts/coverage_test.sh $(COV_BUILD)/{} {} $(SEED) >$(COV_BUILD)/{}.log 2>&1; cat $(COV_BUILD)/{}.log'; \
	echo "coverage: test results on Verilator"; \
	$(PYTHON) dv/check_results.py $(addsuffix /results.xml,$(addprefix $(COV_BUILD)/,$(COV_TESTS))) \
	  --known dv/known_failures.txt | grep -v '^PASS' || status=1; \
	data=""; for test in $(COV_TESTS); do \
	  if [ -s $(COV_BUILD)/$$test/coverage.dat ]; then data="$$data $(COV_BUILD)/$$test/coverage.dat"; \
	  else echo "coverage: no data from $$test"; status=1; fi; \
	done; \
	echo "coverage: merging$$data" | sed "s| $(COV_BUILD)/| |g"; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $$data || status=1; \
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  >/dev/null || status=1; \
	$(PYTHON) scripts/coverage_report.py $(COV_BUILD)/merged.dat || status=1; \
	echo "coverage: annotated sources in $(COV_BUILD)/annotated, took $$(( $$(date +%s) - start )) s"; \
	exit $$status
