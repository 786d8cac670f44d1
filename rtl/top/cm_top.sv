// Coleraine-MIMO top level: uplink eigenbeamforming receiver with the downlink precoder of the TRX build.
module cm_top
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned N_BEAM = 16,
    parameter bit TRX_EN = 1'b0,
    localparam int unsigned N_PORT = N_ANT / PORT_ANT,
    localparam int unsigned N_COL = N_ANT / 2
) (
    input logic clk,
    input logic rst_n,
    input logic frame_pulse,

    // UL RESOURCE ELEMENTS
    input  logic [N_PORT-1:0]             s_ul_tvalid,
    output logic [N_PORT-1:0]             s_ul_tready,
    input  logic [N_PORT-1:0][BEAT_W-1:0] s_ul_tdata,
    input  logic [N_PORT-1:0][ TAG_W-1:0] s_ul_tuser,
    input  logic [N_PORT-1:0]             s_ul_tlast,

    // BEAMS
    output logic                    m_beam_tvalid,
    input  logic                    m_beam_tready,
    output logic [N_BEAM*CPX_W-1:0] m_beam_tdata,
    output logic [       TAG_W-1:0] m_beam_tuser,
    output logic                    m_beam_tlast,

    // DL LAYERS AND ANTENNAS
    input  logic                                s_dl_tvalid,
    output logic                                s_dl_tready,
    input  logic [N_BEAM*CPX_W-1:0]             s_dl_tdata,
    input  logic [       TAG_W-1:0]             s_dl_tuser,
    input  logic                                s_dl_tlast,
    output logic [      N_PORT-1:0]             m_dl_tvalid,
    input  logic [      N_PORT-1:0]             m_dl_tready,
    output logic [      N_PORT-1:0][BEAT_W-1:0] m_dl_tdata,
    output logic [      N_PORT-1:0][ TAG_W-1:0] m_dl_tuser,
    output logic [      N_PORT-1:0]             m_dl_tlast,

    // APB4
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    // AXI4 REPORT WRITES
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [ 3:0] m_axi_awid,
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    input  logic [ 3:0] m_axi_bid,
    input  logic [ 1:0] m_axi_bresp,

    output logic irq
);

  localparam int unsigned TRACE_W = 55;
  localparam int unsigned COV_LANES = 16;
  localparam int unsigned COV_LANE_W = 2 * MAC_ACC_W;

  // Alarm and quiet sources, in this order
  typedef enum int unsigned {
    SRC_TIMING,
    SRC_INGRESS,
    SRC_MAC,
    SRC_WEIGHTS,
    SRC_EGRESS,
    SRC_COVARIANCE,
    SRC_SEQUENCER,
    SRC_REPORT,
    SRC_DL_INGRESS,
    SRC_DL_EGRESS,
    SRC_COUNT
  } alarm_source_e;

  typedef enum int unsigned {
    QUIET_TIMING,
    QUIET_INGRESS,
    QUIET_MAC,
    QUIET_WEIGHTS,
    QUIET_EGRESS,
    QUIET_COVARIANCE,
    QUIET_SEQUENCER,
    QUIET_NORMALIZER,
    QUIET_TRACK,
    QUIET_JACOBI,
    QUIET_EIGVEC,
    QUIET_SELECTOR,
    QUIET_REPORT,
    QUIET_DL_INGRESS,
    QUIET_DL_EGRESS,
    QUIET_COUNT
  } quiet_source_e;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic core_rst_n;

  cm_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (core_rst_n)
  );

  // ---------------------------------------------------------------------------
  // INTERCONNECT
  // ---------------------------------------------------------------------------
  logic ctl_all_enable;
  logic ctl_all_soft_reset;
  logic ctl_ing_soft_request;
  cm_static_cfg_t ctl_all_static;
  logic ctl_all_ant_change;
  logic [11:0] ctl_tim_pulse_window;
  cm_epoch_cfg_t ctl_tim_epoch_cfg;
  logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] ctl_tim_sym_table;
  logic ctl_tim_commit_req;
  logic ctl_ws_cal_wr_valid;
  logic [5:0] ctl_ws_cal_antenna;
  logic [SUBBAND_W-1:0] ctl_ws_cal_subband;
  logic [31:0] ctl_ws_cal_data;
  logic [3:0] ctl_ws_cal_strobe;
  logic [31:0] ctl_rpt_ring_base;
  logic [15:0] ctl_rpt_ring_size;
  logic [15:0] ctl_rpt_rd_ptr;
  logic ctl_rpt_ring_clear;
  logic [15:0] rpt_ctl_wr_ptr;
  logic rpt_ctl_busy;

  cm_alarm_t [SRC_COUNT-1:0] all_ctl_alarm;
  logic [QUIET_COUNT-1:0] all_ctl_quiet;

  logic tim_ctl_commit_done;
  logic tim_ing_ul_valid;
  logic tim_ing_ul_sym_start;
  logic [SLOT_W-1:0] tim_ing_ul_slot;
  logic [SYMBOL_W-1:0] tim_ing_ul_symbol;
  logic [ABS_SLOT_W-1:0] tim_ing_ul_abs_slot;
  cm_sym_type_e tim_ing_ul_sym_type;
  logic tim_ws_ul_slot_start;
  logic [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot;
  logic tim_all_realign;
  cm_epoch_t tim_all_ul_epoch_cur;
  cm_epoch_t tim_all_ul_epoch_next;
  logic tim_ctl_ul_valid;
  logic [SLOT_W-1:0] tim_ctl_ul_slot;
  logic [SYMBOL_W-1:0] tim_ctl_ul_symbol;
  logic [9:0] tim_ctl_ul_frame;
  logic [ABS_SLOT_W-1:0] tim_ctl_ul_abs_slot;
  logic [ABS_SLOT_W-1:0] tim_ctl_dl_abs_slot;
  logic tim_ing_dl_valid;
  logic tim_ing_dl_sym_start;
  logic [SLOT_W-1:0] tim_ing_dl_slot;
  logic [SYMBOL_W-1:0] tim_ing_dl_symbol;
  logic [ABS_SLOT_W-1:0] tim_ing_dl_abs_slot;
  cm_sym_type_e tim_ing_dl_sym_type;
  logic tim_ing_dl_hold;
  logic tim_ws_dl_slot_start;
  logic [ABS_SLOT_W-1:0] tim_ws_dl_abs_slot;
  logic tim_ws_epoch_commit;
  logic tim_ws_epoch_retire;

  logic dl_mac_vec_valid;
  logic mac_dl_vec_ready;
  cm_vec_desc_t dl_mac_vec_desc;
  logic [N_BEAM-1:0][CPX_W-1:0] dl_mac_vec_data;
  logic mac_egr_dl_valid;
  cm_vec_desc_t mac_egr_dl_desc;
  logic [N_ANT-1:0][CPX_W-1:0] mac_egr_dl_data;

  logic ing_mac_vec_valid;
  logic mac_ing_vec_ready;
  cm_vec_desc_t ing_mac_vec_desc;
  logic [N_ANT-1:0][CPX_W-1:0] ing_mac_vec_data;

  logic mac_ws_rd_valid;
  logic [SUBBAND_W-1:0] mac_ws_rd_subband;
  logic [ABS_SLOT_W-1:0] mac_ws_rd_abs_slot;
  logic mac_ws_rd_half;
  logic [N_BEAM-1:0][N_COL-1:0][CPX_W-1:0] ws_mac_weight;
  logic mac_ws_ul_idle;
  cm_dir_e mac_ws_rd_dir;
  logic [N_COL-1:0][CPX_W-1:0] ws_mac_cal;
  logic mac_ws_dl_idle;
  logic mac_egr_beam_valid;
  cm_vec_desc_t mac_egr_beam_desc;
  logic [N_BEAM-1:0][CPX_W-1:0] mac_egr_beam_data;
  logic mac_cov_drain_valid;
  logic cov_mac_drain_ready;
  logic [SUBBAND_W-1:0] mac_cov_drain_subband;
  logic [ABS_SLOT_W-1:0] mac_cov_drain_abs_slot;
  logic [11:0] mac_cov_drain_entry_base;
  logic mac_cov_drain_last;
  logic [COV_LANES-1:0][COV_LANE_W-1:0] mac_cov_drain_entry;
  logic mac_cov_run_end;

  logic cov_seq_occ_valid;
  logic seq_cov_occ_take;
  logic cov_seq_occ_bank;
  logic [ABS_SLOT_W-1:0] cov_seq_occ_abs_slot;
  cm_epoch_cfg_t cov_seq_occ_cfg;
  logic cov_seq_occ_cold;
  logic seq_cov_avg_start;
  logic seq_cov_avg_bank;
  logic [SUBBAND_W-1:0] seq_cov_avg_subband;
  logic [3:0] seq_cov_avg_k;
  logic seq_cov_avg_release;
  logic cov_seq_avg_done;
  logic cov_seq_avg_restart;
  logic signed [TRACE_W-1:0] cov_seq_trace;
  logic [SUBBAND_MAX-1:0] cov_seq_avg_clear;
  logic tim_seq_restart;
  logic nrm_cov_rd_valid;
  logic [SUBBAND_W-1:0] nrm_cov_rd_subband;
  logic [7:0] nrm_cov_rd_word;
  logic [2*COV_LANES-1:0][COV_LANE_W-1:0] cov_nrm_rd_data;

  logic seq_nrm_start;
  logic [SUBBAND_W-1:0] seq_nrm_subband;
  logic signed [TRACE_W-1:0] seq_nrm_trace;
  logic [3:0] seq_nrm_sweeps;
  logic nrm_seq_done;
  logic signed [6:0] nrm_seq_shift;
  logic nrm_seq_no_energy;
  logic nrm_trk_load_valid;
  cm_jac_load_t nrm_trk_load;
  logic nrm_trk_start;
  logic [3:0] nrm_trk_sweeps;
  logic trk_jac_load_valid;
  cm_jac_load_t trk_jac_load;
  logic trk_jac_start;
  logic [3:0] trk_jac_sweeps;
  logic trk_jac_warm;
  logic trk_eig_load_valid;
  logic [5:0] trk_eig_load_row;
  cm_jac_cpx_t [N_ANT-1:0] trk_eig_load_data;
  logic [5:0] trk_eig_rd_row;
  cm_jac_cpx_t [N_ANT-1:0] eig_trk_row;

  logic jac_busy;
  logic seq_trk_warm;
  logic [SUBBAND_W-1:0] seq_trk_subband;
  logic [1:0] seq_trk_sweeps;
  logic seq_trk_wb_start;
  logic trk_seq_wb_done;
  logic [N_ANT-1:0] seq_trk_mask;
  logic signed [TRK_ENERGY_W-1:0] trk_sel_energy;
  logic jac_sel_done;
  logic [N_ANT-1:0][JAC_A_W-1:0] jac_sel_diag;
  logic jac_eig_start;
  logic jac_eig_warm;
  logic jac_eig_rot_valid;
  cm_jac_rot_t [N_ANT/2-1:0] jac_eig_rot;
  logic eig_jac_step_done;
  logic [5:0] sel_eig_rd_col;
  cm_jac_cpx_t [N_ANT-1:0] eig_sel_col;

  logic seq_ws_job_valid;
  logic [ABS_SLOT_W-1:0] seq_ws_job_abs_slot;
  logic [2:0] seq_ws_job_d_delay;
  logic [SUBBAND_MAX-1:0] ws_seq_bank_free;
  logic [SUBBAND_MAX-1:0] ws_seq_bank;
  logic seq_ws_set_valid;
  logic [ABS_SLOT_W-1:0] seq_ws_set_abs_slot;
  logic [2:0] seq_ws_set_d_delay;
  logic [SUBBAND_MAX-1:0] seq_ws_set_mask;
  logic [SUBBAND_MAX-1:0] seq_ws_set_keep;
  logic seq_ws_bank_wait;
  logic ws_ctl_superseded;

  logic seq_sel_start;
  logic [SUBBAND_W-1:0] seq_sel_subband;
  logic seq_sel_bank;
  logic [4:0] seq_sel_n_beam;
  logic seq_sel_write;
  logic [ABS_SLOT_W-1:0] seq_sel_abs_slot;
  logic signed [6:0] seq_sel_shift;
  logic [3:0] seq_sel_sweeps;
  logic seq_sel_no_energy;
  logic seq_sel_restart;
  logic seq_sel_warm;
  logic [TRK_COUNT_W-1:0] seq_sel_count;
  logic [TRK_CAPTURE_W-1:0] seq_sel_capture_thr;
  logic sel_seq_done;
  logic sel_seq_loss;
  logic [N_ANT-1:0] sel_seq_mask;
  logic seq_ctl_track_loss;

  logic sel_ws_wr_valid;
  logic [SUBBAND_W-1:0] sel_ws_wr_subband;
  logic sel_ws_wr_bank;
  logic [3:0] sel_ws_wr_beam;
  logic [N_ANT-1:0][CPX_W-1:0] sel_ws_wr_weights;

  logic sel_rpt_valid;
  logic rpt_sel_ready;
  cm_report_header_t sel_rpt_header;
  logic [N_ANT-1:0][JAC_A_W-1:0] sel_rpt_eigenvalues;

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  cm_control #(
      .N_ANT      (N_ANT),
      .N_BEAM     (N_BEAM),
      .TRX_EN     (TRX_EN),
      .N_ALARM_SRC(SRC_COUNT),
      .N_QUIET    (QUIET_COUNT)
  ) u_control (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_pready          (apb_pready),
      .apb_prdata          (apb_prdata),
      .apb_pslverr         (apb_pslverr),
      .ctl_all_enable      (ctl_all_enable),
      .ctl_all_soft_reset  (ctl_all_soft_reset),
      .ctl_ing_soft_request(ctl_ing_soft_request),
      .ctl_all_static      (ctl_all_static),
      .ctl_all_ant_change  (ctl_all_ant_change),
      .all_ctl_quiet       (all_ctl_quiet),
      .all_ctl_alarm       (all_ctl_alarm),
      .irq                 (irq),
      .ctl_tim_pulse_window(ctl_tim_pulse_window),
      .ctl_tim_epoch_cfg   (ctl_tim_epoch_cfg),
      .ctl_tim_sym_table   (ctl_tim_sym_table),
      .ctl_tim_commit_req  (ctl_tim_commit_req),
      .tim_ctl_commit_done (tim_ctl_commit_done),
      .tim_ctl_ul_valid    (tim_ctl_ul_valid),
      .tim_ctl_ul_slot     (tim_ctl_ul_slot),
      .tim_ctl_ul_symbol   (tim_ctl_ul_symbol),
      .tim_ctl_ul_frame    (tim_ctl_ul_frame),
      .tim_ctl_ul_abs_slot (tim_ctl_ul_abs_slot),
      .tim_ctl_dl_abs_slot (tim_ctl_dl_abs_slot),
      .ctl_ws_cal_wr_valid (ctl_ws_cal_wr_valid),
      .ctl_ws_cal_antenna  (ctl_ws_cal_antenna),
      .ctl_ws_cal_subband  (ctl_ws_cal_subband),
      .ctl_ws_cal_data     (ctl_ws_cal_data),
      .ctl_ws_cal_strobe   (ctl_ws_cal_strobe),
      .ctl_rpt_ring_base   (ctl_rpt_ring_base),
      .ctl_rpt_ring_size   (ctl_rpt_ring_size),
      .ctl_rpt_rd_ptr      (ctl_rpt_rd_ptr),
      .ctl_rpt_ring_clear  (ctl_rpt_ring_clear),
      .rpt_ctl_wr_ptr      (rpt_ctl_wr_ptr),
      .rpt_ctl_busy        (rpt_ctl_busy),
      .ws_ctl_superseded   (ws_ctl_superseded)
  );

  // ---------------------------------------------------------------------------
  // TIMING AND SCHEDULE
  // ---------------------------------------------------------------------------
  cm_timing #(
      .TRX_EN(TRX_EN)
  ) u_timing (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_static       (ctl_all_static),
      .frame_pulse          (frame_pulse),
      .ctl_tim_pulse_window (ctl_tim_pulse_window),
      .ctl_tim_epoch_cfg    (ctl_tim_epoch_cfg),
      .ctl_tim_sym_table    (ctl_tim_sym_table),
      .ctl_tim_commit_req   (ctl_tim_commit_req),
      .tim_ctl_commit_done  (tim_ctl_commit_done),
      .tim_ing_ul_valid     (tim_ing_ul_valid),
      .tim_ing_ul_sym_start (tim_ing_ul_sym_start),
      .tim_ing_ul_slot      (tim_ing_ul_slot),
      .tim_ing_ul_symbol    (tim_ing_ul_symbol),
      .tim_ing_ul_abs_slot  (tim_ing_ul_abs_slot),
      .tim_ing_ul_sym_type  (tim_ing_ul_sym_type),
      .tim_ing_dl_valid     (tim_ing_dl_valid),
      .tim_ing_dl_sym_start (tim_ing_dl_sym_start),
      .tim_ing_dl_slot      (tim_ing_dl_slot),
      .tim_ing_dl_symbol    (tim_ing_dl_symbol),
      .tim_ing_dl_abs_slot  (tim_ing_dl_abs_slot),
      .tim_ing_dl_sym_type  (tim_ing_dl_sym_type),
      .tim_ing_dl_hold      (tim_ing_dl_hold),
      .tim_ws_ul_slot_start (tim_ws_ul_slot_start),
      .tim_ws_ul_abs_slot   (tim_ws_ul_abs_slot),
      .tim_ws_dl_slot_start (tim_ws_dl_slot_start),
      .tim_ws_dl_abs_slot   (tim_ws_dl_abs_slot),
      .tim_all_realign      (tim_all_realign),
      .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .tim_ws_epoch_commit  (tim_ws_epoch_commit),
      .tim_ws_epoch_retire  (tim_ws_epoch_retire),
      .tim_seq_restart      (tim_seq_restart),
      .tim_ctl_ul_valid     (tim_ctl_ul_valid),
      .tim_ctl_ul_slot      (tim_ctl_ul_slot),
      .tim_ctl_ul_symbol    (tim_ctl_ul_symbol),
      .tim_ctl_ul_frame     (tim_ctl_ul_frame),
      .tim_ctl_ul_abs_slot  (tim_ctl_ul_abs_slot),
      .tim_ctl_dl_abs_slot  (tim_ctl_dl_abs_slot),
      .tim_ctl_alarm        (all_ctl_alarm[SRC_TIMING]),
      .tim_ctl_quiet        (all_ctl_quiet[QUIET_TIMING])
  );

  // ---------------------------------------------------------------------------
  // INGRESS
  // ---------------------------------------------------------------------------
  cm_ingress #(
      .N_ANT(N_ANT)
  ) u_ingress (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_soft_reset   (ctl_all_soft_reset),
      .ctl_ing_soft_request (ctl_ing_soft_request),
      .ctl_all_static       (ctl_all_static),
      .s_ul_tvalid          (s_ul_tvalid),
      .s_ul_tready          (s_ul_tready),
      .s_ul_tdata           (s_ul_tdata),
      .s_ul_tuser           (s_ul_tuser),
      .s_ul_tlast           (s_ul_tlast),
      .tim_ing_ul_valid     (tim_ing_ul_valid),
      .tim_ing_ul_sym_start (tim_ing_ul_sym_start),
      .tim_ing_ul_slot      (tim_ing_ul_slot),
      .tim_ing_ul_symbol    (tim_ing_ul_symbol),
      .tim_ing_ul_abs_slot  (tim_ing_ul_abs_slot),
      .tim_ing_ul_sym_type  (tim_ing_ul_sym_type),
      .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .tim_all_realign      (tim_all_realign),
      .ing_mac_vec_valid    (ing_mac_vec_valid),
      .mac_ing_vec_ready    (mac_ing_vec_ready),
      .ing_mac_vec_desc     (ing_mac_vec_desc),
      .ing_mac_vec_data     (ing_mac_vec_data),
      .ing_ctl_alarm        (all_ctl_alarm[SRC_INGRESS]),
      .ing_ctl_quiet        (all_ctl_quiet[QUIET_INGRESS])
  );

  // ---------------------------------------------------------------------------
  // MAC ARRAY
  // ---------------------------------------------------------------------------
  cm_mac_array #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(TRX_EN)
  ) u_mac_array (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .ctl_all_enable          (ctl_all_enable),
      .ctl_all_soft_reset      (ctl_all_soft_reset),
      .tim_all_ul_epoch_cur    (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next   (tim_all_ul_epoch_next),
      .ing_mac_vec_valid       (ing_mac_vec_valid),
      .mac_ing_vec_ready       (mac_ing_vec_ready),
      .ing_mac_vec_desc        (ing_mac_vec_desc),
      .ing_mac_vec_data        (ing_mac_vec_data),
      .dl_mac_vec_valid        (dl_mac_vec_valid),
      .mac_dl_vec_ready        (mac_dl_vec_ready),
      .dl_mac_vec_desc         (dl_mac_vec_desc),
      .dl_mac_vec_data         (dl_mac_vec_data),
      .mac_ws_rd_valid         (mac_ws_rd_valid),
      .mac_ws_rd_subband       (mac_ws_rd_subband),
      .mac_ws_rd_abs_slot      (mac_ws_rd_abs_slot),
      .mac_ws_rd_half          (mac_ws_rd_half),
      .mac_ws_rd_dir           (mac_ws_rd_dir),
      .ws_mac_weight           (ws_mac_weight),
      .ws_mac_cal              (ws_mac_cal),
      .mac_ws_ul_idle          (mac_ws_ul_idle),
      .mac_ws_dl_idle          (mac_ws_dl_idle),
      .mac_egr_beam_valid      (mac_egr_beam_valid),
      .mac_egr_beam_desc       (mac_egr_beam_desc),
      .mac_egr_beam_data       (mac_egr_beam_data),
      .mac_egr_dl_valid        (mac_egr_dl_valid),
      .mac_egr_dl_desc         (mac_egr_dl_desc),
      .mac_egr_dl_data         (mac_egr_dl_data),
      .mac_cov_drain_valid     (mac_cov_drain_valid),
      .cov_mac_drain_ready     (cov_mac_drain_ready),
      .mac_cov_drain_subband   (mac_cov_drain_subband),
      .mac_cov_drain_abs_slot  (mac_cov_drain_abs_slot),
      .mac_cov_drain_entry_base(mac_cov_drain_entry_base),
      .mac_cov_drain_last      (mac_cov_drain_last),
      .mac_cov_drain_entry     (mac_cov_drain_entry),
      .mac_cov_run_end         (mac_cov_run_end),
      .mac_ctl_alarm           (all_ctl_alarm[SRC_MAC]),
      .mac_ctl_quiet           (all_ctl_quiet[QUIET_MAC])
  );

  // ---------------------------------------------------------------------------
  // WEIGHT STORE
  // ---------------------------------------------------------------------------
  cm_weight_store #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(TRX_EN)
  ) u_weight_store (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_soft_reset   (ctl_all_soft_reset),
      .ctl_ws_cal_wr_valid  (ctl_ws_cal_wr_valid),
      .ctl_ws_cal_antenna   (ctl_ws_cal_antenna),
      .ctl_ws_cal_subband   (ctl_ws_cal_subband),
      .ctl_ws_cal_data      (ctl_ws_cal_data),
      .ctl_ws_cal_strobe    (ctl_ws_cal_strobe),
      .tim_ws_ul_slot_valid (tim_ws_ul_slot_start),
      .tim_ws_ul_abs_slot   (tim_ws_ul_abs_slot),
      .tim_ws_dl_slot_start (tim_ws_dl_slot_start),
      .tim_ws_dl_abs_slot   (tim_ws_dl_abs_slot),
      .tim_ws_epoch_commit  (tim_ws_epoch_commit),
      .tim_ws_epoch_retire  (tim_ws_epoch_retire),
      .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
      .mac_ws_rd_valid      (mac_ws_rd_valid),
      .mac_ws_rd_subband    (mac_ws_rd_subband),
      .mac_ws_rd_abs_slot   (mac_ws_rd_abs_slot),
      .mac_ws_rd_half       (mac_ws_rd_half),
      .mac_ws_rd_dir        (mac_ws_rd_dir),
      .ws_mac_weight        (ws_mac_weight),
      .ws_mac_cal           (ws_mac_cal),
      .mac_ws_ul_idle       (mac_ws_ul_idle),
      .mac_ws_dl_idle       (mac_ws_dl_idle),
      .seq_ws_job_valid     (seq_ws_job_valid),
      .seq_ws_job_abs_slot  (seq_ws_job_abs_slot),
      .seq_ws_job_d_delay   (seq_ws_job_d_delay),
      .ws_seq_bank_free     (ws_seq_bank_free),
      .ws_seq_bank          (ws_seq_bank),
      .seq_ws_set_valid     (seq_ws_set_valid),
      .seq_ws_set_abs_slot  (seq_ws_set_abs_slot),
      .seq_ws_set_d_delay   (seq_ws_set_d_delay),
      .seq_ws_set_mask      (seq_ws_set_mask),
      .seq_ws_set_keep      (seq_ws_set_keep),
      .seq_ws_bank_wait     (seq_ws_bank_wait),
      .ctl_all_ant_change   (ctl_all_ant_change),
      .sel_ws_wr_valid      (sel_ws_wr_valid),
      .sel_ws_wr_subband    (sel_ws_wr_subband),
      .sel_ws_wr_bank       (sel_ws_wr_bank),
      .sel_ws_wr_beam       (sel_ws_wr_beam),
      .sel_ws_wr_weights    (sel_ws_wr_weights),
      .ws_ctl_alarm         (all_ctl_alarm[SRC_WEIGHTS]),
      .ws_ctl_superseded    (ws_ctl_superseded),
      .ws_ctl_quiet         (all_ctl_quiet[QUIET_WEIGHTS])
  );

  // ---------------------------------------------------------------------------
  // EGRESS
  // ---------------------------------------------------------------------------
  cm_egress #(
      .N_BEAM(N_BEAM)
  ) u_egress (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ctl_all_enable    (ctl_all_enable),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .mac_egr_beam_valid(mac_egr_beam_valid),
      .mac_egr_beam_desc (mac_egr_beam_desc),
      .mac_egr_beam_data (mac_egr_beam_data),
      .m_beam_tvalid     (m_beam_tvalid),
      .m_beam_tready     (m_beam_tready),
      .m_beam_tdata      (m_beam_tdata),
      .m_beam_tuser      (m_beam_tuser),
      .m_beam_tlast      (m_beam_tlast),
      .egr_ctl_alarm     (all_ctl_alarm[SRC_EGRESS]),
      .egr_ctl_quiet     (all_ctl_quiet[QUIET_EGRESS])
  );

  // ---------------------------------------------------------------------------
  // COVARIANCE STORE
  // ---------------------------------------------------------------------------
  cm_cov_store #(
      .N_ANT(N_ANT)
  ) u_cov_store (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .ctl_all_enable          (ctl_all_enable),
      .ctl_all_soft_reset      (ctl_all_soft_reset),
      .ctl_all_static          (ctl_all_static),
      .tim_all_ul_epoch_cur    (tim_all_ul_epoch_cur),
      .tim_all_ul_epoch_next   (tim_all_ul_epoch_next),
      .tim_ws_ul_slot_start    (tim_ws_ul_slot_start),
      .tim_ws_ul_abs_slot      (tim_ws_ul_abs_slot),
      .tim_all_realign         (tim_all_realign),
      .mac_cov_drain_valid     (mac_cov_drain_valid),
      .cov_mac_drain_ready     (cov_mac_drain_ready),
      .mac_cov_drain_subband   (mac_cov_drain_subband),
      .mac_cov_drain_abs_slot  (mac_cov_drain_abs_slot),
      .mac_cov_drain_entry_base(mac_cov_drain_entry_base),
      .mac_cov_drain_entry     (mac_cov_drain_entry),
      .cov_seq_occ_valid       (cov_seq_occ_valid),
      .seq_cov_occ_take        (seq_cov_occ_take),
      .cov_seq_occ_bank        (cov_seq_occ_bank),
      .cov_seq_occ_abs_slot    (cov_seq_occ_abs_slot),
      .cov_seq_occ_cfg         (cov_seq_occ_cfg),
      .cov_seq_occ_cold        (cov_seq_occ_cold),
      .seq_cov_avg_start       (seq_cov_avg_start),
      .seq_cov_avg_bank        (seq_cov_avg_bank),
      .seq_cov_avg_subband     (seq_cov_avg_subband),
      .seq_cov_avg_k           (seq_cov_avg_k),
      .seq_cov_avg_release     (seq_cov_avg_release),
      .cov_seq_avg_done        (cov_seq_avg_done),
      .cov_seq_avg_restart     (cov_seq_avg_restart),
      .cov_seq_trace           (cov_seq_trace),
      .cov_seq_avg_clear       (cov_seq_avg_clear),
      .nrm_cov_rd_valid        (nrm_cov_rd_valid),
      .nrm_cov_rd_subband      (nrm_cov_rd_subband),
      .nrm_cov_rd_word         (nrm_cov_rd_word),
      .cov_nrm_rd_data         (cov_nrm_rd_data),
      .cov_ctl_alarm           (all_ctl_alarm[SRC_COVARIANCE]),
      .cov_ctl_quiet           (all_ctl_quiet[QUIET_COVARIANCE])
  );

  // ---------------------------------------------------------------------------
  // JOB SEQUENCER
  // ---------------------------------------------------------------------------
  cm_job_seq #(
      .N_ANT(N_ANT)
  ) u_job_seq (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .ctl_all_enable      (ctl_all_enable),
      .ctl_all_soft_reset  (ctl_all_soft_reset),
      .cov_seq_occ_valid   (cov_seq_occ_valid),
      .seq_cov_occ_take    (seq_cov_occ_take),
      .cov_seq_occ_bank    (cov_seq_occ_bank),
      .cov_seq_occ_abs_slot(cov_seq_occ_abs_slot),
      .cov_seq_occ_cfg     (cov_seq_occ_cfg),
      .cov_seq_occ_cold    (cov_seq_occ_cold),
      .seq_cov_avg_start   (seq_cov_avg_start),
      .seq_cov_avg_bank    (seq_cov_avg_bank),
      .seq_cov_avg_subband (seq_cov_avg_subband),
      .seq_cov_avg_k       (seq_cov_avg_k),
      .seq_cov_avg_release (seq_cov_avg_release),
      .cov_seq_avg_done    (cov_seq_avg_done),
      .cov_seq_avg_restart (cov_seq_avg_restart),
      .cov_seq_trace       (cov_seq_trace),
      .cov_seq_avg_clear   (cov_seq_avg_clear),
      .tim_seq_restart     (tim_seq_restart),
      .seq_nrm_start       (seq_nrm_start),
      .seq_nrm_subband     (seq_nrm_subband),
      .seq_nrm_trace       (seq_nrm_trace),
      .seq_nrm_sweeps      (seq_nrm_sweeps),
      .nrm_seq_done        (nrm_seq_done),
      .nrm_seq_shift       (nrm_seq_shift),
      .nrm_seq_no_energy   (nrm_seq_no_energy),
      .jac_seq_done        (jac_sel_done),
      .seq_trk_warm        (seq_trk_warm),
      .seq_trk_subband     (seq_trk_subband),
      .seq_trk_sweeps      (seq_trk_sweeps),
      .seq_trk_wb_start    (seq_trk_wb_start),
      .trk_seq_wb_done     (trk_seq_wb_done),
      .seq_trk_mask        (seq_trk_mask),
      .seq_ws_job_valid    (seq_ws_job_valid),
      .seq_ws_job_abs_slot (seq_ws_job_abs_slot),
      .seq_ws_job_d_delay  (seq_ws_job_d_delay),
      .ws_seq_bank_free    (ws_seq_bank_free),
      .ws_seq_bank         (ws_seq_bank),
      .seq_ws_bank_wait    (seq_ws_bank_wait),
      .seq_ws_set_valid    (seq_ws_set_valid),
      .seq_ws_set_abs_slot (seq_ws_set_abs_slot),
      .seq_ws_set_d_delay  (seq_ws_set_d_delay),
      .seq_ws_set_mask     (seq_ws_set_mask),
      .seq_ws_set_keep     (seq_ws_set_keep),
      .seq_sel_start       (seq_sel_start),
      .seq_sel_subband     (seq_sel_subband),
      .seq_sel_bank        (seq_sel_bank),
      .seq_sel_n_beam      (seq_sel_n_beam),
      .seq_sel_write       (seq_sel_write),
      .seq_sel_abs_slot    (seq_sel_abs_slot),
      .seq_sel_shift       (seq_sel_shift),
      .seq_sel_sweeps      (seq_sel_sweeps),
      .seq_sel_no_energy   (seq_sel_no_energy),
      .seq_sel_restart     (seq_sel_restart),
      .seq_sel_warm        (seq_sel_warm),
      .seq_sel_count       (seq_sel_count),
      .seq_sel_capture_thr (seq_sel_capture_thr),
      .sel_seq_done        (sel_seq_done),
      .sel_seq_loss        (sel_seq_loss),
      .sel_seq_mask        (sel_seq_mask),
      .seq_ctl_track_loss  (seq_ctl_track_loss),
      .seq_ctl_quiet       (all_ctl_quiet[QUIET_SEQUENCER])
  );

  always_comb begin
    all_ctl_alarm[SRC_SEQUENCER]            = '0;
    all_ctl_alarm[SRC_SEQUENCER].track_loss = seq_ctl_track_loss;
  end

  // ---------------------------------------------------------------------------
  // NORMALIZER AND LOADER
  // ---------------------------------------------------------------------------
  cm_normalizer #(
      .N_ANT(N_ANT)
  ) u_normalizer (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .seq_nrm_start     (seq_nrm_start),
      .seq_nrm_subband   (seq_nrm_subband),
      .seq_nrm_trace     (seq_nrm_trace),
      .seq_nrm_sweeps    (seq_nrm_sweeps),
      .nrm_cov_rd_valid  (nrm_cov_rd_valid),
      .nrm_cov_rd_subband(nrm_cov_rd_subband),
      .nrm_cov_rd_word   (nrm_cov_rd_word),
      .cov_nrm_rd_data   (cov_nrm_rd_data),
      .nrm_jac_load_valid(nrm_trk_load_valid),
      .nrm_jac_load      (nrm_trk_load),
      .nrm_jac_start     (nrm_trk_start),
      .nrm_jac_sweeps    (nrm_trk_sweeps),
      .nrm_seq_done      (nrm_seq_done),
      .nrm_seq_shift     (nrm_seq_shift),
      .nrm_seq_no_energy (nrm_seq_no_energy),
      .nrm_ctl_quiet     (all_ctl_quiet[QUIET_NORMALIZER])
  );

  // ---------------------------------------------------------------------------
  // TRACKING TRANSFORM
  // ---------------------------------------------------------------------------
  cm_track #(
      .N_ANT(N_ANT)
  ) u_track (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .trk_ctl_quiet     (all_ctl_quiet[QUIET_TRACK]),
      .seq_trk_warm      (seq_trk_warm),
      .seq_trk_subband   (seq_trk_subband),
      .seq_trk_sweeps    (seq_trk_sweeps),
      .nrm_trk_load_valid(nrm_trk_load_valid),
      .nrm_trk_load      (nrm_trk_load),
      .nrm_trk_start     (nrm_trk_start),
      .nrm_trk_sweeps    (nrm_trk_sweeps),
      .trk_jac_load_valid(trk_jac_load_valid),
      .trk_jac_load      (trk_jac_load),
      .trk_jac_start     (trk_jac_start),
      .trk_jac_sweeps    (trk_jac_sweeps),
      .trk_jac_warm      (trk_jac_warm),
      .trk_eig_load_valid(trk_eig_load_valid),
      .trk_eig_load_row  (trk_eig_load_row),
      .trk_eig_load_data (trk_eig_load_data),
      .seq_trk_wb_start  (seq_trk_wb_start),
      .trk_eig_rd_row    (trk_eig_rd_row),
      .eig_trk_row       (eig_trk_row),
      .trk_seq_wb_done   (trk_seq_wb_done),
      .seq_trk_mask      (seq_trk_mask),
      .trk_sel_energy    (trk_sel_energy)
  );

  // ---------------------------------------------------------------------------
  // JACOBI AND EIGENVECTOR ARRAYS
  // ---------------------------------------------------------------------------
  cm_jacobi_array #(
      .N_ANT(N_ANT)
  ) u_jacobi_array (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ctl_all_enable    (ctl_all_enable),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .jac_ctl_quiet     (all_ctl_quiet[QUIET_JACOBI]),
      .nrm_jac_load_valid(trk_jac_load_valid),
      .nrm_jac_load      (trk_jac_load),
      .nrm_jac_start     (trk_jac_start),
      .nrm_jac_sweeps    (trk_jac_sweeps),
      .trk_jac_warm      (trk_jac_warm),
      .jac_busy          (jac_busy),
      .jac_sel_done      (jac_sel_done),
      .jac_sel_diag      (jac_sel_diag),
      .jac_eig_start     (jac_eig_start),
      .jac_eig_warm      (jac_eig_warm),
      .jac_eig_rot_valid (jac_eig_rot_valid),
      .jac_eig_rot       (jac_eig_rot),
      .eig_jac_step_done (eig_jac_step_done)
  );

  cm_eigvec_array #(
      .N_ANT(N_ANT)
  ) u_eigvec_array (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .eig_ctl_quiet     (all_ctl_quiet[QUIET_EIGVEC]),
      .jac_eig_start     (jac_eig_start),
      .jac_eig_warm      (jac_eig_warm),
      .jac_eig_rot_valid (jac_eig_rot_valid),
      .jac_eig_rot       (jac_eig_rot),
      .eig_jac_step_done (eig_jac_step_done),
      .sel_eig_rd_col    (sel_eig_rd_col),
      .eig_sel_col       (eig_sel_col),
      .trk_eig_load_valid(trk_eig_load_valid),
      .trk_eig_load_row  (trk_eig_load_row),
      .trk_eig_load_data (trk_eig_load_data),
      .trk_eig_rd_row    (trk_eig_rd_row),
      .eig_trk_row       (eig_trk_row)
  );

  // ---------------------------------------------------------------------------
  // SUBSPACE SELECTOR
  // ---------------------------------------------------------------------------
  cm_subspace_sel #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM)
  ) u_subspace_sel (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ctl_all_soft_reset (ctl_all_soft_reset),
      .seq_sel_start      (seq_sel_start),
      .seq_sel_subband    (seq_sel_subband),
      .seq_sel_bank       (seq_sel_bank),
      .seq_sel_n_beam     (seq_sel_n_beam),
      .seq_sel_write      (seq_sel_write),
      .seq_sel_abs_slot   (seq_sel_abs_slot),
      .seq_sel_shift      (seq_sel_shift),
      .seq_sel_sweeps     (seq_sel_sweeps),
      .seq_sel_no_energy  (seq_sel_no_energy),
      .seq_sel_restart    (seq_sel_restart),
      .seq_sel_warm       (seq_sel_warm),
      .seq_sel_count      (seq_sel_count),
      .seq_sel_capture_thr(seq_sel_capture_thr),
      .trk_sel_energy     (trk_sel_energy),
      .sel_seq_done       (sel_seq_done),
      .sel_seq_loss       (sel_seq_loss),
      .sel_seq_mask       (sel_seq_mask),
      .jac_sel_done       (jac_sel_done),
      .jac_sel_diag       (jac_sel_diag),
      .sel_eig_rd_col     (sel_eig_rd_col),
      .eig_sel_col        (eig_sel_col),
      .sel_ws_wr_valid    (sel_ws_wr_valid),
      .sel_ws_wr_subband  (sel_ws_wr_subband),
      .sel_ws_wr_bank     (sel_ws_wr_bank),
      .sel_ws_wr_beam     (sel_ws_wr_beam),
      .sel_ws_wr_weights  (sel_ws_wr_weights),
      .sel_ctl_rpt_valid  (sel_rpt_valid),
      .ctl_sel_rpt_ready  (rpt_sel_ready),
      .sel_ctl_rpt_header (sel_rpt_header),
      .sel_ctl_rpt_eigen  (sel_rpt_eigenvalues),
      .sel_ctl_quiet      (all_ctl_quiet[QUIET_SELECTOR])
  );

  // ---------------------------------------------------------------------------
  // REPORT WRITER
  // ---------------------------------------------------------------------------
  cm_report_axi #(
      .N_ANT(N_ANT)
  ) u_report_axi (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ctl_all_soft_reset (ctl_all_soft_reset),
      .ctl_rpt_ring_base  (ctl_rpt_ring_base),
      .ctl_rpt_ring_size  (ctl_rpt_ring_size),
      .ctl_rpt_rd_ptr     (ctl_rpt_rd_ptr),
      .ctl_rpt_ring_clear (ctl_rpt_ring_clear),
      .rpt_ctl_wr_ptr     (rpt_ctl_wr_ptr),
      .rpt_ctl_alarm      (all_ctl_alarm[SRC_REPORT]),
      .rpt_ctl_quiet      (all_ctl_quiet[QUIET_REPORT]),
      .rpt_ctl_busy       (rpt_ctl_busy),
      .tim_ctl_ul_valid   (tim_ctl_ul_valid),
      .tim_ctl_ul_slot    (tim_ctl_ul_slot),
      .tim_ctl_ul_frame   (tim_ctl_ul_frame),
      .tim_ctl_ul_abs_slot(tim_ctl_ul_abs_slot),
      .sel_ctl_rpt_valid  (sel_rpt_valid),
      .ctl_sel_rpt_ready  (rpt_sel_ready),
      .sel_ctl_rpt_header (sel_rpt_header),
      .sel_ctl_rpt_eigen  (sel_rpt_eigenvalues),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp)
  );

  // ---------------------------------------------------------------------------
  // DOWNLINK PATH
  // ---------------------------------------------------------------------------
  if (TRX_EN) begin : g_dl
    cm_dl_ingress #(
        .N_BEAM(N_BEAM)
    ) u_dl_ingress (
        .clk                  (clk),
        .rst_n                (core_rst_n),
        .ctl_all_enable       (ctl_all_enable),
        .ctl_all_soft_reset   (ctl_all_soft_reset),
        .ctl_ing_soft_request (ctl_ing_soft_request),
        .ctl_all_static       (ctl_all_static),
        .s_dl_tvalid          (s_dl_tvalid),
        .s_dl_tready          (s_dl_tready),
        .s_dl_tdata           (s_dl_tdata),
        .s_dl_tuser           (s_dl_tuser),
        .s_dl_tlast           (s_dl_tlast),
        .tim_ing_dl_valid     (tim_ing_dl_valid),
        .tim_ing_dl_sym_start (tim_ing_dl_sym_start),
        .tim_ing_dl_slot      (tim_ing_dl_slot),
        .tim_ing_dl_symbol    (tim_ing_dl_symbol),
        .tim_ing_dl_abs_slot  (tim_ing_dl_abs_slot),
        .tim_ing_dl_sym_type  (tim_ing_dl_sym_type),
        .tim_ing_dl_hold      (tim_ing_dl_hold),
        .tim_all_ul_epoch_cur (tim_all_ul_epoch_cur),
        .tim_all_ul_epoch_next(tim_all_ul_epoch_next),
        .tim_all_realign      (tim_all_realign),
        .dl_mac_vec_valid     (dl_mac_vec_valid),
        .mac_dl_vec_ready     (mac_dl_vec_ready),
        .dl_mac_vec_desc      (dl_mac_vec_desc),
        .dl_mac_vec_data      (dl_mac_vec_data),
        .ing_ctl_dl_alarm     (all_ctl_alarm[SRC_DL_INGRESS]),
        .ing_ctl_dl_quiet     (all_ctl_quiet[QUIET_DL_INGRESS])
    );

    cm_dl_egress #(
        .N_ANT(N_ANT)
    ) u_dl_egress (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .ctl_all_soft_reset(ctl_all_soft_reset),
        .ctl_all_static    (ctl_all_static),
        .mac_egr_dl_valid  (mac_egr_dl_valid),
        .mac_egr_dl_desc   (mac_egr_dl_desc),
        .mac_egr_dl_data   (mac_egr_dl_data),
        .m_dl_tvalid       (m_dl_tvalid),
        .m_dl_tready       (m_dl_tready),
        .m_dl_tdata        (m_dl_tdata),
        .m_dl_tuser        (m_dl_tuser),
        .m_dl_tlast        (m_dl_tlast),
        .egr_ctl_dl_alarm  (all_ctl_alarm[SRC_DL_EGRESS]),
        .egr_ctl_dl_quiet  (all_ctl_quiet[QUIET_DL_EGRESS])
    );

  end else begin : g_no_dl
    logic unused_dl;

    assign s_dl_tready = 1'b0;
    assign m_dl_tvalid = '0;
    assign m_dl_tdata = '0;
    assign m_dl_tuser = '0;
    assign m_dl_tlast = '0;
    assign all_ctl_alarm[SRC_DL_INGRESS] = '0;
    assign all_ctl_alarm[SRC_DL_EGRESS] = '0;
    assign all_ctl_quiet[QUIET_DL_INGRESS] = 1'b1;
    assign all_ctl_quiet[QUIET_DL_EGRESS] = 1'b1;
    assign dl_mac_vec_valid = 1'b0;
    assign dl_mac_vec_desc = '0;
    assign dl_mac_vec_data = '0;
    assign unused_dl = ^{
        s_dl_tvalid,
        s_dl_tdata,
        s_dl_tuser,
        s_dl_tlast,
        m_dl_tready,
        tim_ing_dl_valid,
        tim_ing_dl_sym_start,
        tim_ing_dl_slot,
        tim_ing_dl_symbol,
        tim_ing_dl_abs_slot,
        tim_ing_dl_sym_type,
        tim_ing_dl_hold,
        mac_dl_vec_ready,
        mac_egr_dl_valid,
        mac_egr_dl_desc,
        mac_egr_dl_data
    };
  end

endmodule
