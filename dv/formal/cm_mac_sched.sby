[tasks]
order
progress

[options]
mode prove
timeout 900
depth 12

[engines]
order: abc pdr
progress: abc pdr

[script]
order: read_slang -G PROGRESS=0 --top cm_mac_sched_formal cm_pkg.sv cm_cov_map_table.sv cm_mac_cell.sv cm_mac_row.sv cm_mac_col.sv cm_mac_sched.sv cm_mac_drain.sv cm_mac_array.sv cm_mac_sched_formal.sv
progress: read_slang -G PROGRESS=1 --top cm_mac_sched_formal cm_pkg.sv cm_cov_map_table.sv cm_mac_cell.sv cm_mac_row.sv cm_mac_col.sv cm_mac_sched.sv cm_mac_drain.sv cm_mac_array.sv cm_mac_sched_formal.sv
prep -top cm_mac_sched_formal
cutpoint cm_mac_cell cm_mac_row cm_mac_col
flatten
async2sync
opt_clean

[files]
rtl/common/cm_pkg.sv
rtl/mac/cm_cov_map_table.sv
rtl/mac/cm_mac_cell.sv
rtl/mac/cm_mac_row.sv
rtl/mac/cm_mac_col.sv
rtl/mac/cm_mac_sched.sv
rtl/mac/cm_mac_drain.sv
rtl/mac/cm_mac_array.sv
dv/formal/cm_mac_sched_formal.sv
