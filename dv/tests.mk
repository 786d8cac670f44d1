# Regression list: every test with its file list, top, seed and arguments.

# JACOBI DIAGONAL PROCESSOR
TESTS += jacobi_diag_seed_one jacobi_diag_seed_two jacobi_diag_random_state
jacobi_diag_seed_one_FILES := dv/jacobi_diag/files.f
jacobi_diag_seed_one_TOP := tb_jacobi_diag
jacobi_diag_seed_one_SEED := 1
jacobi_diag_seed_two_FILES := dv/jacobi_diag/files.f
jacobi_diag_seed_two_TOP := tb_jacobi_diag
jacobi_diag_seed_two_SEED := 2
jacobi_diag_random_state_FILES := dv/jacobi_diag/files.f
jacobi_diag_random_state_TOP := tb_jacobi_diag
jacobi_diag_random_state_SEED := 4
jacobi_diag_random_state_ARGS := $(call SIM_RANDOM_INIT,cm_jacobi_diag,4)

# COMMON BLOCKS
TESTS += common_blocks
common_blocks_FILES := dv/common/tb_common.f
common_blocks_TOP := tb_common
common_blocks_SEED := 1

# INGRESS
TESTS += ingress_ul64_seed_one ingress_ul64_seed_two ingress_ant32 ingress_ul16
ingress_ul64_seed_one_FILES := dv/ingress/tb_ingress.f
ingress_ul64_seed_one_TOP := tb_ingress
ingress_ul64_seed_one_SEED := 1
ingress_ul64_seed_two_FILES := dv/ingress/tb_ingress.f
ingress_ul64_seed_two_TOP := tb_ingress
ingress_ul64_seed_two_SEED := 2
ingress_ant32_FILES := dv/ingress/tb_ingress.f
ingress_ant32_TOP := tb_ingress
ingress_ant32_SEED := 3
ingress_ant32_ARGS := +ant32
ingress_ul16_FILES := dv/ingress/tb_ingress.f
ingress_ul16_TOP := tb_ingress
ingress_ul16_SEED := 4
ingress_ul16_ARGS := $(call SIM_PARAM,N_ANT=16)

# EGRESS
TESTS += egress_beams16 egress_beams4
egress_beams16_FILES := dv/egress/tb_egress.f
egress_beams16_TOP := tb_egress
egress_beams16_SEED := 1
egress_beams4_FILES := dv/egress/tb_egress.f
egress_beams4_TOP := tb_egress
egress_beams4_SEED := 2
egress_beams4_ARGS := $(call SIM_PARAM,N_BEAM=4)
TESTS += egress_long_stall
egress_long_stall_FILES := dv/egress/tb_egress.f
egress_long_stall_TOP := tb_egress
egress_long_stall_SEED := 3
egress_long_stall_ARGS := +long_stall
TESTS += egress_stall_32768 egress_stall_65536 egress_late_limit egress_stale
egress_stall_32768_FILES := dv/egress/tb_egress.f
egress_stall_32768_TOP := tb_egress
egress_stall_32768_SEED := 4
egress_stall_32768_ARGS := +long_stall +deep_stall=32768
egress_stall_65536_FILES := dv/egress/tb_egress.f
egress_stall_65536_TOP := tb_egress
egress_stall_65536_SEED := 5
egress_stall_65536_ARGS := +long_stall +deep_stall=65536
egress_late_limit_FILES := dv/egress/tb_egress.f
egress_late_limit_TOP := tb_egress
egress_late_limit_SEED := 6
egress_late_limit_ARGS := +late_limit
egress_stale_FILES := dv/egress/tb_egress.f
egress_stale_TOP := tb_egress
egress_stale_SEED := 7
egress_stale_ARGS := +stale

# JACOBI CORE (update array, eigenvector array, bit-exact against the model, accuracy against eigh)
TESTS += jacobi_core_ul16 jacobi_core_ul64
jacobi_core_ul16_FILES := dv/jacobi/cm_jacobi_sim.f
jacobi_core_ul16_TOP := tb
jacobi_core_ul16_SEED := 1
jacobi_core_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +stress=8 +dump=$(BUILD)/test/jacobi_core_ul16.dump
jacobi_core_ul16_POST := python3 dv/scripts/check_eigen.py $(BUILD)/test/jacobi_core_ul16.dump
jacobi_core_ul64_FILES := dv/jacobi/cm_jacobi_sim.f
jacobi_core_ul64_TOP := tb
jacobi_core_ul64_SEED := 1
jacobi_core_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +stress=2 +dump=$(BUILD)/test/jacobi_core_ul64.dump
jacobi_core_ul64_POST := python3 dv/scripts/check_eigen.py $(BUILD)/test/jacobi_core_ul64.dump

# WARM JACOBI JOBS (rows of V loaded and read back, warm start, loss flag, bit-exact against the model)
TESTS += jacobi_warm_ul16 jacobi_warm_ul64
jacobi_warm_ul16_FILES := dv/jacobi/cm_jacobi_sim.f
jacobi_warm_ul16_TOP := tb
jacobi_warm_ul16_SEED := 1
jacobi_warm_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +warm +only=jacobi_n16_gate
jacobi_warm_ul64_FILES := dv/jacobi/cm_jacobi_sim.f
jacobi_warm_ul64_TOP := tb
jacobi_warm_ul64_SEED := 1
jacobi_warm_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +warm +only=jacobi_n64_lowrank

# COVARIANCE STORE, NORMALIZER, SELECTOR, JOB CHAIN
TESTS += covariance_ul64 covariance_ul16 covariance_random_state
covariance_ul64_FILES := dv/covariance/tb_cov_store.f
covariance_ul64_TOP := tb_cov_store
covariance_ul64_SEED := 1
covariance_ul16_FILES := dv/covariance/tb_cov_store.f
covariance_ul16_TOP := tb_cov_store
covariance_ul16_SEED := 2
covariance_ul16_ARGS := $(call SIM_PARAM,N_ANT=16)
covariance_random_state_FILES := dv/covariance/tb_cov_store.f
covariance_random_state_TOP := tb_cov_store
covariance_random_state_SEED := 31
covariance_random_state_ARGS := $(call SIM_RANDOM_INIT,cm_cov_store,31)

TESTS += normalizer_ul64 normalizer_ul16
normalizer_ul64_FILES := dv/normalizer/tb_normalizer.f
normalizer_ul64_TOP := tb_normalizer
normalizer_ul64_SEED := 1
normalizer_ul16_FILES := dv/normalizer/tb_normalizer.f
normalizer_ul16_TOP := tb_normalizer
normalizer_ul16_SEED := 2
normalizer_ul16_ARGS := $(call SIM_PARAM,N_ANT=16)

# TRACKING TRANSFORM (model against real arithmetic, unit bit-exact against the model)
TESTS += track_model track_ul64_random_alder track_ul64_random_birch track_ul64_directed track_ul64_active_32 \
  track_ul64_subbands track_ul64_soft_reset track_ul64_hardware_reset track_ul64_extreme_v track_ul16 \
  track_ul16_random_cedar track_ul16_random_state
track_model_FILES := dv/track/tb_track_model.f
track_model_TOP := tb_track_model
track_model_SEED := 1
track_ul64_random_alder_FILES := dv/track/tb_track.f
track_ul64_random_alder_TOP := tb_track
track_ul64_random_alder_SEED := 11
track_ul64_random_alder_ARGS := +case=random +random=8
track_ul64_random_birch_FILES := dv/track/tb_track.f
track_ul64_random_birch_TOP := tb_track
track_ul64_random_birch_SEED := 12
track_ul64_random_birch_ARGS := +case=random +random=8
track_ul64_directed_FILES := dv/track/tb_track.f
track_ul64_directed_TOP := tb_track
track_ul64_directed_SEED := 13
track_ul64_directed_ARGS := +case=directed
track_ul64_active_32_FILES := dv/track/tb_track.f
track_ul64_active_32_TOP := tb_track
track_ul64_active_32_SEED := 14
track_ul64_active_32_ARGS := +case=active_32
track_ul64_subbands_FILES := dv/track/tb_track.f
track_ul64_subbands_TOP := tb_track
track_ul64_subbands_SEED := 15
track_ul64_subbands_ARGS := +case=subbands
track_ul64_soft_reset_FILES := dv/track/tb_track.f
track_ul64_soft_reset_TOP := tb_track
track_ul64_soft_reset_SEED := 16
track_ul64_soft_reset_ARGS := +case=soft_reset
track_ul64_hardware_reset_FILES := dv/track/tb_track.f
track_ul64_hardware_reset_TOP := tb_track
track_ul64_hardware_reset_SEED := 21
track_ul64_hardware_reset_ARGS := +case=hardware_reset
track_ul64_extreme_v_FILES := dv/track/tb_track.f
track_ul64_extreme_v_TOP := tb_track
track_ul64_extreme_v_SEED := 17
track_ul64_extreme_v_ARGS := +case=extreme_v
track_ul16_FILES := dv/track/tb_track.f
track_ul16_TOP := tb_track
track_ul16_SEED := 18
track_ul16_ARGS := $(call SIM_PARAM,N_ANT=16)
track_ul16_random_cedar_FILES := dv/track/tb_track.f
track_ul16_random_cedar_TOP := tb_track
track_ul16_random_cedar_SEED := 19
track_ul16_random_cedar_ARGS := $(call SIM_PARAM,N_ANT=16) +case=random +random=40
track_ul16_random_state_FILES := dv/track/tb_track.f
track_ul16_random_state_TOP := tb_track
track_ul16_random_state_SEED := 20
track_ul16_random_state_ARGS := $(call SIM_PARAM,N_ANT=16) +case=subbands $(call SIM_RANDOM_INIT,cm_track,20)

TESTS += selector_ul64 selector_ul16
selector_ul64_FILES := dv/selector/tb_subspace_sel.f
selector_ul64_TOP := tb_subspace_sel
selector_ul64_SEED := 1
selector_ul16_FILES := dv/selector/tb_subspace_sel.f
selector_ul16_TOP := tb_subspace_sel
selector_ul16_SEED := 2
selector_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4)

TESTS += job_chain_ul64 job_chain_ul16 job_chain_random_state
job_chain_ul64_FILES := dv/selector/tb_job_chain.f
job_chain_ul64_TOP := tb_job_chain
job_chain_ul64_SEED := 1
job_chain_ul16_FILES := dv/selector/tb_job_chain.f
job_chain_ul16_TOP := tb_job_chain
job_chain_ul16_SEED := 2
job_chain_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4)
job_chain_random_state_FILES := dv/selector/tb_job_chain.f
job_chain_random_state_TOP := tb_job_chain
job_chain_random_state_SEED := 7
job_chain_random_state_ARGS := $(call SIM_RANDOM_INIT,cm_job_seq,7)
TESTS += job_chain_track_ul16
job_chain_track_ul16_FILES := dv/selector/tb_job_chain.f
job_chain_track_ul16_TOP := tb_job_chain
job_chain_track_ul16_SEED := 3
job_chain_track_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4) +track
TESTS += job_chain_track_ul64
job_chain_track_ul64_FILES := dv/selector/tb_job_chain.f
job_chain_track_ul64_TOP := tb_job_chain
job_chain_track_ul64_SEED := 3
job_chain_track_ul64_ARGS := +track

# JACOBI ARRAY SMOKE (independent float64 checks of convergence, trace and unitarity)
TESTS += jacobi_array_ul16 jacobi_array_random_state
jacobi_array_ul16_FILES := dv/jacobi_array/files.f
jacobi_array_ul16_TOP := tb_jacobi_array
jacobi_array_ul16_SEED := 1
jacobi_array_ul16_ARGS := $(call SIM_PARAM,N_ANT=16)
jacobi_array_random_state_FILES := dv/jacobi_array/files.f
jacobi_array_random_state_TOP := tb_jacobi_array
jacobi_array_random_state_SEED := 7
jacobi_array_random_state_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_RANDOM_INIT,cm_jacobi_array,7)

