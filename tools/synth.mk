SYN_DIR := $(BUILD)/synth
PNR_DIR := $(abspath $(SYN_DIR)/pnr)
EQ_DIR := $(abspath $(SYN_DIR)/equivalence)
GATE_DIR := $(SYN_DIR)/gate
SYN_THREADS ?= 2
PNR_CORES ?= 3
EQ_BUDGET_S ?= 3000
EQ_THREADS ?= 2
empty :=
space := $(empty) $(empty)
comma := ,
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
ASAP7_SS_LIBS := $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB)/fakeram*.lib $(ASAP7_LIB)/fakeregfile*.lib))

# UNITS
# Every unit is synthesized alone at UL64 sizes, from the same constraints as the top. The MAC,
# Jacobi and eigenvector arrays and the tracking transform are synthesized as their shell
# (sequencing, exchange, scheduler, drain and RAMs) with the repeated element as a black box, and
# each element on its own. The top is synthesized as glue, with the units as black boxes.
UNITS_ARRAY_ELEMENTS := cm_mac_cell cm_mac_row cm_mac_col cm_jacobi_diag cm_jacobi_proc_pair cm_jacobi_proc cm_eigvec_proc \
  cm_track_mac cm_track_group
UNITS_WHOLE := cm_control cm_timing cm_ingress cm_egress cm_report_axi cm_job_seq \
  cm_normalizer cm_cov_store cm_subspace_sel cm_weight_store
UNITS_SHELL := cm_mac_array cm_jacobi_array cm_eigvec_array cm_track
UNITS_ul64 := $(UNITS_WHOLE) $(UNITS_SHELL) $(UNITS_ARRAY_ELEMENTS) cm_top

# The TRX64 set holds the downlink units and the units whose logic changes with TRX_EN, with the
# top glue. The MAC array shell keeps its elements as black boxes, as at UL64.
UNITS_trx64 := cm_dl_ingress cm_dl_egress cm_weight_store cm_timing cm_control cm_mac_col cm_mac_array cm_top

# Top parameters that each unit takes from the build, and fixed ones
UNIT_TAKES_cm_control := N_ANT N_BEAM TRX_EN
UNIT_TAKES_cm_timing := TRX_EN
UNIT_TAKES_cm_ingress := N_ANT
UNIT_TAKES_cm_egress := N_BEAM
UNIT_TAKES_cm_report_axi := N_ANT
UNIT_TAKES_cm_job_seq := N_ANT
UNIT_TAKES_cm_normalizer := N_ANT
UNIT_TAKES_cm_cov_store := N_ANT
UNIT_TAKES_cm_subspace_sel := N_ANT N_BEAM
UNIT_TAKES_cm_weight_store := N_ANT N_BEAM TRX_EN
UNIT_TAKES_cm_dl_ingress := N_BEAM
UNIT_TAKES_cm_dl_egress := N_ANT
UNIT_TAKES_cm_mac_array := N_ANT N_BEAM TRX_EN
UNIT_TAKES_cm_jacobi_array := N_ANT
UNIT_TAKES_cm_eigvec_array := N_ANT
UNIT_TAKES_cm_track := N_ANT
UNIT_TAKES_cm_track_group := N_ANT
UNIT_TAKES_cm_mac_cell := N_ANT
UNIT_TAKES_cm_mac_col := N_BEAM
UNIT_TAKES_cm_top := N_ANT N_BEAM TRX_EN
UNIT_FIXED_cm_control := N_ALARM_SRC=10 N_QUIET=15
UNIT_FIXED_cm_mac_cell = ROW=$(UNIT_LAST_ROW_$(1)) COL=$(UNIT_LAST_COL_$(1))
UNIT_FIXED_cm_jacobi_proc := ROW_BLOCK=0 COL_BLOCK=1
UNIT_FIXED_cm_eigvec_proc := ROW_BLOCK=0 COL_BLOCK=1
UNIT_FIXED_cm_track_group := GROUP=1
UNIT_N_COL_ul64 := 32
UNIT_N_COL_ul16 := 8
UNIT_LAST_ROW_ul64 := 15
UNIT_LAST_ROW_ul16 := 3
UNIT_LAST_COL_ul64 := 31
UNIT_LAST_COL_ul16 := 7
UNIT_FIXED_cm_mac_row = N_COL=$(UNIT_N_COL_$(1))

UNIT_BOXES_cm_mac_array := cm_mac_cell cm_mac_row cm_mac_col
UNIT_BOXES_cm_jacobi_array := cm_jacobi_proc cm_jacobi_proc_pair
UNIT_BOXES_cm_eigvec_array := cm_eigvec_proc
UNIT_BOXES_cm_track := cm_track_mac
UNIT_BOXES_cm_top := $(UNITS_WHOLE) $(UNITS_SHELL)
UNIT_BOXES_cm_top_trx64 := cm_dl_ingress cm_dl_egress

# $(1) unit, $(2) build
UNIT_PARAMS = $(foreach param,$(PARAMS_$(2)),$(if $(filter $(firstword $(subst =, ,$(param))),$(UNIT_TAKES_$(1))),$(param))) \
  $(call UNIT_FIXED_$(1),$(2))
