# SymbiYosys proofs under formal/

BUILD ?= build
PYTHON ?= python3
FORMAL_TIMEOUT ?= 1200
FORMAL_ALL ?= 0

.PHONY: formal

formal:
	@command -v sby >/dev/null || { echo "formal: missing tool sby"; exit 1; }
	@TMPDIR=/tmp $(PYTHON) scripts/formal_run.py --build $(BUILD)/formal --timeout $(FORMAL_TIMEOUT) \
	  $(if $(filter 1,$(FORMAL_ALL)),--all-tasks)
