[tasks]
ul_cut     ul cut
trx_cut    trx cut
ul_full    ul full
trx_full   trx full

[options]
mode prove
timeout 600
cut: depth 7
full: depth 10

[engines]
# Bitwuzla closes the cut tasks in a quarter of the CPU time that yices or boolector takes
smtbmc bitwuzla

[script]
ul_cut: read_slang -G TRX_EN=0 --blackboxed-module cm_timing_line --top cm_timing_commit_formal cm_pkg.sv cm_timing_line.sv cm_timing.sv cm_timing_commit_formal.sv
trx_cut: read_slang -G TRX_EN=1 --blackboxed-module cm_timing_line --top cm_timing_commit_formal cm_pkg.sv cm_timing_line.sv cm_timing.sv cm_timing_commit_formal.sv
ul_full: read_slang -G TRX_EN=0 --top cm_timing_commit_formal cm_pkg.sv cm_timing_line.sv cm_timing.sv cm_timing_commit_formal.sv
trx_full: read_slang -G TRX_EN=1 --top cm_timing_commit_formal cm_pkg.sv cm_timing_line.sv cm_timing.sv cm_timing_commit_formal.sv
# The timeline counters become free signals, so slot boundaries can fall in any cycle.
cut: cutpoint -blackbox
prep -top cm_timing_commit_formal
flatten
async2sync

[files]
rtl/common/cm_pkg.sv
rtl/timing/cm_timing_line.sv
rtl/timing/cm_timing.sv
dv/formal/cm_timing_commit_formal.sv
