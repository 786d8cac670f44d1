// Reference model of sounding: covariance accumulation, occasions, jobs and weight-set activation.
package cm_sound_pkg;
  import cm_pkg::*;
  import cm_jacobi_model_pkg::*;
  import cm_model_pkg::*;

  // ---------------------------------------------------------------------------
  // FIGURES OF THE SPECIFICATION
  // ---------------------------------------------------------------------------
  localparam int unsigned SOUND_CLOSE_GUARD = 2048;  // slot start to occasion close
  localparam int unsigned SOUND_JAC_STEP = 63;  // Jacobi step, DIAG_LATENCY + 31
  localparam int unsigned SOUND_JAC_TAIL = 14;  // start to done beyond the steps
  localparam int unsigned SOUND_EIG_READ = 2;  // eigenvector column read latency
  localparam int unsigned SOUND_TRANSFER_SLACK = 400;  // close, drain, hand-offs and bank release
  localparam int unsigned SOUND_ALARM_LAG = 8;  // alarm source to the counter at the control unit
  localparam int unsigned SOUND_TAKE_SLACK = 24;  // first drain beat of the chain model to the bank take

  typedef logic [CPX_W-1:0] cm_antenna_t[64];

  `include "cm_sound_occasion.sv"
  `include "cm_sound_set.sv"
  `include "cm_sound_model.sv"

endpackage
