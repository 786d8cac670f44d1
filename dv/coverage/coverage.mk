COV_DIR ?= $(BUILD)/cov
COV_TIMEOUT ?= 1200
# The large run-once functions (coverage set-up, tables) compile for minutes at -O1, so they stay at -O0.
COV_OPT_FAST ?= -O1
COV_OPT_SLOW ?= -O0

# Verilator writes every testbench class to a small file of its own, and each compile of one loads the
# precompiled header again, so the files are compiled in groups. The generated code is the same.
COV_OUTPUT_GROUPS ?= 16

COV_VERILATOR = verilator --main --exe --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  --output-groups $(COV_OUTPUT_GROUPS)

COV_TOP_F := -f rtl/cm_macros_sim.f -f rtl/cm_top.f -f rtl/cm_chk.f -f dv/top/cm_tb.f

# The tracking cover points are bound into the sequencer, so every build that holds it collects them
COV_TRACK_F := dv/coverage/cm_track_cov.sv

# BUILDS
# The run-time library is compiled once, in the common build, and copied into the others, because it takes longer
# than most unit testbenches. Every build has the same Verilator options, so the objects match. A build that
# needs more of the library (verilated_random) compiles that part itself.
COV_RUNTIME_BUILD := common
COV_RUNTIME_OBJS := verilated.o verilated_cov.o verilated_covergroup.o verilated_timing.o verilated_threads.o

# The large units and the top level are built at 16 antennas, because a Verilator build of the 64-antenna
# arrays takes longer than the whole target may.
COV_FULL_BUILDS += common
cov_common_FILES := -f dv/common/tb_common.f
cov_common_TOP := tb_common

COV_FULL_BUILDS += timing_trx
cov_timing_trx_FILES := -f dv/timing/tb_timing.f
cov_timing_trx_TOP := tb_timing
cov_timing_trx_OPTS := -GTRX_EN=1

COV_FULL_BUILDS += control_trx64
cov_control_trx64_FILES := -f dv/control/tb_control.f
cov_control_trx64_TOP := tb_control
cov_control_trx64_OPTS := -GN_ANT=64 -GN_BEAM=16 -GTRX_EN=1

COV_FULL_BUILDS += report_axi_ul16
cov_report_axi_ul16_FILES := -f dv/control/tb_report_axi.f
cov_report_axi_ul16_TOP := tb_report_axi
cov_report_axi_ul16_OPTS := -GN_ANT=16

COV_FULL_BUILDS += commit_trx
cov_commit_trx_FILES := -f dv/control/tb_commit.f
cov_commit_trx_TOP := tb_commit
cov_commit_trx_OPTS := -GTRX_EN=1

COV_FULL_BUILDS += ingress_ul64
cov_ingress_ul64_FILES := -f dv/ingress/tb_ingress.f
cov_ingress_ul64_TOP := tb_ingress

COV_FULL_BUILDS += ingress_cases
cov_ingress_cases_FILES := -f dv/ingress/tb_ingress_cases.f
cov_ingress_cases_TOP := tb_ingress_cases

COV_FULL_BUILDS += egress_beams16
cov_egress_beams16_FILES := -f dv/egress/tb_egress.f
cov_egress_beams16_TOP := tb_egress

COV_FULL_BUILDS += mac_ul16
cov_mac_ul16_FILES := -f dv/mac/tb_mac.f
cov_mac_ul16_TOP := tb_mac
cov_mac_ul16_OPTS := -GN_ANT=16 -GN_BEAM=4

COV_FULL_BUILDS += weights_ul16
cov_weights_ul16_FILES := -f dv/weights/tb_weights.f
cov_weights_ul16_TOP := tb_weights

COV_FULL_BUILDS += covariance_ul16
cov_covariance_ul16_FILES := -f dv/covariance/tb_cov_store.f
cov_covariance_ul16_TOP := tb_cov_store
cov_covariance_ul16_OPTS := -GN_ANT=16

# Only at 64 antennas does the matrix end on an odd word, which the normalizer's read of the last word needs
COV_FULL_BUILDS += covariance_ul64
cov_covariance_ul64_FILES := -f dv/covariance/tb_cov_store.f
cov_covariance_ul64_TOP := tb_cov_store

