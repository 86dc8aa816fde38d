# Synthesis of both builds with gatesyn (make synth)

FLOW_HOME ?= /opt/orfs/flow
BUILD ?= build
FLIST ?= $(PYTHON) scripts/flist.py
PYTHON ?= python3

SYNTH_BUILDS := swr_ftm_full swr_ftm_lite
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/constraints.sdc

# Two builds run at once on eight cores
SYNTH_THREADS ?= 4

# Slow-corner RVT cells, then the macros that the RAM wrappers instantiate
SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS := \
	fakeram_512x8.lib \
	fakeram_256x64.lib \
	fakeram_256x128.lib \
	fakeram7_256x32.lib \
	fakeram7_128x64.lib \
	fakeregfile_128x64.lib \
	fakeregfile_64x64.lib
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))

# The platform's own dont-use list, so that layout sees the same cells
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Unit modules kept as one level of hierarchy each
SYNTH_UNITS := swr_timebase swr_ingest swr_ifft swr_cir_power swr_fp_detect \
	swr_refine swr_divider swr_sched swr_matcher swr_rtt_avg swr_host

# synth_run(top): one build into $(SYNTH_DIR)/top, then its reports
define synth_run
	out=$(SYNTH_DIR)/$(1); rm -rf $$out; mkdir -p $$out; \
	files=$$($(FLIST) rtl/$(1).f) || exit 1; files=$$(echo $$files); \
	units=""; for unit in $(SYNTH_UNITS); do \
	  case " $$files " in *"/$$unit.sv "*) units="$$units $$unit";; esac; \
	done; \
	echo "synth $(1): units$$units"; \
	start=$$(date +%s); \
	SWR_PRE_LAYOUT=1 gatesyn --run-record $$out/run.json tools/synth.tcl $(1) $$out $(SYNTH_SDC) \
	  "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" "$$units" $(SYNTH_THREADS) $$files \
	  >$$out/synth.log 2>&1; \
	status=$$?; \
	echo "$$(( $$(date +%s) - start ))" >$$out/elapsed.txt; \
	if [ $$status -ne 0 ]; then \
	  echo "synth $(1): synthesis exit $$status, see $$out/synth.log"; \
	  grep -E "ERROR" $$out/synth.log | head -n 20; \
	  exit 1; \
	fi; \
	$(PYTHON) tools/synth_report.py $$out $(1) $$units
endef

.PHONY: synth $(addprefix synth-,$(SYNTH_BUILDS))

synth:
	@test -d $(SYNTH_LIB_DIR) || { echo "synth: no ASAP7 libraries in $(SYNTH_LIB_DIR)"; exit 1; }
	@start=$$(date +%s); pids=""; \
	for top in $(SYNTH_BUILDS); do \
	  $(MAKE) --no-print-directory $(foreach file,$(MAKEFILE_LIST),-f $(file)) synth-$$top & \
	  pids="$$pids $$!"; \
	done; \
	status=0; for pid in $$pids; do wait $$pid || status=1; done; \
	echo "synth: both builds in $$(( $$(date +%s) - start )) s"; \
	for top in $(SYNTH_BUILDS); do \
	  test -f $(SYNTH_DIR)/$$top/summary.txt && cat $(SYNTH_DIR)/$$top/summary.txt; \
	done; \
	exit $$status

$(addprefix synth-,$(SYNTH_BUILDS)): synth-%:
	@$(call synth_run,$*)
