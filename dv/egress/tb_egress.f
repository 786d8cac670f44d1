rtl/common/cm_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/common/cm_ram_1r1w.sv
rtl/common/cm_ram_1r1w_chk.sv
rtl/egress/cm_playout_buffer.sv
rtl/egress/cm_egress.sv
rtl/egress/cm_playout_buffer_chk.sv
rtl/egress/cm_egress_chk.sv
dv/egress/tb_egress.sv
