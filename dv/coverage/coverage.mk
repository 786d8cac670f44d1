COV_DIR ?= $(BUILD)/cov
COV_TIMEOUT ?= 1200
# The large run-once functions (coverage set-up, tables) compile for minutes at -O1, so they stay at -O0.
COV_OPT_FAST ?= -O1
COV_OPT_SLOW ?= -O0

COV_VERILATOR = verilator --main --exe --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style

COV_TOP_F := -f rtl/cm_macros_sim.f -f rtl/cm_top.f -f rtl/cm_chk.f -f dv/top/cm_tb.f

# BUILDS
# The large units and the top level are built at 16 antennas, because a Verilator build of the 64-antenna
# arrays takes longer than the whole target may.
COV_BUILDS += common
cov_common_FILES := -f dv/common/tb_common.f
cov_common_TOP := tb_common

COV_BUILDS += timing_trx
cov_timing_trx_FILES := -f dv/timing/tb_timing.f
cov_timing_trx_TOP := tb_timing
cov_timing_trx_OPTS := -GTRX_EN=1

COV_BUILDS += control_trx64
cov_control_trx64_FILES := -f dv/control/tb_control.f
cov_control_trx64_TOP := tb_control
cov_control_trx64_OPTS := -GN_ANT=64 -GN_BEAM=16 -GTRX_EN=1

COV_BUILDS += report_axi_ul16
cov_report_axi_ul16_FILES := -f dv/control/tb_report_axi.f
cov_report_axi_ul16_TOP := tb_report_axi
cov_report_axi_ul16_OPTS := -GN_ANT=16

COV_BUILDS += commit_trx
cov_commit_trx_FILES := -f dv/control/tb_commit.f
cov_commit_trx_TOP := tb_commit
cov_commit_trx_OPTS := -GTRX_EN=1

COV_BUILDS += ingress_ul64
cov_ingress_ul64_FILES := -f dv/ingress/tb_ingress.f
cov_ingress_ul64_TOP := tb_ingress

COV_BUILDS += ingress_cases
cov_ingress_cases_FILES := -f dv/ingress/tb_ingress_cases.f
cov_ingress_cases_TOP := tb_ingress_cases

COV_BUILDS += egress_beams16
cov_egress_beams16_FILES := -f dv/egress/tb_egress.f
cov_egress_beams16_TOP := tb_egress

COV_BUILDS += mac_ul16
cov_mac_ul16_FILES := -f dv/mac/tb_mac.f
cov_mac_ul16_TOP := tb_mac
cov_mac_ul16_OPTS := -GN_ANT=16 -GN_BEAM=4

COV_BUILDS += weights_ul16
cov_weights_ul16_FILES := -f dv/weights/tb_weights.f
cov_weights_ul16_TOP := tb_weights

COV_BUILDS += covariance_ul16
cov_covariance_ul16_FILES := -f dv/covariance/tb_cov_store.f
cov_covariance_ul16_TOP := tb_cov_store
cov_covariance_ul16_OPTS := -GN_ANT=16

COV_BUILDS += normalizer_ul16
cov_normalizer_ul16_FILES := -f dv/normalizer/tb_normalizer.f
cov_normalizer_ul16_TOP := tb_normalizer
cov_normalizer_ul16_OPTS := -GN_ANT=16

COV_BUILDS += selector_ul16
cov_selector_ul16_FILES := -f dv/selector/tb_subspace_sel.f
cov_selector_ul16_TOP := tb_subspace_sel
cov_selector_ul16_OPTS := -GN_ANT=16 -GN_BEAM=4

COV_BUILDS += job_chain_ul16
cov_job_chain_ul16_FILES := -f dv/selector/tb_job_chain.f
cov_job_chain_ul16_TOP := tb_job_chain
cov_job_chain_ul16_OPTS := -GN_ANT=16 -GN_BEAM=4

COV_BUILDS += jacobi_diag
cov_jacobi_diag_FILES := -f dv/jacobi_diag/files.f
cov_jacobi_diag_TOP := tb_jacobi_diag

