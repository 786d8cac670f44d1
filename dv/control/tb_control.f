rtl/common/cm_pkg.sv
rtl/control/cm_control.sv
rtl/control/cm_control_chk.sv
dv/control/tb_control.sv
