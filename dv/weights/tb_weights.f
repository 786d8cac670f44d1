rtl/common/cm_pkg.sv
rtl/weights/cm_weight_store.sv
rtl/weights/cm_weight_store_chk.sv
dv/weights/tb_weights.sv