# TRACKING JOB CHAIN (normalizer, transform, arrays and selector, cold then warm jobs on a moving channel,
# bit-exact against the job model, accuracy and unitarity against eigh)
TRACK_CHAIN_CHECK = python3 dv/scripts/check_tracking.py --quiet $(BUILD)/test/$(1).dump
TESTS += track_chain_sweep1_ul64 track_chain_sweep3_ul64 track_chain_replaced_ul64 track_chain_ul16
track_chain_sweep1_ul64_FILES := dv/track_chain/tb_track_chain.f
track_chain_sweep1_ul64_TOP := tb_track_chain
track_chain_sweep1_ul64_SEED := 1
track_chain_sweep1_ul64_ARGS := +seed=chain_hazel +occasions=8 +sweeps=1 +move=0.5 +floor=flat \
  +dump=$(BUILD)/test/track_chain_sweep1_ul64.dump
track_chain_sweep1_ul64_POST := $(call TRACK_CHAIN_CHECK,track_chain_sweep1_ul64)
track_chain_sweep3_ul64_FILES := dv/track_chain/tb_track_chain.f
track_chain_sweep3_ul64_TOP := tb_track_chain
track_chain_sweep3_ul64_SEED := 1
track_chain_sweep3_ul64_ARGS := +seed=chain_juniper +occasions=8 +sweeps=3 +move=2.0 +floor=sample \
  +dump=$(BUILD)/test/track_chain_sweep3_ul64.dump
track_chain_sweep3_ul64_POST := $(call TRACK_CHAIN_CHECK,track_chain_sweep3_ul64)
track_chain_replaced_ul64_FILES := dv/track_chain/tb_track_chain.f
track_chain_replaced_ul64_TOP := tb_track_chain
track_chain_replaced_ul64_SEED := 1
track_chain_replaced_ul64_ARGS := +seed=chain_larch +occasions=6 +replace=4 +sweeps=1 +move=0.5 +floor=flat \
  +dump=$(BUILD)/test/track_chain_replaced_ul64.dump
track_chain_replaced_ul64_POST := $(call TRACK_CHAIN_CHECK,track_chain_replaced_ul64)
track_chain_ul16_FILES := dv/track_chain/tb_track_chain.f
track_chain_ul16_TOP := tb_track_chain
track_chain_ul16_SEED := 1
track_chain_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4) +seed=chain_aspen +occasions=256 \
  +sweeps=1 +move=0.5 +floor=sample +dump=$(BUILD)/test/track_chain_ul16.dump
track_chain_ul16_POST := $(call TRACK_CHAIN_CHECK,track_chain_ul16)

# The accuracy runs of 256 warm jobs at 64 antennas, regression only
TRACK_CHAIN_LONG := track_chain_sweep1_flat_ul64 track_chain_sweep1_sample_ul64 track_chain_sweep3_flat_ul64 \
  track_chain_sweep3_sample_ul64
TESTS += $(TRACK_CHAIN_LONG)
track_chain_sweep1_flat_ul64_ARGS := +seed=chain_rowan +sweeps=1 +move=0.5 +floor=flat
track_chain_sweep1_sample_ul64_ARGS := +seed=chain_willow +sweeps=1 +move=0.5 +floor=sample
track_chain_sweep3_flat_ul64_ARGS := +seed=chain_alder +sweeps=3 +move=2.0 +floor=flat
track_chain_sweep3_sample_ul64_ARGS := +seed=chain_yew +sweeps=3 +move=2.0 +floor=sample
define track_chain_long
$(1)_FILES := dv/track_chain/tb_track_chain.f
$(1)_TOP := tb_track_chain
$(1)_SEED := 1
$(1)_ARGS += +occasions=256 +dump=$(BUILD)/test/$(1).dump
$(1)_POST := $(call TRACK_CHAIN_CHECK,$(1))
endef
$(foreach t,$(TRACK_CHAIN_LONG),$(eval $(call track_chain_long,$(t))))

# Fixed-point study: the job model alone over 256 warm jobs, the transform's A0 error, the unitarity of V and the
# captured-energy ratio at the default CAPTURE_THR, on 64 and 16 antennas and on 32 antennas of the 64-antenna build
TRACK_STUDY_FORMS := sweep1_flat sweep1_sample sweep3_flat sweep3_sample sweep3_sample_2n
TRACK_STUDY := $(foreach f,$(TRACK_STUDY_FORMS),track_study_$(f) track_study_ul16_$(f) track_study_ant32_$(f))
TESTS += $(TRACK_STUDY)
TRACK_STUDY_ARGS_sweep1_flat := +sweeps=1 +move=0.5 +floor=flat
TRACK_STUDY_ARGS_sweep1_sample := +sweeps=1 +move=0.5 +floor=sample
TRACK_STUDY_ARGS_sweep3_flat := +sweeps=3 +move=2.0 +floor=flat
TRACK_STUDY_ARGS_sweep3_sample := +sweeps=3 +move=2.0 +floor=sample
TRACK_STUDY_ARGS_sweep3_sample_2n := +sweeps=3 +move=2.0 +floor=sample
track_study_sweep1_flat_ARGS := +seed=study_rowan
track_study_sweep1_sample_ARGS := +seed=study_willow
track_study_sweep3_flat_ARGS := +seed=study_alder
track_study_sweep3_sample_ARGS := +seed=study_yew
# A noise floor of 2 N snapshots spreads the noise eigenvalues over about 12 dB
track_study_sweep3_sample_2n_ARGS := +seed=study_rowan +snapshots=128
$(foreach f,$(TRACK_STUDY_FORMS),$(eval track_study_ul16_$(f)_ARGS := $(call SIM_PARAM,N_ANT=16) \
  +seed=study_ul16_$(f)))
track_study_ul16_sweep3_sample_2n_ARGS += +snapshots=32
$(foreach f,$(TRACK_STUDY_FORMS),$(eval track_study_ant32_$(f)_ARGS := +antennas=32 +seed=study_ant32_$(f)))
track_study_ant32_sweep3_sample_2n_ARGS += +snapshots=64
define track_study
$(1)_FILES := dv/track_chain/tb_track_study.f
$(1)_TOP := tb_track_study
$(1)_SEED := 1
$(1)_ARGS += $(TRACK_STUDY_ARGS_$(2)) +occasions=256 +a0=4 +dump=$(BUILD)/test/$(1).dump
$(1)_POST := python3 dv/scripts/track_study.py $(BUILD)/test/$(1).dump
endef
$(foreach f,$(TRACK_STUDY_FORMS),$(foreach t,track_study_$(f) track_study_ul16_$(f) track_study_ant32_$(f),\
  $(eval $(call track_study,$(t),$(f)))))

# Captured-energy cases of the tracking-loss target on the job model: a stationary channel drawn from 2 N snapshots
# an occasion at k = 0 with its weakest dominant eigenvalue at 1 + sqrt(N/K) over the floor (never flagged), and a
# channel replaced at occasion 8 at k = 0, 1 and 3 (the warm job of the replacement flags at k = 0 and 1, k = 3
# never flags). The same stationary channel with equal dominant eigenvalues is flagged, see the known failures.
TRACK_CAPTURE_SIZES := ul64 ul16 ant32
TRACK_CAPTURE_SIZE_ul64 :=
TRACK_CAPTURE_SIZE_ul16 := $(call SIM_PARAM,N_ANT=16)
TRACK_CAPTURE_SIZE_ant32 := +antennas=32
TRACK_CAPTURE_DRAW_ul64 := 128
TRACK_CAPTURE_DRAW_ul16 := 32
TRACK_CAPTURE_DRAW_ant32 := 64
TRACK_CAPTURE_SEEDS := sorrel bramble thistle
# The replacements at k = 1 of the threshold study, on both floors
TRACK_CAPTURE_REP := $(foreach f,flat sample,$(foreach e,a b c d e f,track_capture_replaced_k1_ul16_$(f)_$(e))) \
  $(foreach e,a b c,track_capture_replaced_k1_ul64_flat_$(e))
TRACK_CAPTURE := $(foreach z,$(TRACK_CAPTURE_SIZES),track_capture_stationary_$(z) $(foreach k,0 1 3,\
  $(foreach e,$(TRACK_CAPTURE_SEEDS),track_capture_replaced_k$(k)_$(z)_$(e)))) \
  $(foreach e,nettle teasel yarrow,track_capture_replaced_k1_ul16_$(e)) $(TRACK_CAPTURE_REP) \
  track_capture_stationary_equal_ul16
TESTS += $(TRACK_CAPTURE)
define track_capture
$(1)_FILES := dv/track_chain/tb_track_study.f
$(1)_TOP := tb_track_study
$(1)_SEED := 1
$(1)_ARGS := $(TRACK_CAPTURE_SIZE_$(2)) +seed=$(3) $(4)
endef
$(foreach z,$(TRACK_CAPTURE_SIZES),$(eval $(call track_capture,track_capture_stationary_$(z),$(z),capture_hawthorn,\
  +occasions=32 +draw=$(TRACK_CAPTURE_DRAW_$(z)) +move=0)))
$(foreach z,$(TRACK_CAPTURE_SIZES),$(foreach k,0 1 3,$(foreach e,$(TRACK_CAPTURE_SEEDS) nettle teasel yarrow,\
  $(eval $(call track_capture,track_capture_replaced_k$(k)_$(z)_$(e),$(z),capture_$(e)_k$(k),+occasions=16 \
  +replace=8 +k=$(k) +move=0.5 +floor=flat +flag_after=$(if $(filter 3,$(k)),0,1))))))
$(foreach z,ul16 ul64,$(foreach f,flat sample,$(foreach e,a b c d e f,$(eval $(call track_capture,\
  track_capture_replaced_k1_$(z)_$(f)_$(e),$(z),rep_$(e),+occasions=16 +replace=8 +k=1 +floor=$(f) +flag_after=1)))))
$(eval $(call track_capture,track_capture_stationary_equal_ul16,ul16,capture_hawthorn,+occasions=32 +draw=32 +move=0 \
  +spread=0 +lowest=1.75))

# TIMING AND CONTROL
TESTS += timing_ul timing_trx_seed_one timing_trx_seed_seven timing_trx_hold_lead
timing_ul_FILES := dv/timing/tb_timing.f
timing_ul_TOP := tb_timing
timing_ul_SEED := 1
timing_ul_ARGS := $(call SIM_PARAM,TRX_EN=0) +seed=1
timing_trx_seed_one_FILES := dv/timing/tb_timing.f
timing_trx_seed_one_TOP := tb_timing
timing_trx_seed_one_SEED := 1
timing_trx_seed_one_ARGS := $(call SIM_PARAM,TRX_EN=1) +seed=1
timing_trx_seed_seven_FILES := dv/timing/tb_timing.f
timing_trx_seed_seven_TOP := tb_timing
timing_trx_seed_seven_SEED := 7
timing_trx_seed_seven_ARGS := $(call SIM_PARAM,TRX_EN=1) +seed=7
timing_trx_hold_lead_FILES := dv/timing/tb_timing.f
timing_trx_hold_lead_TOP := tb_timing
timing_trx_hold_lead_SEED := 1
timing_trx_hold_lead_ARGS := $(call SIM_PARAM,TRX_EN=1) +seed=1 +hold_lead

# A disable with its access phase from 6 cycles before to 2 cycles after a start, a late realignment and a
# natural boundary
TESTS += timing_ul_disable_edge timing_trx_disable_edge
timing_ul_disable_edge_FILES := dv/timing/tb_timing.f
timing_ul_disable_edge_TOP := tb_timing
timing_ul_disable_edge_SEED := 1
timing_ul_disable_edge_ARGS := $(call SIM_PARAM,TRX_EN=0) +seed=1 +disable_edge
timing_trx_disable_edge_FILES := dv/timing/tb_timing.f
timing_trx_disable_edge_TOP := tb_timing
timing_trx_disable_edge_SEED := 1
timing_trx_disable_edge_ARGS := $(call SIM_PARAM,TRX_EN=1) +seed=1 +disable_edge

TESTS += control_ul64 control_trx64 control_ul16
control_ul64_FILES := dv/control/tb_control.f
control_ul64_TOP := tb_control
control_ul64_SEED := 1
control_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) $(call SIM_PARAM,N_BEAM=16) $(call SIM_PARAM,TRX_EN=0) +seed=1
control_trx64_FILES := dv/control/tb_control.f
control_trx64_TOP := tb_control
control_trx64_SEED := 2
control_trx64_ARGS := $(call SIM_PARAM,N_ANT=64) $(call SIM_PARAM,N_BEAM=16) $(call SIM_PARAM,TRX_EN=1) +seed=2
control_ul16_FILES := dv/control/tb_control.f
control_ul16_TOP := tb_control
control_ul16_SEED := 3
control_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4) $(call SIM_PARAM,TRX_EN=0) +seed=3

