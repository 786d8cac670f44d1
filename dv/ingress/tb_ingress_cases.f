rtl/common/cm_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/cm_ram_1r1w.sv
rtl/common/cm_ram_1r1w_chk.sv
rtl/common/cm_fifo.sv
rtl/common/cm_fifo_chk.sv
rtl/ingress/cm_ingress_alarm.sv
rtl/ingress/cm_ingress_check.sv
rtl/ingress/cm_ingress_buffer.sv
rtl/ingress/cm_ingress_buffer_chk.sv
rtl/ingress/cm_ingress.sv
rtl/ingress/cm_ingress_chk.sv
dv/ingress/tb_ingress_cases.sv
