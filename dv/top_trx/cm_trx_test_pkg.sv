// Environment and tests of the TRX64 top-level testbench.
package cm_trx_test_pkg;
  import cm_pkg::*;
  import cm_jacobi_model_pkg::*;
  import cm_model_pkg::*;
  import cm_dl_pkg::*;
  import cm_sound_pkg::*;
  import cm_tb_pkg::*;
  import cm_tb_test_pkg::*;
  import cm_sound_test_pkg::*;
  import cm_trx_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTERS AND ALARMS
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_CAL_INDEX = 12'h080;
  localparam logic [11:0] REG_CAL_DATA = 12'h084;
  localparam int ALARM_DL_TAG = 12;  // then dl_underrun, dl_sched_drop, dl_egress_drop

  typedef enum int {
    DL_ERR_NONE,
    DL_ERR_SLOT,
    DL_ERR_SYMBOL,
    DL_ERR_SUBCARRIER,
    DL_ERR_RANGE,
    DL_ERR_LAST,
    DL_ERR_SUBBAND,
    DL_ERR_SHORT_SYMBOL,
    DL_ERR_SYMBOL_TYPE,
    DL_ERR_OVERFLOW
  } cm_dl_error_e;

  `include "cm_trx_env.sv"
  `include "cm_trx_tests.sv"

endpackage
