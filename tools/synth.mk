SYN_DIR := $(BUILD)/synth
PNR_DIR := $(abspath $(SYN_DIR)/pnr)
EQ_DIR := $(abspath $(SYN_DIR)/eqcheck)
GATE_DIR := $(SYN_DIR)/gate
SYN_THREADS ?= $(JOBS)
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

# The whole UL64 design is too large for one run (UL16 alone is a million cells). UL64 is built unit
# by unit at UL64 sizes, and the MAC, Jacobi and eigenvector arrays by their repeated element, which
# is the same at every size but for the MAC row tree.
UNITS_ul64 := cm_control cm_timing cm_ingress cm_egress cm_job_seq cm_normalizer cm_cov_store \
  cm_subspace_sel cm_report_hold cm_report_axi cm_mac_sched cm_mac_row cm_mac_cell cm_mac_drain \
  cm_jacobi_proc_pair cm_jacobi_proc cm_eigvec_proc cm_weight_store
UNIT_PARAMS_cm_control := N_ANT=64 N_BEAM=16 TRX_EN=0
UNIT_PARAMS_cm_timing := TRX_EN=0
UNIT_PARAMS_cm_ingress := N_ANT=64
UNIT_PARAMS_cm_egress := N_BEAM=16
UNIT_PARAMS_cm_normalizer := N_ANT=64
UNIT_PARAMS_cm_cov_store := N_ANT=64
UNIT_PARAMS_cm_subspace_sel := N_ANT=64 N_BEAM=16
UNIT_PARAMS_cm_report_hold := N_ANT=64
UNIT_PARAMS_cm_report_axi := N_ANT=64
UNIT_PARAMS_cm_mac_row := N_COL=32
UNIT_PARAMS_cm_mac_cell := N_ANT=64 ROW=15 COL=31
UNIT_PARAMS_cm_mac_drain := N_ANT=64
UNIT_PARAMS_cm_jacobi_proc := ROW_BLOCK=0 COL_BLOCK=1
UNIT_PARAMS_cm_eigvec_proc := ROW_BLOCK=0 COL_BLOCK=1
UNIT_PARAMS_cm_weight_store := N_ANT=64 N_BEAM=16

.PHONY: synth synth-ul16 synth-ul64 pnr pnr-report eqcheck gate-reset

# SYNTHESIS
synth: synth-ul16 synth-ul64
	@for dir in $(SYN_DIR)/ul16 $(wildcard $(SYN_DIR)/ul64/*); do \
	  awk -v name=$$dir '/^worst slack/ && wns == "" {wns = $$3} /^tns/ {tns = $$2} /cells$$/ {cells = $$1; area = $$2} \
	    END {printf "%-40s cells %9d area %11.1f worst_slack %9.1f tns %12.1f\n", name, cells, area, wns, tns}' \
	    $$dir/slack.rpt $$dir/cells.rpt; \
	  grep -h "\[FLOW-040\]" $$dir/gatesyn.log | sed 's/.*FLOW-040\] /  layout estimate: /'; done

RTL_SOURCES = $(shell cat $(RTL_F))

synth-ul16: $(SYN_DIR)/ul16/netlist.v

$(SYN_DIR)/ul16/netlist.v: $(RTL_SOURCES) syn/cm_top.sdc tools/syn_cm_top.tcl
	@mkdir -p $(SYN_DIR)/ul16
	SYN_THREADS=$(SYN_THREADS) gatesyn tools/syn_cm_top.tcl $(SYN_DIR)/ul16 $(RTL_F) cm_top $(PARAMS_ul16) \
	  > $(SYN_DIR)/ul16/gatesyn.log 2>&1

synth-ul64: $(addprefix $(SYN_DIR)/ul64/,$(addsuffix /netlist.v,$(UNITS_ul64)))

$(SYN_DIR)/ul64/%/netlist.v: FORCE
	@mkdir -p $(@D)
	SYN_THREADS=$(SYN_THREADS) gatesyn tools/syn_cm_top.tcl $(@D) $(RTL_F) $* $(UNIT_PARAMS_$*) > $(@D)/gatesyn.log 2>&1

FORCE:

# LAYOUT
ORFS_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR) NUM_CORES=$(JOBS) \
  OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/ul16/netlist.v)

pnr: synth-ul16
	rm -rf $(PNR_DIR)
	$(ORFS_MAKE) finish > $(SYN_DIR)/pnr.log 2>&1
	@$(PNR_SUMMARY)

pnr-report:
	@$(PNR_SUMMARY)

PNR_REPORTS = $(PNR_DIR)/reports/asap7/cm_top_ul16/base
define PNR_SUMMARY
head -4 $(PNR_REPORTS)/6_corners.rpt
echo "router DRC violations: $$(grep -c "violation type" $(PNR_REPORTS)/5_route_drc.rpt 2>/dev/null)"
grep -h "Design area" $(PNR_DIR)/logs/asap7/cm_top_ul16/base/6_report.log
endef

# EQUIVALENCE
# The reference and the netlist lie one folder below the folder the check runs in. An x of the
# reference (a FIFO read past its last entry, see ref.findings) lets any netlist value pass.
eqcheck: synth-ul16
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	cp $(SYN_DIR)/ul16/netlist.v $(EQ_DIR)/in/net.v
	cp -r $(SYN_DIR)/ul16/stages $(EQ_DIR)/in/stages
	gatesyn ref --top $(TOP) $(addprefix -G ,$(PARAMS_ul16)) $(addprefix --lib ,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)) \
	  --ignore-assertions -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/ref.findings -f $(RTL_F) \
	  > $(EQ_DIR)/ref.log 2>&1
	printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$(TOP)'" \
	  "verilog_design2_top: '$(TOP)'" \
	  "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS),'$(lib)'))]" \
	  "mode: replace" \
	  "reset: {rst_n: 0}" \
	  "reset_cycles: 4" \
	  "golden_x: dont_care" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['in/stages']" \
	  "budget_wall_s: 3000" \
	  "report_json: eqcheck.json" \
	  > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && eqcheck --config job.yaml > eqcheck.log 2>&1; status=$$?; \
	  tail -5 eqcheck.log; echo "eqcheck exit $$status"; exit $$status

# GATE-LEVEL RESET TEST
gate-reset: synth-ul16
	@mkdir -p $(GATE_DIR)
	poppy sim --timescale 1ns/1ps -nospecify -f rtl/cm_macros_sim.f $(ASAP7_CELL_MODELS) $(SYN_DIR)/ul16/netlist.v \
	  -f dv/gate/tb_gate.f --top tb_gate_reset --seed 1 > $(GATE_DIR)/gate_reset.log 2>&1; status=$$?; \
	  tail -3 $(GATE_DIR)/gate_reset.log; exit $$status
