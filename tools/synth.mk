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
	fakeregfile_64x64.lib \
	fakeregfile_32x46.lib
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))

# Clock gating by synthesis (SWR_CLOCK_GATING=1) frees the ICG cells
SWR_CLOCK_GATING ?= 1
export SWR_CLOCK_GATING

# The platform's own dont-use list, so that layout sees the same cells
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* $(if $(filter 1,$(SWR_CLOCK_GATING)),,ICG*)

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
	  "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" "$$units" $(SYNTH_THREADS) "" $$files \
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
	  ( $(call synth_run,$$top) ) & \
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

# Layout unit by unit with laypnr under OpenROAD-flow-scripts (make pnr, outside CI)
PNR_UNITS ?= swr_fp_detect swr_divider swr_sched swr_timebase swr_cir_power swr_refine \
	swr_host swr_ingest swr_ifft swr_matcher swr_rtt_avg

# Reduced sizes for the units over 40,000 cells at full size
PNR_PARAMS_swr_ifft := LOG2N_MAX=7
PNR_PARAMS_swr_matcher := NUM_SESSIONS=64 HAS_INITIATOR=0
PNR_DIR := $(BUILD)/pnr
PNR_EXE ?= /usr/local/bin/laypnr
PNR_CORES ?= $(shell nproc)

# With clock gating the layout must keep and size the gates, which the platform bars
PNR_DONT_USE := $(if $(filter 1,$(SWR_CLOCK_GATING)),DONT_USE_CELLS="$(SYNTH_DONT_USE)")

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))

# Synthesize the unit alone from the same constraints, then lay it out and check the finish report
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@out=$(abspath $(PNR_DIR))/$*; rm -rf $$out; mkdir -p $$out; \
	files=$$($(FLIST) rtl/swr_ftm_full.f) || exit 1; files=$$(echo $$files); \
	echo "pnr $*: synthesis $(PNR_PARAMS_$*)"; \
	SWR_PRE_LAYOUT=1 gatesyn --run-record $$out/run.json tools/synth.tcl $* $$out $(SYNTH_SDC) \
	  "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" "$*" $(SYNTH_THREADS) "$(PNR_PARAMS_$*)" $$files \
	  >$$out/synth.log 2>&1 \
	  || { echo "pnr $*: synthesis failed, see $$out/synth.log"; exit 1; }; \
	echo "pnr $*: layout"; start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$* VERILOG_FILES=$$out/$*.v SYNTH_NETLIST_FILES=$$out/$*.v \
	  OPENROAD_EXE=$(PNR_EXE) WORK_HOME=$$out/flow NUM_CORES=$(PNR_CORES) $(PNR_DONT_USE) >$$out/flow.log 2>&1 \
	  || { echo "pnr $*: flow failed, see $$out/flow.log"; tail -n 20 $$out/flow.log; exit 1; }; \
	reports=$$out/flow/reports/asap7/$*/base; \
	echo "pnr $*: layout in $$(( $$(date +%s) - start )) s"; \
	grep -E "^(tns max|worst slack max|setup violation count|hold violation count|max slew violation count|max cap violation count)" \
	  $$reports/6_finish.rpt | sed "s/^/pnr $*: /"; \
	test -f $$out/flow/results/asap7/$*/base/6_final.gds || { echo "pnr $*: no GDS"; exit 1; }; \
	test ! -s $$reports/5_route_drc.rpt || { echo "pnr $*: router DRC violations in $$reports/5_route_drc.rpt"; exit 1; }; \
	grep -q "^setup violation count 0$$" $$reports/6_finish.rpt || { echo "pnr $*: setup violations"; exit 1; }; \
	grep -q "^hold violation count 0$$" $$reports/6_finish.rpt || { echo "pnr $*: hold violations"; exit 1; }; \
	echo "pnr $*: passed"

# Equivalence of a unit's synthesized and routed netlists with its RTL, after make pnr-UNIT
.PHONY: $(addprefix eqcheck-,$(PNR_UNITS))

$(addprefix eqcheck-,$(PNR_UNITS)): eqcheck-%:
	@out=$(abspath $(PNR_DIR))/$*; \
	test -z "$(PNR_PARAMS_$*)" || { echo "eqcheck $*: reduced sizes are not supported"; exit 1; }; \
	files=$$($(FLIST) rtl/swr_ftm_full.f) || exit 1; \
	hints=""; test ! -d $$out/hints || hints=$$out/hints; \
	tools/eqcheck.sh $* $$out/eqcheck "$(SYNTH_LIBS)" "$$hints" $$out/$*.v \
	  $$out/flow/results/asap7/$*/base/6_final.v -- $$files
