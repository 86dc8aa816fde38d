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
	fakeregfile_32x46.lib \
	fakeram_64x20.lib \
	fakeram7_256x256.lib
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

# Layout of the builds whole and of their units alone, with laypnr under OpenROAD-flow-scripts
# (make pnr and make pnr-units, outside CI). A unit is laid out through a wrapper that
# scripts/unit_wrapper.py writes at make time: it gives the unit the interfaces, types and
# parameters that the core gives it in one build, with every modport signal as a flat port.
# NAME_full and NAME_lite name the build. The lists run smallest first.
#
# The ingest's proof runs out whole, so its parts are also laid out and proved alone, and its
# own logic is proved with the parts as black boxes (make equiv-top-swr_ingest_BUILD)
INGEST_PARTS := swr_ingest_admit swr_ingest_walk swr_ingest_coef swr_ingest_cmul swr_ingest_out
SPLIT_UNITS := swr_ingest_full swr_ingest_lite

PNR_UNITS_FULL := swr_divider swr_ingest_walk swr_ingest_out swr_ingest_admit swr_ingest_coef \
	swr_ingest_cmul swr_fp_detect swr_cir_power swr_sched swr_rtt_avg swr_timebase swr_host \
	swr_refine swr_ingest swr_matcher swr_ifft
PNR_UNITS_LITE := swr_ingest_admit swr_sched swr_host swr_matcher swr_ingest swr_ifft

# AP-lite instantiates these exactly as AP-full does, so their AP-full layout serves both;
# the wrapper script fails if the two builds ever differ
PNR_UNITS_SHARED := swr_fp_detect swr_cir_power swr_timebase swr_refine $(filter-out swr_ingest_admit,$(INGEST_PARTS))

PNR_UNITS := $(addsuffix _full,$(PNR_UNITS_FULL)) $(addsuffix _lite,$(PNR_UNITS_LITE))
PNR_DIR := $(BUILD)/pnr
PNR_EXE ?= /usr/local/bin/laypnr
PNR_CORES ?= $(shell nproc)

# With clock gating the layout must keep and size the gates, which the platform bars
PNR_DONT_USE := $(if $(filter 1,$(SWR_CLOCK_GATING)),DONT_USE_CELLS="$(SYNTH_DONT_USE)")

PNR_BUILDS := swr_ftm_full swr_ftm_lite

