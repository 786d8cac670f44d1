// Signals of the Jacobi core: the update array, the eigenvector array and the link between them.
interface cm_jacobi_if #(
    parameter int unsigned N_ANT = 64
) (
    input logic clk
);
  import cm_pkg::*;

  logic                               rst_n;
  logic                               ctl_all_enable;
  logic                               ctl_all_soft_reset;
  logic                               jac_ctl_quiet;
  logic                               eig_ctl_quiet;

  // LOAD AND START
  logic                               nrm_jac_load_valid;
  cm_jac_load_t                       nrm_jac_load;
  logic                               nrm_jac_start;
  logic         [          3:0]       nrm_jac_sweeps;
  logic                               trk_jac_warm;
  logic                               jac_busy;

  // RESULTS
  logic                               jac_sel_done;
  logic         [    N_ANT-1:0][31:0] jac_sel_diag;
  logic         [          5:0]       sel_eig_rd_col;
  cm_jac_cpx_t  [    N_ANT-1:0]       eig_sel_col;

  // ARRAY TO EIGENVECTOR LINK
  logic                               jac_eig_start;
  logic                               jac_eig_warm;
  logic                               jac_eig_rot_valid;
  cm_jac_rot_t  [  N_ANT/2-1:0]       jac_eig_rot;
  logic                               eig_jac_step_done;

  // ROW LOAD AND ROW READ
  logic                               trk_eig_load_valid;
  logic         [          5:0]       trk_eig_load_row;
  cm_jac_cpx_t  [    N_ANT-1:0]       trk_eig_load_data;
  logic         [          5:0]       trk_eig_rd_row;
  cm_jac_cpx_t  [    N_ANT-1:0]       eig_trk_row;

  // Cycle count, sampled by the testbench on the falling edge
  longint                             cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