# Black boxes apply to the UL64 and TRX64 runs, and to the top glue of every build. The UL16 and
# TRX16 units for layout are synthesized whole.
UNIT_BOXES = $(if $(filter ul64 trx64,$(2))$(filter cm_top,$(1)),$(UNIT_BOXES_$(1)) $(UNIT_BOXES_$(1)_$(2)))
UNIT_WORDS = $(call UNIT_PARAMS,$(1),$(2)) $(UNIT_BOXES)

.PHONY: synth synth-report synth-ul16 synth-ul64 synth-trx64 synth-ul16-units synth-trx16-units pnr pnr-report \
  equivalence gate-reset gate-test

RTL_SOURCES = $(shell cat $(RTL_F))
.PRECIOUS: $(SYN_DIR)/ul64/%/netlist.v $(SYN_DIR)/trx64/%/netlist.v $(SYN_DIR)/ul16/%/netlist.v \
  $(SYN_DIR)/trx16/%/netlist.v
SYN_INPUTS = $(RTL_SOURCES) syn/cm_top.sdc tools/syn_cm_top.tcl

# SYNTHESIS
# A unit fails where its run relaxed the clock to reach a path (FLOW-042) or where the written
# netlist misses setup. Worst slack is that of the netlist timed alone; the estimate after
# buffering is the figure of FLOW-040.
# $(1) build, $(2) units
define SYNTH_TABLE
status=0; \
printf '%-20s %9s %9s %11s %8s %9s  %s\n' unit cells "slack ps" "tns ps" estimate "reset ps" "worst data path"; \
for unit in $(2); do \
  dir=$(SYN_DIR)/$(1)/$$unit; \
  cells=$$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells.*/\1/p' $$dir/gatesyn.log 2>/dev/null | head -1); \
  estimate=$$(sed -n 's/.*\[FLOW-040\].* met with \([0-9.]*\) ps.*/\1/p; s/.*\[FLOW-040\].* missed by \([0-9.]*\) ps.*/-\1/p' \
    $$dir/gatesyn.log 2>/dev/null | head -1); \
  read -r slack tns path <<< "$$(awk '/^setup data worst_slack/ {print $$4, $$6, $$10 "->" $$12}' $$dir/sta.rpt 2>/dev/null)"; \
  reset=$$(awk '/^setup reset worst_slack/ {print $$4}' $$dir/sta.rpt 2>/dev/null); \
  flag=""; \
  if grep -q "FLOW-042" $$dir/gatesyn.log 2>/dev/null; then flag="RELAXED"; status=1; fi; \
  if ! [[ "$$slack" =~ ^-?[0-9.]+$$ ]] || [ -z "$$cells" ]; then flag="$$flag NOREPORT"; status=1; \
  elif awk -v s=$$slack 'BEGIN {exit !(s < 0)}'; then flag="$$flag FAIL"; status=1; fi; \
  printf '%-20s %9s %9s %11s %8s %9s  %s %s\n' $$unit "$$cells" "$$slack" "$$tns" "$$estimate" "$$reset" "$$path" "$$flag"; \
done; [ $$status -eq 0 ]
endef

synth: synth-ul64 synth-trx64
	@$(call SYNTH_TABLE,ul64,$(UNITS_ul64)); ul64_status=$$?; \
	  $(call SYNTH_TABLE,trx64,$(UNITS_trx64)) && [ $$ul64_status -eq 0 ]

# The table alone, for units synthesized by their own targets
SYNTH_BUILD ?= ul64
SYNTH_UNITS ?= $(UNITS_$(SYNTH_BUILD))

synth-report:
	@$(call SYNTH_TABLE,$(SYNTH_BUILD),$(SYNTH_UNITS))

synth-ul64: $(foreach unit,$(UNITS_ul64),$(SYN_DIR)/ul64/$(unit)/sta.rpt)
synth-trx64: $(foreach unit,$(UNITS_trx64),$(SYN_DIR)/trx64/$(unit)/sta.rpt)
synth-ul16-units: $(foreach unit,$(PNR_UNITS),$(SYN_DIR)/ul16/$(unit)/netlist.v)
synth-trx16-units: $(foreach unit,$(PNR_UNITS_trx16),$(SYN_DIR)/trx16/$(unit)/netlist.v)

# A shell and the top glue are built with the timing models of their black boxes (ASSEMBLED
# TIMING below), so they follow the models of their elements and units.
.SECONDEXPANSION:
$(SYN_DIR)/ul64/%/netlist.v: $(SYN_INPUTS) $$(call BOX_MODELS,$$*,ul64)
	$(call SYNTH_UNIT,$*,ul64)

$(SYN_DIR)/trx64/%/netlist.v: $(SYN_INPUTS) $$(call BOX_MODELS,$$*,trx64)
	$(call SYNTH_UNIT,$*,trx64)

$(SYN_DIR)/ul16/%/netlist.v: $(SYN_INPUTS) $$(call BOX_MODELS,$$*,ul16)
	$(call SYNTH_UNIT,$*,ul16)