TESTS += report_axi_ul64 report_axi_ul16
report_axi_ul64_FILES := dv/control/tb_report_axi.f
report_axi_ul64_TOP := tb_report_axi
report_axi_ul64_SEED := 1
report_axi_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +seed=1
report_axi_ul16_FILES := dv/control/tb_report_axi.f
report_axi_ul16_TOP := tb_report_axi
report_axi_ul16_SEED := 2
report_axi_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +seed=2

# Ring register writes against the report manager
TESTS += report_ring
report_ring_FILES := dv/control/tb_report_ring.f
report_ring_TOP := tb_report_ring
report_ring_SEED := 1

# Hardware reset of the report manager while the memory, not reset with it, owes a write response
TESTS += report_ring_reset_in report_ring_reset_after report_ring_reset_burst
report_ring_reset_in_FILES := dv/control/tb_report_ring.f
report_ring_reset_in_TOP := tb_report_ring
report_ring_reset_in_SEED := 1
report_ring_reset_in_ARGS := +reset_response=in
report_ring_reset_after_FILES := dv/control/tb_report_ring.f
report_ring_reset_after_TOP := tb_report_ring
report_ring_reset_after_SEED := 1
report_ring_reset_after_ARGS := +reset_response=after
report_ring_reset_burst_FILES := dv/control/tb_report_ring.f
report_ring_reset_burst_TOP := tb_report_ring
report_ring_reset_burst_SEED := 1
report_ring_reset_burst_ARGS := +reset_response=burst

TESTS += commit_ul commit_trx
commit_ul_FILES := dv/control/tb_commit.f
commit_ul_TOP := tb_commit
commit_ul_SEED := 1
commit_ul_ARGS := $(call SIM_PARAM,TRX_EN=0)
commit_trx_FILES := dv/control/tb_commit.f
commit_trx_TOP := tb_commit
commit_trx_SEED := 1
commit_trx_ARGS := $(call SIM_PARAM,TRX_EN=1)

# MAC ARRAY AND WEIGHT STORE
TESTS += mac_ul64 mac_ul16 mac_random_state
mac_ul64_FILES := dv/mac/tb_mac.f
mac_ul64_TOP := tb_mac
mac_ul64_SEED := 1
mac_ul16_FILES := dv/mac/tb_mac.f
mac_ul16_TOP := tb_mac
mac_ul16_SEED := 2
mac_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4)
mac_random_state_FILES := dv/mac/tb_mac.f
mac_random_state_TOP := tb_mac
mac_random_state_SEED := 3
mac_random_state_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4) \
  $(call SIM_RANDOM_INIT,cm_mac_array,3) $(call SIM_RANDOM_INIT,cm_weight_store,3)

# MAC ARRAY AND WEIGHT STORE, TRX (precode bit-exact, UL ahead of DL, DL drops)
TESTS += mac_trx64 mac_trx16 mac_trx_random_state sva_mac_trx64
mac_trx64_FILES := dv/mac/tb_mac.f
mac_trx64_TOP := tb_mac
mac_trx64_SEED := 5
mac_trx64_ARGS := $(call SIM_PARAM,TRX_EN=1)
mac_trx16_FILES := dv/mac/tb_mac.f
mac_trx16_TOP := tb_mac
mac_trx16_SEED := 6
mac_trx16_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4) $(call SIM_PARAM,TRX_EN=1)
mac_trx_random_state_FILES := dv/mac/tb_mac.f
mac_trx_random_state_TOP := tb_mac
mac_trx_random_state_SEED := 7
mac_trx_random_state_ARGS := $(call SIM_PARAM,N_ANT=16) $(call SIM_PARAM,N_BEAM=4) $(call SIM_PARAM,TRX_EN=1) \
  $(call SIM_RANDOM_INIT,cm_mac_array,7) $(call SIM_RANDOM_INIT,cm_weight_store,7)
sva_mac_trx64_FILES := dv/mac/tb_mac.f
sva_mac_trx64_TOP := tb_mac
sva_mac_trx64_SEED := 8
sva_mac_trx64_ARGS := dv/formal/cm_mac_sched_sva.sv dv/formal/cm_weight_store_sva.sv $(call SIM_PARAM,TRX_EN=1)

TESTS += weights_ul16 weights_ul64 weights_random_state
weights_ul16_FILES := dv/weights/tb_weights.f
weights_ul16_TOP := tb_weights
weights_ul16_SEED := 1
weights_ul64_FILES := dv/weights/tb_weights.f
weights_ul64_TOP := tb_weights
weights_ul64_SEED := 2
weights_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) $(call SIM_PARAM,N_BEAM=16)
weights_random_state_FILES := dv/weights/tb_weights.f
weights_random_state_TOP := tb_weights
weights_random_state_SEED := 4
weights_random_state_ARGS := $(call SIM_RANDOM_INIT,cm_weight_store,4)

# TOP LEVEL, UPLINK PATH (UL64 unless named otherwise)
TESTS += top_full_load
top_full_load_FILES := dv/top/sim.f
top_full_load_TOP := tb
top_full_load_SEED := 1
top_full_load_ARGS := --timescale 1ns/1ps +TEST=full_load +SEED=amber
TESTS += top_full_load_random_ready
top_full_load_random_ready_FILES := dv/top/sim.f
top_full_load_random_ready_TOP := tb
top_full_load_random_ready_SEED := 1
top_full_load_random_ready_ARGS := --timescale 1ns/1ps +TEST=full_load_random_ready +SEED=birch
TESTS += top_full_load_stalls
top_full_load_stalls_FILES := dv/top/sim.f
top_full_load_stalls_TOP := tb
top_full_load_stalls_SEED := 1
top_full_load_stalls_ARGS := --timescale 1ns/1ps +TEST=full_load_stalls +SEED=cedar
TESTS += top_ant32
top_ant32_FILES := dv/top/sim.f
top_ant32_TOP := tb
top_ant32_SEED := 1
top_ant32_ARGS := --timescale 1ns/1ps +TEST=ant32 +SEED=dune
TESTS += top_prb24
top_prb24_FILES := dv/top/sim.f
top_prb24_TOP := tb
top_prb24_SEED := 1
top_prb24_ARGS := --timescale 1ns/1ps +TEST=prb24 +SEED=elm
TESTS += top_scs15
top_scs15_FILES := dv/top/sim.f
top_scs15_TOP := tb
top_scs15_SEED := 1
top_scs15_ARGS := --timescale 1ns/1ps +TEST=scs15 +SEED=fern
TESTS += top_full_scale
top_full_scale_FILES := dv/top/sim.f
top_full_scale_TOP := tb
top_full_scale_SEED := 1
top_full_scale_ARGS := --timescale 1ns/1ps +TEST=full_scale +SEED=gale
TESTS += top_random_config
top_random_config_FILES := dv/top/sim.f
top_random_config_TOP := tb
top_random_config_SEED := 1
top_random_config_ARGS := --timescale 1ns/1ps +TEST=random_config +SEED=oak
TESTS += top_zero_weights
top_zero_weights_FILES := dv/top/sim.f
top_zero_weights_TOP := tb
top_zero_weights_SEED := 1
top_zero_weights_ARGS := --timescale 1ns/1ps +TEST=zero_weights +SEED=amber
TESTS += top_commit_live_before top_commit_live_near top_commit_gap top_pulse_late_cut
top_commit_live_before_FILES := dv/top/sim.f
top_commit_live_before_TOP := tb
top_commit_live_before_SEED := 1
top_commit_live_before_ARGS := --timescale 1ns/1ps +TEST=commit_live_before +SEED=heath
top_commit_live_near_FILES := dv/top/sim.f
top_commit_live_near_TOP := tb
top_commit_live_near_SEED := 1
top_commit_live_near_ARGS := --timescale 1ns/1ps +TEST=commit_live_near +SEED=heath
top_commit_gap_FILES := dv/top/sim.f
top_commit_gap_TOP := tb
top_commit_gap_SEED := 1
top_commit_gap_ARGS := --timescale 1ns/1ps +TEST=commit_gap +SEED=hazel
top_pulse_late_cut_FILES := dv/top/sim.f
top_pulse_late_cut_TOP := tb
top_pulse_late_cut_SEED := 1
top_pulse_late_cut_ARGS := --timescale 1ns/1ps +TEST=pulse_late_cut +SEED=mist
TESTS += top_commit_before
top_commit_before_FILES := dv/top/sim.f
top_commit_before_TOP := tb
top_commit_before_SEED := 1
top_commit_before_ARGS := --timescale 1ns/1ps +TEST=commit_before +SEED=heath
TESTS += top_commit_late
top_commit_late_FILES := dv/top/sim.f
top_commit_late_TOP := tb
top_commit_late_SEED := 1
top_commit_late_ARGS := --timescale 1ns/1ps +TEST=commit_late +SEED=heath
TESTS += top_apb_rules
top_apb_rules_FILES := dv/top/sim.f
top_apb_rules_TOP := tb
top_apb_rules_SEED := 1
top_apb_rules_ARGS := --timescale 1ns/1ps +TEST=apb_rules +SEED=amber
TESTS += top_err_subcarrier
top_err_subcarrier_FILES := dv/top/sim.f
top_err_subcarrier_TOP := tb
top_err_subcarrier_SEED := 1
top_err_subcarrier_ARGS := --timescale 1ns/1ps +TEST=err_subcarrier +SEED=iris
TESTS += top_err_subband
top_err_subband_FILES := dv/top/sim.f
top_err_subband_TOP := tb
top_err_subband_SEED := 1
top_err_subband_ARGS := --timescale 1ns/1ps +TEST=err_subband +SEED=iris
TESTS += top_err_symbol
top_err_symbol_FILES := dv/top/sim.f
top_err_symbol_TOP := tb
top_err_symbol_SEED := 1
top_err_symbol_ARGS := --timescale 1ns/1ps +TEST=err_symbol +SEED=iris
TESTS += top_err_slot
top_err_slot_FILES := dv/top/sim.f
top_err_slot_TOP := tb
top_err_slot_SEED := 1
top_err_slot_ARGS := --timescale 1ns/1ps +TEST=err_slot +SEED=iris
TESTS += top_err_missing_beat
top_err_missing_beat_FILES := dv/top/sim.f
top_err_missing_beat_TOP := tb
top_err_missing_beat_SEED := 1
top_err_missing_beat_ARGS := --timescale 1ns/1ps +TEST=err_missing_beat +SEED=iris
TESTS += top_err_short_symbol
top_err_short_symbol_FILES := dv/top/sim.f
top_err_short_symbol_TOP := tb
top_err_short_symbol_SEED := 1
top_err_short_symbol_ARGS := --timescale 1ns/1ps +TEST=err_short_symbol +SEED=iris
TESTS += top_err_overrun
top_err_overrun_FILES := dv/top/sim.f
top_err_overrun_TOP := tb
top_err_overrun_SEED := 1
top_err_overrun_ARGS := --timescale 1ns/1ps +TEST=err_overrun +SEED=iris
TESTS += top_err_tag_mismatch
top_err_tag_mismatch_FILES := dv/top/sim.f
top_err_tag_mismatch_TOP := tb
top_err_tag_mismatch_SEED := 1
top_err_tag_mismatch_ARGS := --timescale 1ns/1ps +TEST=err_tag_mismatch +SEED=iris
TESTS += top_pulse_late
top_pulse_late_FILES := dv/top/sim.f
top_pulse_late_TOP := tb
top_pulse_late_SEED := 1
top_pulse_late_ARGS := --timescale 1ns/1ps +TEST=pulse_late +SEED=mist
TESTS += top_pulse_early
top_pulse_early_FILES := dv/top/sim.f
top_pulse_early_TOP := tb
top_pulse_early_SEED := 1
top_pulse_early_ARGS := --timescale 1ns/1ps +TEST=pulse_early +SEED=mist
TESTS += top_reset_soft_idle
top_reset_soft_idle_FILES := dv/top/sim.f
top_reset_soft_idle_TOP := tb
top_reset_soft_idle_SEED := 1
top_reset_soft_idle_ARGS := --timescale 1ns/1ps +TEST=reset_soft_idle +SEED=kestrel
TESTS += top_reset_soft_traffic
top_reset_soft_traffic_FILES := dv/top/sim.f
top_reset_soft_traffic_TOP := tb
top_reset_soft_traffic_SEED := 1
top_reset_soft_traffic_ARGS := --timescale 1ns/1ps +TEST=reset_soft_traffic +SEED=kestrel
TESTS += top_reset_hw_idle
top_reset_hw_idle_FILES := dv/top/sim.f
top_reset_hw_idle_TOP := tb
top_reset_hw_idle_SEED := 1
top_reset_hw_idle_ARGS := --timescale 1ns/1ps +TEST=reset_hw_idle +SEED=juniper
TESTS += top_reset_hw_traffic
top_reset_hw_traffic_FILES := dv/top/sim.f
top_reset_hw_traffic_TOP := tb
top_reset_hw_traffic_SEED := 1
top_reset_hw_traffic_ARGS := --timescale 1ns/1ps +TEST=reset_hw_traffic +SEED=juniper
TESTS += top_egress_stall
top_egress_stall_FILES := dv/top/sim.f
top_egress_stall_TOP := tb
top_egress_stall_SEED := 1
top_egress_stall_ARGS := --timescale 1ns/1ps +TEST=egress_stall +SEED=cedar
TESTS += top_egress_long_stall_ul16
top_egress_long_stall_ul16_FILES := dv/top/sim.f
top_egress_long_stall_ul16_TOP := tb
top_egress_long_stall_ul16_SEED := 1
top_egress_long_stall_ul16_ARGS := --timescale 1ns/1ps +define+CM_N_ANT=16 +TEST=egress_long_stall +SEED=tamarack
TESTS += top_report_axi_error
top_report_axi_error_FILES := dv/top/sim.f
top_report_axi_error_TOP := tb
top_report_axi_error_SEED := 1
top_report_axi_error_ARGS := --timescale 1ns/1ps +TEST=report_axi_error +SEED=quill
TESTS += top_report_ring_full
top_report_ring_full_FILES := dv/top/sim.f
top_report_ring_full_TOP := tb
top_report_ring_full_SEED := 1
top_report_ring_full_ARGS := --timescale 1ns/1ps +TEST=report_ring_full +SEED=quill
TESTS += top_full_load_random_state top_full_load_ul16
top_full_load_random_state_FILES := dv/top/sim.f
top_full_load_random_state_TOP := tb
top_full_load_random_state_SEED := 7
top_full_load_random_state_ARGS := --timescale 1ns/1ps +TEST=full_load +SEED=larch $(call SIM_RANDOM_INIT,cm_top,7)
top_full_load_ul16_FILES := dv/top/sim.f
top_full_load_ul16_TOP := tb
top_full_load_ul16_SEED := 1
top_full_load_ul16_ARGS := --timescale 1ns/1ps +define+CM_N_ANT=16 +TEST=full_load +SEED=amber

