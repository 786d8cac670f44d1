+incdir+dv/top
dv/model/cm_model_pkg.sv
dv/top/cm_tb_pkg.sv
dv/top/cm_tb_test_pkg.sv
dv/top/cm_sys_if.sv
dv/top/cm_ul_if.sv
dv/top/cm_beam_if.sv
dv/top/cm_apb_if.sv
dv/top/cm_axi_wr_if.sv
dv/top/cm_tb_top.sv