$(SYN_DIR)/trx16/%/netlist.v: $(SYN_INPUTS) $$(call BOX_MODELS,$$*,trx16)
	$(call SYNTH_UNIT,$*,trx16)

# $(1) unit, $(2) build
define SYNTH_UNIT
@mkdir -p $(@D)
DESIGN_NAME=$(1) SYN_THREADS=$(SYN_THREADS) SYN_BOX_MODELS="$(call BOX_MODELS,$(1),$(2))" gatesyn tools/syn_cm_top.tcl $(@D) $(RTL_F) $(1) \
  $(call UNIT_WORDS,$(1),$(2)) > $(@D)/gatesyn.log 2>&1
endef

$(SYN_DIR)/ul64/%/sta.rpt: $(SYN_DIR)/ul64/%/netlist.v syn/time_netlist.tcl
	$(TIME_NETLIST)

$(SYN_DIR)/trx64/%/sta.rpt: $(SYN_DIR)/trx64/%/netlist.v syn/time_netlist.tcl
	$(TIME_NETLIST)

$(SYN_DIR)/ul16/%/sta.rpt: $(SYN_DIR)/ul16/%/netlist.v syn/time_netlist.tcl
	$(TIME_NETLIST)

$(SYN_DIR)/trx16/%/sta.rpt: $(SYN_DIR)/trx16/%/netlist.v syn/time_netlist.tcl
	$(TIME_NETLIST)

# The netlist reader of OpenSTA takes no parameters on instances, which only the black boxes of
# the array shells and the top glue carry. Paths through a black box are not timed.
STRIP_PARAMETERS := perl -pe 's/^(\s*\w+) \#\((?:[^()]|\((?:[^()])*\))*\) /$$1 /'

define TIME_NETLIST
@$(STRIP_PARAMETERS) $< > $(@D)/netlist_sta.v
@DESIGN_NAME=$* TIME_NETLIST=$(@D)/netlist_sta.v TIME_SDC=syn/cm_top.sdc TIME_REPORT=$@ \
	  TIME_LIBS="$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)" sta -threads $(SYN_THREADS) -no_splash -exit syn/time_netlist.tcl > $(@D)/sta.log 2>&1
endef

# Whole UL16 design, for the gate-level tests
synth-ul16: $(SYN_DIR)/ul16/cm_top_whole/netlist.v

$(SYN_DIR)/ul16/cm_top_whole/netlist.v: $(SYN_INPUTS)
	@mkdir -p $(@D)
	DESIGN_NAME=cm_top SYN_THREADS=$(SYN_THREADS) gatesyn tools/syn_cm_top.tcl $(@D) $(RTL_F) cm_top $(PARAMS_ul16) \
	  > $(@D)/gatesyn.log 2>&1

# WHOLE UL16 TIMING
# The whole UL16 netlist is timed as one design from the top's constraints, so that paths from one
# unit through another into a third are timed against the period. Besides sta.rpt it writes the
# worst 50 data paths (worst_paths.rpt) and the worst path of each pair of units (unit_pairs.rpt).
# The target fails on a negative data setup or hold slack. Recovery and removal are reported but
# not judged, because the reset net has no buffer tree before layout.
TOP_TIMING_DIR := $(SYN_DIR)/ul16/cm_top_whole
TOP_TIMING_REPORTS := $(addprefix $(TOP_TIMING_DIR)/,sta.rpt worst_paths.rpt unit_pairs.rpt)

.PHONY: timing-ul16
timing-ul16: $(TOP_TIMING_REPORTS)
	@sed -n '/^setup\|^hold/p' $(TOP_TIMING_DIR)/sta.rpt
	@echo
	@cat $(TOP_TIMING_DIR)/unit_pairs.rpt $(TOP_TIMING_DIR)/worst_paths.rpt
	@awk '/^(setup|hold) data worst_slack/ {seen++; if ($$4 !~ /^-?[0-9.]+$$/ || $$4 < 0) bad = 1} \
	  END {exit bad || seen != 2}' $(TOP_TIMING_DIR)/sta.rpt

$(TOP_TIMING_REPORTS) &: $(TOP_TIMING_DIR)/netlist.v syn/cm_top.sdc syn/time_netlist.tcl syn/time_top.tcl
	@DESIGN_NAME=cm_top TIME_NETLIST=$< TIME_SDC=syn/cm_top.sdc TIME_REPORT=$(TOP_TIMING_DIR)/sta.rpt \
	  TIME_PATHS=$(TOP_TIMING_DIR)/worst_paths.rpt TIME_UNITS=$(TOP_TIMING_DIR)/unit_pairs.rpt \
	  TIME_LIBS="$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)" sta -threads $(SYN_THREADS) -no_splash -exit syn/time_top.tcl \
	  > $(TOP_TIMING_DIR)/sta.log 2>&1 || { rm -f $(TOP_TIMING_REPORTS); exit 1; }

