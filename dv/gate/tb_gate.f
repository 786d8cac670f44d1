rtl/common/cm_pkg.sv
dv/gate/cm_top_gate.sv
dv/gate/tb_gate_reset.sv
