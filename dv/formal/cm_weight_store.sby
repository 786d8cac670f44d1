[options]
mode prove
timeout 300
depth 8

[engines]
abc pdr

[script]
read_slang --top cm_weight_store_formal cm_pkg.sv cm_weight_store.sv cm_weight_store_formal.sv
prep -top cm_weight_store_formal
flatten
async2sync
opt_clean

[files]
rtl/common/cm_pkg.sv
rtl/weights/cm_weight_store.sv
dv/formal/cm_weight_store_formal.sv