# ASSEMBLED TIMING
# Each unit's netlist gives a timing model of its ports (model.lib), which model_check.tcl checks
# against the netlist. An array shell is timed with its elements' models and the top glue with
# the models of every unit, so that a path from a register of one unit through others into a
# register of the next is timed against the period however many units it passes. Every net on a
# unit's port carries 10% of the period as wire, for setup. A unit that a build does not
# synthesize itself comes from UL64, whose parameters it shares.
ASSEMBLY_WIRE_PS := 271.3
MODEL_TOL_PS := 50
# A unit or shell tabulates only its paths with less slack than this, and the top every path.
ASSEMBLY_WINDOW_PS := 1000
ASSEMBLED_BUILDS := ul64 trx64
ASSEMBLED_SHELLS_ul64 := cm_mac_array cm_jacobi_array cm_eigvec_array cm_track
ASSEMBLED_SHELLS_trx64 := cm_mac_array
ASSEMBLED_SHELLS_ul16 :=

# $(1) unit, $(2) build
MODEL_BUILD = $(if $(filter ul64 trx64,$(2)),$(if $(filter $(1),$(UNITS_$(2))),$(2),ul64),$(2))
MODEL_LIB = $(SYN_DIR)/$(call MODEL_BUILD,$(1),$(2))/$(1)/model.lib
BOX_MODELS = $(foreach box,$(UNIT_BOXES),$(call MODEL_LIB,$(box),$(2)))
# $(1) build/unit
BOX_MODELS_OF = $(call BOX_MODELS,$(lastword $(subst /, ,$(1))),$(firstword $(subst /, ,$(1))))

# $(1) build, the models and reports that assembled timing reads
ASSEMBLED_MODELS = $(sort $(foreach unit,$(UNIT_BOXES_cm_top) $(UNIT_BOXES_cm_top_$(1)),$(call MODEL_LIB,$(unit),$(1)) \
  $(foreach box,$(call UNIT_BOXES,$(unit),$(1)),$(call MODEL_LIB,$(box),$(1)))))
ASSEMBLED_INPUTS = $(SYN_DIR)/$(1)/cm_top/assembly.rpt $(ASSEMBLED_MODELS) \
  $(patsubst %/model.lib,%/model_check.rpt,$(ASSEMBLED_MODELS))

# A model made only on the way to its check or to an assembly report would otherwise be deleted
# as an intermediate file, and remade on the next run. Unlike .PRECIOUS, this still deletes a
# model whose run is interrupted.
.NOTINTERMEDIATE: $(SYN_DIR)/%/model.lib
$(SYN_DIR)/%/model.lib: $(SYN_DIR)/%/netlist.v $$(call BOX_MODELS_OF,$$*) syn/assemble.tcl
	$(call ASSEMBLE,$*,$(@D)/model.lib)

# A check that finds a mismatch keeps its report, which the table reads and fails on.
$(SYN_DIR)/%/model_check.rpt: $(SYN_DIR)/%/model.lib syn/model_check.tcl
	@rm -f $@
	@DESIGN_NAME=$(notdir $*) TIME_LIBS="$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)" TIME_SDC=syn/cm_top.sdc \
	  TIME_WORK=$(@D)/assembly TIME_MODEL=$< TIME_MODEL_TOL=$(MODEL_TOL_PS) TIME_MODEL_CHECK=$@ \
	  sta -no_splash -exit syn/model_check.tcl > $(@D)/model_check.log 2>&1 || { rm -f $@; exit 1; }
	@grep -q '^model_check .* mismatches 0 ' $@ || { tail -1 $@; exit 1; }

$(SYN_DIR)/%/cm_top/assembly.rpt: $(SYN_DIR)/%/cm_top/netlist.v $$(call BOX_MODELS_OF,$$*/cm_top) syn/assemble.tcl
	$(call ASSEMBLE,$*/cm_top,)

# $(1) build/unit, $(2) model to write or empty. The reports go in the unit's folder.
define ASSEMBLE
@$(STRIP_PARAMETERS) $(SYN_DIR)/$(1)/netlist.v > $(SYN_DIR)/$(1)/netlist_model.v
@rm -f $(SYN_DIR)/$(1)/assembly.rpt
@echo "assembly $(1)"
@DESIGN_NAME=$(notdir $(1)) TIME_NETLIST=$(SYN_DIR)/$(1)/netlist_model.v \
  TIME_LIBS="$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)" TIME_MODELS="$(call BOX_MODELS_OF,$(1))" TIME_SDC=syn/cm_top.sdc \
  TIME_WIRE=$(ASSEMBLY_WIRE_PS) TIME_MODEL_TOL=$(MODEL_TOL_PS) TIME_REPORT=$(SYN_DIR)/$(1)/assembly.rpt \
  TIME_PAIRS=$(SYN_DIR)/$(1)/pairs.rpt TIME_WORK=$(SYN_DIR)/$(1)/assembly $(if $(2),TIME_MODEL_OUT=$(2)) \
  TIME_WINDOW=$(if $(filter cm_top,$(notdir $(1))),,$(ASSEMBLY_WINDOW_PS)) \
  sta -threads $(SYN_THREADS) -no_splash -exit syn/assemble.tcl > $(SYN_DIR)/$(1)/assembly.log 2>&1 \
  || { rm -f $(SYN_DIR)/$(1)/assembly.rpt $(2); exit 1; }
