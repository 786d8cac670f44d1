`verilator_config

// The package holds constants for every build and for the specification's tables; no single build uses all.
lint_off -rule UNUSEDPARAM -file "*rtl/common/cm_pkg.sv"

// The synchronizer's first flop takes the asynchronous reset by design and feeds the synchronized release.
lint_off -rule SYNCASYNCNET -file "*rtl/common/cm_reset_sync.sv"


// Status outputs kept on the unit ports for checkers and later users: the covariance store closes runs by its
// own slot timing, and nothing waits on the Jacobi array's busy flag because the sequencer waits for done.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cm_top.sv" -match "*mac_cov_drain_last*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cm_top.sv" -match "*mac_cov_run_end*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cm_top.sv" -match "*jac_busy*"

// Whole configuration records are passed by rule; a unit that needs only some fields leaves the others unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/cm_ingress.sv" -match "*ctl_all_static*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ingress/cm_ingress_check.sv" -match "*tim_all_ul_epoch_cur*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mac/cm_mac_array.sv" -match "*tim_all_ul_epoch_cur*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/egress/cm_egress.sv" -match "*mac_egr_beam_desc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sequencer/cm_job_seq.sv" -match "*occ_cfg*"

// Egress plays out whatever the array produced, also while the block is being disabled.
lint_off -rule UNUSEDSIGNAL -file "*rtl/egress/cm_egress.sv" -match "*ctl_all_enable*"

// Checkers take the same records as the units they are bound into and read only the fields of their rules. The
// timing checker reads the static record only in its TRX rules.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cm_top_chk.sv" -match "*ctl_tim_epoch_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/cm_control_chk.sv" -match "*ctl_tim_epoch_cfg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/cm_timing_chk.sv" -match "*ctl_all_static*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/covariance/cm_cov_store_chk.sv" -match "*ctl_all_static*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sequencer/cm_job_seq_model.sv" -match "*cov_seq_occ_cfg*"

// The control checker models one register bit, so it reads only that bit and its byte strobe of an APB write.
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/cm_control_chk.sv" -match "*apb_pwdata*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/control/cm_control_chk.sv" -match "*apb_pstrb*"
