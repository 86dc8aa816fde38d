# SymbiYosys proofs under formal/

BUILD ?= build
PYTHON ?= python3
FORMAL_TIMEOUT ?= 1200
FORMAL_ALL ?= 0
FORMAL_JOBS ?= 0

.PHONY: formal

formal:
	@for tool in sby yosys yices-smt2 bitwuzla; do \
	  command -v $$tool >/dev/null || { echo "formal: missing tool $$tool"; exit 1; }; \
	done
	@TMPDIR=/tmp $(PYTHON) scripts/formal_run.py --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) --jobs $(FORMAL_JOBS) \
	  $(if $(filter 1,$(FORMAL_ALL)),--all-tasks)
