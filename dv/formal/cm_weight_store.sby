[tasks]
ul
trx
trx_bounds

[options]
ul: mode prove
trx: mode prove
trx_bounds: mode bmc
trx_bounds: depth 24
timeout 1500

[engines]
ul: abc pdr
trx: abc pdr
# Bitwuzla reaches depth 24 in about a fifth of the CPU time that yices takes
trx_bounds: smtbmc bitwuzla

[script]
ul: read_slang --top cm_weight_store_formal -G TRX_EN=0 cm_pkg.sv cm_weight_store.sv cm_weight_store_formal.sv
trx: read_slang --top cm_weight_store_formal -G TRX_EN=1 -G BOUNDS=0 cm_pkg.sv cm_weight_store.sv cm_weight_store_formal.sv
trx_bounds: read_slang --top cm_weight_store_formal -G TRX_EN=1 cm_pkg.sv cm_weight_store.sv cm_weight_store_formal.sv
prep -top cm_weight_store_formal
flatten
async2sync
opt_clean

[files]
rtl/common/cm_pkg.sv
rtl/weights/cm_weight_store.sv
dv/formal/cm_weight_store_formal.sv