COV_FULL_BUILDS += normalizer_ul16
cov_normalizer_ul16_FILES := -f dv/normalizer/tb_normalizer.f
cov_normalizer_ul16_TOP := tb_normalizer
cov_normalizer_ul16_OPTS := -GN_ANT=16

COV_FULL_BUILDS += selector_ul16
cov_selector_ul16_FILES := -f dv/selector/tb_subspace_sel.f
cov_selector_ul16_TOP := tb_subspace_sel
cov_selector_ul16_OPTS := -GN_ANT=16 -GN_BEAM=4

COV_FULL_BUILDS += job_chain_ul16
cov_job_chain_ul16_FILES := -f dv/selector/tb_job_chain.f $(COV_TRACK_F)
cov_job_chain_ul16_TOP := tb_job_chain
cov_job_chain_ul16_OPTS := -GN_ANT=16 -GN_BEAM=4

COV_FULL_BUILDS += jacobi_diag
cov_jacobi_diag_FILES := -f dv/jacobi_diag/files.f
cov_jacobi_diag_TOP := tb_jacobi_diag

COV_FULL_BUILDS += jacobi_core_ul16
cov_jacobi_core_ul16_FILES := -f dv/jacobi/cm_jacobi_sim.f
cov_jacobi_core_ul16_TOP := tb
cov_jacobi_core_ul16_OPTS := -GN_ANT=16

COV_FULL_BUILDS += jacobi_array_ul16
cov_jacobi_array_ul16_FILES := -f dv/jacobi_array/files.f
cov_jacobi_array_ul16_TOP := tb_jacobi_array
cov_jacobi_array_ul16_OPTS := -GN_ANT=16

# At -O0 this build takes 80 CPU seconds against 130 at -O1, which outweighs a run of 6 s instead of 0.5 s.
COV_FULL_BUILDS += track_ul16
cov_track_ul16_FILES := -f dv/track/tb_track.f
cov_track_ul16_TOP := tb_track
cov_track_ul16_OPTS := -GN_ANT=16
cov_track_ul16_OPT_FAST := -O0

COV_FULL_BUILDS += track_chain_ul16
cov_track_chain_ul16_FILES := -f dv/track_chain/tb_track_chain.f
cov_track_chain_ul16_TOP := tb_track_chain
cov_track_chain_ul16_OPTS := -GN_ANT=16 -GN_BEAM=4
cov_track_chain_ul16_OPT_FAST := -O0

COV_FULL_BUILDS += top_ul16
cov_top_ul16_FILES := $(COV_TOP_F) $(COV_TRACK_F)
cov_top_ul16_TOP := tb
cov_top_ul16_OPTS := +define+CM_N_ANT=16

COV_FULL_BUILDS += top_sound_ul16
cov_top_sound_ul16_FILES := -f dv/top_sound/tb_sound.f $(COV_TRACK_F)
cov_top_sound_ul16_TOP := tb_sound
cov_top_sound_ul16_OPTS := -GN_ANT=16

COV_FULL_BUILDS += dl_ingress
cov_dl_ingress_FILES := -f dv/dl_ingress/tb_dl_ingress.f
cov_dl_ingress_TOP := tb_dl_ingress

COV_FULL_BUILDS += dl_egress
cov_dl_egress_FILES := -f dv/dl_egress/tb_dl_egress.f
cov_dl_egress_TOP := tb_dl_egress

COV_FULL_BUILDS += mac_trx16
cov_mac_trx16_FILES := -f dv/mac/tb_mac.f
cov_mac_trx16_TOP := tb_mac
cov_mac_trx16_OPTS := -GN_ANT=16 -GN_BEAM=4 -GTRX_EN=1

# The TRX testbench runs at 16 antennas here. At 64 antennas Verilator takes 12 minutes and writes 410 MB of C++
# in 370 files, which we estimate at two CPU hours to compile.
COV_FULL_BUILDS += top_trx16
cov_top_trx16_FILES := -f dv/top_trx/tb_trx.f $(COV_TRACK_F)
cov_top_trx16_TOP := tb_trx
cov_top_trx16_OPTS := +define+CM_N_ANT=16

# RUNS (name, build, plusargs, simulator seed if not 1)
cov_run = $(eval COV_FULL_RUNS += $(1))$(eval covrun_$(1)_BUILD := $(2))$(eval covrun_$(1)_ARGS := $(3))\
  $(eval covrun_$(1)_SEED := $(or $(4),1))