COV_BUILDS += jacobi_core_ul16
cov_jacobi_core_ul16_FILES := -f dv/jacobi/cm_jacobi_sim.f
cov_jacobi_core_ul16_TOP := tb
cov_jacobi_core_ul16_OPTS := -GN_ANT=16

COV_BUILDS += jacobi_array_ul16
cov_jacobi_array_ul16_FILES := -f dv/jacobi_array/files.f
cov_jacobi_array_ul16_TOP := tb_jacobi_array
cov_jacobi_array_ul16_OPTS := -GN_ANT=16

COV_BUILDS += top_ul16
cov_top_ul16_FILES := $(COV_TOP_F)
cov_top_ul16_TOP := tb
cov_top_ul16_OPTS := +define+CM_N_ANT=16

COV_BUILDS += top_sound_ul16
cov_top_sound_ul16_FILES := -f dv/top_sound/tb_sound.f
cov_top_sound_ul16_TOP := tb_sound
cov_top_sound_ul16_OPTS := -GN_ANT=16

# RUNS (name, build, plusargs)
cov_run = $(eval COV_RUNS += $(1))$(eval covrun_$(1)_BUILD := $(2))$(eval covrun_$(1)_ARGS := $(3))

# The longest builds and runs come first, so that make -j starts them first.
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
$(call cov_run,top_sound_ul16_sound_soak,top_sound_ul16,+TEST=sound_soak +SEED=quince +SLOTS=60)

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
$(call cov_run,normalizer_ul16,normalizer_ul16,)
$(call cov_run,selector_ul16,selector_ul16,)
$(call cov_run,job_chain_ul16,job_chain_ul16,)
$(call cov_run,jacobi_diag_seed_one,jacobi_diag,)
$(call cov_run,jacobi_core_ul16,jacobi_core_ul16,+stress=8)
$(call cov_run,jacobi_array_ul16,jacobi_array_ul16,)


# TARGETS
.PHONY: coverage coverage-report coverage-builds coverage-runs cov-force

coverage:
	@mkdir -p $(COV_DIR) && rm -rf $(COV_DIR)/run && mkdir -p $(COV_DIR)/run
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(JOBS) coverage-runs || true; \
	  echo "coverage runs took $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report

# A run counts only when it exits 0 and prints its PASSED line, which the summary checks.
coverage-report:
	python3 dv/coverage/cov_summary.py --runs $(COV_DIR)/run --known dv/known_failures.txt \
	  --exclusions dv/coverage/exclusions.txt --rtl rtl --annotate $(COV_DIR)/annotated \
	  $(COV_RUNS)

coverage-builds: $(addprefix $(COV_DIR)/,$(addsuffix /sim,$(COV_BUILDS)))

coverage-runs: $(addprefix $(COV_DIR)/run/,$(addsuffix .rc,$(COV_RUNS)))

# Verilator is always called and skips its own work when no source changed. The C++ is compiled by a
# sub-make, so that it shares the job slots of this make.
$(COV_DIR)/%/sim: cov-force
	@mkdir -p $(@D)
	@echo "build $*"
	@$(COV_VERILATOR) --top-module $(cov_$*_TOP) $(cov_$*_OPTS) $(cov_$*_FILES) -Mdir $(@D) -o sim \
	  > $(COV_DIR)/$*.build.log 2>&1 || { tail -n 20 $(COV_DIR)/$*.build.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(@D) -f V$(cov_$*_TOP).mk OPT_FAST=$(COV_OPT_FAST) OPT_SLOW=$(COV_OPT_SLOW) \
	  >> $(COV_DIR)/$*.build.log 2>&1 || { tail -n 20 $(COV_DIR)/$*.build.log; exit 1; }

cov-force:

.SECONDEXPANSION:
$(COV_DIR)/run/%.rc: $(COV_DIR)/$$(covrun_$$*_BUILD)/sim
	@echo "run   $*"
	@timeout $(COV_TIMEOUT) $(COV_DIR)/$(covrun_$*_BUILD)/sim $(covrun_$*_ARGS) +verilator+seed+1 \
	  +verilator+coverage+file+$(COV_DIR)/run/$*.dat > $(COV_DIR)/run/$*.log 2>&1; echo $$? > $@
