+define+CM_TB_NETLIST
rtl/common/cm_pkg.sv
dv/gate/cm_top_gate.sv
-f dv/top/cm_tb.f