# The longest builds and runs come first, so that make -j starts them first.
COV_TRX_TESTS := trx_dl_random_ready:alder trx_dl_port_stalls:aspen trx_dl_errors:rowan trx_dl_overflow:hazel \
  trx_cal_commit:willow trx_switch_hold:poplar trx_reset_hw:yew trx_reset_soft:holly trx_r3_d4_alternate:maple \
  trx_r3_d_lowered:lime trx_r5_single_ue:cherry trx_r7_soft_reset_split:elder
$(foreach t,$(COV_TRX_TESTS),$(call cov_run,top_trx16_$(word 1,$(subst :, ,$(t))),top_trx16,\
  +TEST=$(word 1,$(subst :, ,$(t))) +SEED=$(word 2,$(subst :, ,$(t)))))

$(call cov_run,timing_trx_seed_one,timing_trx,+seed=1)
$(call cov_run,commit_trx,commit_trx,)

COV_TOP_TESTS := full_load:amber full_load_random_ready:birch full_load_stalls:cedar prb24:elm scs15:fern \
  full_scale:gale random_config:oak random_config:pine egress_stall:cedar apb_rules:amber commit_before:heath \
  commit_late:heath err_tag_mismatch:iris err_subcarrier:iris err_subband:iris err_symbol:iris err_slot:iris \
  err_missing_beat:iris err_short_symbol:iris err_overrun:iris pulse_late:mist pulse_early:mist \
  reset_hw_idle:juniper reset_hw_traffic:juniper reset_soft_idle:kestrel reset_soft_traffic:kestrel \
  zero_weights:amber commit_live_before:heath commit_live_near:heath commit_gap:hazel pulse_late_cut:mist
$(foreach t,$(COV_TOP_TESTS),$(call cov_run,top_ul16_$(subst :,_,$(t)),top_ul16,\
  +TEST=$(word 1,$(subst :, ,$(t))) +SEED=$(word 2,$(subst :, ,$(t)))))

# Every flop and variable starts from a random value, drawn from the run's seed
$(call cov_run,top_ul16_full_load_larch_random_start,top_ul16,+TEST=full_load +SEED=larch +verilator+rand+reset+2)

# The other sounding tests add no line or branch over these and are left to the test target.
COV_SOUND_TESTS := sound_reset_soft_jacobi sound_d_lowered sound_repeated sound_accuracy sound_no_energy \
  sound_full_scale sound_reset_hw_avg
$(foreach t,$(COV_SOUND_TESTS),$(call cov_run,top_sound_ul16_$(t),top_sound_ul16,+TEST=$(t) +SEED=amber))
# Named as in the regression, so that its entry in the known failures applies here as well
$(call cov_run,sound_soak_ul16_short,top_sound_ul16,+TEST=sound_soak +SEED=quince +SLOTS=60)
# The top-level tracking tests reach the warm decisions and the clear events of the tracking cover points. In a -O0
# build of this testbench sound_track_warm alone took 685 CPU seconds, so they stay out of the CI set.
COV_TRACK_TESTS := warm refresh restart loss reset_wback reset_hw no_bank enable_edge
$(foreach t,$(COV_TRACK_TESTS),$(call cov_run,top_sound_ul16_sound_track_$(t),top_sound_ul16,\
  +TEST=sound_track_$(t) +SEED=amber))

$(call cov_run,common_blocks,common,)
$(call cov_run,control_trx64,control_trx64,+seed=2)
$(call cov_run,report_axi_ul16,report_axi_ul16,+seed=2)
$(call cov_run,ingress_ul64_seed_one,ingress_ul64,)
$(call cov_run,ingress_ant32,ingress_ul64,+ant32)
$(call cov_run,ingress_cases,ingress_cases,)
$(call cov_run,egress_beams16,egress_beams16,)
$(call cov_run,mac_ul16,mac_ul16,)
$(call cov_run,weights_ul16,weights_ul16,)
$(call cov_run,covariance_ul16,covariance_ul16,)
$(call cov_run,covariance_ul64,covariance_ul64,)
$(call cov_run,normalizer_ul16,normalizer_ul16,)
$(call cov_run,selector_ul16,selector_ul16,)
$(call cov_run,job_chain_ul16,job_chain_ul16,)
$(call cov_run,job_chain_track_ul16,job_chain_ul16,+track)
$(call cov_run,jacobi_diag_seed_one,jacobi_diag,)
$(call cov_run,jacobi_core_ul16,jacobi_core_ul16,+stress=8)
$(call cov_run,jacobi_array_ul16,jacobi_array_ul16,)
$(call cov_run,jacobi_warm_ul16,jacobi_core_ul16,+warm +only=jacobi_n16_gate)
$(call cov_run,track_ul16,track_ul16,,18)
$(call cov_run,track_ul16_random_cedar,track_ul16,+case=random +random=40,19)
$(call cov_run,track_ul16_random_state,track_ul16,+case=subbands +verilator+rand+reset+2,20)
$(call cov_run,track_chain_replaced_ul16,track_chain_ul16,+seed=chain_aspen +occasions=8 +replace=4 +sweeps=1 +move=0.5 \
  +floor=sample)
