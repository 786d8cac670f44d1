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
