// Environment and tests of the top-level testbench.
package cm_tb_test_pkg;
  import cm_pkg::*;
  import cm_model_pkg::*;
  import cm_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATIC0 = 12'h00C;
  localparam logic [11:0] REG_STATIC1 = 12'h010;
  localparam logic [11:0] REG_SHADOW0 = 12'h014;
  localparam logic [11:0] REG_SHADOW1 = 12'h018;
  localparam logic [11:0] REG_COMMIT = 12'h01C;
  localparam logic [11:0] REG_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h028;
  localparam logic [11:0] REG_SHADOW2 = 12'h02C;
  localparam logic [11:0] REG_POSITION = 12'h030;
  localparam logic [11:0] REG_ABS_SLOT = 12'h034;
  localparam logic [11:0] REG_ALARM_COUNT = 12'h040;
  localparam logic [11:0] REG_TRACK_LOSS_COUNT = 12'h0A0;  // counter of alarm 16
  localparam logic [11:0] REG_RING_BASE = 12'h090;
  localparam logic [11:0] REG_RING_SIZE = 12'h094;
  localparam logic [11:0] REG_RING_WR_PTR = 12'h098;
  localparam logic [31:0] RING_BASE = 32'h8000_0000;
  localparam int RING_SLOTS = 16;
  localparam logic [11:0] REG_SYMTAB = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h434D_0102;
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SOFT_RESET = 1;
  localparam int PULSE_TO_FRAME = 5;  // frame start is pulse + offset + 5

  // Alarm bits of STATUS and the counter index
  localparam int ALARM_TAG = 0;
  localparam int ALARM_UNDERRUN = 1;
  localparam int ALARM_OVERRUN = 2;
  localparam int ALARM_SCHED_DROP = 3;
  localparam int ALARM_EGRESS_DROP = 4;
  localparam int ALARM_PULSE_EARLY = 7;
  localparam int ALARM_PULSE_LATE = 8;
  localparam int ALARM_PULSE_MISSING = 9;
  localparam int ALARM_TRACK_LOSS = 16;

  // SHADOW2 fields and their reset values
  localparam int SHADOW2_RESTART = 1;
  localparam int WARM_SWEEPS_RESET = 1;
  localparam int REFRESH_RESET = 256;
  localparam int CAPTURE_THR_RESET = 218;  // 0.8516, the tracking section's default

  // ---------------------------------------------------------------------------
  // TEST SETTINGS
  // ---------------------------------------------------------------------------
  class cm_tb_settings;
    bit ant64 = 1'b1;
    int n_prb = PRB_MAX;
    bit scs30 = 1'b1;
    int pulse_offset = 0;
    int pulse_window = 64;
    cm_epoch_cfg_t cfg;
    cm_sym_type_e symbol_table[SLOTS_PER_FRAME_MAX][SYMBOLS_PER_SLOT];
    bit full_scale;
    int skew_max = MODEL_SKEW_WINDOW;
    bit bursts = 1'b1;
    int lead = 16;  // first vector after the symbol start
    int overrate_vectors = 200;
    bit track_shadow;  // write SHADOW2 with the other shadow registers

    function new();
      cfg.n_beam = 5'd16;
      cfg.n_subband = 3'd4;
      cfg.sweeps = 4'd8;
      cfg.k_forget = 4'd2;
      cfg.d_delay = 3'd2;
      cfg.out_shift = 3'd0;
      cfg.dl_shift = 3'd0;
      cfg.track_en = 1'b0;
      cfg.restart = 1'b0;
      cfg.warm_sweeps = 2'(WARM_SWEEPS_RESET);
      cfg.refresh = TRK_REFRESH_W'(REFRESH_RESET);
      cfg.capture_thr = TRK_CAPTURE_W'(CAPTURE_THR_RESET);
      foreach (symbol_table[s, y]) symbol_table[s][y] = SYM_UL_DATA;
    endfunction
  endclass

  // One draw of the run-time sizes for a random test
  class cm_tb_random_cfg;
    rand bit ant64;
    rand int n_prb;
    rand bit scs30;
    rand int n_subband;
    rand int n_beam;
    rand int out_shift;
    rand int ready_mode;
    int n_beam_max;

    constraint c_sizes {
      n_prb inside {[PRB_MIN : PRB_MAX]};
      n_prb dist {
        PRB_MIN := 1,
        PRB_MAX := 1,
        [PRB_MIN + 1 : PRB_MAX - 1] :/ 2
      };
      n_subband inside {[1 : 4]};
      n_prb >= 6 * n_subband;
      n_beam inside {[1 : n_beam_max]};
      out_shift inside {[0 : 7]};
      ready_mode inside {[0 : 2]};
    }
  endclass

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  class cm_tb_env;
    virtual cm_sys_if sys;
    int n_ant_build;
    bit trx_build;  // TRX_EN of the build under test, for the BUILD register
    cm_tb_rng rng;
    cm_tb_settings settings;
    cm_model_chain model;
    cm_tb_scoreboard scoreboard;
    cm_ul_driver ul_driver;
    cm_ul_monitor ul_monitor;
    cm_beam_monitor beam_monitor;
    cm_apb_driver apb;
    cm_axi_responder axi;
    cm_frame_pulse_gen pulse_gen;
    int failures;
    int counters_checked;
    int ring_slots = RING_SLOTS;
    logic [31:0] ring_base = RING_BASE;
    logic last_error;

    // cover points
    cm_sym_type_e cov_symbol;
    cm_ul_error_e cov_error;
    int cov_reset_kind;
    int cov_commit_offset;
    int cov_ready_mode;

    // Only the TRX testbench plans DL symbols, so the dl bin is hit in its runs alone
    covergroup cg_symbol;
      coverpoint cov_symbol {
        bins idle = {SYM_IDLE}; bins ul_data = {SYM_UL_DATA}; bins ul_sound = {SYM_UL_SOUND}; bins dl = {SYM_DL};
      }
    endgroup

    covergroup cg_error;
      coverpoint cov_error {
        bins tag_mismatch = {UL_ERR_TAG_MISMATCH};
        bins subcarrier = {UL_ERR_SUBCARRIER};
        bins subband = {UL_ERR_SUBBAND};
        bins symbol = {UL_ERR_SYMBOL};
        bins slot = {UL_ERR_SLOT};
        bins missing_beat = {UL_ERR_MISSING_BEAT};
        bins short_symbol = {UL_ERR_SHORT_SYMBOL};
        bins overrate = {UL_ERR_OVERRATE};
      }
    endgroup

    covergroup cg_reset;
      coverpoint cov_reset_kind {
        bins hardware = {0}; bins soft_reset = {1}; bins hardware_traffic = {2}; bins soft_traffic = {3};
      }
    endgroup

    covergroup cg_commit;
      coverpoint cov_commit_offset {
        bins last_taken = {-3}; bins first_missed = {-2}; bins near = {[-1 : 1]}; bins far = {[-1000 : -4]};
      }
    endgroup

    covergroup cg_backpressure;
      coverpoint cov_ready_mode {bins ready_always = {0}; bins ready_random = {1}; bins ready_stalls = {2};}
    endgroup

    function new(virtual cm_sys_if sys, virtual cm_ul_if ul, virtual cm_beam_if beam, virtual cm_apb_if apb_if,
                 virtual cm_axi_wr_if axi_if, int n_ant_build, longint unsigned seed);
      this.sys = sys;
      this.n_ant_build = n_ant_build;
      rng = new(seed);
      settings = new();
      settings.cfg.n_beam = 5'(n_ant_build / 4);
      model = new(n_ant_build);
      scoreboard = new();
      ul_driver = new(ul, sys, rng, n_ant_build / PORT_ANT);
      ul_monitor = new(ul, sys, model, n_ant_build / PORT_ANT);
      beam_monitor = new(beam, sys, rng, scoreboard);
      apb = new(apb_if, sys);
      axi = new(axi_if, rng);
      axi.sys = sys;
      axi.report_len = n_ant_build / 2;
      pulse_gen = new(sys);
      cg_symbol = new();
      cg_error = new();
      cg_reset = new();
      cg_commit = new();
      cg_backpressure = new();
    endfunction

    task start();
      if (cm_model_combine::self_check() != 0) fail("the model's combine arithmetic fails its known answers");
      apb.idle();
      fork
        ul_driver.run();
        ul_monitor.run();
        beam_monitor.run();
        axi.run();
        pulse_gen.run();
        forward_beams();
      join_none
    endtask

    // Predicted beats go to the scoreboard as the model makes them
    task forward_beams();
      forever begin
        @(posedge sys.clk);
        while (model.produced.size() > 0) scoreboard.expect_beat(model.produced.pop_front());
      end
    endtask

    // Expected beats due after a reset point are lost with the reset. Beats due
    // in (keep, lose] may or may not leave, because the reset meets the output
    // register there.
    function void cut(longint unsigned keep, longint unsigned lose);
      while (model.produced.size() > 0) scoreboard.expect_beat(model.produced.pop_front());
      scoreboard.cut(keep, lose);
    endfunction

    // Soft reset in progress: empty the model once tready has fallen, then
    // offer a probe vector in every cycle until the first cycle that takes it
    task wait_soft_reset_end();
      int guard = 0;
      while (ul_driver.vif.tready[0] !== 1'b0 && guard++ < 100) @(posedge sys.clk);
      if (guard >= 100) fail("tready did not fall in soft reset");
      model.reset();
      ul_monitor.enabled = 1'b1;
      model.debug_beats = model.debug;
      ul_driver.probe_timing = model.timing;
      ul_driver.probe_hold = 1'b1;
      guard = 0;
      while (ul_driver.probe_hold && guard++ < 2000) @(posedge sys.clk);
      if (ul_driver.probe_hold) begin
        ul_driver.probe_hold = 1'b0;
        fail("no beat taken within 2000 cycles of a soft reset");
      end else begin
        $display("soft reset: first beat taken in cycle %0d", ul_driver.probe_taken);
      end
    endtask

    // The beat offered in the first cycle after the hardware reset release
    // must not be taken
    task check_probe_refused(longint unsigned probe);
      wait_until(probe);
      if (ul_driver.vif.tvalid[0] !== 1'b1) fail("probe beat was not offered");
      else if (ul_driver.vif.tready[0] !== 1'b0) fail("a UL beat was taken in the first cycle after reset");
    endtask

    task wait_cycles(int n);
      repeat (n) @(posedge sys.clk);
    endtask

    task wait_until(longint unsigned cycle);
      while (sys.cycle < cycle) @(posedge sys.clk);
    endtask

    function void fail(string text);
      failures++;
      $error("%s", text);
    endfunction

    // -------------------------------------------------------------------------
    // RESET AND CONFIGURATION
    // -------------------------------------------------------------------------
    task hardware_reset(int cycles);
      sys.rst_n <= 1'b0;
      wait_cycles(cycles);
      sys.rst_n <= 1'b1;
      model.reset();
      model.weights.reset();
      model.epochs.delete();
    endtask

    task write_reg(logic [11:0] addr, logic [31:0] data);
      logic error;
      apb.write(addr, data, error);
      if (error) fail($sformatf("APB write to %h refused", addr));
    endtask

    task read_reg(logic [11:0] addr, output logic [31:0] data);
      logic error;
      apb.read(addr, data, error);
      if (error) fail($sformatf("APB read of %h refused", addr));
    endtask

    task write_static();
      logic [31:0] static0 = '0;
      logic [31:0] static1 = '0;
      static0[8:0] = 9'(settings.n_prb);
      static0[12] = settings.ant64;
      static0[16] = settings.scs30;
      static1[15:0] = 16'(settings.pulse_offset);
      static1[27:16] = 12'(settings.pulse_window);
      write_reg(REG_STATIC0, static0);
      write_reg(REG_STATIC1, static1);
      write_reg(REG_RING_BASE, ring_base);
      write_reg(REG_RING_SIZE, 32'(ring_slots));
      model.ant64 = settings.ant64;
      model.n_prb = settings.n_prb;
      model.timing.scs30 = settings.scs30;
    endtask

    task write_shadow();
      logic [31:0] shadow0 = '0;
      logic [31:0] shadow1 = '0;
      shadow0[4:0]   = settings.cfg.n_beam;
      shadow0[10:8]  = settings.cfg.n_subband;
      shadow0[19:16] = settings.cfg.sweeps;
      shadow0[27:24] = settings.cfg.k_forget;
      shadow1[2:0]   = settings.cfg.d_delay;
      shadow1[10:8]  = settings.cfg.out_shift;
      write_reg(REG_SHADOW0, shadow0);
      write_reg(REG_SHADOW1, shadow1);
      if (settings.track_shadow) write_reg(REG_SHADOW2, shadow2_value(settings.cfg));
      for (int s = 0; s < SLOTS_PER_FRAME_MAX; s++) begin
        logic [31:0] row = '0;
        for (int y = 0; y < SYMBOLS_PER_SLOT; y++) row[2*y+:2] = settings.symbol_table[s][y];
        write_reg(REG_SYMTAB + 12'(4 * s), row);
      end
    endtask

    static function logic [31:0] shadow2_value(cm_epoch_cfg_t cfg);
      logic [31:0] value = '0;
      value[0] = cfg.track_en;
      value[SHADOW2_RESTART] = cfg.restart;
      value[5:4] = cfg.warm_sweeps;
      value[16:8] = cfg.refresh;
      value[31:24] = cfg.capture_thr;
      return value;
    endfunction

    function cm_model_epoch settings_epoch();
      cm_model_epoch epoch = new();
      epoch.cfg = settings.cfg;
      foreach (epoch.symbol_table[s, y]) epoch.symbol_table[s][y] = settings.symbol_table[s][y];
      return epoch;
    endfunction

    // Access phase against the next leading slot boundary
    function void cover_commit(longint unsigned access);
      int abs_slot = model.timing.abs_slot_at(access) + 1;
      cov_commit_offset = int'(longint'(access) - longint'(model.timing.slot_start(abs_slot)));
      cg_commit.sample();
    endfunction

    task request_commit();
      write_reg(REG_COMMIT, 32'h1);
    endtask

    task enable(bit on);
      write_reg(REG_CTRL, 32'(on) << CTRL_ENABLE);
    endtask

    // Static settings, shadow values committed ahead of the first frame, enable
    task bring_up();
      cm_model_epoch epoch;
      expect_read(REG_ID, ID_VALUE, 32'hFFFF_FFFF, "ID");
      expect_read(REG_BUILD, {15'h0, trx_build, 3'h0, 5'(n_ant_build / 4), 8'(n_ant_build)}, 32'hFFFF_FFFF, "BUILD");
      write_static();
      write_shadow();
      request_commit();
      enable(1'b1);
      epoch = settings_epoch();
      epoch.first_slot = -1000000;
      model.add_epoch(epoch);
    endtask

    // Frame pulse at the given cycle, timing aligned so that abs slot 0 starts
    // at the frame start
    task align_frame(longint unsigned pulse);
      pulse_gen.schedule(pulse);
      model.timing.align(pulse + settings.pulse_offset + PULSE_TO_FRAME, 0);
      wait_until(pulse + 1);
    endtask

    // -------------------------------------------------------------------------
    // TRAFFIC
    // -------------------------------------------------------------------------
    function logic [CPX_W-1:0] sample_value();
      if (settings.full_scale) begin
        logic [IQ_W-1:0] re = rng.chance(50) ? 16'sh7FFF : 16'sh8000;
        logic [IQ_W-1:0] im = rng.chance(50) ? 16'sh7FFF : 16'sh8000;
        return {im, re};
      end
      return rng.next();
    endfunction

    function int slot_in_frame(int abs_slot);
      int n = model.timing.slots_per_frame();
      return (((abs_slot - model.timing.abs_base) % n) + n) % n;
    endfunction

    // Plans every vector of one symbol at the contract rate. Vector i goes no
    // earlier than start + 4i - 4B and no later than start + 4i, so any window
    // of 4n cycles holds at most n + B vectors.
    function void plan_symbol(int abs_slot, int symbol, cm_ul_error_e error = UL_ERR_NONE, int error_at = -1);
      int n_sc = SUBCARRIERS_PER_PRB * settings.n_prb;
      int slot = slot_in_frame(abs_slot);
      int last_port = ul_driver.n_port_used - 1;
      longint unsigned start = model.timing.symbol_start(abs_slot, symbol) + settings.lead;
      longint unsigned previous = start - 1;
      int credit = 0;
      cm_model_epoch epoch = model.epoch_of(abs_slot);
      cov_symbol = epoch.symbol_table[slot][symbol];
      cg_symbol.sample();
      if (error != UL_ERR_NONE) begin
        cov_error = error;
        cg_error.sample();
      end

      for (int i = 0; i < n_sc; i++) begin
        cm_ul_vector vector = new();
        longint unsigned when = start + 4 * i;
        if (error == UL_ERR_SHORT_SYMBOL && i >= error_at) break;
        if (error == UL_ERR_OVERRATE && i >= error_at && i < error_at + settings.overrate_vectors) begin
          when = previous + 1;
        end else if (settings.bursts) begin
          if (credit == 0 && rng.chance(2)) credit = 4 * MODEL_BURST;
          if (credit > 0) begin
            longint unsigned early = start + 4 * i - longint'(credit);
            if (early < start) early = start;
            when = (early > previous) ? early : previous + 1;
            if (when > start + 4 * i) when = start + 4 * i;
            credit = (credit > 3) ? credit - 3 : 0;
          end
        end
        previous = when;
        vector.cycle = when;
        vector.tag.slot = SLOT_W'(slot);
        vector.tag.symbol = SYMBOL_W'(symbol);
        vector.tag.subcarrier = SUBCARRIER_W'(i);
        vector.tag.subband = SUBBAND_W'(model.subband_of(i, int'(epoch.cfg.n_subband)));
        vector.last = (i == n_sc - 1);
        foreach (vector.antenna[a]) vector.antenna[a] = sample_value();
        // every beat within W cycles of the port 0 beat, before or after it
        for (int p = 0; p < 4; p++) begin
          vector.port_tag[p] = vector.tag;
          vector.skew[p] = (p == 0) ? 0 : rng.range(-settings.skew_max, settings.skew_max);
        end
        if (i == error_at) begin
          vector.error = error;
          case (error)
            UL_ERR_TAG_MISMATCH: vector.port_tag[last_port].subband ^= 2'd1;
            UL_ERR_SUBCARRIER: foreach (vector.port_tag[p]) vector.port_tag[p].subcarrier = SUBCARRIER_W'(i + 1);
            UL_ERR_SUBBAND: foreach (vector.port_tag[p]) vector.port_tag[p].subband = vector.tag.subband + 2'd1;
            UL_ERR_SYMBOL: foreach (vector.port_tag[p]) vector.port_tag[p].symbol = vector.tag.symbol ^ 4'h1;
            UL_ERR_SLOT: foreach (vector.port_tag[p]) vector.port_tag[p].slot = vector.tag.slot ^ 5'h1;
            UL_ERR_MISSING_BEAT: vector.port_skip[last_port] = 1'b1;
            default: ;
          endcase
        end
        ul_driver.add_vector(vector);
      end
    endfunction

    // Consecutive symbols from a position
    function void plan_symbols(int abs_slot, int symbol, int count);
      for (int k = 0; k < count; k++) begin
        plan_symbol(abs_slot, symbol);
        symbol++;
        if (symbol == SYMBOLS_PER_SLOT) begin
          symbol = 0;
          abs_slot++;
        end
      end
    endfunction

    task drain();
      wait_cycles(20);
      while (ul_driver.pending() > 0) wait_cycles(64);
      wait_cycles(model.l_ul + 64);
      for (int i = 0; i < 40 && scoreboard.expected.size() > 0; i++) wait_cycles(64);
    endtask

    // -------------------------------------------------------------------------
    // CHECKS
    // -------------------------------------------------------------------------
    // Alarm counters against the events the model predicts
    task check_counters();
      logic [31:0] value;
      int alarm_of[EVENT_KINDS];
      model.events[EVENT_EGRESS_DROP] = scoreboard.egress_drops;
      alarm_of[EVENT_TAG] = ALARM_TAG;
      alarm_of[EVENT_UNDERRUN] = ALARM_UNDERRUN;
      alarm_of[EVENT_OVERRUN] = ALARM_OVERRUN;
      alarm_of[EVENT_SCHED_DROP] = ALARM_SCHED_DROP;
      alarm_of[EVENT_EGRESS_DROP] = ALARM_EGRESS_DROP;
      alarm_of[EVENT_PULSE_EARLY] = ALARM_PULSE_EARLY;
      alarm_of[EVENT_PULSE_LATE] = ALARM_PULSE_LATE;
      alarm_of[EVENT_PULSE_MISSING] = ALARM_PULSE_MISSING;
      alarm_of[EVENT_NO_BANK] = 5;
      alarm_of[EVENT_DEADLINE] = 6;
      alarm_of[EVENT_REPORT_DROP] = 10;
      alarm_of[EVENT_AXI_ERROR] = 11;
      for (int k = 0; k < EVENT_KINDS; k++) begin
        int want = (model.events[k] > 16'hFFFF) ? 16'hFFFF : model.events[k];
        read_reg(REG_ALARM_COUNT + 12'(4 * alarm_of[k]), value);
        counters_checked++;
        if (int'(value[15:0]) != want)
          fail($sformatf("ALARM_COUNT[%0d]: expected %0d events, read %0d", alarm_of[k], want, value[15:0]));
      end
      read_reg(REG_STATUS, value);
      for (int k = 0; k < EVENT_KINDS; k++) begin
        if (value[alarm_of[k]] != (model.events[k] != 0))
          fail($sformatf("STATUS bit %0d reads %0b, expected %0b", alarm_of[k], value[alarm_of[k]], model.events[k] != 0
               ));
      end
    endtask

    task expect_read(logic [11:0] addr, logic [31:0] want, logic [31:0] mask, string what);
      logic [31:0] value;
      read_reg(addr, value);
      if ((value & mask) !== (want & mask))
        fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, value, want, mask));
    endtask

    function bit report(string test_name);
      bit pass;
      pass = scoreboard.final_check(test_name);
      if (failures != 0) pass = 1'b0;
      if (beam_monitor.hold_errors != 0 || axi.protocol_errors != 0) pass = 1'b0;
      $display("%s: UL beats taken %0d, lost %0d; vectors formed %0d, passed %0d, combined %0d, sounding %0d",
               test_name, ul_monitor.beats, ul_monitor.beats_lost, model.formed, model.passed, model.combined,
               model.sounding);
      $display("%s: events tag %0d underrun %0d overrun %0d sched_drop %0d egress_drop %0d, counters checked %0d",
               test_name, model.events[EVENT_TAG], model.events[EVENT_UNDERRUN], model.events[EVENT_OVERRUN],
               model.events[EVENT_SCHED_DROP], model.events[EVENT_EGRESS_DROP], counters_checked);
      $display("%s: beam stall cycles %0d, beats predicted late %0d, AXI bursts %0d, failures %0d", test_name,
               beam_monitor.stall_cycles, model.late, axi.bursts_done, failures);
      foreach (scoreboard.cases[i]) $display("CASE %s: %s", test_name, scoreboard.cases[i]);
      return pass;
    endfunction
  endclass

endpackage
