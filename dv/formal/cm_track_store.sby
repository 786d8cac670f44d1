[tasks]
unit
jobs
reach

[options]
unit: mode prove
jobs: mode prove
reach: mode cover
reach: depth 64
timeout 300

[engines]
unit: abc pdr
jobs: abc pdr
reach: smtbmc yices

[script]
unit: read_slang --top cm_track_store_formal -G JOBS=0 --blackboxed-module cm_ram_1p --blackboxed-module cm_track_mac cm_pkg.sv fakeram7_64x256.sv fakeram_32x46.sv cm_ram_1p.sv cm_track_mul.sv cm_track_mac.sv cm_track_group.sv cm_track_energy.sv cm_track.sv cm_track_store_formal.sv
jobs: read_slang --top cm_track_store_formal -G JOBS=1 --blackboxed-module cm_ram_1p --blackboxed-module cm_track_mac cm_pkg.sv fakeram7_64x256.sv fakeram_32x46.sv cm_ram_1p.sv cm_track_mul.sv cm_track_mac.sv cm_track_group.sv cm_track_energy.sv cm_track.sv cm_track_store_formal.sv
reach: read_slang --top cm_track_store_formal -G JOBS=1 --blackboxed-module cm_ram_1p --blackboxed-module cm_track_mac cm_pkg.sv fakeram7_64x256.sv fakeram_32x46.sv cm_ram_1p.sv cm_track_mul.sv cm_track_mac.sv cm_track_group.sv cm_track_energy.sv cm_track.sv cm_track_store_formal.sv
prep -top cm_track_store_formal
cutpoint -blackbox
flatten
async2sync
opt_clean

[files]
rtl/common/cm_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram_32x46.sv
rtl/common/cm_ram_1p.sv
rtl/track/cm_track_mul.sv
rtl/track/cm_track_mac.sv
rtl/track/cm_track_energy.sv
rtl/track/cm_track_group.sv
rtl/track/cm_track.sv
dv/formal/cm_track_store_formal.sv