@test -s $(SYN_DIR)/$(1)/assembly.rpt || { echo "$(1): no assembly report"; rm -f $(2); exit 1; }
endef

# The table of an assembled build: every model's check, then each shell with its elements and the
# top with its units. A design fails on a negative data setup slack, or margin where the path
# passes unit models, and on a missing or unparsed line. A report made with another wire or
# tolerance than ASSEMBLY_WIRE_PS and MODEL_TOL_PS is stale and fails, because a change of either
# does not remake it. Hold is listed and not judged, because a model keeps one clock-to-output
# delay per output, the longest.
# $(1) build
define ASSEMBLED_TABLE
status=0; \
printf '%-34s %11s %11s %11s  %s\n' model "setup +ps" "setup -ps" "hold +ps" "ports checked"; \
for lib in $(call ASSEMBLED_MODELS,$(1)); do \
  check=$$(dirname $$lib)/model_check.rpt; \
  read -r checked mismatches optimism pessimism hold tolerance <<< "$$(awk '/^model_check / { \
    for (i = 2; i < NF; i++) value[$$i] = $$(i + 1); \
    count = split("setup_checked mismatches setup_optimism setup_pessimism hold_optimism tolerance", keys); \
    for (k = 1; k <= count; k++) printf "%s ", (keys[k] in value) ? value[keys[k]] : "-"}' $$check 2>/dev/null)"; \
  flag=""; \
  if ! [[ "$$checked" =~ ^[1-9][0-9]*$$ && "$$mismatches" =~ ^[0-9]+$$ && "$$optimism" =~ ^[0-9.]+$$ ]]; then \
    flag=NOREPORT; status=1; \
  elif ! awk -v t="$$tolerance" 'BEGIN {exit !(t != "-" && t == $(MODEL_TOL_PS))}'; then flag=STALE; status=1; \
  elif [ "$$mismatches" -ne 0 ]; then flag=FAIL; status=1; fi; \
  printf '%-34s %11s %11s %11s  %s %s\n' $${lib#$(SYN_DIR)/} "$$optimism" "$$pessimism" "$$hold" "$$checked" "$$flag"; \
done; \
echo; \
printf '%-24s %7s %9s %9s %9s %9s  %s\n' design units "setup ps" "margin ps" "hold ps" "reset ps" "worst setup path"; \
for unit in $(ASSEMBLED_SHELLS_$(1)) cm_top; do \
  report=$(SYN_DIR)/$(1)/$$unit/assembly.rpt; \
  read -r units wire <<< "$$(awk '/^units / {print $$2, $$4}' $$report 2>/dev/null)"; \
  tolerance=$$(awk '/^setup data worst_margin/ {print $$8}' $$report 2>/dev/null); \
  read -r slack path <<< "$$(awk '/^setup data worst_slack/ {print $$4, $$8 "->" $$10}' $$report 2>/dev/null)"; \
  margin=$$(awk '/^setup data worst_margin/ {print $$4}' $$report 2>/dev/null); \
  hold=$$(awk '/^hold data worst_slack/ {print $$4}' $$report 2>/dev/null); \
  reset=$$(awk '/^setup reset worst_slack/ {print $$4}' $$report 2>/dev/null); \
  flag=""; \
  if ! [[ "$$slack" =~ ^-?[0-9.]+$$ && "$$margin" =~ ^-?[0-9.]+$$ && "$$units" =~ ^[1-9][0-9]*$$ ]]; then \
    flag=NOREPORT; status=1; \
  elif ! awk -v w="$$wire" -v t="$$tolerance" \
    'BEGIN {exit !(w != "" && t != "" && w == $(ASSEMBLY_WIRE_PS) && t == $(MODEL_TOL_PS))}'; then \
    flag=STALE; status=1; \
  elif awk -v s=$$slack -v m=$$margin 'BEGIN {exit !(s < 0 || m < 0)}'; then flag=FAIL; status=1; fi; \
  printf '%-24s %7s %9s %9s %9s %9s  %s %s\n' $(1)/$$unit "$$units" "$$slack" "$$margin" "$$hold" "$$reset" "$$path" "$$flag"; \
done; [ $$status -eq 0 ]
endef

.PHONY: timing-assembled $(addprefix timing-assembled-,$(ASSEMBLED_BUILDS) ul16)
timing-assembled: $(foreach build,$(ASSEMBLED_BUILDS),$(call ASSEMBLED_INPUTS,$(build)))
	@status=0; for build in $(ASSEMBLED_BUILDS); do \
	  $(MAKE) --no-print-directory timing-assembled-$$build || status=1; echo; done; exit $$status

$(addprefix timing-assembled-,$(ASSEMBLED_BUILDS) ul16): timing-assembled-%: $$(call ASSEMBLED_INPUTS,%)
	@echo "$* assembled from unit models, $(ASSEMBLY_WIRE_PS) ps of wire on unit nets"
	@$(call ASSEMBLED_TABLE,$*)
	@echo
	@cat $(SYN_DIR)/$*/cm_top/pairs.rpt

# LAYOUT
# Every UL16 unit and the TRX16 downlink set are laid out alone from syn/config.mk, with the unit
# named by PNR_UNIT and its build by PNR_BUILD. The netlist and constraints go in as the flow's
# synthesis results, so that no stage is redone. The Jacobi and eigenvector arrays are laid out as
# their repeated processors, and the tracking transform whole.
PNR_UNITS := cm_control cm_timing cm_job_seq cm_report_axi cm_egress cm_ingress \
  cm_normalizer cm_weight_store cm_subspace_sel cm_cov_store cm_mac_array cm_jacobi_proc_pair \
  cm_eigvec_proc cm_jacobi_proc cm_track
PARAMS_trx16 := N_ANT=16 N_BEAM=4 TRX_EN=1
PNR_UNITS_trx16 := cm_dl_ingress cm_dl_egress cm_weight_store cm_mac_array

# A layout is named BUILD/UNIT, in the table and below PNR_DIR
PNR_LAYOUTS := $(addprefix ul16/,$(PNR_UNITS)) $(addprefix trx16/,$(PNR_UNITS_trx16))

# $(1) unit, $(2) build
pnr_results = $(PNR_DIR)/$(2)/$(1)/results/asap7/$(1)_$(2)/base

# The flow's stages run one after another. Under a parallel make it would look for the constraint files that
# a stage writes before that stage has run, and under -k it would go on past a failed stage.
ORFS_MAKE = $(MAKE) -j1 --no-keep-going --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PNR_UNIT=$(1) PNR_BUILD=$(2) WORK_HOME=$(PNR_DIR)/$(2)/$(1) \
  NUM_CORES=$(PNR_CORES) OPENROAD_EXE=$(PNR_EXE) POST_SYNTH_TCL=$(CURDIR)/tools/pnr_align_clocks.tcl \
  -o $(call pnr_results,$(1),$(2))/1_2_yosys.v -o $(call pnr_results,$(1),$(2))/1_2_yosys.sdc

# Every layout runs to its end even where another fails, and the table decides the result. A
# layout whose flow stopped has no exit code of 0 in BUILD/UNIT.rc, which the table refuses. The
# old codes are removed first, so that a unit whose synthesis fails is not passed on an old layout.
pnr:
	@rm -f $(foreach layout,$(PNR_LAYOUTS),$(PNR_DIR)/$(layout).rc)
	@$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) \
	  $(addprefix pnr-trx16-,$(PNR_UNITS_trx16)) || true
	@python3 syn/layout_report.py $(PNR_DIR) $(PNR_LAYOUTS)

