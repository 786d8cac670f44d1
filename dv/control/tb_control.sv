// Unit testbench for cm_control against a cycle model of the register map.
module tb_control;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;
  parameter int unsigned N_BEAM = 16;
  parameter bit TRX_EN = 1'b0;

  localparam int N_ALARM_SRC = 3;
  localparam int N_QUIET = 4;
  localparam int COUNT_MAX = 65535;
  localparam int ALARMS = 17;
  localparam int COUNT_LOW = 16;  // counters of alarms 0 to 15 at 0x040, the rest from 0x0A0
  localparam bit [31:0] SHADOW2_RESET = {TRK_CAPTURE_RESET, 24'h01_0010};

  typedef logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] sym_table_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic enable, soft_reset;
  logic soft_request;
  cm_static_cfg_t static_cfg;
  logic ant_change;
  logic [N_QUIET-1:0] quiet;
  cm_alarm_t [N_ALARM_SRC-1:0] alarm;
  logic irq;
  logic [11:0] pulse_window;
  cm_epoch_cfg_t epoch_cfg;
  sym_table_t sym_table;
  logic commit_req, commit_done;
  logic tim_valid;
  logic [SLOT_W-1:0] tim_slot;
  logic [SYMBOL_W-1:0] tim_symbol;
  logic [9:0] tim_frame;
  logic [ABS_SLOT_W-1:0] tim_ul_abs, tim_dl_abs;
  logic cal_valid;
  logic [5:0] cal_antenna;
  logic [SUBBAND_W-1:0] cal_subband;
  logic [31:0] cal_data;
  logic [3:0] cal_strobe;
  logic [31:0] ring_base;
  logic [15:0] ring_size, rd_ptr, wr_ptr;
  logic ring_clear;
  logic rpt_busy;
  logic ws_superseded;

  cm_control #(
      .N_ANT      (N_ANT),
      .N_BEAM     (N_BEAM),
      .TRX_EN     (TRX_EN),
      .N_ALARM_SRC(N_ALARM_SRC),
      .N_QUIET    (N_QUIET)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (psel),
      .apb_penable         (penable),
      .apb_pwrite          (pwrite),
      .apb_paddr           (paddr),
      .apb_pwdata          (pwdata),
      .apb_pstrb           (pstrb),
      .apb_pprot           (pprot),
      .apb_pready          (pready),
      .apb_prdata          (prdata),
      .apb_pslverr         (pslverr),
      .ctl_all_enable      (enable),
      .ctl_all_soft_reset  (soft_reset),
      .ctl_ing_soft_request(soft_request),
      .ctl_all_static      (static_cfg),
      .ctl_all_ant_change  (ant_change),
      .all_ctl_quiet       (quiet),
      .all_ctl_alarm       (alarm),
      .irq                 (irq),
      .ctl_tim_pulse_window(pulse_window),
      .ctl_tim_epoch_cfg   (epoch_cfg),
      .ctl_tim_sym_table   (sym_table),
      .ctl_tim_commit_req  (commit_req),
      .tim_ctl_commit_done (commit_done),
      .tim_ctl_ul_valid    (tim_valid),
      .tim_ctl_ul_slot     (tim_slot),
      .tim_ctl_ul_symbol   (tim_symbol),
      .tim_ctl_ul_frame    (tim_frame),
      .tim_ctl_ul_abs_slot (tim_ul_abs),
      .tim_ctl_dl_abs_slot (tim_dl_abs),
      .ctl_ws_cal_wr_valid (cal_valid),
      .ctl_ws_cal_antenna  (cal_antenna),
      .ctl_ws_cal_subband  (cal_subband),
      .ctl_ws_cal_data     (cal_data),
      .ctl_ws_cal_strobe   (cal_strobe),
      .ctl_rpt_ring_base   (ring_base),
      .ctl_rpt_ring_size   (ring_size),
      .ctl_rpt_rd_ptr      (rd_ptr),
      .ctl_rpt_ring_clear  (ring_clear),
      .rpt_ctl_wr_ptr      (wr_ptr),
      .rpt_ctl_busy        (rpt_busy),
      .ws_ctl_superseded   (ws_superseded)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // MODEL STATE (register map as the specification gives it)
  // ---------------------------------------------------------------------------
  bit            m_enable;
  bit            m_soft;
  longint        m_soft_start;  // access phase cycle of the soft-reset write
  bit            m_quiet_prior;
  int            m_n_prb;
  bit            m_ant64;
  bit            m_scs30;
  int            m_dl_advance;
  int            m_offset;
  int            m_window;
  int            m_n_beam;
  int            m_n_subband;
  int            m_sweeps;
  int            m_k_forget;
  int            m_d_delay;
  int            m_out_shift;
  int            m_dl_shift;
  bit            m_track_en;
  bit            m_restart;
  int            m_warm_sweeps;
  int            m_refresh;
  int            m_capture_thr;
  bit            m_restart_set_last;  // RESTART written with 1 in the previous cycle
  bit            m_commit;
  bit     [ALARMS-1:0] m_status;
  bit     [ALARMS-1:0] m_irq_enable;
  bit            m_irq;
  int            m_count                                                     [ALARMS];
  int            m_superseded;
  int            m_cal_antenna;
  int            m_cal_subband;
  bit     [31:0] m_ring_base;
  int            m_ring_size;
  int            m_rd_ptr;
  bit     [27:0] m_symtab                                                    [20];
  bit            m_cal_valid;
  int            m_cal_antenna_out;
  int            m_cal_subband_out;
  bit     [31:0] m_cal_data_out;
  bit     [ 3:0] m_cal_strobe_out;
  bit            m_ring_clear;

  longint        cycle;
  longint        reset_release;  // first cycle after reset
  int            errors;
  bit            checking;
  int            accesses;
  int            slverrs;
  int            races;
  int            soft_requests;
  int            disable_flushes;  // disables that started a soft reset
  int            disables_in_soft;  // disables during a soft reset, which start none
  int            busy_refusals;
  int            restart_clears;
  int            restart_kept;
  int            superseded_pulses;
  int            ant_changes;
  bit            m_ant_change;  // ANT64 changed by the write of the cycle before

  // Calibration entries as the specification has them after each CAL_DATA write, and as the weight store
  // would hold them from the writes that leave the control
  localparam bit [31:0] CAL_ONE = 32'h0000_4000;
  bit     [31:0] cal_expected[SUBBAND_MAX][64];
  bit     [31:0] cal_received[SUBBAND_MAX][64];
  int            cal_writes_out;

  task automatic fail(string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic model_reset();
    m_enable      = 0;
    m_soft        = 0;
    m_soft_start  = 0;
    m_quiet_prior = 0;
    m_n_prb       = 273;
    m_ant64       = 1;
    m_ant_change  = 0;
    m_superseded  = 0;
    m_scs30       = 1;
    m_dl_advance  = 0;
    m_offset      = 0;
    m_window      = 64;
    m_n_beam      = N_BEAM;
    m_n_subband   = 4;
    m_sweeps      = 8;
    m_k_forget    = 0;
    m_d_delay     = 2;
    m_out_shift   = 0;
    m_dl_shift    = 0;
    m_track_en    = 0;
    m_restart     = 0;
    m_warm_sweeps = 1;
    m_refresh     = 256;
    m_capture_thr = int'(TRK_CAPTURE_RESET);
    m_restart_set_last = 0;
    m_commit      = 0;
    m_status      = '0;
    m_irq_enable  = '0;
    m_irq         = 0;
    foreach (m_count[index]) m_count[index] = 0;
    m_cal_antenna = 0;
    m_cal_subband = 0;
    m_ring_base   = '0;
    m_ring_size   = 0;
    m_rd_ptr      = 0;
    foreach (m_symtab[index]) m_symtab[index] = '0;
    m_cal_valid = 0;
    m_cal_antenna_out = 0;
    m_cal_subband_out = 0;
    m_cal_data_out = '0;
    m_cal_strobe_out = '0;
    m_ring_clear = 0;
    foreach (cal_expected[subband, antenna]) begin
      cal_expected[subband][antenna] = CAL_ONE;
      cal_received[subband][antenna] = CAL_ONE;
    end
  endtask

  function automatic int count_offset(int alarm);
    return (alarm < COUNT_LOW) ? 'h040 + 4 * alarm : 'h0A0 + 4 * (alarm - COUNT_LOW);
  endfunction

  // Alarm whose counter sits at the offset, or -1
  function automatic int count_alarm(int offset);
    for (int alarm = 0; alarm < ALARMS; alarm++) if (count_offset(alarm) == offset) return alarm;
    return -1;
  endfunction

  // Register contents as read, and whether the offset is mapped
  function automatic bit model_read(int offset, output bit [31:0] value);
    value = '0;
    if (offset[1:0] != 0) return 0;
    case (offset)
      'h000: value = 32'h434D_0102;
      'h004: value = (32'(TRX_EN) << 16) | (32'(N_BEAM) << 8) | 32'(N_ANT);
      'h008: value = {30'd0, m_soft, m_enable};
      'h00C:
      value = (32'(m_dl_advance) << 24) | (32'(m_scs30) << 16) | (32'(m_ant64) << 12) |
                     32'(m_n_prb);
      'h010: value = (32'(m_window) << 16) | 32'(m_offset);
      'h014:
      value = (32'(m_k_forget) << 24) | (32'(m_sweeps) << 16) | (32'(m_n_subband) << 8) |
                     32'(m_n_beam);
      'h018: value = (32'(m_dl_shift) << 16) | (32'(m_out_shift) << 8) | 32'(m_d_delay);
      'h01C: value = 32'(m_commit);
      'h020: value = 32'(m_status);
      'h024: value = 32'(m_irq_enable);
      'h028: value = 32'(m_status & m_irq_enable);
      'h02C:
      value = (32'(m_capture_thr) << 24) | (32'(m_refresh) << 8) | (32'(m_warm_sweeps) << 4) |
                     (32'(m_restart) << 1) | 32'(m_track_en);
      'h030: value = {tim_valid, 5'd0, tim_frame, 4'd0, tim_symbol, 3'd0, tim_slot};
      'h034: value = {TRX_EN ? tim_dl_abs : 16'd0, tim_ul_abs};
      'h080: value = (32'(m_cal_subband) << 8) | 32'(m_cal_antenna);
      'h084: value = '0;
      'h090: value = m_ring_base;
      'h094: value = 32'(m_ring_size);
      'h098: value = 32'(wr_ptr);
      'h09C: value = 32'(m_rd_ptr);
      'h0A4: value = 32'(m_superseded);
      default: begin
        if (count_alarm(offset) >= 0) value = 32'(m_count[count_alarm(offset)]);
        else if (offset >= 'h100 && offset < 'h150) value = 32'(m_symtab[(offset-'h100)/4]);
        else return 0;
      end
    endcase
    return 1;
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // A write of the entry byte by byte, apart from the mask above
  function automatic bit [31:0] write_lanes(bit [31:0] entry, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] result = entry;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) result[8*lane+:8] = data[8*lane+:8];
    end
    return result;
  endfunction

  // Whether a write is refused, from the specification's PSLVERR list
  function automatic bit model_refused(int offset, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] current;
    bit [31:0] merged;
    bit        mapped = model_read(offset, current);
    if (!mapped) return 1;
    merged = (current & ~strobe_mask(strobe)) | (data & strobe_mask(strobe));
    case (offset)
      'h00C: begin
        if (m_enable) return 1;
        if (merged[8:0] < 24 || merged[8:0] > 273) return 1;
        if (merged[27:24] > (merged[16] ? 13 : 6)) return 1;
      end
      'h010: if (m_enable) return 1;
      'h090, 'h094: if (m_enable || rpt_busy) return 1;
      'h014: begin
        if (merged[4:0] < 1 || merged[4:0] > N_BEAM) return 1;
        if (merged[10:8] < 1 || merged[10:8] > 4) return 1;
        if (merged[19:16] < 4 || merged[19:16] > 10) return 1;
      end
      'h018: if (merged[2:0] < 2 || merged[2:0] > 4) return 1;
      'h02C: if (merged[5:4] == 0 || merged[16:8] == 0 || merged[16:8] > 256) return 1;
      'h09C: if (merged[15:0] >= m_ring_size) return 1;
      default: ;
    endcase
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE MODEL AND CHECKS
  // ---------------------------------------------------------------------------
  logic [ALARMS-1:0] alarm_any;
  logic        hold_outputs_check;

  always_comb begin
    alarm_any = '0;
    for (int source = 0; source < N_ALARM_SRC; source++) alarm_any |= alarm[source];
  end

  always @(posedge clk) begin
    bit [31:0] expected_data;
    bit        mapped;
    bit        refused;
    bit [31:0] merged;
    bit [31:0] data_masked;
    bit [ALARMS-1:0] next_status;
    bit        restart_written;
    bit        restart_set;
    bit        clear_counter [ALARMS];
    bit        clear_superseded;
    int        offset;
    bit        next_soft;
    bit        next_irq;
    bit        soft_request_expected;
    bit        disable_write;

    if (checking && rst_n) begin
      // OUTPUTS OF THIS CYCLE
      if (pready !== (cycle != reset_release)) fail("pready");
      if (enable !== m_enable) fail("enable");
      if (soft_reset !== m_soft)
        fail($sformatf("soft_reset %0b, expected %0b", soft_reset, m_soft));
      if (irq !== m_irq) fail($sformatf("irq %0b, expected %0b", irq, m_irq));
      if (static_cfg.n_prb !== 9'(m_n_prb) || static_cfg.ant64 !== m_ant64 ||
          static_cfg.scs30 !== m_scs30 || static_cfg.dl_advance !== 4'(m_dl_advance) ||
          static_cfg.pulse_offset !== 16'(m_offset) || pulse_window !== 12'(m_window)) begin
        fail("static outputs");
      end
      if (epoch_cfg.n_beam !== 5'(m_n_beam) || epoch_cfg.n_subband !== 3'(m_n_subband) ||
          epoch_cfg.sweeps !== 4'(m_sweeps) || epoch_cfg.k_forget !== 4'(m_k_forget) ||
          epoch_cfg.d_delay !== 3'(m_d_delay) || epoch_cfg.out_shift !== 3'(m_out_shift) ||
          epoch_cfg.dl_shift !== 3'(m_dl_shift)) begin
        fail("shadow outputs");
      end
      if (epoch_cfg.track_en !== m_track_en || epoch_cfg.restart !== m_restart ||
          epoch_cfg.warm_sweeps !== 2'(m_warm_sweeps) || epoch_cfg.refresh !== 9'(m_refresh) ||
          epoch_cfg.capture_thr !== TRK_CAPTURE_W'(m_capture_thr)) begin
        fail($sformatf("tracking shadow outputs, restart %0b expected %0b", epoch_cfg.restart, m_restart));
      end
      for (int slot = 0; slot < 20; slot++) begin
        for (int symbol = 0; symbol < 14; symbol++) begin
          if (sym_table[slot][symbol] !== m_symtab[slot][2*symbol+:2]) begin
            fail($sformatf("symbol table %0d/%0d", slot, symbol));
          end
        end
      end
      if (commit_req !== m_commit) fail("commit request");
      if (ring_base !== m_ring_base || ring_size !== 16'(m_ring_size) ||
          rd_ptr !== 16'(m_rd_ptr) || ring_clear !== m_ring_clear) begin
        fail("ring outputs");
      end
      if (ant_change !== m_ant_change)
        fail($sformatf("ant_change %0b, expected %0b", ant_change, m_ant_change));
      if (cal_valid !== m_cal_valid) fail("calibration write valid");
      if (m_cal_valid && (cal_antenna !== 6'(m_cal_antenna_out) || cal_subband !== 2'(m_cal_subband_out) ||
                          cal_strobe !== m_cal_strobe_out ||
                          (cal_data & strobe_mask(m_cal_strobe_out)) !==
                          (m_cal_data_out & strobe_mask(m_cal_strobe_out)))) begin
        fail($sformatf("calibration write %08x strobes %04b, expected %08x strobes %04b", cal_data, cal_strobe,
                       m_cal_data_out, m_cal_strobe_out));
      end
      if (cal_valid === 1'b1) begin
        cal_received[cal_subband][cal_antenna] = write_lanes(cal_received[cal_subband][cal_antenna], cal_data,
                                                             cal_strobe);
        cal_writes_out++;
      end

      // APB ACCESS OF THIS CYCLE
      next_irq = |(m_status & m_irq_enable);
      m_cal_valid = 0;
      m_ring_clear = 0;
      m_ant_change = 0;
      for (int index = 0; index < ALARMS; index++) clear_counter[index] = 0;
      clear_superseded = 0;
      next_status = m_status;
      next_soft   = m_soft;
      restart_written = 0;
      restart_set = 0;
      soft_request_expected = 0;
      if (psel && penable) begin
        accesses++;
        offset  = int'(paddr);
        mapped  = model_read(offset, expected_data);
        refused = pwrite ? model_refused(offset, pwdata, pstrb) : !mapped;
        if (pslverr !== refused) begin
          fail($sformatf(
               "pslverr %0b at %03x write %0b, expected %0b", pslverr, paddr, pwrite, refused));
        end
        if (refused) slverrs++;
        if (pwrite && refused && rpt_busy && !m_enable && (offset == 'h090 || offset == 'h094))
          busy_refusals++;
        if (!pwrite && prdata !== expected_data) begin
          fail($sformatf("read %03x = %08x, expected %08x", paddr, prdata, expected_data));
        end
        if (pwrite && !refused) begin
          merged = (expected_data & ~strobe_mask(pstrb)) | (pwdata & strobe_mask(pstrb));
          data_masked = pwdata & strobe_mask(pstrb);
          case (offset)
            // Clearing ENABLE flushes like a soft reset, and neither starts one while one runs
            'h008: begin
              disable_write = m_enable && !merged[0];
              m_enable = merged[0];
              if (disable_write && m_soft) disables_in_soft++;
              if ((data_masked[1] || disable_write) && !m_soft) begin
                next_soft = 1;
                m_soft_start = cycle;
                soft_request_expected = 1;
                if (disable_write) disable_flushes++;
              end
            end
            'h00C: begin
              m_n_prb = merged[8:0];
              m_ant_change = (N_ANT == 64) && (merged[12] != m_ant64);
              if (m_ant_change) ant_changes++;
              m_ant64 = merged[12];
              m_scs30 = merged[16];
              m_dl_advance = merged[27:24];
            end
            'h010: begin
              m_offset = merged[15:0];
              m_window = merged[27:16];
            end
            'h014: begin
              m_n_beam = merged[4:0];
              m_n_subband = merged[10:8];
              m_sweeps = merged[19:16];
              m_k_forget = merged[27:24];
            end
            'h018: begin
              m_d_delay   = merged[2:0];
              m_out_shift = merged[10:8];
              m_dl_shift  = merged[18:16];
            end
            'h02C: begin
              m_track_en = merged[0];
              m_warm_sweeps = merged[5:4];
              m_refresh = merged[16:8];
              m_capture_thr = merged[31:24];
              restart_written = pstrb[0];
              restart_set = pstrb[0] && pwdata[1];
            end
            'h020: next_status = next_status & ~data_masked[ALARMS-1:0];
            'h024: m_irq_enable = merged[ALARMS-1:0];
            'h080: begin
              m_cal_antenna = merged[5:0];
              m_cal_subband = merged[9:8];
            end
            'h084: begin
              m_cal_valid = TRX_EN;
              m_cal_antenna_out = m_cal_antenna;
              m_cal_subband_out = m_cal_subband;
              m_cal_data_out = pwdata;
              m_cal_strobe_out = pstrb;
              cal_expected[m_cal_subband][m_cal_antenna] = write_lanes(
                  cal_expected[m_cal_subband][m_cal_antenna], pwdata, pstrb);
              m_cal_antenna = (m_cal_antenna + 1) % 64;
              if (m_cal_antenna == 0) m_cal_subband = (m_cal_subband + 1) % 4;
            end
            'h090: m_ring_base = {merged[31:9], 9'd0};
            'h094: begin
              m_ring_size = merged[15:0];
              m_rd_ptr = 0;
              m_ring_clear = 1;
            end
            'h09C: m_rd_ptr = merged[15:0];
            'h0A4: clear_superseded = 1;
            default: begin
              if (count_alarm(offset) >= 0) clear_counter[count_alarm(offset)] = 1;
              if (offset >= 'h100 && offset < 'h150) m_symtab[(offset-'h100)/4] = merged[27:0];
            end
          endcase
        end
      end

      // The ingress request comes in the access phase of the write that starts a soft reset
      if (soft_request !== soft_request_expected)
        fail($sformatf("soft reset request %0b, expected %0b", soft_request, soft_request_expected));
      if (soft_request_expected) soft_requests++;

      // HARDWARE EVENTS OF THIS CYCLE (the hardware update wins)
      // commit: a request written in the cycle of done stays set
      if (psel && penable && pwrite && paddr == 12'h01C && pstrb[0] && pwdata[0]) begin
        if (commit_done) races++;
        m_commit = 1;
      end else if (commit_done) begin
        m_commit = 0;
      end
      // restart: cleared by every completed commit, enabled or not, unless written with 1 then or one
      // cycle earlier
      if (restart_written) begin
        if (restart_set && commit_done) restart_kept++;
        m_restart = restart_set;
      end else if (commit_done) begin
        if (m_restart && m_restart_set_last) restart_kept++;
        else if (m_restart) restart_clears++;
        if (!m_restart_set_last) m_restart = 0;
      end
      m_restart_set_last = restart_written && restart_set;
      for (int index = 0; index < ALARMS; index++) begin
        if (alarm_any[index]) begin
          if (clear_counter[index]) races++;
          if (clear_counter[index]) m_count[index] = 1;
          else if (m_count[index] < COUNT_MAX) m_count[index]++;
        end else if (clear_counter[index]) begin
          m_count[index] = 0;
        end
      end
      if (ws_superseded) begin
        superseded_pulses++;
        if (clear_superseded) races++;
        if (clear_superseded) m_superseded = 1;
        else if (m_superseded < COUNT_MAX) m_superseded++;
      end else if (clear_superseded) begin
        m_superseded = 0;
      end
      if ((alarm_any & ~next_status & m_status) != 0) races++;
      m_irq = next_irq;
      m_status = next_status | alarm_any;

      // soft reset: at least four cycles, then the cycle after all quiet inputs were high
      if (m_soft && cycle >= m_soft_start + 4 && m_quiet_prior) next_soft = 0;
      m_soft = next_soft;
      m_quiet_prior = &quiet;
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // APB DRIVER
  // ---------------------------------------------------------------------------
  task automatic apb_access(bit write, int offset, bit [31:0] data, bit [3:0] strobe,
                            output bit [31:0] read_data, output bit error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(offset);
    pwdata  = data;
    pstrb   = write ? strobe : 4'd0;
    pprot   = 3'($urandom_range(0, 7));
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) @(posedge clk);
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwdata  = 32'($urandom());
    paddr   = 12'($urandom());
  endtask

  task automatic apb_write(int offset, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] ignored;
    bit        error;
    apb_access(1'b1, offset, data, strobe, ignored, error);
  endtask

  task automatic apb_read(int offset, output bit [31:0] data);
    bit error;
    apb_access(1'b0, offset, 32'd0, 4'd0, data, error);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_commit_done();
    @(negedge clk);
    commit_done = 1'b1;
    @(negedge clk);
    commit_done = 1'b0;
  endtask

  // A SHADOW2 write, with the commit acknowledgement `lead` cycles after its setup phase (1 is its access phase)
  task automatic write_restart_near_done(bit [31:0] data, int lead, bit [3:0] strobe = 4'hF);
    fork
      apb_write('h02C, data, strobe);
      begin
        if (lead == 0) commit_done = 1'b1;
        else begin
          repeat (lead) @(negedge clk);
          commit_done = 1'b1;
        end
        @(negedge clk);
        commit_done = 1'b0;
      end
    join
    idle(1);
  endtask

  // Expected values that the specification lists explicitly
  task automatic expect_read(int offset, bit [31:0] expected, string what);
    bit [31:0] data;
    apb_read(offset, data);
    if (data !== expected) fail($sformatf("%s: read %08x, expected %08x", what, data, expected));
  endtask

  // Every entry as the writes that left the control would leave it in the weight store. UL builds send none.
  task automatic check_cal_entries(string what);
    idle(2);
    foreach (cal_expected[subband, antenna]) begin
      bit [31:0] expected = TRX_EN ? cal_expected[subband][antenna] : CAL_ONE;
      if (cal_received[subband][antenna] !== expected) begin
        fail($sformatf("%s: entry %0d of subband %0d %08x, expected %08x", what, antenna, subband,
                       cal_received[subband][antenna], expected));
      end
    end
    if (!TRX_EN && cal_writes_out != 0) fail($sformatf("%s: %0d calibration writes in a UL build", what,
                                                       cal_writes_out));
  endtask

  function automatic int random_offset();
    int choice = $urandom_range(0, 9);
    if (choice < 6) begin
      automatic
      int
      known[] = '{
          'h000,
          'h004,
          'h008,
          'h00C,
          'h010,
          'h014,
          'h018,
          'h01C,
          'h020,
          'h024,
          'h028,
          'h02C,
          'h030,
          'h034,
          'h080,
          'h084,
          'h090,
          'h094,
          'h098,
          'h09C,
          'h0A4
      };
      return known[$urandom_range(0, known.size()-1)];
    end
    if (choice == 6) return count_offset($urandom_range(0, ALARMS - 1));
    if (choice == 7) return 'h100 + 4 * $urandom_range(0, 19);
    return $urandom_range(0, 4095);
  endfunction

  function automatic bit [31:0] random_data(int offset);
    bit [31:0] data = $urandom();
    // bias towards legal values so that writes land
    if ($urandom_range(0, 3) != 0) begin
      case (offset)
        'h008:   data[1] = ($urandom_range(0, 15) == 0);
        'h00C: begin
          data[8:0] = 9'($urandom_range(24, 273));
          data[16] = $urandom_range(0, 1);
          data[27:24] = 4'($urandom_range(0, data[16] ? 13 : 6));
        end
        'h014: begin
          data[4:0]   = 5'($urandom_range(1, N_BEAM));
          data[10:8]  = 3'($urandom_range(1, 4));
          data[19:16] = 4'($urandom_range(4, 10));
        end
        'h018:   data[2:0] = 3'($urandom_range(2, 4));
        'h02C: begin
          data[5:4]  = 2'($urandom_range(1, 3));
          data[16:8] = 9'($urandom_range(1, 256));
        end
        'h094:   data[15:0] = 16'($urandom_range(0, 40));
        'h09C:   data[15:0] = 16'($urandom_range(0, 40));
        default: ;
      endcase
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    int            seed;
    bit     [31:0] data;
    bit            error;
    longint        start;
    int            quiet_delay;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors      = 0;
    cycle       = 0;
    checking    = 1'b0;
    cal_writes_out = 0;
    accesses    = 0;
    slverrs     = 0;
    races       = 0;
    soft_requests = 0;
    disable_flushes = 0;
    disables_in_soft = 0;
    busy_refusals = 0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    quiet       = '1;
    alarm       = '0;
    commit_done = 1'b0;
    tim_valid   = 1'b0;
    tim_slot    = '0;
    tim_symbol  = '0;
    tim_frame   = '0;
    tim_ul_abs  = '0;
    tim_dl_abs  = '0;
    wr_ptr      = '0;
    rpt_busy    = 1'b0;
    ws_superseded = 1'b0;
    model_reset();

    // -------------------------------------------------------------------------
    // Reset, and an access whose setup phase is the first cycle after it
    // -------------------------------------------------------------------------
    rst_n = 1'b0;
    idle(3);
    if (pready !== 1'b0) fail("pready high in reset");
    rst_n = 1'b1;
    reset_release = cycle;
    checking = 1'b1;
    expect_read('h000, 32'h434D_0102, "ID right after reset");
    expect_read('h004, (32'(TRX_EN) << 16) | (32'(N_BEAM) << 8) | 32'(N_ANT), "BUILD");
    expect_read('h008, 32'h0000_0000, "CTRL reset");
    expect_read('h00C, 32'h0001_1111, "STATIC0 reset");
    expect_read('h010, 32'h0040_0000, "STATIC1 reset");
    expect_read('h014, 32'h0008_0400 | 32'(N_BEAM), "SHADOW0 reset");
    expect_read('h018, 32'h0000_0002, "SHADOW1 reset");
    expect_read('h02C, SHADOW2_RESET, "SHADOW2 reset");
    for (int offset = 'h01C; offset < 'h150; offset += 4) begin
      if (model_read(offset, data) && !(offset inside {'h02C, 'h030, 'h034, 'h098})) begin
        expect_read(offset, 32'h0, $sformatf("reset value at %03x", offset));
      end
    end

    // -------------------------------------------------------------------------
    // Every address: mapped or PSLVERR, reads and writes
    // -------------------------------------------------------------------------
    for (int offset = 0; offset < 4096; offset += ($urandom_range(0, 3) == 0 ? 1 : 4)) begin
      apb_access(1'b0, offset, 0, 0, data, error);
    end
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (!model_read(offset, data)) apb_write(offset, $urandom());
    end
    apb_write('h002, 32'h1);

    // -------------------------------------------------------------------------
    // Static settings refused while enabled, range checks, byte strobes
    // -------------------------------------------------------------------------
    apb_write('h00C, 32'h0100_0040);
    apb_write('h00C, 32'h0000_0017);
    apb_write('h00C, 32'h0E01_0100);
    apb_write('h00C, 32'h0700_0100);
    apb_write('h00C, 32'h0000_0112, 4'b0001);
    apb_write('h014, 32'h0008_0400);
    apb_write('h014, 32'h000B_0401);
    apb_write('h018, 32'h0000_0005);
    apb_write('h018, 32'h0000_0703, 4'b0010);
    apb_write('h018, 32'h0005_0000, 4'b0100);
    apb_write('h008, 32'h1);
    apb_write('h00C, 32'h0001_1111);
    apb_write('h010, 32'h0123_4567);
    apb_write('h090, 32'hFFFF_FFFF);
    apb_write('h094, 32'h0000_0010);
    apb_write('h008, 32'h0);
    apb_write('h090, 32'h8000_0FFF);
    apb_write('h094, 32'h0000_0008);
    apb_write('h09C, 32'h0000_0008);
    apb_write('h09C, 32'h0000_0007);
    apb_write('h094, 32'h0000_0009);

    // -------------------------------------------------------------------------
    // Alarms, counters, W1C and interrupt
    // -------------------------------------------------------------------------
    apb_write('h024, 32'h0000_0A5A);
    fork
      begin
        repeat (400) begin
          @(negedge clk);
          for (int source = 0; source < N_ALARM_SRC; source++)
          alarm[source] = ALARMS'({$urandom(), $urandom()} & {$urandom(), $urandom()});
        end
        alarm = '0;
      end
      begin
        repeat (60) begin
          automatic
          int
          offset = ($urandom_range(
              0, 1
          ) == 0) ? 'h020 : count_offset(
              $urandom_range(0, ALARMS - 1)
          );
          if ($urandom_range(0, 2) == 0) apb_write(offset, $urandom());
          else apb_read(offset, data);
        end
      end
    join
    // W1C and counter clear in the same cycle as a new alarm
    for (int trial = 0; trial < 2 * ALARMS; trial++) begin
      psel = 1'b1;
      pwrite = 1'b1;
      paddr = (trial % 2 == 0) ? 12'h020 : 12'(count_offset(trial % ALARMS));
      pwdata = 32'hFFFF_FFFF;
      pstrb = 4'hF;
      penable = 1'b0;
      @(negedge clk);
      penable = 1'b1;
      alarm[trial%N_ALARM_SRC] = ALARMS'(1 << (trial % ALARMS));
      @(negedge clk);
      alarm = '0;
      psel = 1'b0;
      penable = 1'b0;
      idle(2);
    end
    // saturation of one counter
    for (int pulse = 0; pulse < COUNT_MAX + 10; pulse++) begin
      @(negedge clk);
      alarm[0] = ALARMS'(17'h0_8000);
      alarm[1] = (pulse % 3 == 0) ? ALARMS'(17'h0_8000) : '0;
    end
    @(negedge clk);
    alarm = '0;
    expect_read('h07C, 32'h0000_FFFF, "saturated counter");
    apb_write('h07C, 32'h0);
    expect_read('h07C, 32'h0000_0000, "cleared counter");
    apb_write('h020, 32'h1_FFFF);
    expect_read('h020, 32'h0, "all alarms cleared");
    idle(2);
    if (irq !== 1'b0) fail("irq with no alarm");

    // -------------------------------------------------------------------------
    // Tracking loss, the alarm whose counter is at 0x0A0
    // -------------------------------------------------------------------------
    apb_write('h024, 32'h0001_0000);
    apb_write('h0A0, 32'h0);
    @(negedge clk);
    alarm[N_ALARM_SRC-1] = ALARMS'(1 << 16);
    @(negedge clk);
    alarm = '0;
    idle(1);
    if (irq !== 1'b1) fail("no irq for track_loss");
    expect_read('h020, 32'h0001_0000, "track_loss sticky");
    expect_read('h028, 32'h0001_0000, "track_loss in IRQ_STATUS");
    expect_read('h0A0, 32'h0000_0001, "track_loss counter");
    expect_read('h080, 32'h0000_0000, "CAL_INDEX untouched by alarm 16");
    repeat (3) begin
      @(negedge clk);
      alarm[0] = ALARMS'(1 << 16);
    end
    @(negedge clk);
    alarm = '0;
    expect_read('h0A0, 32'h0000_0004, "track_loss counts every pulse");
    apb_write('h0A0, 32'h0);
    expect_read('h0A0, 32'h0000_0000, "track_loss counter cleared");
    expect_read('h020, 32'h0001_0000, "counter clear keeps the alarm");
    apb_write('h020, 32'h0001_0000);
    expect_read('h020, 32'h0, "track_loss cleared");
    idle(2);
    if (irq !== 1'b0) fail("irq after track_loss cleared");
    apb_write('h024, 32'h0);

    // -------------------------------------------------------------------------
    // Superseded sets: a counter with no alarm bit
    // -------------------------------------------------------------------------
    apb_write('h0A4, 32'h0);
    repeat (3) begin
      @(negedge clk);
      ws_superseded = 1'b1;
    end
    @(negedge clk);
    ws_superseded = 1'b0;
    expect_read('h0A4, 32'h0000_0003, "SUPERSEDED counts every pulse");
    expect_read('h020, 32'h0, "SUPERSEDED sets no alarm");
    if (irq !== 1'b0) fail("irq for a superseded set");
    fork
      apb_write('h0A4, 32'h0);
      begin
        @(negedge clk);
        ws_superseded = 1'b1;
        @(negedge clk);
        ws_superseded = 1'b0;
      end
    join
    expect_read('h0A4, 32'h0000_0001, "SUPERSEDED written in the cycle of a pulse");
    apb_write('h0A4, 32'hFFFF_FFFF);
    expect_read('h0A4, 32'h0000_0000, "SUPERSEDED cleared");

    // -------------------------------------------------------------------------
    // Tracking shadow register: read back and range errors
    // -------------------------------------------------------------------------
    apb_write('h02C, 32'hFFF1_0031);
    expect_read('h02C, 32'hFF01_0031, "SHADOW2 read back, [23:20] as 0");
    apb_write('h02C, 32'h0001_0001);
    apb_write('h02C, 32'h0000_0011);
    apb_write('h02C, 32'h0001_0111);
    apb_write('h02C, 32'h0001_FF31);
    apb_write('h02C, 32'h0000_0000, 4'b0100);
    apb_write('h02C, 32'h0000_0500, 4'b0010);
    apb_write('h02C, 32'h0000_0000, 4'b0001);
    expect_read('h02C, 32'hFF01_0031, "refused SHADOW2 writes");
    apb_write('h02C, 32'h0000_FF00, 4'b0010);
    apb_write('h02C, 32'h0000_FF00, 4'b0110);
    expect_read('h02C, 32'hFF00_FF31, "REFRESH 255 by two byte lanes");
    apb_write('h02C, 32'h0001_0000, 4'b0100);
    expect_read('h02C, 32'hFF00_FF31, "REFRESH 511 by one byte lane refused");
    apb_write('h02C, 32'hE0B0_0120);
    expect_read('h02C, 32'hE000_0120, "REFRESH 1, two warm sweeps");
    apb_write('h02C, 32'h5A00_0000, 4'b1000);
    expect_read('h02C, 32'h5A00_0120, "CAPTURE_THR by its byte lane");
    apb_write('h02C, 32'h00F0_0000, 4'b0100);
    expect_read('h02C, 32'h5A00_0120, "[23:20] written 1 read as 0");
    apb_write('h02C, 32'h0000_0000, 4'b1000);
    expect_read('h02C, 32'h0000_0120, "CAPTURE_THR 0");

    // -------------------------------------------------------------------------
    // RESTART cleared by the commit that carries it
    // -------------------------------------------------------------------------
    apb_write('h008, 32'h1);
    apb_write('h02C, 32'hE001_0012);
    expect_read('h02C, 32'hE001_0012, "RESTART set");
    pulse_commit_done();
    expect_read('h02C, 32'hE001_0010, "RESTART cleared by the commit");
    pulse_commit_done();
    expect_read('h02C, 32'hE001_0010, "RESTART stays clear");
    // a commit completed while disabled clears it as well, and a commit after the enable finds it clear
    apb_write('h008, 32'h0);
    apb_write('h02C, 32'hE001_0013);
    idle(1);
    pulse_commit_done();
    expect_read('h02C, 32'hE001_0011, "RESTART cleared by a commit while disabled");
    apb_write('h008, 32'h1);
    idle(1);
    pulse_commit_done();
    expect_read('h02C, 32'hE001_0011, "RESTART clear after the enable");

    // set with other settings while disabled, and committed with them in one request
    apb_write('h008, 32'h0);
    apb_write('h014, 32'h0509_0302);
    apb_write('h018, 32'h0005_0603);
    apb_write('h02C, 32'h1200_0223);
    apb_write('h01C, 32'h1);
    pulse_commit_done();
    expect_read('h02C, 32'h1200_0221, "RESTART committed with other settings while disabled");
    expect_read('h014, 32'h0509_0302, "SHADOW0 kept by the commit");
    expect_read('h018, 32'h0005_0603, "SHADOW1 kept by the commit");
    expect_read('h01C, 32'h0, "request completed while disabled");
    apb_write('h008, 32'h1);
    idle(1);
    expect_read('h02C, 32'h1200_0221, "RESTART clear after the enable");

    // writes of 1 around the acknowledgement, enabled and disabled: in its cycle and one before they stay,
    // two before they do not
    for (int disabled = 0; disabled < 2; disabled++) begin
      apb_write('h008, disabled ? 32'h0 : 32'h1);
      for (int lead = 0; lead < 4; lead++) begin
        write_restart_near_done(32'hE001_0012, lead);
        expect_read('h02C, (lead < 3) ? 32'hE001_0012 : 32'hE001_0010,
                    $sformatf("RESTART with the acknowledgement %0d cycles after the access phase, %s", lead - 1,
                              disabled ? "disabled" : "enabled"));
        pulse_commit_done();
        expect_read('h02C, 32'hE001_0010, "RESTART cleared by the next commit");
      end
    end
    apb_write('h008, 32'h1);
    // a write that leaves byte lane 0 alone does not keep RESTART
    for (int lead = 1; lead < 3; lead++) begin
      apb_write('h02C, 32'hE001_0012);
      write_restart_near_done(32'hE001_0012, lead, 4'b1110);
      expect_read('h02C, 32'hE001_0010, $sformatf("RESTART beside an upper-lane write, lead %0d", lead));
    end
    // a 0 in the acknowledgement cycle clears as well
    apb_write('h02C, 32'hE001_0012);
    write_restart_near_done(32'hE001_0010, 1);
    expect_read('h02C, 32'hE001_0010, "RESTART written 0 with the acknowledgement");
    apb_write('h02C, SHADOW2_RESET);

    // -------------------------------------------------------------------------
    // Commit request and the done race
    // -------------------------------------------------------------------------
    apb_write('h01C, 32'h1);
    expect_read('h01C, 32'h1, "commit pending");
    @(negedge clk);
    commit_done = 1'b1;
    @(negedge clk);
    commit_done = 1'b0;
    expect_read('h01C, 32'h0, "commit done");
    apb_write('h01C, 32'h1);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = 12'h01C;
    pwdata = 32'h1;
    pstrb = 4'h1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    commit_done = 1'b1;
    @(negedge clk);
    commit_done = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    expect_read('h01C, 32'h1, "request written with done stays");
    apb_write('h01C, 32'h0);
    expect_read('h01C, 32'h1, "writing 0 keeps the request");
    @(negedge clk);
    commit_done = 1'b1;
    @(negedge clk);
    commit_done = 1'b0;

    // -------------------------------------------------------------------------
    // Soft reset handshake
    // -------------------------------------------------------------------------
    // all units quiet: the bit reads 0 again in cycle a + 5
    apb_write('h008, 32'h3);
    start = cycle;
    expect_read('h008, 32'h3, "soft reset in progress");
    idle(6);
    expect_read('h008, 32'h1, "soft reset done");
    // units slow to go quiet
    for (int trial = 0; trial < 12; trial++) begin
      quiet_delay = $urandom_range(0, 30);
      fork
        apb_write('h008, 32'h2 | 32'($urandom_range(0, 1)));
        begin
          @(negedge clk);
          quiet = 4'($urandom());
          repeat (quiet_delay) begin
            @(negedge clk);
            quiet = quiet | 4'($urandom());
          end
          @(negedge clk);
          quiet = '1;
        end
      join
      idle(40);
      if (soft_reset !== 1'b0) fail("soft reset stuck");
    end

    // -------------------------------------------------------------------------
    // Disable flush
    // -------------------------------------------------------------------------
    // a disable starts the soft reset, which reads 1 until every unit is quiet
    apb_write('h008, 32'h1);
    apb_write('h008, 32'h0);
    expect_read('h008, 32'h2, "flush of a disable in progress");
    idle(6);
    expect_read('h008, 32'h0, "flush of a disable done");
    // a disable with SOFT_RESET set gives one soft reset, and one with ENABLE already clear gives none
    apb_write('h008, 32'h1);
    apb_write('h008, 32'h2);
    idle(8);
    apb_write('h008, 32'h0);
    expect_read('h008, 32'h0, "no flush while disabled");
    // a disable while slow units hold the soft reset starts no second one
    apb_write('h008, 32'h1);
    quiet = '0;
    apb_write('h008, 32'h3);
    apb_write('h008, 32'h0);
    expect_read('h008, 32'h2, "disable inside a soft reset");
    quiet = '1;
    idle(8);
    expect_read('h008, 32'h0, "soft reset of the disable done");
    // an enable during the flush is taken at once
    apb_write('h008, 32'h1);
    quiet = '0;
    apb_write('h008, 32'h0);
    apb_write('h008, 32'h1);
    expect_read('h008, 32'h3, "enable during the flush");
    quiet = '1;
    idle(8);
    expect_read('h008, 32'h1, "enabled after the flush");
    apb_write('h008, 32'h0);
    idle(8);

    // -------------------------------------------------------------------------
    // Position registers, calibration and symbol table
    // -------------------------------------------------------------------------
    repeat (20) begin
      @(negedge clk);
      tim_valid = $urandom_range(0, 1);
      tim_slot = 5'($urandom_range(0, 19));
      tim_symbol = 4'($urandom_range(0, 13));
      tim_frame = 10'($urandom());
      tim_ul_abs = 16'($urandom());
      tim_dl_abs = 16'($urandom());
      wr_ptr = 16'($urandom());
      apb_read('h030, data);
      apb_read('h034, data);
      apb_read('h098, data);
    end
    apb_write('h080, 32'h0000_033E);
    repeat (5) apb_write('h084, $urandom(), 4'($urandom()));
    expect_read('h080, 32'h0000_0003, "calibration index wraps");

    // 64 full entries, then each rewritten with some byte lanes only, the chosen masks first
    begin
      automatic bit [3:0] chosen[] = '{4'h0, 4'h1, 4'h3, 4'h8, 4'hC, 4'h2, 4'h4, 4'h6, 4'h9, 4'hE};
      automatic int partial_writes = 0;
      apb_write('h080, 32'h0);
      for (int antenna = 0; antenna < 64; antenna++) apb_write('h084, $urandom());
      apb_write('h080, 32'h0);
      for (int antenna = 0; antenna < 64; antenna++) begin
        automatic bit [3:0] strobe = (antenna < chosen.size()) ? chosen[antenna] : 4'($urandom());
        if (strobe != 4'hF) partial_writes++;
        apb_write('h084, $urandom(), strobe);
      end
      expect_read('h080, 32'h0000_0100, "calibration index after 128 writes from 0");
      check_cal_entries("calibration entries rewritten with byte strobes");
      if (partial_writes < 50) fail($sformatf("only %0d entries rewritten with a lane kept", partial_writes));
    end
    for (int slot = 0; slot < 20; slot++) apb_write('h100 + 4 * slot, $urandom());

    // -------------------------------------------------------------------------
    // Random traffic against the model
    // -------------------------------------------------------------------------
    repeat (3000) begin
      automatic int offset = random_offset();
      rpt_busy = $urandom_range(0, 3) == 0;
      if ($urandom_range(0, 7) == 0) begin
        @(negedge clk);
        alarm[$urandom_range(0, N_ALARM_SRC-1)] = ALARMS'(1 << $urandom_range(0, ALARMS - 1));
        ws_superseded = $urandom_range(0, 3) == 0;
        @(negedge clk);
        alarm = '0;
        ws_superseded = 1'b0;
      end
      if ($urandom_range(0, 7) == 0) begin
        automatic int lead = $urandom_range(0, 3);
        fork
          apb_write(offset, random_data(offset), ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF);
          begin
            repeat (lead) @(negedge clk);
            commit_done = 1'b1;
            @(negedge clk);
            commit_done = 1'b0;
          end
        join
      end else if ($urandom_range(0, 1) == 0) begin
        apb_write(offset, random_data(offset), ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'hF);
      end else begin
        apb_read(offset, data);
      end
    end

    check_cal_entries("calibration entries after random traffic");

    // -------------------------------------------------------------------------
    // Reset in the middle of traffic, then an access right after it
    // -------------------------------------------------------------------------
    apb_write('h014, 32'h0009_0301);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = 12'h024;
    pwdata = 32'hFFFF;
    pstrb = 4'hF;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    rst_n = 1'b0;
    checking = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle(2);
    model_reset();
    rst_n = 1'b1;
    reset_release = cycle;
    checking = 1'b1;
    expect_read('h014, 32'h0008_0400 | 32'(N_BEAM), "SHADOW0 after reset");
    expect_read('h024, 32'h0, "IRQ_ENABLE after reset");

    // -------------------------------------------------------------------------
    // SUMMARY
    // -------------------------------------------------------------------------
    idle(4);
    if (races < 20) fail($sformatf("only %0d same-cycle races exercised", races));
    if (soft_requests < 2) fail($sformatf("only %0d soft reset requests seen", soft_requests));
    if (disable_flushes < 3 || disables_in_soft == 0) begin
      fail($sformatf("disables: %0d flushes and %0d inside a soft reset", disable_flushes, disables_in_soft));
    end
    if (busy_refusals == 0) fail("no ring write refused while the report manager was busy");
    if (superseded_pulses < 20) fail($sformatf("only %0d superseded pulses", superseded_pulses));
    if ((N_ANT == 64) && (ant_changes < 2)) fail($sformatf("only %0d ANT64 changes", ant_changes));
    if (restart_clears < 5 || restart_kept < 2) begin
      fail($sformatf("restart clears %0d and keeps %0d exercised", restart_clears, restart_kept));
    end
    $display("tb_control N_ANT=%0d TRX_EN=%0d: %0d accesses, %0d PSLVERR, %0d races, %0d errors",
             N_ANT, TRX_EN, accesses, slverrs, races, errors);
    $display("disables: %0d flushes, %0d inside a soft reset", disable_flushes, disables_in_soft);
    if (errors != 0 || accesses == 0) begin
      $display("TEST FAILED tb_control errors=%0d", errors);
      $error("tb_control FAILED");
    end else $display("TEST PASSED tb_control checks=%0d", accesses);
    $finish;
  end

endmodule