# Libraries of each layout corner, as the layout flow reads them
PNR_WC_LIBS = $(shell $(MAKE) --no-print-directory -s -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=swr_ftm_lite print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
PNR_BC_LIBS = $(shell $(MAKE) --no-print-directory -s -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=swr_ftm_lite print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')

# pnr_checks(name, out): time the routed netlist with its parasitics at each corner, then
# count the unrouted nets of the final database
define pnr_checks
	base=$(2)/flow/results/asap7/$(1)/base; \
	for corner in WC BC; do \
	  libs="$(PNR_WC_LIBS)"; test $$corner = WC || libs="$(PNR_BC_LIBS)"; \
	  SWR_LIBS="$$libs" SWR_NETLIST=$$base/6_final.v SWR_TOP=$(1) SWR_SDC=$(CURDIR)/$(SYNTH_SDC) \
	    SWR_SPEF=$$base/6_final.spef SWR_CORNER=$$corner \
	    sta -no_init -no_splash -exit syn/corner_slack.tcl >$(2)/corner_$$corner.txt 2>&1 \
	    || echo "pnr $(1): corner $$corner timing failed, see $(2)/corner_$$corner.txt"; \
	done; \
	( cd $(2) && SWR_ODB=$$base/6_final.odb $(PNR_EXE) -no_init -no_splash -exit \
	    $(CURDIR)/syn/route_check.tcl ) >$(2)/route.txt 2>&1 \
	  || echo "pnr $(1): route check failed, see $(2)/route.txt"
endef

# Build, unit module and source list of a layout; a unit's list ends with its wrapper
unit_build = swr_ftm_$(lastword $(subst _, ,$(1)))
unit_module = $(patsubst %_full,%,$(patsubst %_lite,%,$(1)))
pnr_files = $(if $(filter $(1),$(PNR_BUILDS)),rtl/$(1).f,rtl/$(call unit_build,$(1)).f)
pnr_wrapper = $(if $(filter $(1),$(PNR_BUILDS)),,$(2)/$(1).sv)

# unit_wrap(name, out): write a unit's wrapper into out, then lint it as the builds are linted.
# Interface signals that only the unit's partner reads, and package constants of other units,
# are waived in scripts/unit_wrapper.vlt.
define unit_wrap
	$(PYTHON) scripts/unit_wrapper.py --build $(call unit_build,$(1)) --unit $(call unit_module,$(1)) \
	  --out $(2)/$(1).sv $(if $(filter $(call unit_module,$(1))_full,$(1)),$(if \
	  $(filter $(call unit_module,$(1)),$(PNR_UNITS_SHARED)),--same-as swr_ftm_lite)) || exit 1; \
	sources=$$($(FLIST) rtl/$(call unit_build,$(1)).f) || exit 1; sources=$$(echo $$sources); \
	{ verilator --lint-only -Wall rtl/lint.vlt scripts/unit_wrapper.vlt $$sources $(RAM_MODELS) \
	    $(2)/$(1).sv --top-module $(1) && \
	  slang -q $$sources $(RAM_MODELS) $(2)/$(1).sv --top $(1); } >$(2)/lint.log 2>&1 \
	  || { echo "pnr $(1): wrapper lint failed, see $(2)/lint.log"; cat $(2)/lint.log | head -n 20; exit 1; }; \
	echo "pnr $(1): wrapper linted"
endef

.PHONY: pnr pnr-units wrap-check $(addprefix pnr-,$(PNR_BUILDS) $(PNR_UNITS))

pnr: $(addprefix pnr-,$(PNR_BUILDS))

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# Synthesize from the same constraints, then lay out and check the finish report. A build
# and a wrapped unit are both synthesized flat.
$(addprefix pnr-,$(PNR_BUILDS) $(PNR_UNITS)): pnr-%:
	@out=$(abspath $(PNR_DIR))/$*; rm -rf $$out; mkdir -p $$out; \
	$(if $(filter $*,$(PNR_BUILDS)),,$(call unit_wrap,$*,$$out);) \
	files=$$($(FLIST) $(call pnr_files,$*)) || exit 1; files="$$(echo $$files) $(call pnr_wrapper,$*,$$out)"; \
	echo "pnr $*: synthesis"; \
	SWR_PRE_LAYOUT=1 gatesyn --run-record $$out/run.json tools/synth.tcl $* $$out $(SYNTH_SDC) \
	  "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" "" $(SYNTH_THREADS) "" $$files \
	  >$$out/synth.log 2>&1 \
	  || { echo "pnr $*: synthesis failed, see $$out/synth.log"; exit 1; }; \
	echo "pnr $*: layout"; start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$* VERILOG_FILES=$$out/$*.v SYNTH_NETLIST_FILES=$$out/$*.v \
	  OPENROAD_EXE=$(PNR_EXE) WORK_HOME=$$out/flow NUM_CORES=$(PNR_CORES) $(PNR_DONT_USE) >$$out/flow.log 2>&1 \
	  || { echo "pnr $*: flow failed, see $$out/flow.log"; tail -n 20 $$out/flow.log; exit 1; }; \
	echo "$$(( $$(date +%s) - start ))" >$$out/layout_seconds.txt; \
	echo "pnr $*: layout in $$(cat $$out/layout_seconds.txt) s"; \
	$(call pnr_checks,$*,$$out); \
	$(PYTHON) tools/pnr_report.py $* $$out/flow $$out

# Write and lint every unit wrapper, then compare its ports with the unit's black box in a
# reference of the build (every bit at the width that the core gives it) and with the unit's
# ports in the hierarchical netlist of make synth, which must have run. The ingest's parts are
# compared with their boxes in a reference of the ingest's wrapper, and with no netlist,
# because synthesis keeps no hierarchy inside a unit.
wrap-check:
	@status=0; for build in $(SYNTH_BUILDS); do \
	  out=$(abspath $(PNR_DIR))/wrap; mkdir -p $$out; \
	  files=$$($(FLIST) rtl/$$build.f) || exit 1; files=$$(echo $$files); \
	  boxes=""; for unit in $(SYNTH_UNITS); do \
	    case " $$files " in *"/$$unit.sv "*) boxes="$$boxes --blackbox $$unit";; esac; \
	  done; \
	  gatesyn ref --top $$build $(addprefix --lib ,$(SYNTH_LIBS)) $$boxes -o $$out/$$build.v $$files \
	    >$$out/$$build.log 2>&1 || { echo "wrap-check: no reference of $$build, see $$out/$$build.log"; exit 1; }; \
	done; \
	for split in $(SPLIT_UNITS); do \
	  out=$(abspath $(PNR_DIR))/wrap/parts_$$split; mkdir -p $$out; \
	  ( $(MAKE) --no-print-directory -s wrap-one-$$split WRAP_OUT=$$out ) || exit 1; \
	  files=$$($(FLIST) rtl/swr_ftm_$${split##*_}.f) || exit 1; files="$$(echo $$files) $$out/$$split.sv"; \
	  gatesyn ref --top $$split $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix --blackbox ,$(INGEST_PARTS)) \
	    -o $$out/$$split.v $$files >$$out/ref.log 2>&1 \
	    || { echo "wrap-check: no reference of $$split, see $$out/ref.log"; exit 1; }; \
	done; \
	for name in $(PNR_UNITS) $(addsuffix _lite,$(PNR_UNITS_SHARED)); do \
	  build=swr_ftm_$${name##*_}; out=$(abspath $(PNR_DIR))/wrap/$$name; mkdir -p $$out; \
	  boxes=$(abspath $(PNR_DIR))/wrap/$$build.v.boxes; \
	  netlist=$(SYNTH_DIR)/$$build/$$build.v; checks="--check-netlist $$netlist"; \
	  case " $(INGEST_PARTS) " in *" $${name%_*} "*) \
	    boxes=$(abspath $(PNR_DIR))/wrap/parts_swr_ingest_$${name##*_}/swr_ingest_$${name##*_}.v.boxes; checks="";; \
	  esac; \
	  test -z "$$checks" || test -f $$netlist || { echo "wrap-check: no netlist $$netlist, run make synth first"; exit 1; }; \
	  ( $(MAKE) --no-print-directory -s wrap-one-$$name WRAP_OUT=$$out ) || status=1; \
	  $(PYTHON) scripts/unit_wrapper.py --build $$build --unit $${name%_*} --out $$out/$$name.sv \
	    --check-boxes $$boxes $$checks || status=1; \
	done; exit $$status

wrap-one-%:
	@$(call unit_wrap,$*,$(WRAP_OUT))

# Equivalence of the synthesized and routed netlists with the RTL, after make pnr-NAME; a
# unit is proved through the wrapper that its layout used.
# EQUIV_WALL_S is each proof's budget; the whole run is stopped at twice that plus ten
# minutes for the reference. The job names the reset (EQUIV_RESET, held for
# EQUIV_RESET_CYCLES), without which the checker found no register match on a whole build.
EQUIV_WALL_S ?= 900
EQUIV_RESET ?= rst_n=0
EQUIV_RESET_CYCLES ?= 1
export EQCHECK_RESET := $(EQUIV_RESET)
export EQCHECK_RESET_CYCLES := $(EQUIV_RESET_CYCLES)

# EQUIV_PARALLEL=1 proves the synthesized and the routed netlist at once, for long budgets
EQUIV_PARALLEL ?= 0
export EQCHECK_PARALLEL := $(EQUIV_PARALLEL)

# Search threads of each proof (empty: the checker's default, which takes several cores)
EQUIV_THREADS ?=
export EQCHECK_THREADS := $(EQUIV_THREADS)

# chosen_after_reset lets the registers with no reset take any value after it (empty: the
# checker's default)
EQUIV_UNSET_REGISTERS ?=
export EQCHECK_UNSET_REGISTERS := $(EQUIV_UNSET_REGISTERS)

# golden_x of each proof: free holds the netlist to every value of an x of the RTL, dont_care
# lets an x take any value. The ingest's coefficient part takes dont_care, because its octant
# sine table leaves the entries past 128 open and the part's ports reach them. In the ingest
# the walk folds every octant index that it writes into 0 to 128.
EQUIV_GOLDEN_X ?= free
EQUIV_GOLDEN_X_swr_ingest_coef := dont_care
equiv_golden_x = $(or $(EQUIV_GOLDEN_X_$(call unit_module,$(1))),$(EQUIV_GOLDEN_X))

.PHONY: $(addprefix equiv-,$(PNR_BUILDS) $(PNR_UNITS))

$(addprefix equiv-,$(PNR_BUILDS) $(PNR_UNITS)): equiv-%:
	@out=$(abspath $(PNR_DIR))/$*; \
	files=$$($(FLIST) $(call pnr_files,$*)) || exit 1; files="$$(echo $$files) $(call pnr_wrapper,$*,$$out)"; \
	hints=""; test ! -d $$out/hints || hints=$$out/hints; \
	test -f $$out/flow/results/asap7/$*/base/6_final.v || { echo "eqcheck $*: no layout, run make pnr-$* first"; exit 1; }; \
	EQCHECK_GOLDEN_X=$(call equiv_golden_x,$*) EQCHECK_WALL_S=$(EQUIV_WALL_S) timeout $$(( 2 * $(EQUIV_WALL_S) + 600 )) \
	  tools/eqcheck.sh $* $$out/eqcheck "$(SYNTH_LIBS)" "$$hints" $$out/$*.v \
	  $$out/flow/results/asap7/$*/base/6_final.v -- $$files

# The top's own logic (swr_core and the build top outside the units, the averaging unit's
# sequential multiplier included): synthesize the build with every laid-out unit as a black
# box, then prove that netlist with the same boxes in the reference. Only the synthesized
# netlist is proved, because a layout of the glue alone would need an abstract of every unit.
# A split unit (equiv-top-swr_ingest_BUILD) is proved in the same way through its wrapper,
# with its parts as the boxes.
.PHONY: $(addprefix equiv-top-,$(SYNTH_BUILDS) $(SPLIT_UNITS))

$(addprefix equiv-top-,$(SYNTH_BUILDS) $(SPLIT_UNITS)): equiv-top-%:
	@out=$(abspath $(PNR_DIR))/top_$*; rm -rf $$out; mkdir -p $$out; \
	$(if $(filter $*,$(SYNTH_BUILDS)),,$(call unit_wrap,$*,$$out);) \
	files=$$($(FLIST) $(call pnr_files,$*)) || exit 1; files="$$(echo $$files) $(call pnr_wrapper,$*,$$out)"; \
	boxes=""; for unit in $(if $(filter $*,$(SYNTH_BUILDS)),$(SYNTH_UNITS),$(INGEST_PARTS)); do \
	  case " $$files " in *"/$$unit.sv "*) boxes="$$boxes $$unit";; esac; \
	done; \
	echo "equiv-top $*: synthesis with black boxes$$boxes"; \
	SWR_BOXES="$$boxes" SWR_PRE_LAYOUT=1 gatesyn --run-record $$out/run.json tools/synth.tcl $* $$out \
	  $(SYNTH_SDC) "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" "" $(SYNTH_THREADS) "" $$files >$$out/synth.log 2>&1 \
	  || { echo "equiv-top $*: synthesis failed, see $$out/synth.log"; exit 1; }; \
	hints=""; test ! -d $$out/hints || hints=$$out/hints; \
	EQCHECK_BOXES="$$boxes" EQCHECK_WALL_S=$(EQUIV_WALL_S) timeout $$(( $(EQUIV_WALL_S) + 600 )) \
	  tools/eqcheck.sh $* $$out/eqcheck "$(SYNTH_LIBS)" "$$hints" $$out/$*.v -- $$files

# Equivalence of a build's netlist from make synth alone, with one budget for the proof
.PHONY: $(addprefix equiv-synth-,$(SYNTH_BUILDS))

$(addprefix equiv-synth-,$(SYNTH_BUILDS)): equiv-synth-%:
	@out=$(abspath $(SYNTH_DIR))/$*; \
	test -f $$out/$*.v || { echo "eqcheck $*: no netlist $$out/$*.v, run make synth first"; exit 1; }; \
	files=$$($(FLIST) rtl/$*.f) || exit 1; \
	hints=""; test ! -d $$out/hints || hints=$$out/hints; \
	EQCHECK_WALL_S=$(EQUIV_WALL_S) timeout $$(( $(EQUIV_WALL_S) + 600 )) \
	  tools/eqcheck.sh $* $$out/eqcheck "$(SYNTH_LIBS)" "$$hints" $$out/$*.v -- $$files

# Time and summarize a finished layout again, after make pnr-NAME
$(addprefix pnr-report-,$(PNR_BUILDS) $(PNR_UNITS)): pnr-report-%:
	@out=$(abspath $(PNR_DIR))/$*; \
	test -d $$out/flow || { echo "pnr $*: no layout in $$out"; exit 1; }; \
	$(call pnr_checks,$*,$$out); \
	$(PYTHON) tools/pnr_report.py $* $$out/flow $$out

# Gate-level runs of a build's netlist (outside CI), both on Poppy: the reset from an unknown
# state in four states, then the responder exchange of the top-level suite from a random
# two-state start of the netlist (--two-state=random:SEED on the build's module), as silicon
# starts. Datapath registers have no reset, so a four-state start turns their x into unknown
# control where the RTL picks a branch. Verilator did not finish building a whole netlist in
# an hour. A test that runs past GATE_WALL_S fails. make gate takes the netlists of make
# synth, make gate-routed the final netlists of make pnr.
GATE_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := $(sort $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v))
GATE_WALL_S ?= 7200

# The final netlist leaves out the physical-only cells (tap, fill, decap). Add the platform's
# empty modules of them all the same, so that a netlist written with those cells also builds.
GATE_ROUTED_MODELS := $(GATE_CELL_MODELS) $(wildcard $(GATE_CELL_DIR)/empty.v)

# Seed 1 gives channels whose three measurements are all invalid, in the RTL as well, so the
# exchange would check no time
GATE_SEED ?= 2
gate_bench = tb_top_$(patsubst swr_ftm_%,%,$(1))
gate_files = dv/gate/files_$(patsubst swr_ftm_%,%,$(1)).f
gate_routed_netlist = $(abspath $(PNR_DIR))/$(1)/flow/results/asap7/$(1)/base/6_final.v

# gate_run(label, top, netlist, run folder, make target that writes the netlist, cell models)
define gate_run
	netlist=$(3); \
	test -f $$netlist || { echo "$(1) $(2): no netlist $$netlist, run make $(5) first"; exit 1; }; \
	test -n "$(GATE_CELL_MODELS)" || { echo "$(1) $(2): no cell models in $(GATE_CELL_DIR)"; exit 1; }; \
	echo "$(1) $(2): netlist $$netlist"; \
	status=0; \
	for test in gate_reset_from_unknown gate_responder_exchange; do \
	  start=$$(date +%s); \
	  states=""; test $$test = gate_reset_from_unknown || \
	    states="--two-state=random:$(GATE_SEED) --two-state-module $(2)"; \
	  echo "$(1) $(2): $$test$${states:+ ($$states)}"; \
	  COCOTB_TEST_FILTER=$$test timeout $(GATE_WALL_S) $(SIM_COCOTB) $(4)/$$test \
	    $(call gate_bench,$(2)) test_gate $(call gate_files,$(2)) $(GATE_SEED) -nospecify $$states $$netlist \
	    $(6); \
	  rc=$$?; \
	  test $$rc -ne 124 || echo "$(1) $(2): $$test stopped after $(GATE_WALL_S) s"; \
	  test $$rc -eq 0 || status=1; \
	  echo "$(1) $(2): $$test exit $$rc in $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status
endef

.PHONY: gate gate-routed $(addprefix gate-,$(SYNTH_BUILDS)) $(addprefix gate-routed-,$(PNR_BUILDS))

gate: $(addprefix gate-,$(SYNTH_BUILDS))

gate-routed: $(addprefix gate-routed-,$(PNR_BUILDS))

$(addprefix gate-,$(SYNTH_BUILDS)): gate-%:
	@$(call gate_run,gate,$*,$(abspath $(SYNTH_DIR))/$*/$*.v,$(BUILD)/gate/$*,synth,$(GATE_CELL_MODELS))

$(addprefix gate-routed-,$(PNR_BUILDS)): gate-routed-%:
	@$(call gate_run,gate-routed,$*,$(call gate_routed_netlist,$*),$(BUILD)/gate-routed/$*,pnr-$*,$(GATE_ROUTED_MODELS))
