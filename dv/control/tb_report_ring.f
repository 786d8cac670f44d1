rtl/common/cm_pkg.sv
rtl/common/cm_reset_sync.sv
rtl/control/cm_control.sv
rtl/control/cm_control_chk.sv
rtl/control/cm_report_axi.sv
rtl/control/cm_report_axi_chk.sv
dv/control/tb_report_ring.sv
