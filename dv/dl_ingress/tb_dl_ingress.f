rtl/common/cm_pkg.sv
rtl/common/cm_fifo.sv
rtl/common/cm_fifo_chk.sv
rtl/ingress/cm_ingress_alarm.sv
rtl/ingress/cm_ingress_check.sv
rtl/ingress/cm_dl_ingress.sv
rtl/ingress/cm_dl_ingress_chk.sv
dv/dl_ingress/tb_dl_ingress.sv
