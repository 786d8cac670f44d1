rtl/common/cm_pkg.sv
rtl/common/cm_add_select.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeram7_64x25.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_32x46.sv
rtl/macros/fakeram_512x8.sv
rtl/macros/fakeram_64x20.sv
rtl/macros/fakeram_64x22.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/cm_ram_1p.sv
rtl/common/cm_ram_1p_chk.sv
rtl/covariance/cm_cov_store_avg.sv
rtl/covariance/cm_cov_store.sv
rtl/covariance/cm_cov_store_chk.sv
rtl/normalizer/cm_normalizer.sv
rtl/normalizer/cm_normalizer_chk.sv
rtl/sequencer/cm_job_seq.sv
rtl/sequencer/cm_job_seq_model.sv
rtl/sequencer/cm_job_seq_chk.sv
dv/formal/cm_vvalid_sva.sv
rtl/selector/cm_bitonic_sort.sv
rtl/selector/cm_subspace_sel.sv
rtl/selector/cm_subspace_sel_chk.sv
dv/selector/tb_job_chain.sv