# TOP LEVEL, SOUNDING TO WEIGHTS
TESTS += sound_accuracy_ul16 \
  sound_symbol13_ul16 \
  sound_sweeps10_ul16 \
  sound_d4_alternate_ul16 \
  sound_d_lowered_ul16 \
  sound_every_slot_ul16 \
  sound_prb24_full_ul16 \
  sound_no_energy_ul16 \
  sound_keep_all_ul16 \
  sound_no_bank_ul16 \
  sound_report_stall_ul16 \
  sound_repeated_ul16 \
  sound_full_scale_ul16 \
  sound_reset_hw_avg_ul16 \
  sound_reset_hw_jacobi_ul16 \
  sound_reset_soft_avg_ul16 \
  sound_reset_soft_jacobi_ul16 \
  sound_pulse_late_ul16 \
  sound_pulse_early_ul16 \
  sound_pulse_missing_ul16 \
  sound_realign_open_early_ul16 \
  sound_realign_open_late_ul16 \
  sound_ingress_errors_ul16 \
  sound_soft_reset_newest_ul16 \
  sound_late_drain_ul16 \
  sound_reset_response_in_reset_ul16_wren \
  sound_reset_response_in_reset_ul16_heron \
  sound_reset_response_after_ul16_hornbeam \
  sound_reset_response_after_ul16_lapwing \
  sound_reset_burst_cut_ul16_curlew \
  sound_reset_response_late_ul16_rook \
  sound_random_ul16_amber \
  sound_random_ul16_damson \
  sound_random_ul16_fig \
  sound_accuracy_ul64 \
  sound_symbol13_ul64 \
  sound_sweeps10_ul64 \
  sound_prb24_full_ul64 \
  sound_every_slot_ul64 \
  sound_ant_change_ul64 \
  sound_ingress_errors_ul64 \
  sound_soft_reset_newest_ul64 \
  sound_late_drain_ul64
sound_accuracy_ul16_FILES := dv/top_sound/tb_sound.f
sound_accuracy_ul16_TOP := tb_sound
sound_accuracy_ul16_SEED := 1
sound_accuracy_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_accuracy +SEED=amber +DUMP=$(BUILD)/test/sound_accuracy_ul16.dump
sound_accuracy_ul16_POST := python3 dv/scripts/check_top_sound.py --min-gap-db 3 $(BUILD)/test/sound_accuracy_ul16.dump
sound_symbol13_ul16_FILES := dv/top_sound/tb_sound.f
sound_symbol13_ul16_TOP := tb_sound
sound_symbol13_ul16_SEED := 1
sound_symbol13_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_symbol13 +SEED=amber
sound_sweeps10_ul16_FILES := dv/top_sound/tb_sound.f
sound_sweeps10_ul16_TOP := tb_sound
sound_sweeps10_ul16_SEED := 1
sound_sweeps10_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_sweeps10 +SEED=amber
sound_d4_alternate_ul16_FILES := dv/top_sound/tb_sound.f
sound_d4_alternate_ul16_TOP := tb_sound
sound_d4_alternate_ul16_SEED := 1
sound_d4_alternate_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_d4_alternate +SEED=amber
sound_d_lowered_ul16_FILES := dv/top_sound/tb_sound.f
sound_d_lowered_ul16_TOP := tb_sound
sound_d_lowered_ul16_SEED := 1
sound_d_lowered_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_d_lowered +SEED=amber
sound_every_slot_ul16_FILES := dv/top_sound/tb_sound.f
sound_every_slot_ul16_TOP := tb_sound
sound_every_slot_ul16_SEED := 1
sound_every_slot_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_every_slot +SEED=amber
sound_prb24_full_ul16_FILES := dv/top_sound/tb_sound.f
sound_prb24_full_ul16_TOP := tb_sound
sound_prb24_full_ul16_SEED := 1
sound_prb24_full_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_prb24_full +SEED=amber
sound_no_energy_ul16_FILES := dv/top_sound/tb_sound.f
sound_no_energy_ul16_TOP := tb_sound
sound_no_energy_ul16_SEED := 1
sound_no_energy_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_no_energy +SEED=amber +DUMP=$(BUILD)/test/sound_no_energy_ul16.dump
sound_no_energy_ul16_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_no_energy_ul16.dump
sound_keep_all_ul16_FILES := dv/top_sound/tb_sound.f
sound_keep_all_ul16_TOP := tb_sound
sound_keep_all_ul16_SEED := 1
sound_keep_all_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_keep_all +SEED=amber
sound_no_bank_ul16_FILES := dv/top_sound/tb_sound.f
sound_no_bank_ul16_TOP := tb_sound
sound_no_bank_ul16_SEED := 1
sound_no_bank_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_no_bank +SEED=amber
sound_report_stall_ul16_FILES := dv/top_sound/tb_sound.f
sound_report_stall_ul16_TOP := tb_sound
sound_report_stall_ul16_SEED := 1
sound_report_stall_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_report_stall +SEED=nettle
sound_repeated_ul16_FILES := dv/top_sound/tb_sound.f
sound_repeated_ul16_TOP := tb_sound
sound_repeated_ul16_SEED := 1
sound_repeated_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_repeated +SEED=amber +DUMP=$(BUILD)/test/sound_repeated_ul16.dump
sound_repeated_ul16_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_repeated_ul16.dump
sound_full_scale_ul16_FILES := dv/top_sound/tb_sound.f
sound_full_scale_ul16_TOP := tb_sound
sound_full_scale_ul16_SEED := 1
sound_full_scale_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_full_scale +SEED=amber +DUMP=$(BUILD)/test/sound_full_scale_ul16.dump
sound_full_scale_ul16_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_full_scale_ul16.dump
# A write response owed across a hardware reset, and a report burst cut by one. The seeds of the owed response
# draw resets of 1 and 4 cycles with the response in the reset and of 3 and 2 cycles with it after, and one
# OKAY and one SLVERR response in each case.
RESET_PORT_TESTS := response_in_reset_ul16_wren response_in_reset_ul16_heron response_after_ul16_hornbeam \
  response_after_ul16_lapwing burst_cut_ul16_curlew response_late_ul16_rook
$(foreach t,$(RESET_PORT_TESTS),$(eval sound_reset_$(t)_FILES := dv/top_sound/tb_sound.f)\
  $(eval sound_reset_$(t)_TOP := tb_sound)$(eval sound_reset_$(t)_SEED := 1)\
  $(eval sound_reset_$(t)_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_reset_$(firstword $(subst _ul16_, ,$(t))) \
    +SEED=$(lastword $(subst _, ,$(t)))))
sound_reset_hw_avg_ul16_FILES := dv/top_sound/tb_sound.f
sound_reset_hw_avg_ul16_TOP := tb_sound
sound_reset_hw_avg_ul16_SEED := 1
sound_reset_hw_avg_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_reset_hw_avg +SEED=amber
sound_reset_hw_jacobi_ul16_FILES := dv/top_sound/tb_sound.f
sound_reset_hw_jacobi_ul16_TOP := tb_sound
sound_reset_hw_jacobi_ul16_SEED := 1
sound_reset_hw_jacobi_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_reset_hw_jacobi +SEED=amber
sound_reset_soft_avg_ul16_FILES := dv/top_sound/tb_sound.f
sound_reset_soft_avg_ul16_TOP := tb_sound
sound_reset_soft_avg_ul16_SEED := 1
sound_reset_soft_avg_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_reset_soft_avg +SEED=amber
sound_reset_soft_jacobi_ul16_FILES := dv/top_sound/tb_sound.f
sound_reset_soft_jacobi_ul16_TOP := tb_sound
sound_reset_soft_jacobi_ul16_SEED := 1
sound_reset_soft_jacobi_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_reset_soft_jacobi +SEED=amber
sound_pulse_late_ul16_FILES := dv/top_sound/tb_sound.f
sound_pulse_late_ul16_TOP := tb_sound
sound_pulse_late_ul16_SEED := 1
sound_pulse_late_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_pulse_late +SEED=amber
sound_pulse_early_ul16_FILES := dv/top_sound/tb_sound.f
sound_pulse_early_ul16_TOP := tb_sound
sound_pulse_early_ul16_SEED := 1
sound_pulse_early_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_pulse_early +SEED=amber
sound_pulse_missing_ul16_FILES := dv/top_sound/tb_sound.f
sound_pulse_missing_ul16_TOP := tb_sound
sound_pulse_missing_ul16_SEED := 1
sound_pulse_missing_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_pulse_missing +SEED=amber
sound_realign_open_early_ul16_FILES := dv/top_sound/tb_sound.f
sound_realign_open_early_ul16_TOP := tb_sound
sound_realign_open_early_ul16_SEED := 1
sound_realign_open_early_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_realign_open_early +SEED=amber
sound_realign_open_late_ul16_FILES := dv/top_sound/tb_sound.f
sound_realign_open_late_ul16_TOP := tb_sound
sound_realign_open_late_ul16_SEED := 1
sound_realign_open_late_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_realign_open_late +SEED=amber
sound_ingress_errors_ul16_FILES := dv/top_sound/tb_sound.f
sound_ingress_errors_ul16_TOP := tb_sound
sound_ingress_errors_ul16_SEED := 1
sound_ingress_errors_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_ingress_errors +SEED=sloe \
  +DUMP=$(BUILD)/test/sound_ingress_errors_ul16.dump
