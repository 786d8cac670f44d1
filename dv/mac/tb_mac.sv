// MAC array and weight store under random combine, covariance, precode and drop traffic.
module tb_mac;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;
  parameter int unsigned N_BEAM = N_ANT / 4;
  parameter bit TRX_EN = 1'b0;
  parameter int unsigned MIX_ITEMS = 160;  // random segments per traffic phase

  localparam int unsigned N_COL = N_ANT / 2;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned BEATS = (ENTRIES + 15) / 16;
  localparam int unsigned L_MAC = 9;
  localparam int unsigned L_MAC_DL = 10;
  localparam int unsigned KEEP_SUBBAND = 3;  // keeps set A when set B goes live
  localparam int unsigned LAST_PULSED_SLOT = 5;  // later slots get no boundary pulse

  typedef logic [CPX_W-1:0] cpx_t;
  typedef logic [N_ANT-1:0][CPX_W-1:0] vec_data_t;
  typedef logic [N_BEAM-1:0][CPX_W-1:0] layer_data_t;

  typedef struct {
    cm_vec_desc_t desc;
    vec_data_t    data;
    int unsigned  boundary;  // UL slot pulse offered just before this vector, 0 for none
  } item_t;

  typedef struct {
    cm_vec_desc_t                 desc;
    logic [N_BEAM-1:0][CPX_W-1:0] beams;
    int unsigned                  clipped[2];  // beam parts clipped high and low
  } beam_exp_t;

  typedef struct {
    cm_vec_desc_t desc;
    layer_data_t layers;
    int unsigned  release_slot;  // offered once the slot pulse of this slot has been given, 0 at once
  } dl_item_t;

  typedef struct {
    cm_vec_desc_t desc;
    vec_data_t    antennas;
    int unsigned  sum_clipped[2];
    int unsigned  cal_clipped[2];
  } dl_exp_t;

  typedef struct {
    logic [SUBBAND_W-1:0]  subband;
    logic [ABS_SLOT_W-1:0] abs_slot;
    logic [47:0]           re[ENTRIES];
    logic [47:0]           im[ENTRIES];
  } run_exp_t;

  // CLOCK AND DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic                                                       ctl_all_enable;
  logic                                                       ctl_all_soft_reset;
  cm_epoch_t                                                  epoch_cur;
  cm_epoch_t                                                  epoch_next;
  logic                                                       ing_mac_vec_valid;
  logic                                                       mac_ing_vec_ready;
  cm_vec_desc_t                                               ing_mac_vec_desc;
  vec_data_t                                                  ing_mac_vec_data;
  logic                                                       mac_ws_rd_valid;
  logic         [  SUBBAND_W-1:0]                             mac_ws_rd_subband;
  logic         [ ABS_SLOT_W-1:0]                             mac_ws_rd_abs_slot;
  logic                                                       mac_ws_rd_half;
  cm_dir_e                                                    mac_ws_rd_dir;
  logic         [     N_BEAM-1:0][      N_COL-1:0][CPX_W-1:0] ws_mac_weight;
  logic         [      N_COL-1:0][      CPX_W-1:0]            ws_mac_cal;
  logic                                                       mac_ws_ul_idle;
  logic                                                       mac_ws_dl_idle;
  logic                                                       dl_mac_vec_valid;
  logic                                                       mac_dl_vec_ready;
  cm_vec_desc_t                                               dl_mac_vec_desc;
  layer_data_t                                                dl_mac_vec_data;
  logic                                                       mac_egr_dl_valid;
  cm_vec_desc_t                                               mac_egr_dl_desc;
  vec_data_t                                                  mac_egr_dl_data;
  logic                                                       ctl_ws_cal_wr_valid;
  logic         [            5:0]                             ctl_ws_cal_antenna;
  logic         [  SUBBAND_W-1:0]                             ctl_ws_cal_subband;
  cpx_t                                                       ctl_ws_cal_data;
  logic                                                       tim_ws_dl_slot_start;
  logic         [ ABS_SLOT_W-1:0]                             tim_ws_dl_abs_slot;
  logic                                                       tim_ws_epoch_commit;
  logic                                                       tim_ws_epoch_retire;
  logic                                                       mac_egr_beam_valid;
  cm_vec_desc_t                                               mac_egr_beam_desc;
  logic         [     N_BEAM-1:0][      CPX_W-1:0]            mac_egr_beam_data;
  logic                                                       mac_cov_drain_valid;
  logic                                                       cov_mac_drain_ready;
  logic         [  SUBBAND_W-1:0]                             mac_cov_drain_subband;
  logic         [ ABS_SLOT_W-1:0]                             mac_cov_drain_abs_slot;
  logic         [           11:0]                             mac_cov_drain_entry_base;
  logic                                                       mac_cov_drain_last;
  logic         [           15:0][2*MAC_ACC_W-1:0]            mac_cov_drain_entry;
  logic                                                       mac_cov_run_end;
  cm_alarm_t                                                  mac_ctl_alarm;
  logic                                                       mac_ctl_quiet;
  logic                                                       sel_ws_wr_valid;
  logic         [  SUBBAND_W-1:0]                             sel_ws_wr_subband;
  logic                                                       sel_ws_wr_bank;
  logic         [            3:0]                             sel_ws_wr_beam;
  vec_data_t                                                  sel_ws_wr_weights;
  logic                                                       tim_ws_ul_slot_valid;
  logic         [ ABS_SLOT_W-1:0]                             tim_ws_ul_abs_slot;
  logic                                                       seq_ws_job_valid;
  logic         [ ABS_SLOT_W-1:0]                             seq_ws_job_abs_slot;
  logic         [            2:0]                             seq_ws_job_d_delay;
  logic         [SUBBAND_MAX-1:0]                             ws_seq_bank_free;
  logic         [SUBBAND_MAX-1:0]                             ws_seq_bank;
  logic                                                       seq_ws_set_valid;
  logic         [ ABS_SLOT_W-1:0]                             seq_ws_set_abs_slot;
  logic         [            2:0]                             seq_ws_set_d_delay;
  logic         [SUBBAND_MAX-1:0]                             seq_ws_set_mask;
  logic         [SUBBAND_MAX-1:0]                             seq_ws_set_keep;
  cm_alarm_t                                                  ws_ctl_alarm;
  logic                                                       ws_ctl_quiet;

  cm_mac_array #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(TRX_EN)
  ) u_mac (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctl_all_enable          (ctl_all_enable),
      .ctl_all_soft_reset      (ctl_all_soft_reset),
      .tim_all_ul_epoch_cur    (epoch_cur),
      .tim_all_ul_epoch_next   (epoch_next),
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
      .mac_ctl_alarm           (mac_ctl_alarm),
      .mac_ctl_quiet           (mac_ctl_quiet)
  );

  cm_weight_store #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(TRX_EN)
  ) u_ws (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (ctl_all_enable),
      .ctl_all_soft_reset   (ctl_all_soft_reset),
      .sel_ws_wr_valid      (sel_ws_wr_valid),
      .sel_ws_wr_subband    (sel_ws_wr_subband),
      .sel_ws_wr_bank       (sel_ws_wr_bank),
      .sel_ws_wr_beam       (sel_ws_wr_beam),
      .sel_ws_wr_weights    (sel_ws_wr_weights),
      .ctl_ws_cal_wr_valid  (ctl_ws_cal_wr_valid),
      .ctl_ws_cal_antenna   (ctl_ws_cal_antenna),
      .ctl_ws_cal_subband   (ctl_ws_cal_subband),
      .ctl_ws_cal_data      (ctl_ws_cal_data),
      .ctl_ws_cal_strobe    ('1),
      .mac_ws_rd_valid      (mac_ws_rd_valid),
      .mac_ws_rd_subband    (mac_ws_rd_subband),
      .mac_ws_rd_abs_slot   (mac_ws_rd_abs_slot),
      .mac_ws_rd_half       (mac_ws_rd_half),
      .mac_ws_rd_dir        (mac_ws_rd_dir),
      .ws_mac_weight        (ws_mac_weight),
      .ws_mac_cal           (ws_mac_cal),
      .mac_ws_ul_idle       (mac_ws_ul_idle),
      .mac_ws_dl_idle       (mac_ws_dl_idle),
      .tim_ws_ul_slot_valid (tim_ws_ul_slot_valid),
      .tim_ws_ul_abs_slot   (tim_ws_ul_abs_slot),
      .tim_ws_dl_slot_start (tim_ws_dl_slot_start),
      .tim_ws_dl_abs_slot   (tim_ws_dl_abs_slot),
      .tim_ws_epoch_commit  (tim_ws_epoch_commit),
      .tim_ws_epoch_retire  (tim_ws_epoch_retire),
      .tim_all_ul_epoch_next(epoch_next),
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
      .seq_ws_bank_wait     (1'b0),
      .ctl_all_ant_change   (1'b0),
      .ws_ctl_alarm         (ws_ctl_alarm),
      .ws_ctl_superseded    (),
      .ws_ctl_quiet         (ws_ctl_quiet)
  );

  // REFERENCE STATE
  // Set 0 is the reset state (all zero), set A goes live at slot 2, set B at slot 5.
  cpx_t weight_a       [SUBBAND_MAX][N_BEAM][N_ANT];
  cpx_t weight_b       [SUBBAND_MAX][N_BEAM][N_ANT];
  cpx_t weight_ue      [SUBBAND_MAX][N_BEAM][N_ANT];  // beam 0 matched to one UE, after the reset
  bit   ue_set_written;
  localparam int unsigned UE_SLOT = 10;
  cm_epoch_cfg_t cfg_cur;
  cm_epoch_cfg_t cfg_next;
  localparam logic [ABS_SLOT_W-1:0] NEXT_FIRST_SLOT = 16'd4;

  item_t              stim              [          $];
  dl_item_t           dl_stim           [          $];
  dl_exp_t            dl_queue          [          $];
  longint             dl_take_cycles    [          $];
  cpx_t               cal_a             [SUBBAND_MAX] [N_ANT];  // epoch cur
  cpx_t               cal_b             [SUBBAND_MAX] [N_ANT];  // epoch next
  bit                 cal_cleared;
  int unsigned        dl_drops_expected;
  int unsigned        dl_drops_seen;
  int unsigned        dl_checked;
  int unsigned        dl_sum_saturated;
  int unsigned        dl_cal_saturated;
  int unsigned        beam_clipped      [2];  // results clipped high and low
  int unsigned        dl_sum_clipped    [2];
  int unsigned        dl_cal_clipped    [2];
  int unsigned        dl_masked_layers;
  int unsigned        contended;
  int unsigned        last_pulse_slot;
  beam_exp_t          beam_queue        [          $];
  run_exp_t           run_queue         [          $];
  int unsigned        drops_expected;
  int unsigned        drops_seen;
  int unsigned        beams_checked;
  int unsigned        beats_checked;
  int unsigned        runs_checked;
  int unsigned        errors;
  logic         [3:0] symbol_count;

  // Open run of the model, which mirrors the run rule of the specification.
  bit                 run_open;
  run_exp_t           run_acc;
  cm_vec_desc_t       run_desc;

  function automatic logic signed [15:0] re_of(cpx_t value);
    return value[15:0];
  endfunction

  function automatic logic signed [15:0] im_of(cpx_t value);
    return value[31:16];
  endfunction

  bit weights_cleared;  // a hardware reset makes every bank read as zero again

  function automatic cpx_t weight_of(int unsigned subband, int unsigned abs_slot, int unsigned beam,
                                     int unsigned antenna);
    if (weights_cleared)
      return (abs_slot >= UE_SLOT && ue_set_written) ? weight_ue[subband][beam][antenna] : '0;
    if (abs_slot >= 5 && subband != KEEP_SUBBAND) return weight_b[subband][beam][antenna];
    if (abs_slot >= 2) return weight_a[subband][beam][antenna];
    return '0;
  endfunction

  function automatic void count_clip(ref int unsigned count[2], input longint value);
    if (value > 32767) count[0]++;
    if (value < -32768) count[1]++;
  endfunction

  function automatic logic [15:0] round_saturate(longint value, int unsigned shift);
    longint rounded;
    rounded = (value + (64'sd1 <<< (shift - 1))) >>> shift;
    if (rounded > 32767) return 16'h7fff;
    if (rounded < -32768) return 16'h8000;
    return rounded[15:0];
  endfunction

  // Beams of one data vector, straight from the combine formula.
  function automatic void expect_beams(item_t item);
    beam_exp_t     expected;
    cm_epoch_cfg_t cfg;
    longint        acc_re;
    longint        acc_im;
    longint        w_re;
    longint        w_im;
    longint        y_re;
    longint        y_im;
    cfg = (item.desc.abs_slot >= NEXT_FIRST_SLOT) ? cfg_next : cfg_cur;
    expected.desc = item.desc;
    expected.clipped = '{0, 0};
    for (int beam = 0; beam < N_BEAM; beam++) begin
      acc_re = 0;
      acc_im = 0;
      for (int antenna = 0; antenna < N_ANT; antenna++) begin
        cpx_t weight;
        weight = weight_of(item.desc.tag.subband, item.desc.abs_slot, beam, antenna);
        w_re   = re_of(weight);
        w_im   = im_of(weight);
        y_re   = re_of(item.data[antenna]);
        y_im   = im_of(item.data[antenna]);
        acc_re += w_re * y_re + w_im * y_im;
        acc_im += w_re * y_im - w_im * y_re;
      end
      if (beam < int'(cfg.n_beam)) begin
        count_clip(expected.clipped, (acc_re + (64'sd1 <<< (11 + cfg.out_shift))) >>> (12 + cfg.out_shift));
        count_clip(expected.clipped, (acc_im + (64'sd1 <<< (11 + cfg.out_shift))) >>> (12 + cfg.out_shift));
        expected.beams[beam] = {
          round_saturate(acc_im, 12 + cfg.out_shift), round_saturate(acc_re, 12 + cfg.out_shift)
        };
      end else begin
        expected.beams[beam] = '0;
      end
    end
    beam_queue.push_back(expected);
  endfunction

  function automatic void close_run();
    if (run_open) run_queue.push_back(run_acc);
    run_open = 0;
  endfunction

  // Upper triangle of y y^H added into the open run, entries counted row by row.
  function automatic void accumulate(item_t item);
    int     entry;
    longint p_re;
    longint p_im;
    longint q_re;
    longint q_im;
    if (!run_open) begin
      run_open = 1;
      run_acc.subband = item.desc.tag.subband;
      run_acc.abs_slot = item.desc.abs_slot;
      for (int e = 0; e < ENTRIES; e++) begin
        run_acc.re[e] = '0;
        run_acc.im[e] = '0;
      end
    end
    run_desc = item.desc;
    entry = 0;
    for (int p = 0; p < N_ANT; p++) begin
      p_re = re_of(item.data[p]);
      p_im = im_of(item.data[p]);
      for (int q = p; q < N_ANT; q++) begin
        q_re = re_of(item.data[q]);
        q_im = im_of(item.data[q]);
        run_acc.re[entry] = run_acc.re[entry] + 48'(p_re * q_re + p_im * q_im);
        if (q != p) run_acc.im[entry] = run_acc.im[entry] + 48'(p_im * q_re - p_re * q_im);
        entry++;
      end
    end
    if (item.desc.last) close_run();
  endfunction

  function automatic void model_item(item_t item);
    bit continues;
    continues = run_open && item.desc.sym_type == SYM_UL_SOUND
        && item.desc.tag.subband == run_desc.tag.subband && item.desc.tag.symbol == run_desc.tag.symbol
        && item.desc.abs_slot == run_desc.abs_slot;
    if (!continues) close_run();
    case (item.desc.sym_type)
      SYM_UL_DATA:  expect_beams(item);
      SYM_UL_SOUND: accumulate(item);
      default:      drops_expected++;
    endcase
  endfunction

  function automatic cpx_t cal_of(int unsigned subband, int unsigned abs_slot,
                                  int unsigned antenna);
    if (cal_cleared) return 32'h0000_4000;
    return (abs_slot >= NEXT_FIRST_SLOT) ? cal_b[subband][antenna] : cal_a[subband][antenna];
  endfunction

  function automatic longint clamp16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Antennas of one DL vector: conjugate weights summed over the layers of the epoch, rounded and
  // saturated by dl_shift, then multiplied by the Q2.14 calibration factor and rounded again.
  function automatic void expect_antennas(dl_item_t item);
    dl_exp_t       expected;
    cm_epoch_cfg_t cfg;
    int unsigned   shift;
    cfg = (item.desc.abs_slot >= NEXT_FIRST_SLOT) ? cfg_next : cfg_cur;
    shift = 12 + cfg.dl_shift;
    expected.desc = item.desc;
    expected.sum_clipped = '{0, 0};
    expected.cal_clipped = '{0, 0};
    if (cfg.n_beam < N_BEAM) dl_masked_layers++;
    for (int antenna = 0; antenna < N_ANT; antenna++) begin
      longint acc_re;
      longint acc_im;
      longint p_re;
      longint p_im;
      longint c_re;
      longint c_im;
      longint x_re;
      longint x_im;
      cpx_t   cal;
      acc_re = 0;
      acc_im = 0;
      for (int layer = 0; layer < int'(cfg.n_beam) && layer < N_BEAM; layer++) begin
        cpx_t weight;
        weight = weight_of(item.desc.tag.subband, item.desc.abs_slot, layer, antenna);
        acc_re += longint'(re_of(
            weight
        )) * re_of(
            item.layers[layer]
        ) + longint'(im_of(
            weight
        )) * im_of(
            item.layers[layer]
        );
        acc_im += longint'(re_of(
            weight
        )) * im_of(
            item.layers[layer]
        ) - longint'(im_of(
            weight
        )) * re_of(
            item.layers[layer]
        );
      end
      p_re = (acc_re + (64'sd1 <<< (shift - 1))) >>> shift;
      p_im = (acc_im + (64'sd1 <<< (shift - 1))) >>> shift;
      if (p_re != clamp16(p_re) || p_im != clamp16(p_im)) dl_sum_saturated++;
      count_clip(expected.sum_clipped, p_re);
      count_clip(expected.sum_clipped, p_im);
      p_re = clamp16(p_re);
      p_im = clamp16(p_im);
      cal  = cal_of(item.desc.tag.subband, item.desc.abs_slot, antenna);
      c_re = re_of(cal);
      c_im = im_of(cal);
      x_re = (p_re * c_re - p_im * c_im + 8192) >>> 14;
      x_im = (p_re * c_im + p_im * c_re + 8192) >>> 14;
      if (x_re != clamp16(x_re) || x_im != clamp16(x_im)) dl_cal_saturated++;
      count_clip(expected.cal_clipped, x_re);
      count_clip(expected.cal_clipped, x_im);
      expected.antennas[antenna] = {16'(clamp16(x_im)), 16'(clamp16(x_re))};
    end
    dl_queue.push_back(expected);
  endfunction

  // STIMULUS
  function automatic cpx_t random_sample(int unsigned scale);
    logic signed [15:0] value_re;
    logic signed [15:0] value_im;
    value_re = $urandom();
    value_im = $urandom();
    return {16'(value_im >>> scale), 16'(value_re >>> scale)};
  endfunction

  bit full_scale_only;  // every sample at plus or minus full scale

  function automatic vec_data_t random_vector();
    vec_data_t   data;
    int unsigned scale;
    int unsigned kind;
    kind  = full_scale_only ? 10 : $urandom_range(0, 9);
    scale = $urandom_range(0, 9);
    for (int antenna = 0; antenna < N_ANT; antenna++) begin
      case (kind)
        0:       data[antenna] = {16'h8000, 16'h8000};
        1:       data[antenna] = {16'h7fff, 16'h8000};
        10: begin
          data[antenna][15:0]  = $urandom_range(0, 1) ? 16'h8000 : 16'h7fff;
          data[antenna][31:16] = $urandom_range(0, 1) ? 16'h8000 : 16'h7fff;
        end
        default: data[antenna] = random_sample(scale);
      endcase
    end
    // A 32-antenna run on a 64-antenna build carries zeros in the upper half.
    if (N_ANT == 64 && $urandom_range(0, 7) == 0) begin
      for (int antenna = 32; antenna < N_ANT; antenna++) data[antenna] = '0;
    end
    return data;
  endfunction

  function automatic void push_item(cm_sym_type_e sym_type, int unsigned subband,
                                    int unsigned abs_slot, bit last, int unsigned boundary);
    item_t item;
    item.desc = '0;
    item.desc.tag.slot = 5'(abs_slot % 20);
    item.desc.tag.symbol = symbol_count;
    item.desc.tag.subband = 2'(subband);
    item.desc.tag.subcarrier = 12'($urandom());
    item.desc.last = last;
    item.desc.sym_type = sym_type;
    item.desc.abs_slot = 16'(abs_slot);
    item.desc.arrival = 16'($urandom());
    item.data = random_vector();
    item.boundary = boundary;
    model_item(item);
    stim.push_back(item);
  endfunction

  function automatic layer_data_t random_layers();
    layer_data_t layers;
    bit          full_scale;
    int unsigned scale;
    full_scale = $urandom_range(0, 5) == 0;
    scale = $urandom_range(0, 6);
    for (int layer = 0; layer < N_BEAM; layer++) begin
      if (full_scale) begin
        layers[layer][15:0]  = $urandom_range(0, 1) ? 16'h8000 : 16'h7fff;
        layers[layer][31:16] = $urandom_range(0, 1) ? 16'h8000 : 16'h7fff;
      end else begin
        layers[layer] = random_sample(scale);
      end
    end
    return layers;
  endfunction

  // A DL vector whose symbol type is not SYM_DL is dropped by the scheduler.
  function automatic void push_dl(cm_sym_type_e sym_type, int unsigned subband,
                                  int unsigned abs_slot, int unsigned release_slot);
    dl_item_t item;
    if (!TRX_EN) return;
    item.desc = '0;
    item.desc.tag.slot = 5'(abs_slot % 20);
    item.desc.tag.symbol = 4'($urandom());
    item.desc.tag.subband = 2'(subband);
    item.desc.tag.subcarrier = 12'($urandom());
    item.desc.last = $urandom_range(0, 15) == 0;
    item.desc.sym_type = sym_type;
    item.desc.abs_slot = 16'(abs_slot);
    item.desc.arrival = 16'($urandom());
    item.layers = random_layers();
    item.release_slot = release_slot;
    if (sym_type == SYM_DL) expect_antennas(item);
    else dl_drops_expected++;
    dl_stim.push_back(item);
  endfunction

  function automatic void gen_dl(int unsigned abs_slot, int unsigned count,
                                 int unsigned release_slot);
    for (int i = 0; i < count; i++) begin
      int unsigned kind;
      kind = $urandom_range(0, 15);
      push_dl(
          (kind == 0) ? SYM_UL_DATA : (kind == 1) ? SYM_IDLE : (kind == 2) ? SYM_UL_SOUND : SYM_DL,
          $urandom_range(0, 3), abs_slot, release_slot);
    end
  endfunction

  // One traffic phase in one slot: data bursts, sounding runs and vectors to drop.
  function automatic void gen_mix(int unsigned abs_slot, int unsigned segments,
                                  int unsigned boundary);
    int unsigned pulse;
    pulse = boundary;
    for (int segment = 0; segment < segments; segment++) begin
      int unsigned kind;
      int unsigned length;
      int unsigned subband;
      kind = $urandom_range(0, 9);
      subband = $urandom_range(0, 3);
      if (kind < 5) begin
        length = $urandom_range(1, 6);
        // A data burst may end its symbol, and the last flag must not disturb covariance runs.
        for (int i = 0; i < length; i++) begin
          push_item(SYM_UL_DATA, $urandom_range(0, 3), abs_slot,
                    (i == length - 1) && $urandom_range(0, 2) == 0, pulse);
          pulse = 0;
        end
      end else if (kind < 8) begin
        length = $urandom_range(1, 12);
        for (int i = 0; i < length; i++) begin
          push_item(SYM_UL_SOUND, subband, abs_slot, (i == length - 1) && $urandom_range(0, 1) == 1,
                    pulse);
          pulse = 0;
        end
        if ($urandom_range(0, 3) == 0) symbol_count = symbol_count + 4'd1;
      end else begin
        push_item((kind == 8) ? SYM_IDLE : SYM_DL, subband, abs_slot, 1'b0, pulse);
        pulse = 0;
      end
    end
    gen_dl(abs_slot, segments / 2, (abs_slot <= LAST_PULSED_SLOT) ? abs_slot : 0);
  endfunction

  // DRIVERS
  int unsigned accept_count;
  longint      first_accept_cycle;
  longint      last_accept_cycle;
  longint      cycle;
  int unsigned gap_percent;
  int unsigned drain_ready_percent;

  // The handshake is sampled at the clock edge and read back at the next falling edge.
  logic        offer_taken;
  longint      offer_cycle;

  always @(posedge clk) begin
    cycle       <= cycle + 1;
    offer_taken <= ing_mac_vec_valid && mac_ing_vec_ready;
    offer_cycle <= cycle;
  end

  // Both directions change slot together here, so one weight schedule serves UL and DL.
  task automatic slot_pulse(int unsigned abs_slot);
    tim_ws_ul_slot_valid = 1'b1;
    tim_ws_ul_abs_slot   = 16'(abs_slot);
    tim_ws_dl_slot_start = 1'b1;
    tim_ws_dl_abs_slot   = 16'(abs_slot);
    @(negedge clk);
    tim_ws_ul_slot_valid = 1'b0;
    tim_ws_dl_slot_start = 1'b0;
    last_pulse_slot = abs_slot;
  endtask

  bit abort_drive;

  task automatic drive_stimulus();
    fork
      drive_ul();
      drive_dl();
    join
  endtask

  int unsigned dl_gap_percent;
  logic        dl_offer_taken;

  always @(posedge clk) dl_offer_taken <= dl_mac_vec_valid && mac_dl_vec_ready;

  // DL vectors of a slot are offered only after that slot's boundary, as the DL ingress would.
  task automatic drive_dl();
    dl_item_t item;
    while (dl_stim.size() != 0 && !abort_drive) begin
      item = dl_stim.pop_front();
      while (item.release_slot > last_pulse_slot && !abort_drive) begin
        dl_mac_vec_valid = 1'b0;
        @(negedge clk);
      end
      while ($urandom_range(
          0, 99
      ) < dl_gap_percent && !abort_drive) begin
        dl_mac_vec_valid = 1'b0;
        @(negedge clk);
      end
      dl_mac_vec_valid = 1'b1;
      dl_mac_vec_desc  = item.desc;
      dl_mac_vec_data  = item.layers;
      do @(negedge clk); while (!dl_offer_taken && !abort_drive);
    end
    // An aborted offer stays up until the hardware reset takes it down.
    if (!abort_drive) dl_mac_vec_valid = 1'b0;
  endtask

  task automatic drive_ul();
    item_t item;
    while (stim.size() != 0 && !abort_drive) begin
      item = stim.pop_front();
      while ($urandom_range(
          0, 99
      ) < gap_percent && !abort_drive) begin
        ing_mac_vec_valid = 1'b0;
        @(negedge clk);
      end
      if (item.boundary != 0) begin
        ing_mac_vec_valid = 1'b0;
        slot_pulse(item.boundary);
      end
      ing_mac_vec_valid = 1'b1;
      ing_mac_vec_desc  = item.desc;
      ing_mac_vec_data  = item.data;
      do @(negedge clk); while (!offer_taken && !abort_drive);
      if (accept_count == 0) first_accept_cycle = offer_cycle;
      last_accept_cycle = offer_cycle;
      accept_count++;
    end
    if (!abort_drive) ing_mac_vec_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    cov_mac_drain_ready <= ($urandom_range(0, 99) < drain_ready_percent);
  end

  task automatic write_set(ref cpx_t weights[SUBBAND_MAX][N_BEAM][N_ANT],
                           input int unsigned occasion, input logic [SUBBAND_MAX-1:0] keep);
    seq_ws_job_valid    = 1'b1;
    seq_ws_job_abs_slot = 16'(occasion);
    seq_ws_job_d_delay  = 3'd2;
    @(negedge clk);
    seq_ws_job_valid = 1'b0;
    for (int subband = 0; subband < SUBBAND_MAX; subband++) begin
      if (keep[subband]) continue;
      while (!ws_seq_bank_free[subband]) @(negedge clk);
      for (int beam = 0; beam < N_BEAM; beam++) begin
        sel_ws_wr_valid   = 1'b1;
        sel_ws_wr_subband = 2'(subband);
        sel_ws_wr_bank    = ws_seq_bank[subband];
        sel_ws_wr_beam    = 4'(beam);
        for (int antenna = 0; antenna < N_ANT; antenna++) begin
          sel_ws_wr_weights[antenna] = weights[subband][beam][antenna];
        end
        @(negedge clk);
        sel_ws_wr_valid = 1'b0;
        if ($urandom_range(0, 3) == 0) @(negedge clk);
      end
    end
    seq_ws_set_valid    = 1'b1;
    seq_ws_set_abs_slot = 16'(occasion);
    seq_ws_set_d_delay  = 3'd2;
    seq_ws_set_mask     = '1;
    seq_ws_set_keep     = keep;
    @(negedge clk);
    seq_ws_set_valid = 1'b0;
  endtask

  // MONITORS
  always @(posedge clk) begin
    if (rst_n && mac_egr_beam_valid) begin
      if (beam_queue.size() == 0) begin
        $error("beam beat with nothing expected");
        errors++;
      end else begin
        beam_exp_t expected;
        expected = beam_queue.pop_front();
        if (mac_egr_beam_desc !== expected.desc) begin
          $error("beam descriptor %h, expected %h", mac_egr_beam_desc, expected.desc);
          errors++;
        end
        for (int beam = 0; beam < N_BEAM; beam++) begin
          if (mac_egr_beam_data[beam] !== expected.beams[beam]) begin
            $error("slot %0d subband %0d beam %0d: %h, expected %h", expected.desc.abs_slot,
                   expected.desc.tag.subband, beam, mac_egr_beam_data[beam], expected.beams[beam]);
            errors++;
          end
        end
        beams_checked++;
        for (int side = 0; side < 2; side++) beam_clipped[side] += expected.clipped[side];
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dl_mac_vec_valid && mac_dl_vec_ready) begin
      if (dl_mac_vec_desc.sym_type == SYM_DL) dl_take_cycles.push_back(cycle);
      if (ing_mac_vec_valid) begin
        $error("DL vector taken while a UL vector is offered");
        errors++;
      end
    end
    if (rst_n && dl_mac_vec_valid && ing_mac_vec_valid && mac_ing_vec_ready) contended++;
    if (rst_n && mac_ctl_alarm.dl_sched_drop) dl_drops_seen++;
  end

  always @(posedge clk) begin
    if (rst_n && mac_egr_dl_valid) begin
      if (dl_queue.size() == 0) begin
        $error("DL antenna beat with nothing expected");
        errors++;
      end else begin
        dl_exp_t expected;
        longint  taken;
        expected = dl_queue.pop_front();
        taken = dl_take_cycles.pop_front();
        if (cycle - taken != L_MAC_DL) begin
          $error("DL beat %0d cycles after its take, expected %0d", cycle - taken, L_MAC_DL);
          errors++;
        end
        if (mac_egr_dl_desc !== expected.desc) begin
          $error("DL descriptor %h, expected %h", mac_egr_dl_desc, expected.desc);
          errors++;
        end
        for (int antenna = 0; antenna < N_ANT; antenna++) begin
          if (mac_egr_dl_data[antenna] !== expected.antennas[antenna]) begin
            $error("DL slot %0d subband %0d antenna %0d: %h, expected %h", expected.desc.abs_slot,
                   expected.desc.tag.subband, antenna, mac_egr_dl_data[antenna],
                   expected.antennas[antenna]);
            errors++;
          end
        end
        dl_checked++;
        for (int side = 0; side < 2; side++) begin
          dl_sum_clipped[side] += expected.sum_clipped[side];
          dl_cal_clipped[side] += expected.cal_clipped[side];
        end
        if (capture_dl) captured.push_back(mac_egr_dl_data);
      end
    end
  end

  bit          capture_dl;
  vec_data_t   captured   [$];

  int unsigned drain_beat;

  always @(posedge clk) begin
    if (rst_n && mac_cov_drain_valid && cov_mac_drain_ready) begin
      if (run_queue.size() == 0) begin
        $error("drain beat with no run expected");
        errors++;
      end else begin
        if (mac_cov_drain_subband !== run_queue[0].subband || mac_cov_drain_abs_slot !== run_queue[0].abs_slot
            || mac_cov_drain_entry_base !== 12'(16 * drain_beat)
            || mac_cov_drain_last !== (drain_beat == BEATS - 1)) begin
          $error("drain beat %0d header: subband %0d slot %0d base %0d last %0b", drain_beat,
                 mac_cov_drain_subband, mac_cov_drain_abs_slot, mac_cov_drain_entry_base,
                 mac_cov_drain_last);
          errors++;
        end
        for (int lane = 0; lane < 16; lane++) begin
          int unsigned entry;
          logic [95:0] expected;
          entry = 16 * drain_beat + lane;
          expected = (entry < ENTRIES) ? {run_queue[0].im[entry], run_queue[0].re[entry]} : '0;
          if (mac_cov_drain_entry[lane] !== expected) begin
            $error("run %0d entry %0d: %h, expected %h", runs_checked, entry,
                   mac_cov_drain_entry[lane], expected);
            errors++;
          end
        end
        beats_checked++;
        if (drain_beat == BEATS - 1) begin
          void'(run_queue.pop_front());
          runs_checked++;
          drain_beat = 0;
        end else begin
          drain_beat++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && mac_ctl_alarm.sched_drop) drops_seen++;
  end

  // SOFT RESET
  // Every run not fully drained when the array goes quiet is abandoned, and so is the open run.
  task automatic soft_reset_now();
    ing_mac_vec_valid  = 1'b0;
    ctl_all_soft_reset = 1'b1;
    @(negedge clk);
    while (!mac_ctl_quiet) @(negedge clk);
    ctl_all_soft_reset = 1'b0;
    $display("soft reset: abandoned %0d runs, %0d beats into the first", run_queue.size(),
             drain_beat);
    run_queue.delete();
    drain_beat = 0;
    run_open   = 0;
  endtask

  // THROUGHPUT
  task automatic measure(cm_sym_type_e sym_type, int unsigned count, int unsigned cycles_each);
    longint span;
    gap_percent = 0;
    drain_ready_percent = 100;
    accept_count = 0;
    for (int i = 0; i < count; i++) begin
      push_item(sym_type, 1, 6, (sym_type == SYM_UL_SOUND) && (i == count - 1), 0);
    end
    drive_stimulus();
    span = last_accept_cycle - first_accept_cycle;
    $display("throughput %s: %0d vectors taken over %0d cycles, %0.2f cycles a vector",
             sym_type.name(), count, span, real'(span) / real'(count - 1));
    if (span != longint'(cycles_each) * longint'(count - 1)) begin
      $error("throughput %s: %0d cycles for %0d vectors, expected %0d a vector", sym_type.name(),
             span, count, cycles_each);
      errors++;
    end
  endtask

  // CALIBRATION
  // Factors span the whole Q2.14 range, so that the calibrated product saturates now and then.
  function automatic cpx_t random_cal();
    case ($urandom_range(
        0, 3
    ))
      0: return 32'h0000_4000;
      1: return {16'($urandom_range(0, 65535)), 16'($urandom_range(0, 65535))};
      default: return random_sample($urandom_range(0, 2));
    endcase
  endfunction

  task automatic write_cal(ref cpx_t table_data[SUBBAND_MAX][N_ANT]);
    for (int subband = 0; subband < SUBBAND_MAX; subband++) begin
      for (int antenna = 0; antenna < N_ANT; antenna++) begin
        table_data[subband][antenna] = random_cal();
        ctl_ws_cal_wr_valid          = 1'b1;
        ctl_ws_cal_subband           = 2'(subband);
        ctl_ws_cal_antenna           = 6'(antenna);
        ctl_ws_cal_data              = table_data[subband][antenna];
        @(negedge clk);
      end
    end
    ctl_ws_cal_wr_valid = 1'b0;
  endtask

  // DL throughput alone, and beside UL combine offered every 4 cycles.
  task automatic measure_dl(int unsigned count);
    longint first;
    longint span;
    dl_gap_percent = 0;
    for (int i = 0; i < count; i++) push_dl(SYM_DL, i % 4, 6, 0);
    @(negedge clk);
    first = cycle;
    drive_dl();
    span = cycle - first;
    $display("throughput SYM_DL: %0d vectors in %0d cycles", count, span);
    if (span > longint'(2 * count + 1)) begin
      $error("DL throughput: %0d cycles for %0d vectors, expected 2 a vector", span, count);
      errors++;
    end
  endtask

  task automatic measure_mixed(int unsigned count);
    longint first;
    longint span;
    int unsigned ul_taken;
    ul_taken = 0;
    gap_percent = 0;
    dl_gap_percent = 0;
    for (int i = 0; i < count; i++) push_dl(SYM_DL, i % 4, 6, 0);
    for (int i = 0; i < count; i++) push_item(SYM_UL_DATA, i % 4, 6, 1'b0, 0);
    @(negedge clk);
    first = cycle;
    fork
      drive_dl();
      begin
        item_t item;
        while (stim.size() != 0) begin
          item = stim.pop_front();
          ing_mac_vec_valid = 1'b1;
          ing_mac_vec_desc = item.desc;
          ing_mac_vec_data = item.data;
          do @(negedge clk); while (!offer_taken);
          ing_mac_vec_valid = 1'b0;
          ul_taken++;
          repeat (3) @(negedge clk);
        end
      end
    join
    span = cycle - first;
    $display("throughput mixed: %0d UL and %0d DL vectors in %0d cycles", count, count, span);
    if (span > longint'(4 * count + 4)) begin
      $error("mixed throughput: %0d cycles for %0d UL and %0d DL vectors, expected 4 a pair", span,
             count, count);
      errors++;
    end
  endtask

  // SINGLE UE
  // Beam 0 holds the channel h_a = j^a of one UE at amplitude 2^12, and layer 0 carries s. The UE
  // receives sum_a h_a x_a, which is N_ANT * 2^12 * s / 2^S when the precoder conjugates the weights
  // and zero when it does not. Other layers are zero, other beams random.
  localparam int unsigned UE_AMPLITUDE = 4096;

  function automatic cpx_t channel(int unsigned antenna);
    case (antenna % 4)
      0: return {16'sd0, 16'sd1};
      1: return {16'sd1, 16'sd0};
      2: return {16'sd0, -16'sd1};
      default: return {-16'sd1, 16'sd0};
    endcase
  endfunction

  task automatic single_ue();
    cm_epoch_cfg_t cfg;
    longint        sample_re[4];
    longint        sample_im[4];
    int unsigned   shift;
    cfg   = cfg_next;
    shift = 12 + cfg.dl_shift;
    for (int subband = 0; subband < SUBBAND_MAX; subband++) begin
      for (int beam = 0; beam < N_BEAM; beam++) begin
        for (int antenna = 0; antenna < N_ANT; antenna++) begin
          cpx_t h;
          h = channel(antenna);
          weight_ue[subband][beam][antenna] = (beam == 0) ?
              {16'(im_of(h) * UE_AMPLITUDE), 16'(re_of(h) * UE_AMPLITUDE)} : random_sample(2);
        end
      end
    end
    ue_set_written = 1;
    write_set(weight_ue, UE_SLOT - 2, '0);
    slot_pulse(UE_SLOT);
    sample_re  = '{16384, 0, -16384, 11585};
    sample_im  = '{0, 16384, 0, -11585};
    capture_dl = 1;
    captured.delete();
    for (int i = 0; i < 4; i++) begin
      dl_item_t item;
      item.desc = '0;
      item.desc.tag.subband = 2'(i);
      item.desc.sym_type = SYM_DL;
      item.desc.abs_slot = 16'(UE_SLOT);
      item.layers = '0;
      item.layers[0] = {16'(sample_im[i]), 16'(sample_re[i])};
      item.release_slot = 0;
      expect_antennas(item);
      dl_stim.push_back(item);
    end
    dl_gap_percent = 0;
    drive_dl();
    repeat (L_MAC_DL + 2) @(negedge clk);
    capture_dl = 0;
    if (captured.size() != 4) begin
      $error("single UE: %0d antenna beats captured, expected 4", captured.size());
      errors++;
    end
    for (int i = 0; i < captured.size(); i++) begin
      longint rx_re;
      longint rx_im;
      longint want_re;
      longint want_im;
      rx_re = 0;
      rx_im = 0;
      for (int antenna = 0; antenna < N_ANT; antenna++) begin
        cpx_t h;
        h = channel(antenna);
        rx_re += longint'(re_of(
            h
        )) * re_of(
            captured[i][antenna]
        ) - longint'(im_of(
            h
        )) * im_of(
            captured[i][antenna]
        );
        rx_im += longint'(re_of(
            h
        )) * im_of(
            captured[i][antenna]
        ) + longint'(im_of(
            h
        )) * re_of(
            captured[i][antenna]
        );
      end
      want_re = longint'(N_ANT) * longint'(UE_AMPLITUDE) * sample_re[i] / (64'sd1 <<< shift);
      want_im = longint'(N_ANT) * longint'(UE_AMPLITUDE) * sample_im[i] / (64'sd1 <<< shift);
      $display("single UE %0d: received (%0d, %0d), expected (%0d, %0d) within %0d", i, rx_re,
               rx_im, want_re, want_im, N_ANT);
      if (rx_re - want_re > longint'(N_ANT) || want_re - rx_re > longint'(N_ANT)
          || rx_im - want_im > longint'(N_ANT) || want_im - rx_im > longint'(N_ANT)
          || (want_re == 0 && want_im == 0)) begin
        $error("single UE %0d: the UE does not receive its layer at the array gain", i);
        errors++;
      end
    end
  endtask

  // WATCHDOG
  // A lost handshake or a bank that is never freed would otherwise hang the run.
  initial begin
    repeat (400_000) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  // TEST SEQUENCE
  initial begin
    int unsigned seed_check;
    errors = 0;
    cycle = 0;
    symbol_count = '0;
    run_open = 0;
    drops_expected = 0;
    drops_seen = 0;
    drain_beat = 0;
    abort_drive = 0;
    full_scale_only = 0;
    weights_cleared = 0;
    gap_percent = 30;
    dl_gap_percent = 40;
    drain_ready_percent = 70;
    cal_cleared = 0;
    ue_set_written = 0;
    capture_dl = 0;
    dl_drops_expected = 0;
    dl_drops_seen = 0;
    dl_checked = 0;
    dl_sum_saturated = 0;
    dl_cal_saturated = 0;
    beam_clipped = '{0, 0};
    dl_sum_clipped = '{0, 0};
    dl_cal_clipped = '{0, 0};
    dl_masked_layers = 0;
    contended = 0;
    last_pulse_slot = 0;
    rst_n = 1'b0;
    ctl_all_enable = 1'b1;
    ctl_all_soft_reset = 1'b0;
    ing_mac_vec_valid = 1'b0;
    ing_mac_vec_desc = '0;
    ing_mac_vec_data = '0;
    sel_ws_wr_valid = 1'b0;
    sel_ws_wr_subband = '0;
    sel_ws_wr_bank = 1'b0;
    sel_ws_wr_beam = '0;
    sel_ws_wr_weights = '0;
    tim_ws_ul_slot_valid = 1'b0;
    tim_ws_ul_abs_slot = '0;
    tim_ws_dl_slot_start = 1'b0;
    tim_ws_dl_abs_slot = '0;
    tim_ws_epoch_commit = 1'b0;
    tim_ws_epoch_retire = 1'b0;
    dl_mac_vec_valid = 1'b0;
    dl_mac_vec_desc = '0;
    dl_mac_vec_data = '0;
    ctl_ws_cal_wr_valid = 1'b0;
    ctl_ws_cal_antenna = '0;
    ctl_ws_cal_subband = '0;
    ctl_ws_cal_data = '0;
    seq_ws_job_valid = 1'b0;
    seq_ws_job_abs_slot = '0;
    seq_ws_job_d_delay = '0;
    seq_ws_set_valid = 1'b0;
    seq_ws_set_abs_slot = '0;
    seq_ws_set_d_delay = '0;
    seq_ws_set_mask = '0;
    seq_ws_set_keep = '0;

    for (int subband = 0; subband < SUBBAND_MAX; subband++) begin
      for (int beam = 0; beam < N_BEAM; beam++) begin
        int unsigned scale;
        scale = $urandom_range(0, 4);
        for (int antenna = 0; antenna < N_ANT; antenna++) begin
          weight_a[subband][beam][antenna] = random_sample(scale);
          weight_b[subband][beam][antenna] = random_sample(scale);
        end
      end
    end
    cfg_cur = '0;
    cfg_cur.n_beam = 5'(N_BEAM);
    cfg_cur.out_shift = 3'($urandom_range(0, 7));
    cfg_cur.dl_shift = 3'($urandom_range(0, 7));
    cfg_next = '0;
    cfg_next.n_beam = 5'($urandom_range(1, N_BEAM - 1));
    cfg_next.out_shift = 3'($urandom_range(0, 7));
    cfg_next.dl_shift = 3'($urandom_range(0, 3));
    epoch_cur = '{cfg: cfg_cur, first_slot: 16'd0};
    epoch_next = '{cfg: cfg_next, first_slot: NEXT_FIRST_SLOT};
    $display("epochs: slots below 4 use %0d beams shift %0d, later %0d beams shift %0d",
             cfg_cur.n_beam, cfg_cur.out_shift, cfg_next.n_beam, cfg_next.out_shift);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Calibration of the current epoch is written while disabled, that of the next epoch after
    // enable, then committed.
    if (TRX_EN) begin
      ctl_all_enable = 1'b0;
      write_cal(cal_a);
      repeat (2) @(negedge clk);
      ctl_all_enable = 1'b1;
      write_cal(cal_b);
      tim_ws_epoch_commit = 1'b1;
      @(negedge clk);
      tim_ws_epoch_commit = 1'b0;
      $display("epochs: DL shift %0d, later %0d", cfg_cur.dl_shift, cfg_next.dl_shift);
    end

    // Before any set is live every beam is zero.
    slot_pulse(1);
    for (int i = 0; i < 8; i++) push_item(SYM_UL_DATA, i % 4, 1, 1'b0, 0);
    drive_stimulus();

    // Set A written from occasion 0 goes live at slot 2.
    write_set(weight_a, 0, '0);
    gen_mix(2, MIX_ITEMS, 2);
    gen_mix(3, MIX_ITEMS / 2, 3);
    drive_stimulus();

    // Set B from occasion 3 is written during slot 4 traffic and goes live at slot 5 while
    // slot 4 vectors are still waiting, so the switch must follow each vector's slot.
    slot_pulse(4);
    gen_mix(4, MIX_ITEMS / 2, 0);
    fork
      drive_stimulus();
      write_set(weight_b, 3, 4'(1 << KEEP_SUBBAND));
    join
    for (int i = 0; i < 6; i++) push_item(SYM_UL_DATA, i % 4, 4, 1'b0, (i == 0) ? 5 : 0);
    gen_mix(5, MIX_ITEMS, 0);
    drive_stimulus();

    // Soft reset while one run drains and the next is open, then traffic in the first cycle after it.
    drain_ready_percent = 30;
    for (int i = 0; i < 3; i++) push_item(SYM_UL_SOUND, 2, 5, 1'b0, 0);
    for (int i = 0; i < 2; i++) push_item(SYM_UL_SOUND, 1, 5, 1'b0, 0);
    drive_stimulus();
    soft_reset_now();
    drain_ready_percent = 70;
    gen_mix(5, MIX_ITEMS / 4, 0);
    drive_stimulus();

    // The longest run (273 PRBs on one subband) at full scale reaches the top bits of the
    // 48-bit accumulators.
    full_scale_only = 1;
    for (int i = 0; i < 3276; i++) push_item(SYM_UL_SOUND, 3, 6, i == 3275, 0);
    full_scale_only = 0;
    drive_stimulus();

    // Hardware reset in mid-traffic, then traffic from the first cycle after it.
    gen_mix(6, MIX_ITEMS / 2, 0);
    abort_drive = 0;
    fork
      drive_stimulus();
      begin
        repeat ($urandom_range(40, 160)) @(negedge clk);
        abort_drive = 1;
      end
    join
    rst_n = 1'b0;
    ing_mac_vec_valid = 1'b0;
    dl_mac_vec_valid = 1'b0;
    $display("hardware reset with %0d vectors unsent, %0d beams and %0d runs outstanding",
             stim.size(), beam_queue.size(), run_queue.size());
    stim.delete();
    beam_queue.delete();
    run_queue.delete();
    dl_stim.delete();
    dl_queue.delete();
    dl_take_cycles.delete();
    cal_cleared = 1;
    drain_beat = 0;
    run_open = 0;
    abort_drive = 0;
    repeat (3) @(negedge clk);
    drops_expected = drops_seen;
    dl_drops_expected = dl_drops_seen;
    weights_cleared = 1;
    rst_n = 1'b1;
    gen_mix(7, MIX_ITEMS / 4, 0);
    drive_stimulus();

    // Throughput at the full rate.
    measure(SYM_UL_DATA, 64, 2);
    measure(SYM_UL_SOUND, 48, 4);
    if (TRX_EN) begin
      measure_dl(64);
      measure_mixed(48);
      single_ue();
    end

    close_run();
    repeat (BEATS * 2 + 200) @(negedge clk);
    drain_ready_percent = 100;
    repeat (BEATS * 2 + 50) @(negedge clk);

    if (beam_queue.size() != 0) begin
      $error("%0d beam beats never came", beam_queue.size());
      errors++;
    end
    if (run_queue.size() != 0) begin
      $error("%0d covariance runs never drained (open run in DUT: %0b)", run_queue.size(),
             run_open);
      errors++;
    end
    if (drops_seen != drops_expected) begin
      $error("%0d drops counted, expected %0d", drops_seen, drops_expected);
      errors++;
    end
    if (beams_checked == 0 || runs_checked == 0) begin
      $error("nothing compared: %0d beam beats, %0d runs", beams_checked, runs_checked);
      errors++;
    end
    if (dl_queue.size() != 0) begin
      $error("%0d DL antenna beats never came", dl_queue.size());
      errors++;
    end
    if (dl_drops_seen != dl_drops_expected) begin
      $error("%0d DL drops counted, expected %0d", dl_drops_seen, dl_drops_expected);
      errors++;
    end
    // The TRX run must have met every case it is there for.
    if (TRX_EN && (dl_checked == 0 || dl_drops_seen == 0 || dl_sum_saturated == 0
        || dl_cal_saturated == 0 || dl_masked_layers == 0 || contended == 0)) begin
      $error(
          "TRX cases missed: %0d DL beats, %0d DL drops, %0d sum and %0d calibration saturations, %0d vectors with unused layers, %0d contended boundaries",
          dl_checked, dl_drops_seen, dl_sum_saturated, dl_cal_saturated, dl_masked_layers,
          contended);
      errors++;
    end
    // Each saturation arm of the beam rows and the DL columns must have been checked against the model
    if (beam_clipped[0] == 0 || beam_clipped[1] == 0) begin
      $error("beams clipped %0d times high and %0d times low, both must occur", beam_clipped[0], beam_clipped[1]);
      errors++;
    end
    if (TRX_EN && (dl_sum_clipped[0] == 0 || dl_sum_clipped[1] == 0 || dl_cal_clipped[0] == 0 ||
        dl_cal_clipped[1] == 0)) begin
      $error("DL sums clipped %0d high and %0d low, calibrated antennas %0d high and %0d low, all must occur",
             dl_sum_clipped[0], dl_sum_clipped[1], dl_cal_clipped[0], dl_cal_clipped[1]);
      errors++;
    end
    if (!TRX_EN && (dl_checked != 0 || dl_drops_seen != 0)) begin
      $error("DL activity in a UL build");
      errors++;
    end
    $display("cycles run: %0d", cycle);
    $display("clipped high and low: beams %0d %0d, DL sums %0d %0d, calibrated DL %0d %0d", beam_clipped[0],
             beam_clipped[1], dl_sum_clipped[0], dl_sum_clipped[1], dl_cal_clipped[0], dl_cal_clipped[1]);
    $display("compared %0d beam beats, %0d covariance runs (%0d beats), %0d drops; %0d errors",
             beams_checked, runs_checked, beats_checked, drops_seen, errors);
    $display(
        "DL: %0d antenna beats, %0d drops, %0d sum and %0d calibration saturations, %0d contended boundaries",
        dl_checked, dl_drops_seen, dl_sum_saturated, dl_cal_saturated, contended);
    if (errors == 0) $display("TEST PASSED tb_mac checks=%0d", beams_checked);
    else begin
      $display("TEST FAILED tb_mac errors=%0d", errors);
      $fatal(1, "FAIL");
    end
    $finish;
  end

endmodule
