rtl/common/cm_pkg.sv
dv/gate/tb_gate_reset.sv