sound_ingress_errors_ul16_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_ingress_errors_ul16.dump
sound_soft_reset_newest_ul16_FILES := dv/top_sound/tb_sound.f
sound_soft_reset_newest_ul16_TOP := tb_sound
sound_soft_reset_newest_ul16_SEED := 1
sound_soft_reset_newest_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_soft_reset_newest +SEED=amber
sound_late_drain_ul16_FILES := dv/top_sound/tb_sound.f
sound_late_drain_ul16_TOP := tb_sound
sound_late_drain_ul16_SEED := 1
sound_late_drain_ul16_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_late_drain +SEED=amber
sound_random_ul16_amber_FILES := dv/top_sound/tb_sound.f
sound_random_ul16_amber_TOP := tb_sound
sound_random_ul16_amber_SEED := 1
sound_random_ul16_amber_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_random +SEED=amber
sound_random_ul16_damson_FILES := dv/top_sound/tb_sound.f
sound_random_ul16_damson_TOP := tb_sound
sound_random_ul16_damson_SEED := 1
sound_random_ul16_damson_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_random +SEED=damson
sound_random_ul16_fig_FILES := dv/top_sound/tb_sound.f
sound_random_ul16_fig_TOP := tb_sound
sound_random_ul16_fig_SEED := 1
sound_random_ul16_fig_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_random +SEED=fig
sound_ingress_errors_ul64_FILES := dv/top_sound/tb_sound.f
sound_ingress_errors_ul64_TOP := tb_sound
sound_ingress_errors_ul64_SEED := 1
sound_ingress_errors_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_ingress_errors +SEED=sloe \
  +DUMP=$(BUILD)/test/sound_ingress_errors_ul64.dump
sound_ingress_errors_ul64_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_ingress_errors_ul64.dump
sound_soft_reset_newest_ul64_FILES := dv/top_sound/tb_sound.f
sound_soft_reset_newest_ul64_TOP := tb_sound
sound_soft_reset_newest_ul64_SEED := 1
sound_soft_reset_newest_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_soft_reset_newest +SEED=amber
sound_late_drain_ul64_FILES := dv/top_sound/tb_sound.f
sound_late_drain_ul64_TOP := tb_sound
sound_late_drain_ul64_SEED := 1
sound_late_drain_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_late_drain +SEED=amber
sound_accuracy_ul64_FILES := dv/top_sound/tb_sound.f
sound_accuracy_ul64_TOP := tb_sound
sound_accuracy_ul64_SEED := 1
sound_accuracy_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_accuracy +SEED=amber +DUMP=$(BUILD)/test/sound_accuracy_ul64.dump
sound_accuracy_ul64_POST := python3 dv/scripts/check_top_sound.py --min-gap-db 3 $(BUILD)/test/sound_accuracy_ul64.dump
sound_symbol13_ul64_FILES := dv/top_sound/tb_sound.f
sound_symbol13_ul64_TOP := tb_sound
sound_symbol13_ul64_SEED := 1
sound_symbol13_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_symbol13 +SEED=amber +PRB=273 +DUMP=$(BUILD)/test/sound_symbol13_ul64.dump
sound_symbol13_ul64_POST := python3 dv/scripts/check_top_sound.py --min-gap-db 3 $(BUILD)/test/sound_symbol13_ul64.dump
sound_sweeps10_ul64_FILES := dv/top_sound/tb_sound.f
sound_sweeps10_ul64_TOP := tb_sound
sound_sweeps10_ul64_SEED := 1
sound_sweeps10_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_sweeps10 +SEED=amber +PRB=273
sound_prb24_full_ul64_FILES := dv/top_sound/tb_sound.f
sound_prb24_full_ul64_TOP := tb_sound
sound_prb24_full_ul64_SEED := 1
sound_prb24_full_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_prb24_full +SEED=amber
sound_every_slot_ul64_FILES := dv/top_sound/tb_sound.f
sound_every_slot_ul64_TOP := tb_sound
sound_every_slot_ul64_SEED := 1
sound_every_slot_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_every_slot +SEED=amber
sound_ant_change_ul64_FILES := dv/top_sound/tb_sound.f
sound_ant_change_ul64_TOP := tb_sound
sound_ant_change_ul64_SEED := 1
sound_ant_change_ul64_ARGS := $(call SIM_PARAM,N_ANT=64) +TEST=sound_ant_change +SEED=amber

# PROOF PROPERTIES AS BOUND SVA IN THE UNIT TESTBENCHES
TESTS += sva_timing sva_control sva_mac_ul16 sva_mac_ul64 sva_weights
sva_timing_FILES := dv/timing/tb_timing.f
sva_timing_TOP := tb_timing
sva_timing_SEED := 1
sva_timing_ARGS := dv/formal/cm_timing_commit_sva.sv $(call SIM_PARAM,TRX_EN=1) +seed=1
sva_control_FILES := dv/control/tb_control.f
sva_control_TOP := tb_control
sva_control_SEED := 1
sva_control_ARGS := dv/formal/cm_shadow_write_sva.sv +seed=1
sva_mac_ul16_FILES := dv/mac/tb_mac.f
sva_mac_ul16_TOP := tb_mac
sva_mac_ul16_SEED := 1
sva_mac_ul16_ARGS := dv/formal/cm_mac_sched_sva.sv dv/formal/cm_weight_store_sva.sv $(call SIM_PARAM,N_ANT=16) \
  $(call SIM_PARAM,N_BEAM=4)
sva_mac_ul64_FILES := dv/mac/tb_mac.f
sva_mac_ul64_TOP := tb_mac
sva_mac_ul64_SEED := 1
sva_mac_ul64_ARGS := dv/formal/cm_mac_sched_sva.sv dv/formal/cm_weight_store_sva.sv
sva_weights_FILES := dv/weights/tb_weights.f
sva_weights_TOP := tb_weights
sva_weights_SEED := 1
sva_weights_ARGS := dv/formal/cm_weight_store_sva.sv
TESTS += sva_track_ul16 sva_track_ul64
sva_track_ul16_FILES := dv/track/tb_track.f
sva_track_ul16_TOP := tb_track
sva_track_ul16_SEED := 18
sva_track_ul16_ARGS := dv/formal/cm_track_store_sva.sv $(call SIM_PARAM,N_ANT=16)
sva_track_ul64_FILES := dv/track/tb_track.f
sva_track_ul64_TOP := tb_track
sva_track_ul64_SEED := 19
sva_track_ul64_ARGS := dv/formal/cm_track_store_sva.sv +case=soft_reset
TESTS += sva_track_sound_ul16
sva_track_sound_ul16_FILES := dv/top_sound/tb_sound.f
sva_track_sound_ul16_TOP := tb_sound
sva_track_sound_ul16_SEED := 1
sva_track_sound_ul16_ARGS := dv/formal/cm_track_store_sva.sv $(call SIM_PARAM,N_ANT=16) +TEST=sound_soft_reset_newest \
  +SEED=amber

# WEIGHT STORE WITH THE ARRAY NEVER IDLE (old banks released by reads of the new slot alone)
TESTS += weights_busy_ul16 weights_busy_trx64
weights_busy_ul16_FILES := dv/weights/tb_weights.f
weights_busy_ul16_TOP := tb_weights
weights_busy_ul16_SEED := 9
weights_busy_ul16_ARGS := +busy_array
weights_busy_trx64_FILES := dv/weights/tb_weights.f
weights_busy_trx64_TOP := tb_weights
weights_busy_trx64_SEED := 10
weights_busy_trx64_ARGS := $(call SIM_PARAM,N_ANT=64) $(call SIM_PARAM,N_BEAM=16) $(call SIM_PARAM,TRX_EN=1) +busy_array

# WEIGHT STORE, TRX64 (DL activation, calibration tables, soft reset between the two activations)
TESTS += weights_trx64 weights_trx64_random_state sva_weights_trx64
weights_trx64_FILES := dv/weights/tb_weights.f
weights_trx64_TOP := tb_weights
weights_trx64_SEED := 5
weights_trx64_ARGS := $(call SIM_PARAM,N_ANT=64) $(call SIM_PARAM,N_BEAM=16) $(call SIM_PARAM,TRX_EN=1)
weights_trx64_random_state_FILES := dv/weights/tb_weights.f
weights_trx64_random_state_TOP := tb_weights
weights_trx64_random_state_SEED := 6
weights_trx64_random_state_ARGS := $(call SIM_PARAM,N_ANT=64) $(call SIM_PARAM,N_BEAM=16) $(call SIM_PARAM,TRX_EN=1) \
  $(call SIM_RANDOM_INIT,cm_weight_store,6)
sva_weights_trx64_FILES := dv/weights/tb_weights.f
sva_weights_trx64_TOP := tb_weights
sva_weights_trx64_SEED := 3
sva_weights_trx64_ARGS := dv/formal/cm_weight_store_sva.sv $(call SIM_PARAM,N_ANT=64) $(call SIM_PARAM,N_BEAM=16) \
  $(call SIM_PARAM,TRX_EN=1)

# INGRESS DIRECTED CASES (deskew classification, realignment mark)
TESTS += ingress_cases
ingress_cases_FILES := dv/ingress/tb_ingress_cases.f
ingress_cases_TOP := tb_ingress_cases
ingress_cases_SEED := 1

# SOAK: random activation over thousands of slots on UL16. CI runs the short seed, make soak the others.
TESTS += sound_soak_ul16_short
sound_soak_ul16_short_FILES := dv/top_sound/tb_sound.f
sound_soak_ul16_short_TOP := tb_sound
sound_soak_ul16_short_SEED := 1
sound_soak_ul16_short_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_soak +SEED=quince +SLOTS=60

SOAK_TESTS := soak_ul16_30k_alder soak_ul16_30k_rowan soak_ul16_30k_hornbeam soak_ul16_30k_linden \
  soak_ul16_15k_sorrel soak_ul16_15k_teasel soak_ul16_15k_yarrow soak_ul16_15k_vetch
$(foreach t,$(filter soak_ul16_30k_%,$(SOAK_TESTS)),$(eval $(t)_ARGS := +SLOTS=350))
$(foreach t,$(filter soak_ul16_15k_%,$(SOAK_TESTS)),$(eval $(t)_ARGS := +SLOTS=150 +SCS15))
$(foreach t,$(SOAK_TESTS),$(eval $(t)_FILES := dv/top_sound/tb_sound.f)$(eval $(t)_TOP := tb_sound)\
  $(eval $(t)_SEED := 1)$(eval $(t)_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_soak \
  +SEED=$(lastword $(subst _, ,$(t))) $($(t)_ARGS)))

# DL INGRESS (TRX64)
TESTS += dl_ingress_seed_one dl_ingress_seed_two dl_ingress_random_state
dl_ingress_seed_one_FILES := dv/dl_ingress/tb_dl_ingress.f
dl_ingress_seed_one_TOP := tb_dl_ingress
dl_ingress_seed_one_SEED := 1
dl_ingress_seed_two_FILES := dv/dl_ingress/tb_dl_ingress.f
dl_ingress_seed_two_TOP := tb_dl_ingress
dl_ingress_seed_two_SEED := 2
dl_ingress_random_state_FILES := dv/dl_ingress/tb_dl_ingress.f
dl_ingress_random_state_TOP := tb_dl_ingress
dl_ingress_random_state_SEED := 5
dl_ingress_random_state_ARGS := $(call SIM_RANDOM_INIT,cm_dl_ingress,5)

