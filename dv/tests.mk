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