pnr-report:
	@python3 syn/layout_report.py $(PNR_DIR) $(PNR_LAYOUTS)

# $(1) unit, $(2) build
define LAYOUT_UNIT
rm -rf $(PNR_DIR)/$(2)/$(1) $(PNR_DIR)/$(2)/$(1).rc
mkdir -p $(call pnr_results,$(1),$(2))
cp $< $(call pnr_results,$(1),$(2))/1_2_yosys.v
cp syn/cm_top.sdc $(call pnr_results,$(1),$(2))/1_2_yosys.sdc
$(call ORFS_MAKE,$(1),$(2)) finish > $(PNR_DIR)/$(2)/$(1).log 2>&1; status=$$?; \
  echo $$status > $(PNR_DIR)/$(2)/$(1).rc; exit $$status
endef

pnr-trx16-%: $(SYN_DIR)/trx16/%/netlist.v
	$(call LAYOUT_UNIT,$*,trx16)

# A UL64 unit that synthesis builds whole, such as one accumulator group of the transform
pnr-ul64-%: $(SYN_DIR)/ul64/%/netlist.v
	$(call LAYOUT_UNIT,$*,ul64)

pnr-%: $(SYN_DIR)/ul16/%/netlist.v
	$(call LAYOUT_UNIT,$*,ul16)

# EQUIVALENCE
# Each routed unit netlist is proved against its RTL. The reference and the netlist lie one folder
# below the folder the check runs in.
equivalence: $(addprefix equivalence-,$(PNR_UNITS)) $(addprefix equivalence-trx16-,$(PNR_UNITS_trx16))

# $(1) unit, $(2) build
define EQUIVALENCE_UNIT
rm -rf $(EQ_DIR)/$(2)/$(1) && mkdir -p $(EQ_DIR)/$(2)/$(1)/in
cp $(call pnr_results,$(1),$(2))/6_final.v $(EQ_DIR)/$(2)/$(1)/in/net.v
cp -r $(SYN_DIR)/$(2)/$(1)/stages $(EQ_DIR)/$(2)/$(1)/in/stages
gatesyn ref --top $(1) $(addprefix -G ,$(call UNIT_PARAMS,$(1),$(2))) \
  $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)) \
  --ignore-assertions -o $(EQ_DIR)/$(2)/$(1)/in/ref.v --findings $(EQ_DIR)/$(2)/$(1)/in/ref.findings -f $(RTL_F) \
  > $(EQ_DIR)/$(2)/$(1)/ref.log 2>&1
printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS),'$(lib)'))]" \
  "mode: replace" \
  "reset: {rst_n: 0}" \
  "reset_cycles: 4" \
  "golden_x: dont_care" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "hints: ['in/stages']" \
  "budget_wall_s: $(EQ_BUDGET_S)" \
  "threads: $(EQ_THREADS)" \
  "report_json: eqcheck.json" \
  > $(EQ_DIR)/$(2)/$(1)/job.yaml
cd $(EQ_DIR)/$(2)/$(1) && eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; \
  tail -3 eqcheck.log; echo "eqcheck $(2) $(1) exit $$status"; exit $$status
endef

equivalence-trx16-%:
	$(call EQUIVALENCE_UNIT,$*,trx16)

equivalence-ul64-%:
	$(call EQUIVALENCE_UNIT,$*,ul64)

equivalence-%:
	$(call EQUIVALENCE_UNIT,$*,ul16)

# FAN-OUT PATHS
# The worst path and the reach of each broadcast source of a unit, in a synthesized netlist
# (build/synth/BUILD/UNIT/fanout.rpt) and, by make fanout-pnr-UNIT once the layout is there, in
# the routed UL16 layout with its wires (fanout.rpt in the layout folder). A source is an input
# bus or a pattern of register names.
FANOUT_FROM_cm_eigvec_proc := arr_proc_rd_row arr_proc_rd_block arr_proc_rd_col arr_proc_start arr_proc_exchange \
  arr_proc_upd_valid arr_proc_upd_slot arr_proc_load_valid arr_proc_load_row arr_proc_rot_latch
FANOUT_FROM_cm_eigvec_array := trk_eig_rd_row sel_eig_rd_col jac_eig_rot_valid
FANOUT_FROM_cm_track_mac := operand_en_s2 neg_ii_s2 neg_ri_s2 neg_ir_s2 a_s2 b_re_s2 b_im_s2 mul_en_s3 acc_en_s4 \
  acc_first_s4 acc_phase2_s4 low_en_s5 high_en_s6 saturate_en_s7 saturate_phase2_s7
FANOUT_FROM_cm_track := valid_pipe\[0\]* first_s1* upper_s1* tag_s1* rn_lane_s1* v_row_s2* t_row_s2* rd_row* \
  g_group\[0\].u_group.valid_s2* g_group\[0\].u_group.valid_s3* g_group\[0\].u_group.valid_s4* \
  g_group\[0\].u_group.first_s4* g_group\[0\].u_group.tag_s2* g_group\[0\].u_group.end_s6* \
  g_group\[0\].u_group.rn_entry_s2*
FANOUT_FROM_cm_track_group := valid_s1 first_s1 upper_s1 phase2_s1 last_s1 chunk_s1 t_group_s1 rn_entry_s1 v_row_s2 \
  t_row_s2 valid_s2* valid_s3* valid_s4* valid_s5* first_s4* tag_s2* tag_s4* end_s6* end_s7* rn_entry_s2*

# The layout's own constraints carry the latency that the router gave the virtual clock.
# $(1) unit, $(2) netlist, $(3) SPEF or nothing, $(4) report, $(5) constraints
define FANOUT_PATHS
@DESIGN_NAME=$(1) TIME_NETLIST=$(2) FANOUT_SPEF=$(3) TIME_SDC=$(5) FANOUT_REPORT=$(4) \
	  FANOUT_FROM='$(FANOUT_FROM_$(1))' TIME_LIBS="$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)" \
	  sta -threads $(SYN_THREADS) -no_splash -exit syn/fanout_paths.tcl > $(4:.rpt=.log) 2>&1
@cat $(4)
endef

.PRECIOUS: $(SYN_DIR)/%/sta.rpt
$(SYN_DIR)/%/fanout.rpt: $(SYN_DIR)/%/sta.rpt syn/fanout_paths.tcl
	$(call FANOUT_PATHS,$(notdir $*),$(@D)/netlist_sta.v,,$@,syn/cm_top.sdc)

fanout-pnr-ul64-%: syn/fanout_paths.tcl
	$(call FANOUT_PATHS,$*,$(call pnr_results,$*,ul64)/6_final.v,$(call pnr_results,$*,ul64)/6_final.spef,$(PNR_DIR)/ul64/$*/fanout.rpt,$(call pnr_results,$*,ul64)/6_final.sdc)

fanout-pnr-%: syn/fanout_paths.tcl
	$(call FANOUT_PATHS,$*,$(call pnr_results,$*,ul16)/6_final.v,$(call pnr_results,$*,ul16)/6_final.spef,$(PNR_DIR)/ul16/$*/fanout.rpt,$(call pnr_results,$*,ul16)/6_final.sdc)

