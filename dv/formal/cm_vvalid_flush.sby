[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang --top cm_vvalid_formal cm_pkg.sv cm_job_seq.sv cm_job_seq_model.sv cm_vvalid_sva.sv cm_vvalid_formal.sv cm_vvalid_flush_sva.sv
prep -top cm_vvalid_formal
flatten
async2sync
opt_clean

[files]
rtl/common/cm_pkg.sv
rtl/sequencer/cm_job_seq.sv
rtl/sequencer/cm_job_seq_model.sv
dv/formal/cm_vvalid_sva.sv
dv/formal/cm_vvalid_formal.sv
dv/formal/cm_vvalid_flush_sva.sv
