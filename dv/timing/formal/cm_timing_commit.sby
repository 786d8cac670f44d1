[tasks]
ul
trx

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
ul: read_slang -G TRX_EN=0 --top cm_timing_formal cm_pkg.sv cm_timing_line.sv cm_timing.sv cm_timing_formal.sv
trx: read_slang -G TRX_EN=1 --top cm_timing_formal cm_pkg.sv cm_timing_line.sv cm_timing.sv cm_timing_formal.sv
prep -top cm_timing_formal
async2sync

[files]
rtl/common/cm_pkg.sv
rtl/timing/cm_timing_line.sv
rtl/timing/cm_timing.sv
dv/timing/formal/cm_timing_formal.sv