# GATE-LEVEL TESTS
# The whole UL16 netlist runs under dv/gate/cm_top_gate.sv, which gives it the parameters of the
# RTL top, so the top-level testbench runs on it unchanged. Cells have no delays and every
# register starts at x. The top-level test is the 24-PRB case over one symbol from symbol 0,
# to keep the run short.
GATE_NETLIST := $(GATE_DIR)/cm_top_netlist.v
GATE_SIM = poppy sim --timescale 1ns/1ps -nospecify -f rtl/cm_macros_sim.f $(ASAP7_CELL_MODELS) $(GATE_NETLIST)

$(GATE_NETLIST): $(SYN_DIR)/ul16/cm_top_whole/netlist.v
	@mkdir -p $(@D)
	sed 's/^module cm_top\b/module cm_top_netlist/' $< > $@

gate-reset: $(GATE_NETLIST)
	$(GATE_SIM) -f dv/gate/tb_gate.f --top tb_gate_reset --seed 1 > $(GATE_DIR)/gate_reset.log 2>&1; status=$$?; \
	  tail -3 $(GATE_DIR)/gate_reset.log; exit $$status

gate-test: $(GATE_NETLIST)
	$(GATE_SIM) -f dv/gate/tb_top_gate.f --top tb --seed 1 +define+CM_N_ANT=16 \
	  +TEST=prb24 +SEED=elm +FIRST_SYMBOL=0 +SYMBOLS=1 > $(GATE_DIR)/gate_prb24.log 2>&1; status=$$?; \
	  tail -3 $(GATE_DIR)/gate_prb24.log; exit $$status

# TIMING SELF-TEST
# Small inverter-chain netlists, written at run time from dv/tests/cases/timing_selftest.txt, go
# through the scripts of assembled timing with the variables of the rules above, and each check
# must give the outcome that its chain lengths predict. Only the two libraries that hold the
# inverter, the register and the driving cell are read, which takes a run from 4 s to 0.3 s.
SELFTEST_DIR := $(SYN_DIR)/selftest
SELFTEST_LIBS := $(filter %/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz %/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib,\
  $(ASAP7_SS_LIBS))
SELFTEST_STA = TIME_LIBS="$(SELFTEST_LIBS)" TIME_SDC=syn/cm_top.sdc TIME_MODEL_TOL=$(MODEL_TOL_PS) \
  sta -no_splash -exit

# $(1) design folder, $(2) module, $(3) wire in ps, $(4) unit models, $(5) model to write or empty
define SELFTEST_ASSEMBLE
DESIGN_NAME=$(2) TIME_NETLIST=$(1)/netlist.v TIME_MODELS="$(4)" TIME_WIRE=$(3) TIME_REPORT=$(1)/assembly.rpt \
  TIME_PAIRS=$(1)/pairs.rpt TIME_WORK=$(1)/assembly $(if $(5),TIME_MODEL_OUT=$(5)) \
  $(SELFTEST_STA) syn/assemble.tcl > $(1)/assembly.log 2>&1
endef

# $(1) folder with the netlist's ports and wrapper, $(2) module, $(3) model, $(4) report
define SELFTEST_MODEL_CHECK
DESIGN_NAME=$(2) TIME_WORK=$(1)/assembly TIME_MODEL=$(3) TIME_MODEL_CHECK=$(4) \
  $(SELFTEST_STA) syn/model_check.tcl > $(4:.rpt=.log) 2>&1
endef

# make ci reads a target's result from TARGET-report
.PHONY: timing-selftest timing-selftest-report
timing-selftest-report: timing-selftest

timing-selftest:
	@rm -rf $(SELFTEST_DIR)
	@python3 dv/scripts/timing_selftest.py generate --cases dv/tests/cases/timing_selftest.txt \
	  --libs "$(SELFTEST_LIBS)" $(SELFTEST_DIR)
	@while read -r kind design module rest; do \
	  dir=$(SELFTEST_DIR)/$$design; set -- $$rest; \
	  case $$kind in \
	  unit) \
	    DESIGN_NAME=$$module TIME_NETLIST=$$dir/netlist.v TIME_REPORT=$$dir/sta.rpt \
	      $(SELFTEST_STA) syn/time_netlist.tcl > $$dir/sta.log 2>&1; \
	    $(call SELFTEST_ASSEMBLE,$$dir,$$module,$(ASSEMBLY_WIRE_PS),,$$dir/model.lib); \
	    $(call SELFTEST_MODEL_CHECK,$$dir,$$module,$$dir/model.lib,$$dir/model_check.rpt);; \
	  assembly) \
	    wire=$$1; shift; models=$$(for unit in "$$@"; do printf '%s ' $(SELFTEST_DIR)/$$unit/model.lib; done); \
	    $(call SELFTEST_ASSEMBLE,$$dir,$$module,$$wire,$$models,);; \
	  model_check) \
	    $(call SELFTEST_MODEL_CHECK,$(SELFTEST_DIR)/$$1,$$module,$(SELFTEST_DIR)/$$2/model.lib,$$dir/model_check.rpt);; \
	  esac; \
	done < $(SELFTEST_DIR)/runs.txt
	@python3 dv/scripts/timing_selftest.py check --known dv/known_failures.txt $(SELFTEST_DIR)
