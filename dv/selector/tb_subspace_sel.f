rtl/common/cm_pkg.sv
rtl/common/cm_add_select.sv
rtl/selector/cm_bitonic_sort.sv
rtl/selector/cm_subspace_sel.sv
rtl/selector/cm_subspace_sel_chk.sv
dv/selector/tb_subspace_sel.sv