$(call cov_run,dl_ingress_seed_one,dl_ingress,)
$(call cov_run,dl_ingress_seed_two,dl_ingress,,2)
$(call cov_run,dl_egress_ant64,dl_egress,)
$(call cov_run,dl_egress_ant32,dl_egress,+ant32,2)
$(call cov_run,mac_trx16,mac_trx16,,6)


# CI SET
# make coverage runs the subset below, which still meets every rule of the summary, and make coverage-full runs
# them all. The top-level runs hit every bin of the test plan, the TRX16 build reaches every design file, and the
# unit runs add the directed cases of the ingress, the job chain and the 64-antenna covariance store. The top level
# runs only cold jobs, so the warm jobs of the tracking transform and the Jacobi arrays come from their unit runs,
# and the job chain's tracking run gives every decision, clear event and capture bin of cg_track. The control unit's run adds
# the registers that no top-level run writes, SHADOW2 among them.
COV_RUNS := top_ul16_commit_gap_hazel top_ul16_commit_live_near_heath top_trx16_trx_dl_errors \
  top_ul16_full_load_stalls_cedar top_ul16_commit_late_heath top_ul16_full_load_random_ready_birch \
  top_ul16_full_load_amber top_ul16_commit_before_heath top_ul16_err_subcarrier_iris \
  top_ul16_err_tag_mismatch_iris top_ul16_err_overrun_iris top_ul16_err_slot_iris top_ul16_err_symbol_iris \
  top_ul16_err_subband_iris top_ul16_err_missing_beat_iris top_ul16_err_short_symbol_iris \
  top_ul16_reset_hw_idle_juniper top_ul16_reset_soft_idle_kestrel top_trx16_trx_dl_random_ready \
  top_trx16_trx_dl_port_stalls top_trx16_trx_reset_hw top_trx16_trx_reset_soft top_trx16_trx_dl_overflow \
  covariance_ul64 job_chain_ul16 job_chain_track_ul16 ingress_cases track_ul16 jacobi_warm_ul16 control_trx64

COV_BUILDS := $(COV_RUNTIME_BUILD) $(sort $(filter-out $(COV_RUNTIME_BUILD),$(foreach run,$(COV_RUNS),$(covrun_$(run)_BUILD))))

# TARGETS
.PHONY: coverage coverage-report coverage-full coverage-full-report coverage-builds coverage-runs cov-force
.PHONY: $(addprefix coverage-build-,$(COV_FULL_BUILDS)) $(addprefix coverage-run-,$(COV_FULL_RUNS))

# Under a parallel make the sub-make takes its job slots from the caller, otherwise it runs JOBS jobs. With -k
# a failed build costs only its own runs, which the summary then reports as failed.
COV_PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# $(1) runs, $(2) report target
cov_measure = @start=$$(date +%s); \
  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(COV_PARALLEL) \
  $(addprefix coverage-run-,$(1)) || true; \
  echo "coverage builds and runs took $$(( $$(date +%s) - start )) s"; \
  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(2)

# A .cpu file holds the output of the times builtin at the end of a recipe line, whose even lines give the user
# and system time of the line's finished children.
COV_CPU_SUM = FNR % 2 == 0 { gsub(/[ms]/, " "); seconds += 60 * $$1 + $$2 + 60 * $$3 + $$4 } \
  END { printf "CPU time of the last builds and runs: %d s\n", seconds }

