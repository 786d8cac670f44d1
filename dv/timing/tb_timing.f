rtl/common/cm_pkg.sv
rtl/timing/cm_timing_line.sv
rtl/timing/cm_timing.sv
rtl/timing/cm_timing_chk.sv
dv/timing/tb_timing.sv