# DL EGRESS (TRX64)
TESTS += dl_egress_ant64 dl_egress_ant32 dl_egress_random_state
dl_egress_ant64_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_ant64_TOP := tb_dl_egress
dl_egress_ant64_SEED := 1
dl_egress_ant32_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_ant32_TOP := tb_dl_egress
dl_egress_ant32_SEED := 2
dl_egress_ant32_ARGS := +ant32
dl_egress_random_state_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_random_state_TOP := tb_dl_egress
dl_egress_random_state_SEED := 6
dl_egress_random_state_ARGS := $(call SIM_RANDOM_INIT,cm_dl_egress,6)
TESTS += dl_egress_long_stall_ant64 dl_egress_long_stall_ant32
dl_egress_long_stall_ant64_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_long_stall_ant64_TOP := tb_dl_egress
dl_egress_long_stall_ant64_SEED := 3
dl_egress_long_stall_ant64_ARGS := +long_stall
dl_egress_long_stall_ant32_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_long_stall_ant32_TOP := tb_dl_egress
dl_egress_long_stall_ant32_SEED := 4
dl_egress_long_stall_ant32_ARGS := +ant32 +long_stall
TESTS += dl_egress_stall_32768 dl_egress_stall_65536 dl_egress_late_soft_reset
dl_egress_stall_32768_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_stall_32768_TOP := tb_dl_egress
dl_egress_stall_32768_SEED := 7
dl_egress_stall_32768_ARGS := +long_stall +deep_stall=32768
dl_egress_stall_65536_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_stall_65536_TOP := tb_dl_egress
dl_egress_stall_65536_SEED := 8
dl_egress_stall_65536_ARGS := +long_stall +deep_stall=65536
dl_egress_late_soft_reset_FILES := dv/dl_egress/tb_dl_egress.f
dl_egress_late_soft_reset_TOP := tb_dl_egress
dl_egress_late_soft_reset_SEED := 9
dl_egress_late_soft_reset_ARGS := +late_before_soft_reset

# TOP LEVEL, TRX64 DOWNLINK
TESTS += trx_dl_random_ready \
  trx_dl_port_stalls \
  trx_dl_errors \
  trx_dl_overflow \
  trx_dl_long_stall \
  trx_cal_commit \
  trx_switch_hold \
  trx_reset_hw \
  trx_reset_soft \
  trx_r3_d4_alternate \
  trx_r3_d_lowered \
  trx_r5_single_ue \
  trx_r7_soft_reset_split \
  trx_realign_early_dl \
  trx_realign_late_dl
trx_dl_random_ready_FILES := dv/top_trx/tb_trx.f
trx_dl_random_ready_TOP := tb_trx
trx_dl_random_ready_SEED := 1
trx_dl_random_ready_ARGS := --timescale 1ns/1ps +TEST=trx_dl_random_ready +SEED=alder
trx_dl_port_stalls_FILES := dv/top_trx/tb_trx.f
trx_dl_port_stalls_TOP := tb_trx
trx_dl_port_stalls_SEED := 1
trx_dl_port_stalls_ARGS := --timescale 1ns/1ps +TEST=trx_dl_port_stalls +SEED=aspen
trx_dl_errors_FILES := dv/top_trx/tb_trx.f
trx_dl_errors_TOP := tb_trx
trx_dl_errors_SEED := 1
trx_dl_errors_ARGS := --timescale 1ns/1ps +TEST=trx_dl_errors +SEED=rowan
trx_dl_overflow_FILES := dv/top_trx/tb_trx.f
trx_dl_overflow_TOP := tb_trx
trx_dl_overflow_SEED := 1
trx_dl_overflow_ARGS := --timescale 1ns/1ps +TEST=trx_dl_overflow +SEED=hazel
trx_dl_long_stall_FILES := dv/top_trx/tb_trx.f
trx_dl_long_stall_TOP := tb_trx
trx_dl_long_stall_SEED := 1
trx_dl_long_stall_ARGS := --timescale 1ns/1ps +TEST=trx_dl_long_stall +SEED=sequoia
trx_cal_commit_FILES := dv/top_trx/tb_trx.f
trx_cal_commit_TOP := tb_trx
trx_cal_commit_SEED := 1
trx_cal_commit_ARGS := --timescale 1ns/1ps +TEST=trx_cal_commit +SEED=willow
trx_switch_hold_FILES := dv/top_trx/tb_trx.f
trx_switch_hold_TOP := tb_trx
trx_switch_hold_SEED := 1
trx_switch_hold_ARGS := --timescale 1ns/1ps +TEST=trx_switch_hold +SEED=poplar
trx_reset_hw_FILES := dv/top_trx/tb_trx.f
trx_reset_hw_TOP := tb_trx
trx_reset_hw_SEED := 1
trx_reset_hw_ARGS := --timescale 1ns/1ps +TEST=trx_reset_hw +SEED=yew
trx_reset_soft_FILES := dv/top_trx/tb_trx.f
trx_reset_soft_TOP := tb_trx
trx_reset_soft_SEED := 1
trx_reset_soft_ARGS := --timescale 1ns/1ps +TEST=trx_reset_soft +SEED=holly
trx_r3_d4_alternate_FILES := dv/top_trx/tb_trx.f
trx_r3_d4_alternate_TOP := tb_trx
trx_r3_d4_alternate_SEED := 1
trx_r3_d4_alternate_ARGS := --timescale 1ns/1ps +TEST=trx_r3_d4_alternate +SEED=maple
trx_r3_d_lowered_FILES := dv/top_trx/tb_trx.f
trx_r3_d_lowered_TOP := tb_trx
trx_r3_d_lowered_SEED := 1
trx_r3_d_lowered_ARGS := --timescale 1ns/1ps +TEST=trx_r3_d_lowered +SEED=lime
trx_r5_single_ue_FILES := dv/top_trx/tb_trx.f
trx_r5_single_ue_TOP := tb_trx
trx_r5_single_ue_SEED := 1
trx_r5_single_ue_ARGS := --timescale 1ns/1ps +TEST=trx_r5_single_ue +SEED=cherry
trx_r7_soft_reset_split_FILES := dv/top_trx/tb_trx.f
trx_r7_soft_reset_split_TOP := tb_trx
trx_r7_soft_reset_split_SEED := 1
trx_r7_soft_reset_split_ARGS := --timescale 1ns/1ps +TEST=trx_r7_soft_reset_split +SEED=elder
trx_realign_early_dl_FILES := dv/top_trx/tb_trx.f
trx_realign_early_dl_TOP := tb_trx
trx_realign_early_dl_SEED := 1
trx_realign_early_dl_ARGS := --timescale 1ns/1ps +TEST=trx_realign_early_dl +SEED=hawthorn
trx_realign_late_dl_FILES := dv/top_trx/tb_trx.f
trx_realign_late_dl_TOP := tb_trx
trx_realign_late_dl_SEED := 1
trx_realign_late_dl_ARGS := --timescale 1ns/1ps +TEST=trx_realign_late_dl +SEED=blackthorn
TESTS += trx_dl_drain_wait
trx_dl_drain_wait_FILES := dv/top_trx/tb_trx.f
trx_dl_drain_wait_TOP := tb_trx
trx_dl_drain_wait_SEED := 1
trx_dl_drain_wait_ARGS := --timescale 1ns/1ps +TEST=trx_dl_drain_wait +SEED=rowan
# A DL vector held by a drain wait and taken at its late limit, or one cycle after it. At 64 antennas a vector
# held through a drain of 131 beats is always late, so these run on TRX16 only.
TESTS += trx_dl_drain_limit_trx16 trx_dl_drain_past_trx16
trx_dl_drain_limit_trx16_FILES := dv/top_trx/tb_trx.f
trx_dl_drain_limit_trx16_TOP := tb_trx
trx_dl_drain_limit_trx16_SEED := 1
trx_dl_drain_limit_trx16_ARGS := --timescale 1ns/1ps +TEST=trx_dl_drain_limit +SEED=rowan +define+CM_N_ANT=16
trx_dl_drain_past_trx16_FILES := dv/top_trx/tb_trx.f
trx_dl_drain_past_trx16_TOP := tb_trx
trx_dl_drain_past_trx16_SEED := 1
trx_dl_drain_past_trx16_ARGS := --timescale 1ns/1ps +TEST=trx_dl_drain_past +SEED=rowan +define+CM_N_ANT=16
TESTS += trx_long_disable_soft_reset trx_long_disable_no_soft_reset
trx_long_disable_soft_reset_FILES := dv/top_trx/tb_trx.f
trx_long_disable_soft_reset_TOP := tb_trx
trx_long_disable_soft_reset_SEED := 1
trx_long_disable_soft_reset_ARGS := --timescale 1ns/1ps +TEST=trx_long_disable_soft_reset +SEED=linden
trx_long_disable_no_soft_reset_FILES := dv/top_trx/tb_trx.f
trx_long_disable_no_soft_reset_TOP := tb_trx
trx_long_disable_no_soft_reset_SEED := 1
trx_long_disable_no_soft_reset_ARGS := --timescale 1ns/1ps +TEST=trx_long_disable_no_soft_reset +SEED=linden
# Calibration writes with byte strobes, and a disable in each cycle around three kinds of slot start
TESTS += trx_cal_strobe trx_disable_edge
trx_cal_strobe_FILES := dv/top_trx/tb_trx.f
trx_cal_strobe_TOP := tb_trx
trx_cal_strobe_SEED := 1
trx_cal_strobe_ARGS := --timescale 1ns/1ps +TEST=trx_cal_strobe +SEED=aspen
trx_disable_edge_FILES := dv/top_trx/tb_trx.f
trx_disable_edge_TOP := tb_trx
trx_disable_edge_SEED := 1
trx_disable_edge_ARGS := --timescale 1ns/1ps +TEST=trx_disable_edge +SEED=wren
# The worst warm mix of the DL deadline table on each side of its largest DL_ADVANCE
TESTS += trx_track_deadline_advance7 trx_track_deadline_advance8
trx_track_deadline_advance7_FILES := dv/top_trx/tb_trx.f
trx_track_deadline_advance7_TOP := tb_trx
trx_track_deadline_advance7_SEED := 1
trx_track_deadline_advance7_ARGS := --timescale 1ns/1ps +TEST=trx_track_deadline_advance7 +SEED=sloe
trx_track_deadline_advance8_FILES := dv/top_trx/tb_trx.f
trx_track_deadline_advance8_TOP := tb_trx
trx_track_deadline_advance8_SEED := 1
trx_track_deadline_advance8_ARGS := --timescale 1ns/1ps +TEST=trx_track_deadline_advance8 +SEED=sloe

# TOP LEVEL, UPLINK TESTS ON TRX64 (a subset in the regression, all of them in test-trx-full)
TESTS += top_full_load_trx64 \
  top_err_tag_mismatch_trx64 \
  top_reset_hw_traffic_trx64 \
  sound_accuracy_trx64
TRX_FULL_TESTS := top_full_load_trx64 \
  top_full_load_random_ready_trx64 \
  top_full_load_stalls_trx64 \
  top_ant32_trx64 \
  top_prb24_trx64 \
  top_scs15_trx64 \
  top_full_scale_trx64 \
  top_random_config_trx64 \
  top_commit_before_trx64 \
  top_commit_late_trx64 \
  top_apb_rules_trx64 \
  top_err_subcarrier_trx64 \
  top_err_subband_trx64 \
  top_err_symbol_trx64 \
  top_err_slot_trx64 \
  top_err_missing_beat_trx64 \
  top_err_short_symbol_trx64 \
  top_err_overrun_trx64 \
  top_err_tag_mismatch_trx64 \
  top_pulse_late_trx64 \
  top_pulse_early_trx64 \
  top_reset_soft_idle_trx64 \
  top_reset_soft_traffic_trx64 \
  top_reset_hw_idle_trx64 \
  top_reset_hw_traffic_trx64 \
  top_egress_stall_trx64 \
  top_report_axi_error_trx64 \
  top_report_ring_full_trx64 \
  top_full_load_random_state_trx64 \
  sound_accuracy_trx64 \
  sound_symbol13_trx64 \
  sound_sweeps10_trx64 \
  sound_d4_alternate_trx64 \
  sound_d_lowered_trx64 \
  sound_every_slot_trx64 \
  sound_prb24_full_trx64 \
  sound_no_energy_trx64 \
  sound_keep_all_trx64 \
  sound_repeated_trx64 \
  sound_full_scale_trx64 \
  sound_reset_hw_avg_trx64 \
  sound_reset_hw_jacobi_trx64 \
  sound_reset_soft_avg_trx64 \
  sound_reset_soft_jacobi_trx64 \
  sound_pulse_late_trx64 \
  sound_pulse_early_trx64 \
  sound_pulse_missing_trx64 \
  sound_random_amber_trx64 \
  sound_random_damson_trx64 \
  sound_random_fig_trx64 \
  sound_ant_change_trx64
