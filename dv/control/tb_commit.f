rtl/common/cm_pkg.sv
rtl/timing/cm_timing_line.sv
rtl/timing/cm_timing.sv
rtl/timing/cm_timing_chk.sv
rtl/control/cm_control.sv
rtl/control/cm_control_chk.sv
dv/control/tb_commit.sv
