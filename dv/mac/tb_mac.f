rtl/common/cm_pkg.sv
rtl/mac/cm_cov_map_table.sv
rtl/mac/cm_mac_cell.sv
rtl/mac/cm_mac_row.sv
rtl/mac/cm_mac_col.sv
rtl/mac/cm_mac_sched.sv
rtl/mac/cm_mac_drain.sv
rtl/mac/cm_mac_array.sv
rtl/mac/cm_mac_array_chk.sv
rtl/weights/cm_weight_store.sv
rtl/weights/cm_weight_store_chk.sv
dv/mac/tb_mac.sv