top_full_load_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_full_load_trx64_TOP := tb_ul_trx
top_full_load_trx64_SEED := 1
top_full_load_trx64_ARGS := --timescale 1ns/1ps +TEST=full_load +SEED=amber
top_full_load_random_ready_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_full_load_random_ready_trx64_TOP := tb_ul_trx
top_full_load_random_ready_trx64_SEED := 1
top_full_load_random_ready_trx64_ARGS := --timescale 1ns/1ps +TEST=full_load_random_ready +SEED=birch
top_full_load_stalls_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_full_load_stalls_trx64_TOP := tb_ul_trx
top_full_load_stalls_trx64_SEED := 1
top_full_load_stalls_trx64_ARGS := --timescale 1ns/1ps +TEST=full_load_stalls +SEED=cedar
top_ant32_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_ant32_trx64_TOP := tb_ul_trx
top_ant32_trx64_SEED := 1
top_ant32_trx64_ARGS := --timescale 1ns/1ps +TEST=ant32 +SEED=dune
top_prb24_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_prb24_trx64_TOP := tb_ul_trx
top_prb24_trx64_SEED := 1
top_prb24_trx64_ARGS := --timescale 1ns/1ps +TEST=prb24 +SEED=elm
top_scs15_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_scs15_trx64_TOP := tb_ul_trx
top_scs15_trx64_SEED := 1
top_scs15_trx64_ARGS := --timescale 1ns/1ps +TEST=scs15 +SEED=fern
top_full_scale_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_full_scale_trx64_TOP := tb_ul_trx
top_full_scale_trx64_SEED := 1
top_full_scale_trx64_ARGS := --timescale 1ns/1ps +TEST=full_scale +SEED=gale
top_random_config_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_random_config_trx64_TOP := tb_ul_trx
top_random_config_trx64_SEED := 1
top_random_config_trx64_ARGS := --timescale 1ns/1ps +TEST=random_config +SEED=oak
top_commit_before_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_commit_before_trx64_TOP := tb_ul_trx
top_commit_before_trx64_SEED := 1
top_commit_before_trx64_ARGS := --timescale 1ns/1ps +TEST=commit_before +SEED=heath
top_commit_late_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_commit_late_trx64_TOP := tb_ul_trx
top_commit_late_trx64_SEED := 1
top_commit_late_trx64_ARGS := --timescale 1ns/1ps +TEST=commit_late +SEED=heath
top_apb_rules_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_apb_rules_trx64_TOP := tb_ul_trx
top_apb_rules_trx64_SEED := 1
top_apb_rules_trx64_ARGS := --timescale 1ns/1ps +TEST=apb_rules +SEED=amber
top_err_subcarrier_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_subcarrier_trx64_TOP := tb_ul_trx
top_err_subcarrier_trx64_SEED := 1
top_err_subcarrier_trx64_ARGS := --timescale 1ns/1ps +TEST=err_subcarrier +SEED=iris
top_err_subband_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_subband_trx64_TOP := tb_ul_trx
top_err_subband_trx64_SEED := 1
top_err_subband_trx64_ARGS := --timescale 1ns/1ps +TEST=err_subband +SEED=iris
top_err_symbol_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_symbol_trx64_TOP := tb_ul_trx
top_err_symbol_trx64_SEED := 1
top_err_symbol_trx64_ARGS := --timescale 1ns/1ps +TEST=err_symbol +SEED=iris
top_err_slot_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_slot_trx64_TOP := tb_ul_trx
top_err_slot_trx64_SEED := 1
top_err_slot_trx64_ARGS := --timescale 1ns/1ps +TEST=err_slot +SEED=iris
top_err_missing_beat_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_missing_beat_trx64_TOP := tb_ul_trx
top_err_missing_beat_trx64_SEED := 1
top_err_missing_beat_trx64_ARGS := --timescale 1ns/1ps +TEST=err_missing_beat +SEED=iris
top_err_short_symbol_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_short_symbol_trx64_TOP := tb_ul_trx
top_err_short_symbol_trx64_SEED := 1
top_err_short_symbol_trx64_ARGS := --timescale 1ns/1ps +TEST=err_short_symbol +SEED=iris
top_err_overrun_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_overrun_trx64_TOP := tb_ul_trx
top_err_overrun_trx64_SEED := 1
top_err_overrun_trx64_ARGS := --timescale 1ns/1ps +TEST=err_overrun +SEED=iris
top_err_tag_mismatch_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_err_tag_mismatch_trx64_TOP := tb_ul_trx
top_err_tag_mismatch_trx64_SEED := 1
top_err_tag_mismatch_trx64_ARGS := --timescale 1ns/1ps +TEST=err_tag_mismatch +SEED=iris
top_pulse_late_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_pulse_late_trx64_TOP := tb_ul_trx
top_pulse_late_trx64_SEED := 1
top_pulse_late_trx64_ARGS := --timescale 1ns/1ps +TEST=pulse_late +SEED=mist
top_pulse_early_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_pulse_early_trx64_TOP := tb_ul_trx
top_pulse_early_trx64_SEED := 1
top_pulse_early_trx64_ARGS := --timescale 1ns/1ps +TEST=pulse_early +SEED=mist
top_reset_soft_idle_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_reset_soft_idle_trx64_TOP := tb_ul_trx
top_reset_soft_idle_trx64_SEED := 1
top_reset_soft_idle_trx64_ARGS := --timescale 1ns/1ps +TEST=reset_soft_idle +SEED=kestrel
top_reset_soft_traffic_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_reset_soft_traffic_trx64_TOP := tb_ul_trx
top_reset_soft_traffic_trx64_SEED := 1
top_reset_soft_traffic_trx64_ARGS := --timescale 1ns/1ps +TEST=reset_soft_traffic +SEED=kestrel
top_reset_hw_idle_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_reset_hw_idle_trx64_TOP := tb_ul_trx
top_reset_hw_idle_trx64_SEED := 1
top_reset_hw_idle_trx64_ARGS := --timescale 1ns/1ps +TEST=reset_hw_idle +SEED=juniper
top_reset_hw_traffic_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_reset_hw_traffic_trx64_TOP := tb_ul_trx
top_reset_hw_traffic_trx64_SEED := 1
top_reset_hw_traffic_trx64_ARGS := --timescale 1ns/1ps +TEST=reset_hw_traffic +SEED=juniper
top_egress_stall_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_egress_stall_trx64_TOP := tb_ul_trx
top_egress_stall_trx64_SEED := 1
top_egress_stall_trx64_ARGS := --timescale 1ns/1ps +TEST=egress_stall +SEED=cedar
top_report_axi_error_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_report_axi_error_trx64_TOP := tb_ul_trx
top_report_axi_error_trx64_SEED := 1
top_report_axi_error_trx64_ARGS := --timescale 1ns/1ps +TEST=report_axi_error +SEED=quill
top_report_ring_full_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_report_ring_full_trx64_TOP := tb_ul_trx
top_report_ring_full_trx64_SEED := 1
top_report_ring_full_trx64_ARGS := --timescale 1ns/1ps +TEST=report_ring_full +SEED=quill
top_full_load_random_state_trx64_FILES := dv/top_trx/tb_ul_trx.f
top_full_load_random_state_trx64_TOP := tb_ul_trx
top_full_load_random_state_trx64_SEED := 7
top_full_load_random_state_trx64_ARGS := --timescale 1ns/1ps +TEST=full_load +SEED=larch $(call SIM_RANDOM_INIT,cm_top,7)
sound_accuracy_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_accuracy_trx64_TOP := tb_sound_trx
sound_accuracy_trx64_SEED := 1
sound_accuracy_trx64_ARGS := +TEST=sound_accuracy +SEED=amber +DUMP=$(BUILD)/test/sound_accuracy_trx64.dump
sound_accuracy_trx64_POST := python3 dv/scripts/check_top_sound.py --min-gap-db 3 $(BUILD)/test/sound_accuracy_trx64.dump
sound_symbol13_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_symbol13_trx64_TOP := tb_sound_trx
sound_symbol13_trx64_SEED := 1
sound_symbol13_trx64_ARGS := +TEST=sound_symbol13 +SEED=amber
sound_sweeps10_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_sweeps10_trx64_TOP := tb_sound_trx
sound_sweeps10_trx64_SEED := 1
sound_sweeps10_trx64_ARGS := +TEST=sound_sweeps10 +SEED=amber
sound_d4_alternate_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_d4_alternate_trx64_TOP := tb_sound_trx
sound_d4_alternate_trx64_SEED := 1
sound_d4_alternate_trx64_ARGS := +TEST=sound_d4_alternate +SEED=amber
sound_d_lowered_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_d_lowered_trx64_TOP := tb_sound_trx
sound_d_lowered_trx64_SEED := 1
sound_d_lowered_trx64_ARGS := +TEST=sound_d_lowered +SEED=amber
sound_every_slot_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_every_slot_trx64_TOP := tb_sound_trx
sound_every_slot_trx64_SEED := 1
sound_every_slot_trx64_ARGS := +TEST=sound_every_slot +SEED=amber
sound_prb24_full_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_prb24_full_trx64_TOP := tb_sound_trx
sound_prb24_full_trx64_SEED := 1
sound_prb24_full_trx64_ARGS := +TEST=sound_prb24_full +SEED=amber
sound_no_energy_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_no_energy_trx64_TOP := tb_sound_trx
sound_no_energy_trx64_SEED := 1
sound_no_energy_trx64_ARGS := +TEST=sound_no_energy +SEED=amber +DUMP=$(BUILD)/test/sound_no_energy_trx64.dump
sound_no_energy_trx64_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_no_energy_trx64.dump
sound_keep_all_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_keep_all_trx64_TOP := tb_sound_trx
sound_keep_all_trx64_SEED := 1
sound_keep_all_trx64_ARGS := +TEST=sound_keep_all +SEED=amber
sound_repeated_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_repeated_trx64_TOP := tb_sound_trx
sound_repeated_trx64_SEED := 1
sound_repeated_trx64_ARGS := +TEST=sound_repeated +SEED=amber +DUMP=$(BUILD)/test/sound_repeated_trx64.dump
sound_repeated_trx64_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_repeated_trx64.dump
sound_full_scale_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_full_scale_trx64_TOP := tb_sound_trx
sound_full_scale_trx64_SEED := 1
sound_full_scale_trx64_ARGS := +TEST=sound_full_scale +SEED=amber +DUMP=$(BUILD)/test/sound_full_scale_trx64.dump
sound_full_scale_trx64_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_full_scale_trx64.dump
sound_reset_hw_avg_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_reset_hw_avg_trx64_TOP := tb_sound_trx
sound_reset_hw_avg_trx64_SEED := 1
sound_reset_hw_avg_trx64_ARGS := +TEST=sound_reset_hw_avg +SEED=amber
sound_reset_hw_jacobi_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_reset_hw_jacobi_trx64_TOP := tb_sound_trx
sound_reset_hw_jacobi_trx64_SEED := 1
sound_reset_hw_jacobi_trx64_ARGS := +TEST=sound_reset_hw_jacobi +SEED=amber
sound_reset_soft_avg_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_reset_soft_avg_trx64_TOP := tb_sound_trx
sound_reset_soft_avg_trx64_SEED := 1
sound_reset_soft_avg_trx64_ARGS := +TEST=sound_reset_soft_avg +SEED=amber
sound_reset_soft_jacobi_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_reset_soft_jacobi_trx64_TOP := tb_sound_trx
sound_reset_soft_jacobi_trx64_SEED := 1
sound_reset_soft_jacobi_trx64_ARGS := +TEST=sound_reset_soft_jacobi +SEED=amber
sound_pulse_late_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_pulse_late_trx64_TOP := tb_sound_trx
sound_pulse_late_trx64_SEED := 1
sound_pulse_late_trx64_ARGS := +TEST=sound_pulse_late +SEED=amber
sound_pulse_early_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_pulse_early_trx64_TOP := tb_sound_trx
sound_pulse_early_trx64_SEED := 1
sound_pulse_early_trx64_ARGS := +TEST=sound_pulse_early +SEED=amber
sound_pulse_missing_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_pulse_missing_trx64_TOP := tb_sound_trx
sound_pulse_missing_trx64_SEED := 1
sound_pulse_missing_trx64_ARGS := +TEST=sound_pulse_missing +SEED=amber
sound_random_amber_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_random_amber_trx64_TOP := tb_sound_trx
sound_random_amber_trx64_SEED := 1
sound_random_amber_trx64_ARGS := +TEST=sound_random +SEED=amber
sound_random_damson_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_random_damson_trx64_TOP := tb_sound_trx
sound_random_damson_trx64_SEED := 1
sound_random_damson_trx64_ARGS := +TEST=sound_random +SEED=damson
sound_random_fig_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_random_fig_trx64_TOP := tb_sound_trx
sound_random_fig_trx64_SEED := 1
sound_random_fig_trx64_ARGS := +TEST=sound_random +SEED=fig
sound_ant_change_trx64_FILES := dv/top_trx/tb_sound_trx.f
sound_ant_change_trx64_TOP := tb_sound_trx
sound_ant_change_trx64_SEED := 1
sound_ant_change_trx64_ARGS := +TEST=sound_ant_change +SEED=amber

