rtl/common/cm_pkg.sv
rtl/normalizer/cm_normalizer.sv
rtl/normalizer/cm_normalizer_chk.sv
dv/normalizer/tb_normalizer.sv
