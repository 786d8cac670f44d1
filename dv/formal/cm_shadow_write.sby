[options]
mode prove
timeout 300
depth 6

[engines]
smtbmc yices

[script]
read_slang --top cm_shadow_write_formal cm_pkg.sv cm_control.sv cm_shadow_write_formal.sv
prep -top cm_shadow_write_formal
flatten
async2sync
opt_clean

[files]
rtl/common/cm_pkg.sv
rtl/control/cm_control.sv
dv/formal/cm_shadow_write_formal.sv
