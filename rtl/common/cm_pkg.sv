// Shared constants, tags, descriptors and configuration records.
package cm_pkg;

  // ---------------------------------------------------------------------------
  // DATAPATH WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned IQ_W = 16;  // resource element and weight I or Q
  localparam int unsigned CPX_W = 2 * IQ_W;
  localparam int unsigned PORT_ANT = 16;  // antennas per UL beat
  localparam int unsigned BEAT_W = PORT_ANT * CPX_W;  // 512
  localparam int unsigned SUBBAND_MAX = 4;
  localparam int unsigned SUBBAND_W = 2;
  localparam int unsigned BEAM_MAX = 16;
  localparam int unsigned DL_LAYER_MAX = 16;

  localparam int unsigned MAC_ACC_W = 48;  // covariance accumulators and store
  localparam int unsigned COMBINE_ACC_W = 40;  // combine and precode sums before rounding

  // Jacobi words: A entries Q1.31, V entries Q2.30, rotation coefficients Q2.22
  localparam int unsigned JAC_A_W = 32;
  localparam int unsigned JAC_V_W = 32;
  localparam int unsigned JAC_C_W = 24;
  localparam int unsigned JAC_C_FRAC = 22;
  localparam int unsigned JAC_BLOCK = 8;  // elements per processor side
  localparam int unsigned JAC_LOAD_LANES = 8;  // entries per load beat

  // Tracking transform: T = Rn Vt in Q2.34, exact sums of products at 2^-64
  localparam int unsigned TRK_T_W = 36;
  localparam int unsigned TRK_T_FRAC = 34;
  localparam int unsigned TRK_ACC_W = 75;
  localparam int unsigned TRK_ACC_FRAC = 64;
  localparam int unsigned TRK_REFRESH_W = 9;  // refresh period 1 to 256
  localparam int unsigned TRK_CAPTURE_W = 8;  // capture threshold, fraction over 256
  localparam logic [TRK_CAPTURE_W-1:0] TRK_CAPTURE_RESET = TRK_CAPTURE_W'(218);  // 0.8516
  localparam int unsigned TRK_ENERGY_W = JAC_A_W + $clog2(BEAM_MAX);  // sum of up to 16 diagonals
  localparam int unsigned TRK_COUNT_W = $clog2(BEAM_MAX) + 1;  // positions in a capture mask

  // ---------------------------------------------------------------------------
  // AIR-INTERFACE TIMING (clk cycles)
  // ---------------------------------------------------------------------------
  localparam int unsigned SYMBOLS_PER_SLOT = 14;
  localparam int unsigned SLOTS_PER_FRAME_MAX = 20;
  localparam int unsigned FRAME_CYCLES = 3_686_400;
  localparam int unsigned SYM_NORMAL_30K = 13_152;
  localparam int unsigned SYM_LONG_30K = 13_344;
  localparam int unsigned SLOT_30K = 184_320;
  localparam int unsigned SYM_NORMAL_15K = 26_304;
  localparam int unsigned SYM_LONG_15K = 26_496;
  localparam int unsigned SLOT_15K = 368_640;
  localparam int unsigned SUBCARRIERS_PER_PRB = 12;
  localparam int unsigned PRB_MIN = 24;
  localparam int unsigned PRB_MAX = 273;

  localparam int unsigned FRAME_CNT_W = 22;
  localparam int unsigned ABS_SLOT_W = 16;
  localparam int unsigned STAMP_W = 16;  // arrival stamp, free-running cycle count
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned SYMBOL_W = 4;
  localparam int unsigned SUBCARRIER_W = 12;

  // Absolute slot numbers wrap, so they are ordered by the sign of their difference
  function automatic logic slot_before(input logic [ABS_SLOT_W-1:0] slot, input logic [ABS_SLOT_W-1:0] ref_slot);
    logic [ABS_SLOT_W-1:0] distance;
    distance = slot - ref_slot;
    return distance[ABS_SLOT_W-1];
  endfunction

  function automatic logic slot_reached(input logic [ABS_SLOT_W-1:0] slot, input logic [ABS_SLOT_W-1:0] target);
    return !slot_before(slot, target);
  endfunction

  // Downlink latency and the array hold around UL sounding symbols
  localparam int unsigned L_DL = 128;  // DL beat taken to its antenna beats presented
  localparam int unsigned DL_HOLD_LEAD = 128;  // cycles before a UL sounding symbol
  localparam int unsigned DL_HOLD_TAIL = 128;  // cycles after it

  // ---------------------------------------------------------------------------
  // SYMBOL TYPES
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SYM_IDLE     = 2'd0,
    SYM_UL_DATA  = 2'd1,
    SYM_UL_SOUND = 2'd2,
    SYM_DL       = 2'd3
  } cm_sym_type_e;

  typedef enum logic {
    DIR_UL = 1'b0,
    DIR_DL = 1'b1
  } cm_dir_e;

  // ---------------------------------------------------------------------------
  // STREAM TAG (tuser of every UL, DL and beam beat)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SLOT_W-1:0]       slot;        // slot in frame
    logic [SYMBOL_W-1:0]     symbol;      // symbol in slot
    logic [SUBBAND_W-1:0]    subband;
    logic [SUBCARRIER_W-1:0] subcarrier;  // index in symbol
  } cm_tag_t;

  localparam int unsigned TAG_W = $bits(cm_tag_t);

  // ---------------------------------------------------------------------------
  // VECTOR DESCRIPTOR (travels beside a vector from ingress to egress)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    cm_tag_t                 tag;
    logic                    last;      // last vector of its symbol
    cm_sym_type_e            sym_type;  // stamped from the epoch's symbol table
    logic [ABS_SLOT_W-1:0]   abs_slot;  // absolute slot number at arrival
    logic [STAMP_W-1:0]      arrival;   // cycle stamp of the port 0 beat
  } cm_vec_desc_t;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  // Shadowed settings, committed at a slot boundary into an epoch
  typedef struct packed {
    logic [4:0] n_beam;     // 1 to 16
    logic [2:0] n_subband;  // 1 to 4
    logic [3:0] sweeps;     // 4 to 10
    logic [3:0] k_forget;   // forgetting factor 1 - 2^-k, 0 replaces
    logic [2:0] d_delay;    // 2 to 4 slots
    logic [2:0] out_shift;  // combine output scaling
    logic [2:0] dl_shift;   // precode output scaling, TRX only
    logic       track_en;   // warm jobs allowed
    logic [1:0] warm_sweeps;  // 1 to 3
    logic [TRK_REFRESH_W-1:0] refresh;  // jobs after a cold one, 1 to 256
    logic [TRK_CAPTURE_W-1:0] capture_thr;  // tracking loss below capture_thr / 256
    logic       restart;    // clears every V valid flag when committed
  } cm_epoch_cfg_t;

  typedef struct packed {
    cm_epoch_cfg_t         cfg;
    logic [ABS_SLOT_W-1:0] first_slot;  // first absolute slot of the epoch
  } cm_epoch_t;

  // Static settings, written only while the block is disabled
  typedef struct packed {
    logic       ant64;          // 64 antennas (else 32); UL16 ignores it
    logic [8:0] n_prb;          // 24 to 273
    logic       scs30;          // 30 kHz spacing (else 15 kHz)
    logic [3:0] dl_advance;     // DL timeline ahead of UL, in symbols
    logic [15:0] pulse_offset;  // cycles from frame pulse to frame start
  } cm_static_cfg_t;

  // ---------------------------------------------------------------------------
  // ALARMS (one-cycle event pulses into control)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic track_loss;
    logic dl_egress_drop;  // DL alarms, TRX only
    logic dl_sched_drop;
    logic dl_underrun;
    logic dl_tag_error;
    logic axi_error;
    logic report_drop;
    logic pulse_missing;
    logic pulse_late;
    logic pulse_early;
    logic deadline;
    logic no_bank;
    logic egress_drop;
    logic sched_drop;
    logic overrun;
    logic underrun;
    logic tag_error;
  } cm_alarm_t;

  localparam int unsigned ALARM_N = $bits(cm_alarm_t);

  // ---------------------------------------------------------------------------
  // JACOBI RECORDS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [JAC_A_W-1:0] re;
    logic signed [JAC_A_W-1:0] im;
  } cm_jac_cpx_t;

  // Hermitian 2x2 of one logical diagonal processor
  typedef struct packed {
    logic signed [JAC_A_W-1:0] a;
    logic signed [JAC_A_W-1:0] d;
    cm_jac_cpx_t               b;
  } cm_jac_pair_t;

  // Rotation of one index pair: c = cos(theta), g = sin(theta) * exp(j phi)
  typedef struct packed {
    logic signed [JAC_C_W-1:0] c;
    logic signed [JAC_C_W-1:0] g_re;
    logic signed [JAC_C_W-1:0] g_im;
  } cm_jac_rot_t;

  // Header beat of an eigenvalue report, whose frame, slot and their flag the report writer fills
  typedef struct packed {
    logic [10:0]           reserved_top;
    logic                  track_loss;
    logic                  warm;
    logic                  position_unknown;
    logic                  avg_replaced;
    logic                  no_energy;
    logic signed [7:0]     exponent;
    logic [3:0]            sweeps;
    logic [1:0]            reserved_sweeps;
    logic [SUBBAND_W-1:0]  subband;
    logic [15:0]           position;
    logic [ABS_SLOT_W-1:0] abs_slot;
  } cm_report_header_t;

  // Load beat: eight consecutive entries of one matrix row
  typedef struct packed {
    logic [5:0]                           row;
    logic [2:0]                           col_group;  // columns 8*col_group to 8*col_group+7
    cm_jac_cpx_t [JAC_LOAD_LANES-1:0]     entry;
  } cm_jac_load_t;

endpackage
