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

# TIMING AND CONTROL
TESTS += timing_ul timing_trx_seed_one timing_trx_seed_seven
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