# $(1) runs, $(2) folder of the merged file and the annotated sources. A run counts only when it exits 0 and
# prints its PASSED line, which the summary checks.
cov_report = @awk '$(COV_CPU_SUM)' /dev/null $(wildcard $(foreach run,$(1),$(COV_DIR)/run/$(run).cpu) \
  $(foreach build,$(sort $(COV_RUNTIME_BUILD) $(foreach run,$(1),$(covrun_$(run)_BUILD))),$(COV_DIR)/$(build).cpu)); \
  python3 dv/coverage/cov_summary.py --runs $(COV_DIR)/run --known dv/known_failures.txt \
  --exclusions dv/coverage/exclusions.txt --rtl rtl --annotate $(COV_DIR)/$(2) $(1)

coverage:
	$(call cov_measure,$(COV_RUNS),coverage-report)

coverage-report:
	$(call cov_report,$(COV_RUNS),annotated)

coverage-full:
	$(call cov_measure,$(COV_FULL_RUNS),coverage-full-report)

coverage-full-report:
	$(call cov_report,$(COV_FULL_RUNS),annotated-full)

coverage-builds: $(addprefix coverage-build-,$(COV_BUILDS))

coverage-runs: $(addprefix coverage-run-,$(COV_RUNS))

$(addprefix coverage-build-,$(COV_FULL_BUILDS)): coverage-build-%: $(COV_DIR)/%/sim

$(addprefix coverage-run-,$(COV_FULL_RUNS)): coverage-run-%: $(COV_DIR)/run/%.rc

# Verilator is always called and skips its own work when no source changed. The C++ is compiled by a
# sub-make, so that it shares the job slots of this make.

.SECONDEXPANSION:
$(COV_DIR)/%/sim: cov-force $$(if $$(filter $(COV_RUNTIME_BUILD),$$*),,$(COV_DIR)/$(COV_RUNTIME_BUILD)/sim)
	@mkdir -p $(@D)
	@echo "build $*"
	@start=$$(date +%s); \
	  $(COV_VERILATOR) --top-module $(cov_$*_TOP) $(cov_$*_OPTS) $(cov_$*_FILES) -Mdir $(@D) -o sim \
	  > $(COV_DIR)/$*.build.log 2>&1 || { tail -n 20 $(COV_DIR)/$*.build.log; exit 1; }; \
	  echo "verilated $* in $$(( $$(date +%s) - start )) s" >> $(COV_DIR)/$*.build.log; \
	  times > $(COV_DIR)/$*.cpu
	@if [ "$*" != "$(COV_RUNTIME_BUILD)" ]; then \
	  for object in $(COV_RUNTIME_OBJS); do \
	    [ $(@D)/$$object -nt $(@D)/V$(cov_$*_TOP).mk ] || cp $(COV_DIR)/$(COV_RUNTIME_BUILD)/$$object $(@D)/ || exit 1; \
	  done; fi
	+@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -C $(@D) -f V$(cov_$*_TOP).mk OPT_FAST=$(or $(cov_$*_OPT_FAST),$(COV_OPT_FAST)) OPT_SLOW=$(COV_OPT_SLOW) \
	  >> $(COV_DIR)/$*.build.log 2>&1 || { tail -n 20 $(COV_DIR)/$*.build.log; exit 1; }; \
	  echo "compiled $* in $$(( $$(date +%s) - start )) s" >> $(COV_DIR)/$*.build.log; \
	  times >> $(COV_DIR)/$*.cpu

cov-force:

# Every run starts from nothing, so a result left by an earlier run is never merged.
$(COV_DIR)/run/%.rc: $(COV_DIR)/$$(covrun_$$*_BUILD)/sim cov-force
	@mkdir -p $(@D)
	@rm -f $@ $(COV_DIR)/run/$*.dat $(COV_DIR)/run/$*.log
	@echo "run   $*"
	@start=$$(date +%s); \
	  timeout $(COV_TIMEOUT) $(COV_DIR)/$(covrun_$*_BUILD)/sim $(covrun_$*_ARGS) +verilator+seed+$(covrun_$*_SEED) \
	  +verilator+coverage+file+$(COV_DIR)/run/$*.dat > $(COV_DIR)/run/$*.log 2>&1; rc=$$?; \
	  echo "run $* took $$(( $$(date +%s) - start )) s" >> $(COV_DIR)/run/$*.log; \
	  times > $(COV_DIR)/run/$*.cpu; echo $$rc > $@