# TWINS ON 16 ANTENNAS
# The same stimulus and checks on the UL16 build (one port, four beams) for CI, where 64 antennas add nothing to the
# case. The UL64 and TRX64 entries above stay in the regression unchanged.
TOP_UL16_TWINS := top_full_load_random_ready top_prb24 top_scs15 top_full_scale top_random_config top_zero_weights \
  top_commit_live_before top_commit_live_near top_commit_gap top_pulse_late_cut top_commit_before top_commit_late \
  top_apb_rules top_err_subcarrier top_err_subband top_err_symbol top_err_slot top_err_missing_beat \
  top_err_short_symbol top_err_overrun top_err_tag_mismatch top_pulse_late top_pulse_early top_reset_soft_idle \
  top_reset_soft_traffic top_reset_hw_idle top_reset_hw_traffic top_egress_stall top_report_axi_error \
  top_report_ring_full top_full_load_random_state
TRX16_TWINS := trx_dl_port_stalls trx_dl_errors trx_dl_overflow trx_cal_commit trx_switch_hold trx_reset_hw \
  trx_reset_soft trx_r3_d4_alternate trx_r3_d_lowered trx_r7_soft_reset_split
TRX16_TWINS += trx_dl_drain_wait
TRX16_TWINS += trx_long_disable_soft_reset trx_long_disable_no_soft_reset
TRX16_TWINS += trx_cal_strobe trx_disable_edge
define twin_test
TESTS += $(1)_$(2)
$(1)_$(2)_FILES := $$($(1)_FILES)
$(1)_$(2)_TOP := $$($(1)_TOP)
$(1)_$(2)_SEED := $$($(1)_SEED)
$(1)_$(2)_ARGS := $$($(1)_ARGS) +define+CM_N_ANT=16
endef
$(foreach t,$(TOP_UL16_TWINS),$(eval $(call twin_test,$(t),ul16)))
$(foreach t,$(TRX16_TWINS),$(eval $(call twin_test,$(t),trx16)))

.PHONY: test-trx-full

test-trx-full:
	@rm -rf $(BUILD)/trx-full && mkdir -p $(BUILD)/trx-full/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) BUILD=$(BUILD)/trx-full \
	  $(addprefix $(BUILD)/trx-full/test/,$(addsuffix .rc,$(TRX_FULL_TESTS))) || true
	@dv/scripts/regress_summary.sh $(BUILD)/trx-full/test dv/known_failures.txt

# CI LIST
# make test (and so make ci) runs every test of TESTS except the ones below, which only make regress runs. A
# UL64 or TRX64 top-level test leaves CI where its twin on 16 antennas checks the same case, and a test leaves
# where another CI test runs the same stimulus with more checks. New tests join CI when they are added to TESTS.
REGRESS_ONLY_TESTS := $(TOP_UL16_TWINS) $(TRX16_TWINS) \
  sound_symbol13_ul64 sound_prb24_full_ul64 sound_every_slot_ul64 \
  sound_soft_reset_newest_ul64 sound_late_drain_ul64 sound_ingress_errors_ul64 \
  top_err_tag_mismatch_trx64 top_reset_hw_traffic_trx64 sound_accuracy_trx64 \
  timing_trx_seed_one timing_trx_seed_seven
CI_TESTS = $(filter-out $(REGRESS_ONLY_TESTS),$(TESTS))
REGRESS_ONLY_TESTS += $(TRACK_CHAIN_LONG) $(TRACK_STUDY) job_chain_track_ul64 \
  $(foreach t,$(TRACK_CAPTURE),$(if $(findstring _ul16,$(t)),,$(t)))
# 142 to 207 CPU seconds each, and the DL deadline table they check has no 16-antenna form for a CI twin
REGRESS_ONLY_TESTS += trx_track_deadline_advance7 trx_track_deadline_advance8

# The whole regression, each test once: every entry of TESTS and of test-trx-full
REGRESS_TESTS = $(TESTS) $(filter-out $(TESTS),$(TRX_FULL_TESTS))

# TOP LEVEL, WARM-STARTED TRACKING
# Every case on UL16 in CI, and on UL64 and TRX64 in the regression. The one-sweep target of 16,000 cycles is set
# at 64 antennas, so only the UL64 and TRX64 runs of sound_track_cycles check it.
TRACK_CASES := warm refresh restart loss ant_change reset_wback reset_hw no_bank no_energy repeated enable_edge \
  cycles deadline stationary replaced_k1 replaced_k3 beams
TRACK_UL64_CASES := $(TRACK_CASES)
TRACK_TRX64_CASES := $(TRACK_CASES)
define track_test
TESTS += sound_track_$(1)_$(2)
sound_track_$(1)_$(2)_FILES := $(if $(filter trx64,$(2)),dv/top_trx/tb_sound_trx.f,dv/top_sound/tb_sound.f)
sound_track_$(1)_$(2)_TOP := $(if $(filter trx64,$(2)),tb_sound_trx,tb_sound)
sound_track_$(1)_$(2)_SEED := 1
sound_track_$(1)_$(2)_ARGS := $(if $(filter ul16,$(2)),$(call SIM_PARAM,N_ANT=16))$(if $(filter ul64,$(2)),\
  $(call SIM_PARAM,N_ANT=64)) +TEST=sound_track_$(1) +SEED=$(3)
endef
$(foreach c,$(TRACK_CASES),$(eval $(call track_test,$(c),ul16,amber)))
$(foreach c,$(TRACK_UL64_CASES),$(eval $(call track_test,$(c),ul64,amber)))
$(foreach c,$(TRACK_TRX64_CASES),$(eval $(call track_test,$(c),trx64,amber)))
sound_track_repeated_ul16_ARGS += +DUMP=$(BUILD)/test/sound_track_repeated_ul16.dump
sound_track_repeated_ul16_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_track_repeated_ul16.dump
sound_track_repeated_ul64_ARGS += +DUMP=$(BUILD)/test/sound_track_repeated_ul64.dump
sound_track_repeated_ul64_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_track_repeated_ul64.dump
sound_track_repeated_trx64_ARGS += +DUMP=$(BUILD)/test/sound_track_repeated_trx64.dump
sound_track_repeated_trx64_POST := python3 dv/scripts/check_top_sound.py $(BUILD)/test/sound_track_repeated_trx64.dump
REGRESS_ONLY_TESTS += $(foreach c,$(TRACK_UL64_CASES),sound_track_$(c)_ul64) \
  $(foreach c,$(TRACK_TRX64_CASES),sound_track_$(c)_trx64)
TRX_FULL_TESTS += $(foreach c,$(TRACK_TRX64_CASES),sound_track_$(c)_trx64)

# A restart committed while disabled and the skip mark do not depend on the antenna count, and the UL64 and
# TRX64 runs of no_bank already take the skip mark at 64 antennas, so these run on UL16 only.
TRACK_UL16_ONLY_CASES := restart_disabled restart_settings skip_mark
$(foreach c,$(TRACK_UL16_ONLY_CASES),$(eval $(call track_test,$(c),ul16,amber)))

# A restart between the averaging start and the decision of a job. The rule does not depend on the antenna count,
# and the case needs the cycle of the release of a held report port, which UL16 measures as well as UL64.
$(eval $(call track_test,clear_window,ul16,amber))

# An ANT64 change with a closed occasion not yet taken and an open one, on the 64-antenna builds only because UL16
# ignores ANT64. A run takes about 130 CPU seconds on UL64 and on TRX64, well over the 90 that a new CI test may
# cost, so both stay in make regress, and the TRX64 entry also in make test-trx-full.
$(eval $(call track_test,ant_pending,ul64,amber))
$(eval $(call track_test,ant_pending,trx64,amber))
REGRESS_ONLY_TESTS += sound_track_ant_pending_ul64 sound_track_ant_pending_trx64
TRX_FULL_TESTS += sound_track_ant_pending_trx64

# 32 antennas on the 64-antenna builds, with a stationary and a replaced channel
$(eval $(call track_test,ant32,ul64,amber))
$(eval $(call track_test,ant32,trx64,amber))
REGRESS_ONLY_TESTS += sound_track_ant32_ul64 sound_track_ant32_trx64
TRX_FULL_TESTS += sound_track_ant32_trx64

# TOP LEVEL, RANDOM TRACKING
# SHADOW2 commits with writes around the boundary, channel moves and replacements, silent subbands, report port
# stalls and soft resets on UL16. CI runs the short seed, make regress the longer ones.
TRACK_RANDOM_LONG := sound_track_random_ul16_kestrel sound_track_random_ul16_plover sound_track_random_ul16_dunlin
TESTS += sound_track_random_ul16_robin $(TRACK_RANDOM_LONG)
sound_track_random_ul16_robin_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_track_random +SEED=robin +SLOTS=12
$(foreach t,$(TRACK_RANDOM_LONG),$(eval $(t)_ARGS := $(call SIM_PARAM,N_ANT=16) +TEST=sound_track_random \
  +SEED=$(lastword $(subst _, ,$(t))) +SLOTS=60))
$(foreach t,sound_track_random_ul16_robin $(TRACK_RANDOM_LONG),$(eval $(t)_FILES := dv/top_sound/tb_sound.f)\
  $(eval $(t)_TOP := tb_sound)$(eval $(t)_SEED := 1))
REGRESS_ONLY_TESTS += $(TRACK_RANDOM_LONG)

# TOP LEVEL, FLUSH AT A DISABLE AND SUPERSEDED SETS
# The covariance run and open occasion caught by a disable run on UL16 in CI. A disable in a warm job followed by an
# ANT64 change needs a 64-antenna build, because UL16 ignores ANT64, so it runs on UL64 and TRX64 in the
# regression. A set made late by a report port stall and superseded by the next occasion, and one made late by an
# early frame pulse, run on UL16 in CI and on UL64 and TRX64 in the regression.
define sound_case
TESTS += sound_$(1)_$(2)
sound_$(1)_$(2)_FILES := $(if $(filter trx64,$(2)),dv/top_trx/tb_sound_trx.f,dv/top_sound/tb_sound.f)
sound_$(1)_$(2)_TOP := $(if $(filter trx64,$(2)),tb_sound_trx,tb_sound)
sound_$(1)_$(2)_SEED := 1
sound_$(1)_$(2)_ARGS := $(if $(filter ul16,$(2)),$(call SIM_PARAM,N_ANT=16))$(if $(filter ul64,$(2)),\
  $(call SIM_PARAM,N_ANT=64)) +TEST=sound_$(1) +SEED=$(3)
endef
SUPERSEDE_CASES := supersede_stall late_pulse
$(eval $(call sound_case,disable_edge,ul16,wren))
$(eval $(call sound_case,flush_cov,ul16,amber))
$(foreach b,ul64 trx64,$(eval $(call sound_case,flush_ant_change,$(b),amber)))
$(foreach b,ul16 ul64 trx64,$(foreach c,$(SUPERSEDE_CASES),$(eval $(call sound_case,$(c),$(b),amber))))
REGRESS_ONLY_TESTS += sound_flush_ant_change_ul64 sound_flush_ant_change_trx64 \
  $(foreach c,$(SUPERSEDE_CASES),sound_$(c)_ul64 sound_$(c)_trx64)
TRX_FULL_TESTS += sound_flush_ant_change_trx64 $(foreach c,$(SUPERSEDE_CASES),sound_$(c)_trx64)
