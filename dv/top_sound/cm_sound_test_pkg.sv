// Sounding-to-weights tests of the top level.
package cm_sound_test_pkg;
  import cm_pkg::*;
  import cm_jacobi_model_pkg::*;
  import cm_model_pkg::*;
  import cm_tb_pkg::*;
  import cm_tb_test_pkg::*;
  import cm_sound_pkg::*;

  // Averaging pass starts, which place the reset stimulus of the reset tests
  longint unsigned observed_avg_start[$];

  // Job boundaries seen through probes of the testbench: averaging starts,
  // weight writes, write-back starts and write-back ends. The cycle test
  // measures jobs with them and the write-back reset test places its reset.
  longint unsigned probe_avg_start[$];
  longint unsigned probe_weight_write[$];
  longint unsigned probe_wback_start[$];
  longint unsigned probe_wback_done[$];
  longint unsigned probe_avg_done[$];
  longint unsigned probe_restart[$];

  // Published position events: UL slot starts, realignments, the falls of
  // both valid flags, and every event of either direction seen without the
  // valid flag of its direction
  longint unsigned probe_ul_slot_start[$];
  longint unsigned probe_realign[$];
  longint unsigned probe_event_invalid[$];
  longint unsigned probe_ul_valid_fall[$];  // first cycle with the valid flag low again
  longint unsigned probe_dl_valid_fall[$];

  localparam int FULL_SCALE = 32767;
  localparam int REPORT_LAG = 64;  // last weight write to the address phase of the job's report
  localparam int REPORT_BEATS_LAG = 64;  // address phase to the header beat
  localparam int WATCH_FAILURE_LIMIT = 4;  // later reports are shifted, so their failures say nothing new
  localparam int ALARM_NO_BANK = 5;
  localparam int ALARM_DEADLINE = 6;
  localparam logic [11:0] REG_SUPERSEDED = 12'h0A4;  // count of superseded weight sets
  localparam int DISABLED_WATCH = 64;  // cycles of a disable in which no port may take a beat
  localparam int SOFT_RESET_LIMIT = 4000;  // cycles an idle block may take to end a soft reset
  localparam int HEADER_WARM = 51;
  localparam int HEADER_TRACK_LOSS = 52;
  localparam real TWO_PI = 6.283185307179586;
  localparam longint unsigned EDGE_LATE_CUT = 2000;  // late frame start after the first one

  // What the memory behind the report port does across a hardware reset
  typedef enum int {
    OWED_IN_RESET,  // owes a response and raises it in the first cycle of the reset
    OWED_AFTER,  // owes a response and raises it in the first cycle after the internal reset
    OWED_LATE,  // owes a response and raises it inside the first burst after the reset
    MEMORY_RESET  // is reset with the block in the middle of a burst
  } cm_port_reset_e;

  typedef enum int {
    CHANNEL_LOW_RANK,
    CHANNEL_REPEATED,
    CHANNEL_FULL_SCALE
  } cm_sound_channel_e;

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  class cm_sound_env extends cm_tb_env;
    cm_sound_model sound;
    cm_sound_channel_e channel = CHANNEL_LOW_RANK;
    int users;
    real user_step_db = 2.0;  // power step between users
    real noise_margin_db;  // weakest user above the noise, per antenna
    real level = 0.12;  // rms of an antenna sample against full scale
    real h_re[SUBBAND_MAX][][];  // [subband][user][antenna]
    real h_im[SUBBAND_MAX][][];
    bit silent[SUBBAND_MAX];  // subbands that sound with zero samples
    int run_index[SUBBAND_MAX];  // vector count inside the occasion, for the repeated channel
    int generation;  // bumped by every reset, ends stale activation processes
    bit data_slot[int];  // slots with a planned data symbol 0
    bit realigned;
    bit reports_visible = 1'b1;  // every report of the model reaches the AXI4 port
    bit check_delivery;  // every planned sounding vector must reach the covariance store
    int planned[int];  // sounding vectors planned, per absolute slot
    cm_ul_error_e inject[int];  // errors of the next sounding symbol, by vector index
    longint unsigned soft_reset_access;  // access phase of the last soft-reset write
    longint unsigned run_hold;  // occasions are run no earlier, once a realignment is known to the model
    int checks;
    int reports_watched;  // report headers already compared as they were written
    int watch_failures;
    int report_overdue = -1;  // the report already found missing at the end of its window
    string dump_path;

    function new(virtual cm_sys_if sys, virtual cm_ul_if ul, virtual cm_beam_if beam, virtual cm_apb_if apb_if,
                 virtual cm_axi_wr_if axi_if, int n_ant_build, longint unsigned seed);
      super.new(sys, ul, beam, apb_if, axi_if, n_ant_build, seed);
      sound = new(n_ant_build, model.timing);
      model.sounding_sink = sound;
      users = n_ant_build / 4;
      // array gain lifts the weakest user about 10 log10(N) dB over the noise
      // eigenvalues, so this leaves a gap of a few dB at eigenvalue L
      noise_margin_db = 8.0 - 10.0 * $log10(real'(n_ant_build));
      ring_slots = 64;
      settings.n_prb = PRB_MIN;
      settings.cfg.k_forget = 4'd0;
      // random data through unit-norm weights: this shift keeps most beams out of saturation
      settings.cfg.out_shift = (n_ant_build == 64) ? 3'd7 : 3'd6;
      foreach (silent[s]) silent[s] = 1'b0;
    endfunction

    // -------------------------------------------------------------------------
    // CHANNEL
    // -------------------------------------------------------------------------
    function real gauss();
      real u1 = (real'(rng.next()) + 1.0) / 4294967297.0;
      real u2 = real'(rng.next()) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
    endfunction

    // Low-rank channel: users of falling power, complex Gaussian columns
    function void new_channel();
      for (int s = 0; s < SUBBAND_MAX; s++) begin
        h_re[s] = new[users];
        h_im[s] = new[users];
        for (int u = 0; u < users; u++) begin
          real gain = $pow(10.0, -user_step_db * u / 20.0) / $sqrt(2.0 * users);
          h_re[s][u] = new[n_ant_build];
          h_im[s][u] = new[n_ant_build];
          for (int a = 0; a < n_ant_build; a++) begin
            h_re[s][u][a] = gauss() * gain;
            h_im[s][u][a] = gauss() * gain;
          end
        end
      end
    endfunction

    static function logic [IQ_W-1:0] quantize(real value);
      longint rounded = longint'($floor(value + 0.5));
      if (rounded > FULL_SCALE) rounded = FULL_SCALE;
      if (rounded < -FULL_SCALE - 1) rounded = -FULL_SCALE - 1;
      return IQ_W'(rounded);
    endfunction

    // Two equal eigenvalues from orthogonal integer patterns, and a third 6 dB
    // below them, so only the projector onto the pair is defined
    function void repeated_sample(int subband, output logic [CPX_W-1:0] antenna[64]);
      int t = run_index[subband];
      int s2 = (t % 2 == 0) ? 1 : -1;
      int s3 = ((t / 2) % 2 == 0) ? 1 : -1;
      int amplitude = 8192;
      foreach (antenna[a]) begin
        int value = 0;
        if (a < 8) value = amplitude * (1 + (((a % 2) == 0) ? s2 : -s2));
        else if (a < 16) value = amplitude / 2 * s3;
        antenna[a] = (a < model.n_ant()) ? {IQ_W'(value), IQ_W'(value)} : '0;
      end
    endfunction

    function void channel_sample(int subband, output logic [CPX_W-1:0] antenna[64]);
      real x_re[];
      real x_im[];
      real noise_db = -user_step_db * (users - 1) - noise_margin_db;
      real noise = level * FULL_SCALE * $pow(10.0, noise_db / 20.0) / $sqrt(2.0 * users);
      foreach (antenna[a]) antenna[a] = '0;
      if (silent[subband]) return;
      if (channel == CHANNEL_REPEATED) begin
        repeated_sample(subband, antenna);
        return;
      end
      x_re = new[users];
      x_im = new[users];
      foreach (x_re[u]) begin
        x_re[u] = rng.chance(50) ? 1.0 : -1.0;
        x_im[u] = rng.chance(50) ? 1.0 : -1.0;
      end
      for (int a = 0; a < model.n_ant(); a++) begin
        real y_re = noise * gauss();
        real y_im = noise * gauss();
        for (int u = 0; u < users; u++) begin
          y_re += level * FULL_SCALE * (h_re[subband][u][a] * x_re[u] - h_im[subband][u][a] * x_im[u]);
          y_im += level * FULL_SCALE * (h_re[subband][u][a] * x_im[u] + h_im[subband][u][a] * x_re[u]);
        end
        if (channel == CHANNEL_FULL_SCALE) begin
          y_re = (y_re >= 0.0) ? 1.0e6 : -1.0e6;
          y_im = (y_im >= 0.0) ? 1.0e6 : -1.0e6;
        end
        antenna[a] = {quantize(y_im), quantize(y_re)};
      end
    endfunction

    // -------------------------------------------------------------------------
    // SOUNDING STIMULUS
    // -------------------------------------------------------------------------
    // One sounding symbol at the contract rate, with the bursts of the plain
    // symbols and the errors of `inject`, which is then cleared. The model's
    // occasion takes its vectors from the ingress model, not from here.
    function void plan_sound_symbol(int abs_slot, int symbol);
      int n_sc = SUBCARRIERS_PER_PRB * settings.n_prb;
      int slot = slot_in_frame(abs_slot);
      cm_model_epoch epoch = model.epoch_of(abs_slot);
      longint unsigned start = model.timing.symbol_start(abs_slot, symbol) + settings.lead;
      longint unsigned previous = start - 1;
      int credit = 0;
      int skew_low;
      int overrate_left = 0;
      if (epoch.symbol_table[slot][symbol] != SYM_UL_SOUND)
        fail($sformatf("slot %0d symbol %0d is not a sounding symbol in its epoch", abs_slot, symbol));
      foreach (run_index[s]) run_index[s] = 0;
      cov_symbol = SYM_UL_SOUND;
      cg_symbol.sample();
      foreach (inject[i]) begin
        cov_error = inject[i];
        cg_error.sample();
      end
      for (int i = 0; i < n_sc; i++) begin
        cm_ul_vector vector = new();
        longint unsigned when = start + 4 * i;
        int subband = model.subband_of(i, int'(epoch.cfg.n_subband));
        cm_ul_error_e error = inject.exists(i) ? inject[i] : UL_ERR_NONE;
        if (error == UL_ERR_SHORT_SYMBOL) break;
        if (error == UL_ERR_OVERRATE) overrate_left = settings.overrate_vectors;
        if (overrate_left > 0) begin
          when = previous + 1;
          overrate_left--;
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
        vector.tag.subband = SUBBAND_W'(subband);
        vector.last = (i == n_sc - 1);
        channel_sample(subband, vector.antenna);
        run_index[subband]++;
        skew_low = -rng.range(0, settings.skew_max);
        for (int p = 0; p < 4; p++) begin
          vector.port_tag[p] = vector.tag;
          vector.skew[p] = (p == 0) ? 0 : skew_low + rng.range(0, settings.skew_max);
        end
        if (error != UL_ERR_NONE) inject_error(vector, error);
        ul_driver.add_vector(vector);
        if (planned.exists(abs_slot)) planned[abs_slot]++;
        else planned[abs_slot] = 1;
      end
      inject.delete();
    endfunction

    // The corruptions of the uplink error tests, on one vector
    function void inject_error(cm_ul_vector vector, cm_ul_error_e error);
      int last_port = ul_driver.n_port_used - 1;
      vector.error = error;
      case (error)
        UL_ERR_TAG_MISMATCH: vector.port_tag[last_port].subband ^= 2'd1;
        UL_ERR_SUBCARRIER: foreach (vector.port_tag[p]) vector.port_tag[p].subcarrier = vector.tag.subcarrier + 1'b1;
        UL_ERR_SUBBAND: foreach (vector.port_tag[p]) vector.port_tag[p].subband = vector.tag.subband + 2'd1;
        UL_ERR_SYMBOL: foreach (vector.port_tag[p]) vector.port_tag[p].symbol = vector.tag.symbol ^ 4'h1;
        UL_ERR_SLOT: foreach (vector.port_tag[p]) vector.port_tag[p].slot = vector.tag.slot ^ 5'h1;
        UL_ERR_MISSING_BEAT: vector.port_skip[last_port] = 1'b1;
        default: ;
      endcase
    endfunction

    function void plan_data(int abs_slot, int symbol);
      plan_symbol(abs_slot, symbol);
      if (symbol == 0) data_slot[abs_slot] = 1'b1;
    endfunction

    // Marks the symbols as sounding in the table written at bring-up
    function void sounding_at(int slot, int symbol);
      settings.symbol_table[slot][symbol] = SYM_UL_SOUND;
    endfunction

    // -------------------------------------------------------------------------
    // ACTIVATION
    // -------------------------------------------------------------------------
    task wait_for_slot(int abs_slot);
      while (sys.cycle < model.timing.slot_start(abs_slot)) @(posedge sys.clk);
    endtask

    // Runs the occasion once it has closed and makes its set live in the
    // chain model at the first cycle of its go-live slot
    task activate(int abs_slot);
      int my_generation = generation;
      cm_sound_occasion occasion;
      cm_sound_set set;
      longint unsigned close;
      wait_for_slot(abs_slot + 1);
      close = sys.cycle + SOUND_CLOSE_GUARD;
      wait_until(close + 16);
      if (run_hold > sys.cycle) wait_until(run_hold);
      if (generation != my_generation) return;
      occasion = sound.take_occasion(abs_slot);
      if (occasion == null && sound.abandoned_slot(abs_slot)) begin
        $display("model: the occasion of slot %0d was abandoned by a soft reset", abs_slot);
        return;
      end
      if (occasion == null) begin
        fail($sformatf("the model has no occasion in slot %0d", abs_slot));
        return;
      end
      if (check_delivery) begin
        int wanted = planned.exists(abs_slot) ? planned[abs_slot] : 0;
        checks++;
        if (wanted != occasion.vectors.sum())
          fail($sformatf(
               "stimulus: %0d of the %0d sounding vectors planned in slot %0d reached the covariance store in the model",
               occasion.vectors.sum(),
               wanted,
               abs_slot
               ));
      end
      set = sound.run_occasion(occasion, close);
      $display("model: %s", set.describe());
      if (set.live_slot < 0) return;
      // a clear event that turns up later may run the set again and move it
      while (set.live_slot >= 0 && sys.cycle < model.timing.slot_start(set.live_slot)) @(posedge sys.clk);
      if (generation != my_generation || set.abandoned || set.live_slot < 0) return;
      sound.inject(model.weights, set);
      $display("model: set of occasion %0d live from slot %0d, cycle %0d", set.occasion, set.live_slot,
               model.timing.slot_start(set.live_slot));
      if (data_slot.exists(set.live_slot)) check_first_beam(set);
    endtask

    // The first beam beat built from the new set is subcarrier 0 of symbol 0
    // of the go-live slot. Its port 0 beat is planned at the symbol start
    // plus the lead, so it must be presented exactly L_UL later. The
    // scoreboard compares its data with the new weights.
    task check_first_beam(cm_sound_set set);
      cm_tag_t tag = '0;
      longint unsigned due = model.timing.symbol_start(set.live_slot, 0) + settings.lead + model.l_ul;
      tag.slot = SLOT_W'(slot_in_frame(set.live_slot));
      wait_until(due);
      checks++;
      if (beam_monitor.vif.tvalid !== 1'b1 || beam_monitor.vif.tuser !== tag)
        fail($sformatf(
             "first beam of occasion %0d: expected slot %0d symbol 0 subcarrier 0 presented in cycle %0d, seen tvalid %b tuser %h",
             set.occasion,
             tag.slot,
             due,
             beam_monitor.vif.tvalid,
             beam_monitor.vif.tuser
             ));
      else $display("first beam of occasion %0d presented in cycle %0d as the model predicts", set.occasion, due);
    endtask

    function void start_activation(int abs_slot);
      fork
        activate(abs_slot);
      join_none
    endfunction

    // -------------------------------------------------------------------------
    // RESETS
    // -------------------------------------------------------------------------
    // Soft reset with its access phase in the next cycles, or in cycle `at`,
    // then wait for the bit to clear. The ingress model loses what is in
    // flight and follows the port again once tready has fallen.
    task soft_reset(longint unsigned at = 0, longint unsigned limit = 0);
      logic [31:0] value;
      logic error;
      int guard = 0;
      longint unsigned begun;
      if (at == 0) write_reg(REG_CTRL, 32'h3);
      else begin
        apb.write_at(at, REG_CTRL, 32'h3, error);
        if (error || apb.last_access != at)
          fail($sformatf("soft reset access in cycle %0d, error %b, wanted cycle %0d", apb.last_access, error, at));
      end
      soft_reset_access = apb.last_access;
      generation++;
      ul_monitor.enabled = 1'b0;
      model.reset();
      cut(soft_reset_access, soft_reset_access + 2);
      sound.soft_reset(soft_reset_access + 1);
      while (ul_driver.vif.tready[0] !== 1'b0 && guard++ < 100) @(posedge sys.clk);
      if (guard >= 100) fail("tready did not fall in soft reset");
      model.reset();
      ul_monitor.enabled = 1'b1;
      begun = sys.cycle;
      do read_reg(REG_CTRL, value); while (value[CTRL_SOFT_RESET] && (limit == 0 || sys.cycle < begun + limit));
      if (value[CTRL_SOFT_RESET]) begin
        fail($sformatf("soft reset from cycle %0d still running at cycle %0d", soft_reset_access + 1, sys.cycle));
        return;
      end
      $display("soft reset done at cycle %0d", sys.cycle);
    endtask

    // CTRL.ENABLE cleared in the next cycles, or with its access phase in
    // cycle `at`. The block flushes from the cycle after the access phase as
    // at a soft reset, and no UL port may take a beat while it is disabled.
    // Beats still planned are dropped.
    task disable_flush(output longint unsigned access, input longint unsigned at = 0);
      int ready_cycles = 0;
      logic error;
      if (at == 0) write_reg(REG_CTRL, 32'h0);
      else begin
        apb.write_at(at, REG_CTRL, 32'h0, error);
        if (error || apb.last_access != at)
          fail($sformatf("disable access in cycle %0d, error %b, wanted cycle %0d", apb.last_access, error, at));
      end
      access = apb.last_access;
      generation++;
      ul_monitor.enabled = 1'b0;
      model.reset();
      cut(access, access + 2);
      sound.disable_flush(access + 1);
      ul_driver.flush();
      wait_until(access + 2);
      repeat (DISABLED_WATCH) begin
        @(posedge sys.clk);
        foreach (ul_driver.vif.tready[p]) if (ul_driver.vif.tready[p] !== 1'b0) ready_cycles++;
      end
      checks++;
      if (ready_cycles != 0)
        fail($sformatf("UL tready high in %0d port cycles of the disable from cycle %0d", ready_cycles, access + 2));
      model.reset();
      $display("block disabled, access phase in cycle %0d", access);
    endtask

    // Hardware reset in the middle of a run. The models restart from the
    // release, and the report ring starts again at its base.
    task reset_mid_run();
      generation++;
      ul_monitor.enabled = 1'b0;
      hardware_reset(8);
      model.last_commit_valid = 1'b0;
      model.timing.aligned = 1'b0;
      sound.hardware_reset(sys.cycle);
      axi.headers.delete();
      axi.burst_addresses.delete();
      axi.address_cycles.delete();
      model.clear_counts();
      wait_cycles(4);
    endtask

    // Hardware reset of `length` cycles, called two cycles before the first
    // cycle with rst_n low. The release takes two edges, so the internal
    // reset covers the cycles with rst_n low and the two after them. In each
    // of those cycles a UL beat, an APB access phase and any owed response
    // are offered, and no ready may be high. In the first cycle after the
    // internal reset (`released`) bready and pready must still be low and the
    // disabled block takes no beat.
    task reset_report_port(int length, cm_port_reset_e mode, logic [1:0] owed_resp, output longint unsigned first,
                           output longint unsigned released);
      logic [31:0] value;
      logic error;
      int accesses = apb.accesses;
      int responses = axi.response_cycles.size();
      string seen = "";
      string missing = "";

      generation++;
      ul_monitor.enabled = 1'b0;
      ul_driver.flush();
      first = sys.cycle + 2;
      released = first + length + 2;
      ul_driver.offer_from = first;
      ul_driver.offer_until = released;
      fork
        apb.access(1'b0, REG_RING_WR_PTR, 32'h0, 4'h0, value, error, 1'b1);
      join_none

      // rst_n falls after the next edge
      @(posedge sys.clk);
      sys.rst_n <= 1'b0;
      if (mode == OWED_IN_RESET) axi.present_owed(owed_resp);
      if (mode == MEMORY_RESET) axi.reset_request = 1'b1;
      cov_reset_kind = 2;
      cg_reset.sample();

      while (sys.cycle < released) begin
        bit internal;
        @(posedge sys.clk);
        internal = sys.cycle < released;
        for (int p = 0; p < ul_driver.n_port; p++) begin
          if (ul_driver.vif.tvalid[p] !== 1'b1) missing = {missing, $sformatf(" s_ul_tvalid[%0d] in %0d", p, sys.cycle)};
          if (ul_driver.vif.tready[p] !== 1'b0) seen = {seen, $sformatf(" s_ul_tready[%0d] in %0d", p, sys.cycle)};
        end
        if (apb.vif.psel !== 1'b1 || apb.vif.penable !== 1'b1)
          missing = {missing, $sformatf(" APB access phase in %0d", sys.cycle)};
        if (apb.vif.pready !== 1'b0) seen = {seen, $sformatf(" apb_pready in %0d", sys.cycle)};
        if (axi.vif.bready !== 1'b0) seen = {seen, $sformatf(" m_axi_bready in %0d", sys.cycle)};
        if (internal) begin
          if (mode == OWED_IN_RESET && axi.vif.bvalid !== 1'b1 && axi.response_cycles.size() == responses)
            missing = {missing, $sformatf(" m_axi_bvalid in %0d", sys.cycle)};
          if (axi.vif.awvalid !== 1'b0 || axi.vif.wvalid !== 1'b0)
            seen = {seen, $sformatf(" awvalid or wvalid in %0d", sys.cycle)};
        end
        if (sys.cycle == first + length - 1) sys.rst_n <= 1'b1;
        if (sys.cycle == released - 1 && mode == OWED_AFTER) axi.present_owed(owed_resp);
      end
      checks += 2;
      if (missing != "") fail($sformatf("no transfer offered during the reset:%s", missing));
      if (seen != "") fail($sformatf("ready high in reset or in the first cycle after it:%s", seen));

      // the access held across the reset completes once pready rises
      while (apb.accesses == accesses && sys.cycle < released + 64) @(posedge sys.clk);
      checks++;
      if (apb.accesses == accesses) fail("the APB access held across the reset never completed");
      else if (apb.last_access != released + 1 || error !== 1'b0 || value[15:0] !== 16'h0)
        fail($sformatf(
             "RING_WR_PTR read held across the reset: access phase ended in %0d, error %b, value %h; expected %0d, 0, 0",
             apb.last_access,
             error,
             value,
             released + 1
             ));
      foreach (axi.response_cycles[i]) begin
        checks++;
        if (axi.response_cycles[i] >= first && axi.response_cycles[i] <= released)
          fail($sformatf("write response taken in cycle %0d, in reset or in the first cycle after it",
                         axi.response_cycles[i]));
      end

      model.reset();
      model.weights.reset();
      model.epochs.delete();
      model.last_commit_valid = 1'b0;
      model.timing.aligned = 1'b0;
      sound.hardware_reset(first);
      cut(first, first);
      model.clear_counts();
      $display("hardware reset from cycle %0d for %0d cycles, internal reset released for cycle %0d", first, length,
               released);
    endtask

    // -------------------------------------------------------------------------
    // CHECKS
    // -------------------------------------------------------------------------
    // Report i since the ring was last set up lies in slot i mod RING_SIZE,
    // and RING_WR_PTR has advanced once for each of them
    task check_ring();
      cm_sound_job_result jobs[$];
      cm_sound_set owners[$];
      expected_reports(jobs, owners);
      checks++;
      if (axi.burst_addresses.size() != jobs.size())
        fail($sformatf("%0d reports in the ring, the model expects %0d", axi.burst_addresses.size(), jobs.size()));
      foreach (axi.burst_addresses[i]) begin
        logic [31:0] want = ring_base + 32'(512 * (i % ring_slots));
        checks++;
        if (axi.burst_addresses[i] != want)
          fail($sformatf("report %0d written at %h, its slot is at %h", i, axi.burst_addresses[i], want));
      end
      checks++;
      expect_read(REG_RING_WR_PTR, 32'(jobs.size() % ring_slots), 32'hFFFF, "RING_WR_PTR after the reports");
    endtask

    // The report of a job leaves after its last weight write, or once a
    // closed port opens, so the address phase of a set's last report times
    // the set completion at the port
    function void check_set_timing();
      cm_sound_job_result jobs[$];
      cm_sound_set owners[$];
      expected_reports(jobs, owners);
      if (!reports_visible) begin
        $display("set completion is not timed, because the ring drops reports");
      end else if (axi.address_cycles.size() != jobs.size()) begin
        fail($sformatf("%0d report bursts started, the model expects %0d", axi.address_cycles.size(), jobs.size()));
      end else begin
        foreach (jobs[i]) begin
          cm_sound_set set = owners[i];
          longint unsigned seen = axi.address_cycles[i];
          if (i + 1 < jobs.size() && owners[i+1] == set) continue;
          if (set.abandoned) continue;
          checks++;
          $display("set of occasion %0d: last report address in cycle %0d, model window [%0d, %0d]", set.occasion,
                   seen, jobs[i].report_early, jobs[i].report_late + REPORT_LAG);
          if (seen < jobs[i].report_early || seen > jobs[i].report_late + REPORT_LAG)
            fail($sformatf(
                 "set of occasion %0d: last report address in cycle %0d, outside the model's window [%0d, %0d]",
                 set.occasion,
                 seen,
                 jobs[i].report_early,
                 jobs[i].report_late + REPORT_LAG
                 ));
        end
      end
      foreach (sound.errors[i]) fail($sformatf("model: %s", sound.errors[i]));
    endfunction

    // Each report as its header is written: the occasion, subband and job
    // fields against the model's next report, and its address phase against
    // the model's window for that job. The frame and slot fields are left to
    // check_reports.
    task watch_reports();
      forever begin
        @(posedge sys.clk);
        if (watch_failures >= WATCH_FAILURE_LIMIT) continue;
        while (axi.headers.size() > reports_watched && watch_failures < WATCH_FAILURE_LIMIT) begin
          check_report_now(reports_watched);
          reports_watched++;
        end
        if (sys.cycle % 64 == 0) check_report_due(reports_watched);
      end
    endtask

    // The next report must have been written once its window has passed. It
    // is named once, and its header is still compared when it comes.
    function void check_report_due(int index);
      cm_sound_job_result jobs[$];
      cm_sound_set owners[$];
      if (index == report_overdue) return;
      expected_reports(jobs, owners);
      if (index >= jobs.size() || owners[index].abandoned) return;
      if (sys.cycle <= jobs[index].report_late + REPORT_LAG + REPORT_BEATS_LAG) return;
      report_overdue = index;
      watch_failures++;
      fail($sformatf(
           "report %0d (occasion %0d subband %0d) not written by cycle %0d, the model's window is [%0d, %0d] (%s)",
           index,
           jobs[index].abs_slot,
           jobs[index].subband,
           sys.cycle,
           jobs[index].report_early,
           jobs[index].report_late + REPORT_LAG,
           owners[index].describe()
           ));
    endfunction

    function void check_report_now(int index);
      cm_sound_job_result jobs[$];
      cm_sound_set owners[$];
      logic [63:0] header = axi.headers[index];
      logic [63:0] want = '0;
      logic [63:0] mask = '0;
      longint unsigned seen = axi.address_cycles[index];
      expected_reports(jobs, owners);
      checks++;
      if (index >= jobs.size()) begin
        watch_failures++;
        fail($sformatf(
             "report %0d (occasion %0d subband %0d) address in cycle %0d, the model expects no report yet",
             index,
             header[15:0],
             header[33:32],
             seen
             ));
        return;
      end
      want[15:0] = 16'(jobs[index].abs_slot);
      want[33:32] = 2'(jobs[index].subband);
      want[39:36] = 4'(jobs[index].sweeps);
      want[47:40] = 8'(jobs[index].shift);
      want[48] = jobs[index].no_energy;
      want[49] = jobs[index].restart;
      want[HEADER_WARM] = jobs[index].warm;
      want[HEADER_TRACK_LOSS] = jobs[index].loss;
      mask[15:0] = '1;
      mask[49:32] = '1;
      mask[HEADER_TRACK_LOSS:HEADER_WARM] = '1;
      if ((header & mask) != want) begin
        watch_failures++;
        fail($sformatf(
             "report %0d: occasion %0d subband %0d sweeps %0d shift %0d warm %0b loss %0b, the model expects occasion %0d subband %0d sweeps %0d shift %0d warm %0b loss %0b (%s)",
             index,
             header[15:0],
             header[33:32],
             header[39:36],
             header[47:40],
             header[HEADER_WARM],
             header[HEADER_TRACK_LOSS],
             jobs[index].abs_slot,
             jobs[index].subband,
             jobs[index].sweeps,
             jobs[index].shift,
             jobs[index].warm,
             jobs[index].loss,
             owners[index].describe()
             ));
        return;
      end
      if (owners[index].abandoned) return;
      checks++;
      if (seen < jobs[index].report_early || seen > jobs[index].report_late + REPORT_LAG) begin
        watch_failures++;
        fail($sformatf(
             "report %0d (occasion %0d subband %0d): address in cycle %0d, outside the model's window [%0d, %0d]",
             index,
             jobs[index].abs_slot,
             jobs[index].subband,
             seen,
             jobs[index].report_early,
             jobs[index].report_late + REPORT_LAG
             ));
      end
    endfunction

    // Deadline and no_bank counters read now, against what the model says
    // must and may have happened before the access phase
    task check_alarm_counts(string where);
      logic [31:0] deadline_count;
      logic [31:0] no_bank_count;
      longint unsigned deadline_access;
      int deadline_min;
      int deadline_max;
      int no_bank_min;
      int no_bank_max;
      int deadline_seen;
      int no_bank_seen;
      read_reg(REG_ALARM_COUNT + 12'(4 * ALARM_DEADLINE), deadline_count);
      deadline_access = apb.last_access;
      read_reg(REG_ALARM_COUNT + 12'(4 * ALARM_NO_BANK), no_bank_count);
      deadline_seen = int'(deadline_count[15:0]);
      no_bank_seen  = int'(no_bank_count[15:0]);
      sound.alarm_bounds(deadline_access, deadline_min, deadline_max, no_bank_min, no_bank_max);
      checks++;
      if (deadline_seen < deadline_min || deadline_seen > deadline_max)
        fail($sformatf(
             "%s: ALARM_COUNT deadline reads %0d in cycle %0d, the model expects %0d to %0d",
             where,
             deadline_seen,
             deadline_access,
             deadline_min,
             deadline_max
             ));
      sound.alarm_bounds(apb.last_access, deadline_min, deadline_max, no_bank_min, no_bank_max);
      checks++;
      if (no_bank_seen < no_bank_min || no_bank_seen > no_bank_max)
        fail($sformatf(
             "%s: ALARM_COUNT no_bank reads %0d in cycle %0d, the model expects %0d to %0d",
             where,
             no_bank_seen,
             apb.last_access,
             no_bank_min,
             no_bank_max
             ));
    endtask

    function logic [63:0] memory_beat(longint unsigned addr);
      logic [63:0] beat;
      beat[31:0]  = axi.read_word(addr);
      beat[63:32] = axi.read_word(addr + 4);
      return beat;
    endfunction

    // Jobs in report order, with the set each belongs to
    function void expected_reports(output cm_sound_job_result jobs[$], output cm_sound_set owners[$]);
      jobs.delete();
      owners.delete();
      foreach (sound.sets[i]) begin
        for (int j = 0; j < sound.sets[i].reports(); j++) begin
          jobs.push_back(sound.sets[i].jobs[j]);
          owners.push_back(sound.sets[i]);
        end
      end
    endfunction

    // Every report header and eigenvalue against the model
    function void check_reports();
      cm_sound_job_result jobs[$];
      cm_sound_set owners[$];
      int half = n_ant_build / 2;
      expected_reports(jobs, owners);
      if (axi.headers.size() != jobs.size())
        fail($sformatf("%0d reports written, the model expects %0d", axi.headers.size(), jobs.size()));
      for (int i = 0; i < jobs.size() && i < axi.headers.size(); i++) begin
        logic [63:0] header = axi.headers[i];
        logic [63:0] want = '0;
        int frame = 0;
        int eig_errors = 0;
        int abs_offset = jobs[i].abs_slot - model.timing.abs_base;
        want[15:0] = 16'(jobs[i].abs_slot);
        want[20:16] = 5'(slot_in_frame(jobs[i].abs_slot));
        frame = (abs_offset >= 0) ? abs_offset / model.timing.slots_per_frame() : 0;
        want[31:22] = 10'(frame);
        want[33:32] = 2'(jobs[i].subband);
        want[39:36] = 4'(jobs[i].sweeps);
        want[47:40] = 8'(jobs[i].shift);
        want[48] = jobs[i].no_energy;
        want[49] = jobs[i].restart;
        want[HEADER_WARM] = jobs[i].warm;
        want[HEADER_TRACK_LOSS] = jobs[i].loss;
        checks++;
        // frame and slot fields are not predicted across a realignment
        if (realigned ? ({header[63:32], header[15:0]} != {want[63:32], want[15:0]}) : (header != want))
          fail($sformatf(
               "report %0d (%s): header %h, expected %h (no_energy %0b restart %0b shift %0d)",
               i,
               jobs[i].describe(),
               header,
               want,
               jobs[i].no_energy,
               jobs[i].restart,
               jobs[i].shift
               ));
        for (int k = 1; k <= half; k++) begin
          logic [63:0] beat = memory_beat(longint'(axi.burst_addresses[i]) + 8 * k);
          logic [63:0] expected_beat = {jobs[i].eigenvalues[2*k-1], jobs[i].eigenvalues[2*k-2]};
          checks++;
          if (beat !== expected_beat) begin
            eig_errors++;
            if (eig_errors <= 2)
              fail($sformatf(
                   "report %0d (occasion %0d subband %0d) eigenvalues %0d and %0d: %h, expected %h",
                   i,
                   jobs[i].abs_slot,
                   jobs[i].subband,
                   2 * k - 2,
                   2 * k - 1,
                   beat,
                   expected_beat
                   ));
          end
        end
      end
    endfunction

    // Samples, AVG, reported eigenvalues and weights of every job for the NumPy check
    function void write_dump();
      cm_sound_job_result jobs[$];
      cm_sound_set owners[$];
      int fd;
      int n = n_ant_build;
      if (dump_path == "") return;
      fd = $fopen(dump_path, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s", dump_path));
        return;
      end
      expected_reports(jobs, owners);
      foreach (jobs[i]) begin
        cm_sound_job_result job = jobs[i];
        cm_sound_occasion occasion = owners[i].source;
        int beams = int'(occasion.cfg.n_beam);
        $fdisplay(fd, "job %0d %0d", job.abs_slot, job.subband);
        $fdisplay(fd, "n %0d", n);
        $fdisplay(fd, "l %0d", beams);
        $fdisplay(fd, "k %0d", int'(occasion.cfg.k_forget));
        $fdisplay(fd, "restart %0d", job.restart);
        $fdisplay(fd, "no_energy %0d", job.no_energy);
        $fdisplay(fd, "shift %0d", job.shift);
        $fdisplay(fd, "samples %0d", occasion.samples[job.subband].size());
        foreach (occasion.samples[job.subband][v]) begin
          string line = "";
          for (int a = 0; a < n; a++) line = {line, $sformatf("%08x ", occasion.samples[job.subband][v][a])};
          $fdisplay(fd, "%s", line);
        end
        $fdisplay(fd, "avg");
        foreach (job.avg_re[e]) $fdisplay(fd, "%0d %0d", job.avg_re[e], job.avg_im[e]);
        $fdisplay(fd, "eig");
        for (int k = 0; k < n; k++) begin
          logic [63:0] beat = (i < axi.burst_addresses.size()) ? memory_beat(
              longint'(axi.burst_addresses[i]) + 8 * (k / 2 + 1)
          ) : '0;
          $fdisplay(fd, "%08x", (k % 2 == 0) ? beat[31:0] : beat[63:32]);
        end
        $fdisplay(fd, "weights");
        for (int b = 0; b < beams; b++) begin
          string line = "";
          for (int a = 0; a < n; a++) line = {line, $sformatf("%08x ", job.weights[b][a])};
          $fdisplay(fd, "%s", line);
        end
        $fdisplay(fd, "end");
      end
      $fclose(fd);
      $display("dump of %0d jobs written to %s", jobs.size(), dump_path);
    endfunction

    // Alarm predictions of the sounding path join the chain model's
    task check_counters();
      model.events[EVENT_DEADLINE] = sound.superseded;
      model.events[EVENT_NO_BANK]  = sound.skipped;
      foreach (sound.sets[i]) if (sound.sets[i].completes() && sound.sets[i].deadline) model.events[EVENT_DEADLINE]++;
      super.check_counters();
      check_track_loss();
    endtask

    // Alarm 16 sits outside the first sixteen counters
    task check_track_loss();
      logic [31:0] count;
      logic [31:0] status;
      int want = track_losses();
      read_reg(REG_TRACK_LOSS_COUNT, count);
      read_reg(REG_STATUS, status);
      counters_checked += 2;
      if (int'(count[15:0]) != want)
        fail($sformatf(
             "ALARM_COUNT[%0d] at %h: expected %0d track_loss events, read %0d",
             ALARM_TRACK_LOSS,
             REG_TRACK_LOSS_COUNT,
             want,
             count[15:0]
             ));
      if (status[ALARM_TRACK_LOSS] != (want != 0))
        fail($sformatf("STATUS bit %0d reads %0b, expected %0b", ALARM_TRACK_LOSS, status[ALARM_TRACK_LOSS], want != 0
             ));
    endtask

    // Losses of the jobs that ran up to jac done
    function int track_losses();
      int count = 0;
      foreach (sound.sets[i]) begin
        cm_sound_set set = sound.sets[i];
        int ran = set.completes() ? set.jobs.size() : set.partial_reports;
        for (int j = 0; j < ran && j < set.jobs.size(); j++) count += set.jobs[j].loss;
      end
      return count;
    endfunction

    // The supersede counter against the model's count, and the count the test sets up
    task check_superseded(int want);
      logic [31:0] value;
      read_reg(REG_SUPERSEDED, value);
      checks += 2;
      if (sound.superseded != want)
        fail($sformatf("the model supersedes %0d sets, the test sets up %0d", sound.superseded, want));
      if (int'(value[15:0]) != sound.superseded)
        fail($sformatf("SUPERSEDED reads %0d, the model expects %0d", value[15:0], sound.superseded));
      else $display("SUPERSEDED reads %0d as the model predicts", value[15:0]);
    endtask

    task check_sound_counters();
      // the stimulus keeps the upstream contract, so nothing may be dropped
      if (model.events[EVENT_TAG] != 0 || model.events[EVENT_UNDERRUN] != 0 ||
          model.events[EVENT_OVERRUN] != 0 || model.events[EVENT_SCHED_DROP] != 0)
        fail($sformatf(
             "the stimulus lost vectors: tag %0d underrun %0d overrun %0d sched_drop %0d",
             model.events[EVENT_TAG],
             model.events[EVENT_UNDERRUN],
             model.events[EVENT_OVERRUN],
             model.events[EVENT_SCHED_DROP]
             ));
      check_counters();
      checks += counters_checked;
    endtask

    // Every set that the model has run must have completed and reported
    task wait_sets();
      longint unsigned last = 0;
      foreach (sound.sets[i]) begin
        if (!sound.sets[i].completes()) continue;
        if (sound.sets[i].done_late > last) last = sound.sets[i].done_late;
        foreach (sound.sets[i].jobs[j])
        if (sound.sets[i].jobs[j].report_late > last) last = sound.sets[i].jobs[j].report_late;
      end
      if (last != 0) wait_until(last + 1000);
    endtask

    task finish(string test_name, output bit pass);
      wait_sets();
      check_set_timing();
      check_reports();
      write_dump();
      pass = report(test_name);
      checks += scoreboard.compared;
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  class cm_sound_test;
    cm_sound_env env;
    string name;
    string seed_name;
    int n_ant_build;

    function new(virtual cm_sys_if sys, virtual cm_ul_if ul, virtual cm_beam_if beam, virtual cm_apb_if apb_if,
                 virtual cm_axi_wr_if axi_if, int n_ant_build);
      string dump_path;
      int n_prb;
      if (!$value$plusargs("TEST=%s", name)) name = "sound_accuracy";
      if (!$value$plusargs("SEED=%s", seed_name)) seed_name = "amber";
      this.n_ant_build = n_ant_build;
      env = new(sys, ul, beam, apb_if, axi_if, n_ant_build, cm_tb_rng::hash_name(seed_name));
      // the old weights are compared up to every switch, from zero before the first set
      env.scoreboard.zero_weights_allowed = 1'b1;
      if ($value$plusargs("PRB=%d", n_prb)) env.settings.n_prb = n_prb;
      if ($value$plusargs("DUMP=%s", dump_path)) begin
        env.dump_path = dump_path;
        env.sound.keep_samples = 1'b1;
      end
    endfunction

    task run();
      bit pass;
      $display("test %s, seed %s, %0d-antenna build", name, seed_name, n_ant_build);
      env.start();
      env.hardware_reset(10);
      env.wait_cycles(5);
      case (name)
        "sound_accuracy": accuracy(3);
        "sound_symbol13": accuracy(13);
        "sound_sweeps10": sweeps10();
        "sound_d4_alternate": d4_alternate();
        "sound_d_lowered": d_lowered();
        "sound_every_slot": every_slot();
        "sound_prb24_full": prb24_full();
        "sound_no_energy": no_energy();
        "sound_repeated": repeated();
        "sound_full_scale": full_scale();
        "sound_reset_hw_avg": reset_hardware(1'b0);
        "sound_reset_hw_jacobi": reset_hardware(1'b1);
        "sound_reset_soft_avg": reset_soft(1'b0);
        "sound_reset_soft_jacobi": reset_soft(1'b1);
        "sound_reset_response_in_reset": reset_response(OWED_IN_RESET);
        "sound_reset_response_after": reset_response(OWED_AFTER);
        "sound_reset_burst_cut": reset_response(MEMORY_RESET);
        "sound_reset_response_late": reset_response(OWED_LATE);
        "sound_pulse_late": pulse_case(0);
        "sound_pulse_early": pulse_case(1);
        "sound_pulse_missing": pulse_case(2);
        "sound_realign_open_early": realign_open(1'b0);
        "sound_realign_open_late": realign_open(1'b1);
        "sound_ant_change": ant_change();
        "sound_keep_all": keep_all();
        "sound_no_bank": no_bank();
        "sound_report_stall": report_stall();
        "sound_random": random_slots();
        "sound_soak": soak();
        "sound_ingress_errors": ingress_errors();
        "sound_soft_reset_newest": soft_reset_newest();
        "sound_late_drain": late_drain();
        "sound_track_warm": track_warm();
        "sound_track_refresh": track_refresh();
        "sound_track_restart": track_restart();
        "sound_track_clear_window": track_clear_window();
        "sound_track_restart_disabled": track_restart_disabled(1'b0);
        "sound_track_restart_settings": track_restart_disabled(1'b1);
        "sound_track_loss": track_loss();
        "sound_track_ant_change": track_ant_change();
        "sound_track_ant_pending": track_ant_pending();
        "sound_track_reset_wback": track_reset_wback();
        "sound_track_reset_hw": track_reset_hw();
        "sound_track_no_bank": track_no_bank();
        "sound_track_skip_mark": track_skip_mark();
        "sound_track_no_energy": track_no_energy();
        "sound_track_repeated": track_repeated();
        "sound_track_stationary": track_stationary();
        "sound_track_replaced_k1": track_replacement(1);
        "sound_track_replaced_k3": track_replacement(3);
        "sound_track_beams": track_beams();
        "sound_track_ant32": track_ant32();
        "sound_track_enable_edge": track_enable_edge();
        "sound_track_cycles": track_cycles();
        "sound_track_deadline": track_deadline();
        "sound_track_random": track_random();
        "sound_flush_cov": flush_cov();
        "sound_flush_ant_change": flush_ant_change();
        "sound_late_pulse": supersede(1'b0);
        "sound_supersede_stall": supersede(1'b1);
        "sound_disable_edge": disable_edge();
        default: env.fail($sformatf("unknown test %s", name));
      endcase
      env.finish(name, pass);
      if (env.checks == 0) pass = 1'b0;
      if (pass) $display("TEST PASSED %s checks=%0d", name, env.checks);
      else begin
        $display("TEST FAILED %s errors=%0d", name,
                 env.failures + env.scoreboard.mismatches + env.beam_monitor.hold_errors);
        $fatal(1, "%s failed", name);
      end
    endtask

    // -------------------------------------------------------------------------
    // BUILDING BLOCKS
    // -------------------------------------------------------------------------
    task start_traffic();
      env.bring_up();
      env.align_frame(env.sys.cycle + 40);
      env.ul_monitor.enabled = 1'b1;
    endtask

    // Data symbols of one slot
    function void data_symbols(int abs_slot, int first, int count);
      for (int y = first; y < first + count; y++) env.plan_data(abs_slot, y);
    endfunction

    // Sounding in the listed symbols of a slot, then the activation process
    function void occasion(int abs_slot, int first, int count);
      for (int y = first; y < first + count; y++) env.plan_sound_symbol(abs_slot, y);
      env.start_activation(abs_slot);
    endfunction

    // The latest set of an occasion slot, because slot numbers restart after a reset
    function cm_sound_set set_of(int abs_slot);
      for (int i = env.sound.sets.size() - 1; i >= 0; i--)
      if (env.sound.sets[i].occasion == abs_slot) return env.sound.sets[i];
      return null;
    endfunction

    // Data around a go-live slot: the last symbol before it on the old
    // weights and the first two symbols on the new ones
    function void data_around(int live_slot);
      env.plan_data(live_slot - 1, SYMBOLS_PER_SLOT - 1);
      data_symbols(live_slot, 0, 2);
    endfunction

    task wait_done(int abs_slot);
      env.wait_for_slot(abs_slot);
      env.drain();
    endtask

    function void expect_live(int occasion_slot, int live_slot);
      cm_sound_set set = set_of(occasion_slot);
      env.checks++;
      if (set == null) env.fail($sformatf("no set of occasion %0d", occasion_slot));
      else if (set.live_slot != live_slot)
        env.fail($sformatf(
                 "model puts occasion %0d live at slot %0d, the rules give %0d", occasion_slot, set.live_slot, live_slot
                 ));
    endfunction

    // -------------------------------------------------------------------------
    // ONE OCCASION
    // -------------------------------------------------------------------------
    // Sounding in one symbol of slot 0, D = 2, data on both sides of slot 2
    task accuracy(int symbol);
      env.sounding_at(0, symbol);
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.sweeps  = 4'd8;
      env.new_channel();
      start_traffic();
      occasion(0, symbol, 1);
      data_around(2);
      wait_done(3);
      expect_live(0, 2);
      env.check_sound_counters();
    endtask

    // Ten sweeps with sounding in symbol 13: the model decides the deadline
    task sweeps10();
      cm_sound_set set;
      env.sounding_at(0, 13);
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.sweeps  = 4'd10;
      env.new_channel();
      start_traffic();
      occasion(0, 13, 1);
      data_around(2);
      data_symbols(3, 0, 1);
      wait_done(4);
      set = set_of(0);
      if (set != null) $display("sweeps10: model predicts deadline %0b, live at slot %0d", set.deadline, set.live_slot);

      // D = 2 must hold here, so a predicted deadline fails the test even when the design matches the model
      if (set == null || set.deadline || set.live_slot != set.occasion + 2) begin
        $error("sweeps10: the set of slot 0 does not go live at slot 2 without a deadline alarm");
        env.failures++;
      end
      env.check_sound_counters();
    endtask

    // -------------------------------------------------------------------------
    // SEVERAL OCCASIONS
    // -------------------------------------------------------------------------
    // D = 4 with an occasion every two slots: occasion n + 2 waits for set n
    task d4_alternate();
      env.settings.cfg.d_delay  = 3'd4;
      env.settings.cfg.k_forget = 4'd1;
      for (int s = 0; s <= 4; s += 2) env.sounding_at(s, 6);
      env.new_channel();
      start_traffic();
      // planned in time order, because the driver queues beats in that order
      for (int s = 0; s <= 9; s++) begin
        if (s >= 3) data_symbols(s, 0, 1);
        if (s <= 4 && s % 2 == 0) begin
          occasion(s, 6, 1);
          env.new_channel();
        end
      end
      wait_done(10);
      expect_live(0, 4);
      expect_live(2, 6);
      expect_live(4, 8);
      env.check_sound_counters();
    endtask

    // D = 4 for the occasion in slot 9, then D = 2 committed from slot 10 for
    // the occasion in slot 10. Its go-live slot 12 comes before set 9 is live
    // at 13, so it waits for the bank, misses its deadline and goes live after.
    task d_lowered();
      cm_model_epoch epoch;
      env.settings.cfg.d_delay = 3'd4;
      env.sounding_at(9, 6);
      env.sounding_at(10, 6);
      env.new_channel();
      start_traffic();
      env.wait_for_slot(9);
      occasion(9, 6, 1);
      env.settings.cfg.d_delay = 3'd2;
      env.write_shadow();
      env.request_commit();
      epoch = env.settings_epoch();
      void'(env.model.commit(env.apb.last_access, epoch));
      $display("d_lowered: D = 2 from slot %0d", epoch.first_slot);
      env.new_channel();
      occasion(10, 6, 1);
      for (int s = 11; s <= 15; s++) data_symbols(s, 0, 1);
      wait_done(16);
      expect_live(9, 13);
      expect_live(10, 14);
      env.check_sound_counters();
    endtask

    // Sounding in every slot at D = 2
    task every_slot();
      env.settings.cfg.d_delay  = 3'd2;
      env.settings.cfg.k_forget = 4'd1;
      for (int s = 0; s < 4; s++) env.sounding_at(s, 13);
      env.new_channel();
      start_traffic();
      for (int s = 0; s <= 6; s++) begin
        if (s >= 2) data_symbols(s, 0, 1);
        if (s < 4) begin
          occasion(s, 13, 1);
          env.new_channel();
        end
      end
      wait_done(7);
      for (int s = 0; s < 4; s++) expect_live(s, s + 2);
      env.check_sound_counters();
    endtask

    // Design review R10: 24 PRBs in 4 subbands, every symbol of slot 0 sounding
    task prb24_full();
      env.settings.cfg.d_delay = 3'd2;
      for (int y = 0; y < SYMBOLS_PER_SLOT; y++) env.sounding_at(0, y);
      env.new_channel();
      start_traffic();
      occasion(0, 0, SYMBOLS_PER_SLOT);
      data_around(2);
      wait_done(3);
      expect_live(0, 2);
      env.check_sound_counters();
    endtask

    // D = 4 with sounding in slots 0 to 3. Occasion 1 holds bank B while its
    // jobs wait for set 0 to go live at slot 4, and occasion 2 holds bank A
    // behind it, so occasion 3 finds no free bank and is skipped with no_bank.
    task no_bank();
      cm_sound_set set;
      env.settings.cfg.d_delay  = 3'd4;
      env.settings.cfg.k_forget = 4'd1;
      for (int s = 0; s < 4; s++) env.sounding_at(s, 6);
      env.new_channel();
      start_traffic();
      for (int s = 0; s <= 8; s++) begin
        if (s >= 3) data_symbols(s, 0, 1);
        if (s < 4) begin
          occasion(s, 6, 1);
          env.new_channel();
        end
      end
      env.wait_for_slot(4);
      env.check_alarm_counts("slot 3");
      wait_done(9);
      expect_live(0, 4);
      expect_live(1, 5);
      expect_live(2, 6);
      set = set_of(3);
      env.checks++;
      if (set == null || !set.skipped) env.fail("the model does not skip occasion 3 for want of a bank");
      env.check_sound_counters();
    endtask

    // -------------------------------------------------------------------------
    // CORNER CASES
    // -------------------------------------------------------------------------
    // Subband 2 has no sounding energy in the second occasion and keeps the
    // weights of the first one
    task no_energy();
      env.settings.cfg.d_delay = 3'd2;
      env.sounding_at(0, 5);
      env.sounding_at(2, 5);
      env.new_channel();
      start_traffic();
      occasion(0, 5, 1);
      data_around(2);
      env.wait_for_slot(1);
      env.silent[2] = 1'b1;
      env.new_channel();
      occasion(2, 5, 1);
      data_around(4);
      wait_done(5);
      expect_live(0, 2);
      expect_live(2, 4);
      begin
        cm_sound_set set = set_of(2);
        env.checks++;
        if (set == null || set.keep != 4'b0100) env.fail("the model does not keep subband 2 in the second occasion");
      end
      env.check_sound_counters();
    endtask

    task repeated();
      env.channel = CHANNEL_REPEATED;
      env.settings.cfg.n_beam = 5'd2;
      accuracy(4);
    endtask

    task full_scale();
      env.channel = CHANNEL_FULL_SCALE;
      env.users = 1;
      env.settings.cfg.n_beam = 5'd1;
      accuracy(7);
    endtask

    // Hardware reset in the averaging pass of subband 0 or in its
    // decomposition, then a new bring-up and an occasion that replaces AVG.
    // Subband 0 is chosen so that no report burst is cut by the reset.
    task reset_hardware(bit in_jacobi);
      longint unsigned trigger;
      env.settings.cfg.d_delay  = 3'd2;
      env.settings.cfg.k_forget = 4'd2;
      env.sounding_at(0, 3);
      env.new_channel();
      start_traffic();
      env.plan_sound_symbol(0, 3);
      wait_avg_start(0, trigger);
      env.wait_until(trigger + (in_jacobi ? 2000 : 4));
      $display("hardware reset at cycle %0d, averaging pass of subband 0 began in %0d", env.sys.cycle, trigger);
      check_landing(env.sys.cycle, trigger, in_jacobi);
      env.reset_mid_run();

      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      wait_done(3);
      expect_live(0, 2);
      env.check_sound_counters();
    endtask

    // Occasion 0 goes live normally. Occasion 3 (k = 2) is cut by a soft reset
    // in subband 1's averaging pass or decomposition. Occasion 5 must then
    // average against the AVG that the reset left.
    task reset_soft(bit in_jacobi);
      longint unsigned  trigger;
      cm_sound_occasion cut;
      env.settings.cfg.d_delay  = 3'd2;
      env.settings.cfg.k_forget = 4'd2;
      env.sounding_at(0, 3);
      env.sounding_at(3, 3);
      env.sounding_at(5, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      env.wait_for_slot(3);
      observed_avg_start.delete();
      env.new_channel();
      env.plan_sound_symbol(3, 3);
      wait_avg_start(1, trigger);
      env.wait_until(trigger + (in_jacobi ? 2000 : 2));
      cut = env.sound.take_occasion(3);
      // subband 0 finished its job and reported, subband 1 averaged only in the decomposition case
      begin
        cm_sound_job_result job = new();
        cm_sound_set partial = new();
        env.sound.chain[0].run(cut.acc_re[0], cut.acc_im[0], int'(cut.cfg.k_forget), int'(cut.cfg.sweeps),
                               int'(cut.cfg.n_beam));
        job.subband = 0;
        job.abs_slot = 3;
        job.sweeps = int'(cut.cfg.sweeps);
        job.shift = env.sound.chain[0].normalizer.shift;
        job.no_energy = env.sound.chain[0].normalizer.no_energy;
        job.restart = env.sound.chain[0].restart;
        job.eigenvalues = env.sound.chain[0].selector.eigenvalues;
        partial.occasion = 3;
        partial.source = cut;
        partial.jobs.push_back(job);
        partial.abandoned = 1'b1;
        partial.partial_reports = 1;
        partial.live_slot = -2;
        env.sound.sets.push_back(partial);
      end
      if (in_jacobi) env.sound.average_only(cut, 1);
      else env.sound.avg_cleared(1, env.sys.cycle);
      env.soft_reset();
      $display("soft reset from cycle %0d, averaging pass of subband 1 began in %0d", env.soft_reset_access + 1,
               trigger);
      check_landing(env.soft_reset_access + 1, trigger, in_jacobi);

      env.new_channel();
      occasion(5, 3, 1);
      data_around(7);
      wait_done(8);
      expect_live(0, 2);
      expect_live(5, 7);
      env.check_sound_counters();
    endtask

    // A hardware reset around the report burst of occasion 0. The memory
    // either takes the address and every W beat, holds the response and
    // presents it in the first cycle of the reset, in the first cycle after
    // the internal reset or between the address and the last W beat of the
    // next burst, or it stalls W after a few beats and is reset with the
    // block. The seed draws the gap after the last W beat, the reset
    // length, the owed response code and the beats before the cut. The block
    // is then set up on a new ring and must report, go live and end a soft
    // reset as if no burst had been in flight.
    task reset_response(cm_port_reset_e mode);
      cm_tb_rng draw = new(cm_tb_rng::hash_name({seed_name, " reset"}));
      int gap = draw.range(3, 6);
      int length = draw.range(1, 4);
      logic [1:0] owed_resp = draw.chance(50) ? 2'b10 : 2'b00;
      int cut_beats = draw.range(1, n_ant_build / 2 - 1);
      longint unsigned trigger;
      longint unsigned first;
      longint unsigned released;
      env.ring_base = 32'h1000_0000;
      env.ring_slots = 8;
      env.settings.cfg.n_subband = 3'd1;
      env.settings.cfg.d_delay = 3'd2;
      env.sounding_at(0, 3);
      env.new_channel();
      env.axi.hold_response = (mode != MEMORY_RESET);
      start_traffic();
      occasion(0, 3, 1);

      // the burst ends, or stalls after cut_beats W beats
      while (env.sys.cycle < env.model.timing.slot_start(3)) begin
        @(posedge env.sys.clk);
        if (mode != MEMORY_RESET && env.axi.last_beat_cycles.size() > 0) break;
        if (mode == MEMORY_RESET && env.axi.beats_written >= cut_beats) begin
          env.axi.stalled = 1'b1;
          break;
        end
      end
      env.checks++;
      if (env.sys.cycle >= env.model.timing.slot_start(3)) begin
        env.fail("occasion 0 wrote no report before slot 3");
        return;
      end
      if (mode == MEMORY_RESET) begin
        trigger = env.sys.cycle;
        $display("report burst of occasion 0 stalled after %0d W beats in cycle %0d, reset for %0d cycles",
                 env.axi.beats_written, trigger, length);
        foreach (env.sound.sets[i]) env.sound.sets[i].reported = 1'b1;
        env.axi.headers.delete();
        env.axi.burst_addresses.delete();
        env.axi.address_cycles.delete();
        env.wait_until(trigger + 2);
        env.checks++;
        if (env.axi.last_beat_cycles.size() != 0 || env.axi.bursts.size() == 0)
          env.fail("the reset does not cut the report burst");
      end else begin
        trigger = env.axi.last_beat_cycles[0] + gap - 2;
        $display("report burst of occasion 0 ended in cycle %0d, reset %0d cycles later for %0d cycles, owed response %s",
                 env.axi.last_beat_cycles[0], gap, length, owed_resp == 2'b00 ? "OKAY" : "SLVERR");
        close_reports();
        env.wait_until(trigger);
      end
      env.reset_report_port(length, mode, owed_resp, first, released);

      // ring registers at their reset values, and the owed response must not move them
      env.checks += 3;
      env.expect_read(REG_RING_WR_PTR, 32'h0, 32'hFFFF, "RING_WR_PTR after the reset");
      env.expect_read(REG_RING_BASE, 32'h0, 32'hFFFF_FFFF, "RING_BASE after the reset");
      env.expect_read(REG_RING_SIZE, 32'h0, 32'hFFFF, "RING_SIZE after the reset");
      start_traffic();
      env.checks += 2;
      env.expect_read(REG_RING_BASE, env.ring_base, 32'hFFFF_FE00, "RING_BASE after the setup");
      env.expect_read(REG_RING_SIZE, 32'(env.ring_slots), 32'hFFFF, "RING_SIZE after the setup");
      occasion(0, 3, 1);
      data_around(2);
      if (mode == OWED_LATE) owed_inside_burst(owed_resp);
      wait_done(3);
      expect_live(0, 2);
      env.check_ring();
      env.soft_reset(0, SOFT_RESET_LIMIT);
      env.check_sound_counters();
    endtask

    // W stalls once the next report burst has its address, and the response
    // owed from before the reset is presented then. It must be taken and
    // leave RING_WR_PTR at 0 while the burst still lacks its last W beat.
    task owed_inside_burst(logic [1:0] owed_resp);
      int taken = env.axi.response_cycles.size();
      int guard = 0;
      while (env.axi.bursts.size() == 0 && env.sys.cycle < env.model.timing.slot_start(3)) @(posedge env.sys.clk);
      env.axi.stalled = 1'b1;
      env.checks++;
      if (env.axi.bursts.size() == 0) begin
        env.fail("no report burst after the reset");
        return;
      end
      env.axi.present_owed(owed_resp);
      while (env.axi.response_cycles.size() == taken && guard++ < 200) @(posedge env.sys.clk);
      env.checks += 2;
      if (env.axi.response_cycles.size() == taken) env.fail("the owed response was not taken within 200 cycles");
      else
        $display("owed response taken in cycle %0d, %0d W beats into the burst at %h", env.axi.response_cycles[taken],
                 env.axi.beat, env.axi.bursts[0].addr);
      env.expect_read(REG_RING_WR_PTR, 32'h0, 32'hFFFF, "RING_WR_PTR after the owed response");
      if (env.axi.last_beat_cycles.size() != 1) env.fail("the burst ended before the owed response was checked");
      env.axi.stalled = 1'b0;
    endtask

    // The reset must fall inside the averaging pass (W + 12 cycles from its
    // start) or inside the decomposition that follows the load
    function void check_landing(longint unsigned reset_cycle, longint unsigned trigger, bit in_jacobi);
      int words = (n_ant_build * (n_ant_build + 1) + 31) / 32;
      longint unsigned offset = reset_cycle - trigger;
      bit landed = in_jacobi ? (offset > words + 12 + 400 && offset < env.sound.job_cycles_to_bank(
          8
      )) : (offset < words + 12);
      env.checks++;
      if (!landed)
        env.fail($sformatf(
                 "reset %0d cycles after the averaging start misses the %s",
                 offset,
                 in_jacobi ? "decomposition" : "averaging pass"
                 ));
    endfunction

    // The n-th averaging pass start after the call (n from 0)
    task wait_avg_start(int index, output longint unsigned cycle);
      int guard = 0;
      observed_avg_start.delete();
      while (observed_avg_start.size() <= index && guard++ < 400000) @(posedge env.sys.clk);
      if (observed_avg_start.size() <= index) begin
        env.fail("no averaging pass started");
        cycle = env.sys.cycle;
      end else cycle = observed_avg_start[index];
    endtask

    // -------------------------------------------------------------------------
    // FRAME PULSES
    // -------------------------------------------------------------------------
    // D = 4, occasion in slot 18, so its set waits for slot 22 across the
    // second frame start. The second pulse comes late (restart of slot 0 with
    // no boundary), early (forced boundary in slot 19) or not at all.
    task pulse_case(int kind);
      longint unsigned second;
      longint unsigned start;
      int abs_slot;
      env.settings.cfg.d_delay = 3'd4;
      env.sounding_at(18, 6);
      env.new_channel();
      start_traffic();
      env.wait_for_slot(18);
      occasion(18, 6, 1);
      second = env.model.timing.slot_start(20);
      if (kind == 0) start = second + 30000;
      else start = second - 30000;
      if (kind != 2) begin
        env.pulse_gen.schedule(start - env.settings.pulse_offset - PULSE_TO_FRAME);
        env.wait_until(start);
        abs_slot = (kind == 0) ? 20 : env.model.timing.abs_slot_at(start) + 1;
        env.sound.realign(start);
        env.model.timing.align(start, abs_slot);
        env.realigned = 1'b1;
        if (kind == 0) env.model.events[EVENT_PULSE_LATE]++;
        else env.model.events[EVENT_PULSE_EARLY]++;
      end else begin
        env.wait_until(env.model.timing.slot_start(21));
        env.model.events[EVENT_PULSE_MISSING]++;
      end
      for (int s = 21; s <= 23; s++) data_symbols(s, 0, 1);
      wait_done(24);
      expect_live(18, 22);
      env.check_sound_counters();
    endtask

    // D = 4: set 0 waits for slot 4 while occasion 1 sounds with zero samples
    // on every subband (k = 0, so every AVG is zero). That set keeps every
    // subband, switches nothing, and must not disturb set 0.
    // D = 2. Occasion 16 goes live at slot 18. The occasion that follows is
    // open when a frame pulse realigns the counters: occasion 18 before an
    // early pulse in its own slot, or occasion 20 (symbol 1 of slot 0)
    // before a late pulse in that slot. It must give no job, no report and
    // no set, so the slot where it would have gone live still runs on the
    // set of occasion 16. Occasion 22 is sounded after the realignment and
    // must go live at slot 24, from the first beam of that slot.
    task realign_open(bit late);
      int cut = late ? 20 : 18;
      int symbol = late ? 1 : 3;
      longint unsigned start;
      longint unsigned first_beat;
      env.settings.cfg.d_delay = 3'd2;
      // the symbol table is by slot in the frame, and slot 22 is slot 3 of the frame from the early pulse
      env.sounding_at(16, 3);
      env.sounding_at(cut % 20, symbol);
      env.sounding_at(late ? 2 : 3, 3);
      env.new_channel();
      start_traffic();
      env.wait_for_slot(15);
      occasion(16, 3, 1);
      data_around(18);
      env.new_channel();
      for (int y = symbol; y < symbol + 1; y++) env.plan_sound_symbol(cut, y);
      env.start_activation(cut);

      // the pulse after the drain of the sounding symbol
      start = env.model.timing.slot_start(cut) + 60000;
      env.pulse_gen.schedule(start - env.settings.pulse_offset - PULSE_TO_FRAME);
      env.checks++;
      if (env.model.timing.pulse_is_late(start) != late)
        env.fail($sformatf("the frame pulse for cycle %0d is not %s", start, late ? "late" : "early"));
      env.wait_until(start);
      first_beat = env.model.first_drain.exists(cut) ? env.model.first_drain[cut] : 0;
      env.checks++;
      if (first_beat == 0 || first_beat >= start)
        env.fail($sformatf("occasion %0d has no drain beat before the realignment in cycle %0d", cut, start));
      env.sound.realign(start);
      env.model.timing.align(start, late ? cut : cut + 1);
      env.model.realign(start);
      if (late) env.model.events[EVENT_PULSE_LATE]++;
      else env.model.events[EVENT_PULSE_EARLY]++;
      env.realigned = 1'b1;
      $display("realign_open: %s frame pulse, first drain beat of occasion %0d in cycle %0d, frame start in %0d",
               late ? "late" : "early", cut, first_beat, start);

      // the slot of the cut set on the old weights, then occasion 22
      data_around(cut + 2);
      env.new_channel();
      occasion(22, 3, 1);
      data_around(24);
      wait_done(25);
      expect_live(16, 18);
      expect_live(22, 24);
      env.checks++;
      if (set_of(cut) != null || !env.sound.abandoned_slot(cut))
        env.fail($sformatf("the model runs occasion %0d after the realignment", cut));
      env.check_sound_counters();
    endtask

    task keep_all();
      env.settings.cfg.d_delay = 3'd4;
      env.sounding_at(0, 5);
      env.sounding_at(1, 5);
      env.new_channel();
      start_traffic();
      occasion(0, 5, 1);
      env.wait_for_slot(1);
      foreach (env.silent[s]) env.silent[s] = 1'b1;
      occasion(1, 5, 1);
      for (int s = 3; s <= 6; s++) data_symbols(s, 0, 1);
      wait_done(7);
      expect_live(0, 4);
      expect_live(1, -1);
      env.check_sound_counters();
    endtask

    // The report port stalls (awready, wready and bvalid low) for two job
    // lengths from the middle of job 0 of one occasion, so record 0 waits in the
    // selector and job 1 holds its weights back until the writer has taken it.
    // The model moves the job timing by the same rule, and the reports, the
    // weights on air and the set timing are all checked against it.
    task report_stall();
      longint unsigned close;
      longint unsigned job;
      env.sounding_at(0, 3);
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.sweeps  = 4'd8;
      env.new_channel();
      close = env.model.timing.slot_start(1) + SOUND_CLOSE_GUARD;
      job = longint'(env.sound.job_cycles(8));
      env.sound.report_closed_until = close + 2 * job + job / 2;
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      fork
        begin
          while (env.sys.cycle < close + job / 2) @(posedge env.sys.clk);
          env.axi.stalled = 1'b1;
          while (env.sys.cycle + 1 < env.sound.report_closed_until) @(posedge env.sys.clk);
          env.axi.stalled = 1'b0;
        end
      join_none
      wait_done(3);
      expect_live(0, 2);
      env.checks++;
      $display("report_stall: port stalled from %0d to %0d, %0d cycles offered into it", close + job / 2,
               env.sound.report_closed_until, env.axi.stall_cycles);
      if (env.axi.stall_cycles == 0) env.fail("no report was offered during the stall");
      env.check_sound_counters();
    endtask

    // -------------------------------------------------------------------------
    // INGRESS ERRORS IN SOUNDING SYMBOLS
    // -------------------------------------------------------------------------
    // Occasion 0 loses vectors to a wrong subcarrier, subband, symbol and
    // slot, and the wrong subband moves one vector into the next subband.
    // Occasion 1 loses vectors to a missing beat, an overrate and a subband
    // corrupted on the last port, and its symbol 4 ends short, so that run
    // stays open until the data of symbol 13. A soft reset after the first
    // drain of occasion 3 abandons it, and the store drops the rest of the
    // slot. A soft reset inside the first run of occasion 4 loses that run,
    // and the vectors after it open the occasion. With k = 1 every AVG
    // carries into the next job.
    task ingress_errors();
      int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
      int run = n_sc / 4;  // vectors of one subband
      int cut_late = 2 * run + run / 12;
      int cut_early = run / 2;
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.k_forget = 4'd1;
      env.settings.overrate_vectors = run;
      env.sounding_at(0, 3);
      env.sounding_at(1, 3);
      env.sounding_at(1, 4);
      env.sounding_at(3, 6);
      env.sounding_at(4, 6);
      env.new_channel();
      start_traffic();

      // stimulus in time order
      env.inject[env.rng.range(4, run-8)] = UL_ERR_SUBCARRIER;
      env.inject[env.rng.range(run+4, 2*run-8)] = UL_ERR_SUBBAND;
      env.inject[env.rng.range(2*run+4, 3*run-8)] = UL_ERR_SYMBOL;
      env.inject[env.rng.range(3*run+4, n_sc-8)] = UL_ERR_SLOT;
      foreach (env.inject[i]) $display("ingress_errors: slot 0 symbol 3 vector %0d %s", i, env.inject[i].name());
      env.plan_sound_symbol(0, 3);
      env.new_channel();
      env.inject[env.rng.range(4, run-8)] = UL_ERR_MISSING_BEAT;
      env.inject[env.rng.range(run+4, 2*run-8)] = UL_ERR_OVERRATE;
      env.inject[env.rng.range(3*run+4, n_sc-8)] = UL_ERR_TAG_MISMATCH;
      foreach (env.inject[i]) $display("ingress_errors: slot 1 symbol 3 vector %0d %s", i, env.inject[i].name());
      env.plan_sound_symbol(1, 3);
      env.inject[env.rng.range(2*run+4, n_sc-8)] = UL_ERR_SHORT_SYMBOL;
      foreach (env.inject[i]) $display("ingress_errors: slot 1 symbol 4 vector %0d %s", i, env.inject[i].name());
      env.plan_sound_symbol(1, 4);
      data_around(2);
      data_around(3);
      env.new_channel();
      env.plan_sound_symbol(3, 6);
      env.new_channel();
      env.plan_sound_symbol(4, 6);
      data_around(6);
      env.start_activation(0);
      env.start_activation(1);

      // soft resets inside the sounding symbols of slots 3 and 4
      env.soft_reset(env.model.timing.symbol_start(3, 6) + env.settings.lead + 4 * cut_late + 2);
      $display("ingress_errors: soft reset at vector %0d of slot 3 symbol 6", cut_late);
      env.start_activation(3);
      env.soft_reset(env.model.timing.symbol_start(4, 6) + env.settings.lead + 4 * cut_early + 2);
      $display("ingress_errors: soft reset at vector %0d of slot 4 symbol 6", cut_early);
      env.start_activation(4);
      wait_done(7);

      expect_live(0, 2);
      expect_live(1, 3);
      expect_live(4, 6);
      expect_loss(0);
      expect_loss(1);
      expect_loss(4);
      env.checks++;
      if (set_of(3) != null || !env.sound.abandoned_slot(3))
        env.fail("the model does not abandon the occasion of slot 3 at the soft reset");
      env.checks++;
      if (env.model.events[EVENT_TAG] == 0 || env.model.events[EVENT_UNDERRUN] == 0 ||
          env.model.events[EVENT_OVERRUN] == 0)
        env.fail($sformatf(
                 "the ingress model predicts tag %0d underrun %0d overrun %0d, the stimulus must give each",
                 env.model.events[EVENT_TAG],
                 env.model.events[EVENT_UNDERRUN],
                 env.model.events[EVENT_OVERRUN]
                 ));
      env.check_counters();
      env.checks += env.counters_checked;
    endtask

    // The occasion must have lost some of its planned vectors and kept some
    function void expect_loss(int abs_slot);
      cm_sound_set set = set_of(abs_slot);
      int kept = (set == null) ? 0 : set.source.vectors.sum();
      int wanted = env.planned.exists(abs_slot) ? env.planned[abs_slot] : 0;
      $display("ingress_errors: occasion %0d accumulates %0d of %0d planned vectors", abs_slot, kept, wanted);
      env.checks++;
      if (kept == 0 || kept >= wanted)
        env.fail($sformatf("occasion %0d accumulates %0d of %0d planned vectors", abs_slot, kept, wanted));
    endfunction

    // -------------------------------------------------------------------------
    // SOFT RESET IN A SOUNDING SLOT
    // -------------------------------------------------------------------------
    // Slot 3 sounds in symbols 3, 6 and 9. A soft reset in symbol 3, after the
    // first two subbands have drained, abandons its occasion. The store keeps
    // slot 3 as its newest slot, so the rest of symbol 3 and symbols 6 and 9
    // are dropped and slot 3 gives no job. The occasion in slot 4 is newer and
    // must go live at slot 6 on top of the AVG that occasion 0 left (k = 1).
    task soft_reset_newest();
      int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
      int cut = 2 * (n_sc / 4) + n_sc / 48;
      int dropped_runs;
      env.settings.cfg.d_delay  = 3'd2;
      env.settings.cfg.k_forget = 4'd1;
      env.sounding_at(0, 3);
      env.sounding_at(3, 3);
      env.sounding_at(3, 6);
      env.sounding_at(3, 9);
      env.sounding_at(4, 6);
      env.new_channel();
      start_traffic();

      occasion(0, 3, 1);
      data_around(2);
      env.new_channel();
      for (int y = 3; y <= 9; y += 3) env.plan_sound_symbol(3, y);
      env.new_channel();
      env.plan_sound_symbol(4, 6);
      data_around(6);

      env.soft_reset(env.model.timing.symbol_start(3, 3) + env.settings.lead + 4 * cut + 2);
      $display("soft_reset_newest: soft reset at vector %0d of slot 3 symbol 3", cut);
      env.start_activation(3);
      env.start_activation(4);
      env.wait_for_slot(5);
      env.check_alarm_counts("slot 4");
      wait_done(7);

      expect_live(0, 2);
      expect_live(4, 6);
      env.checks++;
      if (set_of(3) != null || !env.sound.abandoned_slot(3))
        env.fail("the model does not abandon the occasion of slot 3 at the soft reset");
      $display("soft_reset_newest: %0d runs of slot 3 dropped after the soft reset", env.sound.dropped_abandoned);

      // The soft reset splits the run of subband 2. Its part after the reset drains as a run of its own, as do
      // subband 3 and every subband of symbols 6 and 9.
      dropped_runs = 2 * int'(env.settings.cfg.n_subband) + 2;
      env.checks++;
      if (env.sound.dropped_abandoned != dropped_runs)
        env.fail($sformatf(
                 "%0d runs of slot 3 reach the store after the soft reset, expected %0d",
                 env.sound.dropped_abandoned,
                 dropped_runs
                 ));
      env.check_alarm_counts("end of run");
      env.check_counters();
      env.checks += env.counters_checked;
    endtask

    // -------------------------------------------------------------------------
    // LATE DRAIN
    // -------------------------------------------------------------------------
    // Data vectors of one symbol from cycle `start`, one every 4 cycles and
    // without skew, so that the vector that ends an open sounding run reaches
    // the MAC array a fixed number of cycles after `start`
    function void plan_data_from(int abs_slot, int symbol, longint unsigned start);
      int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
      cm_model_epoch epoch = env.model.epoch_of(abs_slot);
      for (int i = 0; i < n_sc; i++) begin
        cm_ul_vector vector = new();
        vector.cycle = start + 4 * i;
        vector.tag.slot = SLOT_W'(env.slot_in_frame(abs_slot));
        vector.tag.symbol = SYMBOL_W'(symbol);
        vector.tag.subcarrier = SUBCARRIER_W'(i);
        vector.tag.subband = SUBBAND_W'(env.model.subband_of(i, int'(epoch.cfg.n_subband)));
        vector.last = (i == n_sc - 1);
        foreach (vector.antenna[a]) vector.antenna[a] = env.sample_value();
        foreach (vector.port_tag[p]) vector.port_tag[p] = vector.tag;
        env.ul_driver.add_vector(vector);
      end
    endfunction

    // Sounding in symbol 12 whose last vector is lost, left out or failing
    // the tag check, so that its run stays open into the next slot
    function void open_run(int abs_slot, bit tag_error);
      int n_sc = SUBCARRIERS_PER_PRB * env.settings.n_prb;
      env.inject[n_sc-1] = tag_error ? UL_ERR_TAG_MISMATCH : UL_ERR_SHORT_SYMBOL;
      env.plan_sound_symbol(abs_slot, 12);
    endfunction

    // One subband, D = 2, k = 1. Each run of symbol 12 below loses its last
    // vector and is ended by the first data vector of the next slot.
    //  - Slot 0 also sounds in symbol 3. Its run of symbol 12 ends in symbol
    //    1 of slot 1, long after the close, and must not join occasion 0.
    //  - Slot 2 also sounds in symbol 3. Its run ends so that the first four
    //    beats come up to the close and the rest after it.
    //  - Slot 4 has no other sounding. Its run ends in symbol 1 of slot 5 and
    //    must open no occasion.
    //  - Slot 6 has no other sounding. Its first beat is taken in the last
    //    cycle of the guard, so it opens an occasion of one word.
    // The first late run gives the model's cycles from the first vector of a
    // data symbol to the first drain beat it causes, which places the others.
    task late_drain();
      int latency;
      int words = (n_ant_build * (n_ant_build + 1) + 31) / 32;
      int late_beats = 4 * words - 5;
      longint unsigned close;
      cm_sound_set set;
      env.settings.cfg.d_delay   = 3'd2;
      env.settings.cfg.k_forget  = 4'd1;
      env.settings.cfg.n_subband = 3'd1;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      for (int s = 0; s <= 6; s += 2) env.sounding_at(s, 12);
      env.new_channel();
      start_traffic();

      // slot 0, late by a symbol
      occasion(0, 3, 1);
      env.new_channel();
      open_run(0, 1'b0);
      plan_data_from(1, 1, env.model.timing.symbol_start(1, 1) + env.settings.lead);
      data_around(2);
      env.wait_until(env.model.timing.symbol_start(1, 2));
      env.checks++;
      if (env.sound.drained_late != 1 || env.sound.straddled != 0) begin
        env.fail($sformatf(
                 "the run of slot 0 symbol 12 gives %0d late drains, %0d of them across the close",
                 env.sound.drained_late,
                 env.sound.straddled
                 ));
        return;
      end
      latency = int'(env.sound.late_first_beat - (env.model.timing.symbol_start(1, 1) + env.settings.lead));
      $display("late_drain: first drain beat %0d cycles after the data vector that ends the run", latency);

      // slot 2, straddling the close
      env.new_channel();
      occasion(2, 3, 1);
      env.new_channel();
      open_run(2, 1'b1);
      close = env.model.timing.slot_start(3) + SOUND_CLOSE_GUARD;
      plan_data_from(3, 0, close - 3 - latency);
      data_around(4);

      // slot 4, with no other sounding
      env.new_channel();
      open_run(4, 1'b0);
      plan_data_from(5, 1, env.model.timing.symbol_start(5, 1) + env.settings.lead);

      // slot 6, first beat in the last cycle of the guard
      env.new_channel();
      open_run(6, 1'b1);
      env.start_activation(6);
      close = env.model.timing.slot_start(7) + SOUND_CLOSE_GUARD;
      plan_data_from(7, 0, close - latency);
      data_around(8);

      env.wait_for_slot(6);
      env.check_alarm_counts("slot 5");
      wait_done(9);
      expect_live(0, 2);
      expect_live(2, 4);
      expect_live(6, 8);
      env.checks++;
      if (set_of(4) != null) env.fail("the model runs an occasion of slot 4 from its late drain");
      env.checks++;
      set = set_of(0);
      if (set == null || set.source.vectors.sum() != SUBCARRIERS_PER_PRB * env.settings.n_prb)
        env.fail("occasion 0 must hold symbol 3 alone");
      set = set_of(6);
      env.checks++;
      if (set == null || set.source.open_cycle != close)
        env.fail($sformatf("occasion 6 must open in cycle %0d, the last of its guard", close));
      $display("late_drain: %0d late drains, %0d across the close, %0d beats dropped", env.sound.drained_late,
               env.sound.straddled, env.sound.late_beats);
      env.checks++;
      if (env.sound.drained_late != 4 || env.sound.straddled != 2)
        env.fail($sformatf(
                 "%0d late drains and %0d across the close, the stimulus must give 4 and 2",
                 env.sound.drained_late,
                 env.sound.straddled
                 ));

      // slots 0 and 4 lose every beat, slot 2 keeps four and slot 6 keeps one
      env.checks++;
      if (env.sound.late_beats != late_beats)
        env.fail($sformatf("%0d late beats dropped, the stimulus must give %0d", env.sound.late_beats, late_beats));
      env.checks++;
      if (env.model.events[EVENT_TAG] == 0 || env.model.events[EVENT_UNDERRUN] == 0)
        env.fail($sformatf(
                 "the ingress model predicts tag %0d underrun %0d, the stimulus must give both",
                 env.model.events[EVENT_TAG],
                 env.model.events[EVENT_UNDERRUN]
                 ));
      env.check_alarm_counts("end of run");
      env.check_counters();
      env.checks += env.counters_checked;
    endtask

    // -------------------------------------------------------------------------
    // RANDOM SLOTS
    // -------------------------------------------------------------------------
    // One sounding symbol in a random half of the frame's slots, data symbol 0
    // in every slot, and new shadow settings (D, k, sweeps, beams, output
    // shift) committed now and then from slot 8 on. The model decides every
    // go-live slot, deadline and skipped occasion, and every switch is checked
    // on its first beam. +SLOTS=N sets the length (24 by default).
    function void random_shadow();
      env.settings.cfg.d_delay = 3'(env.rng.range(2, 4));
      env.settings.cfg.k_forget = 4'(env.rng.range(0, 3));
      env.settings.cfg.sweeps = 4'(env.rng.range(4, 10));
      env.settings.cfg.n_beam = 5'(env.rng.range(1, n_ant_build / 4));
      env.settings.cfg.out_shift = 3'(env.rng.range(5, 7));
    endfunction

    task random_slots();
      int slots = 24;
      int sounding_symbol[20];
      int committed = 0;  // first slot of the last commit, which must be taken before the next request
      void'($value$plusargs("SLOTS=%d", slots));
      env.ring_slots = 1024;
      env.settings.cfg.n_subband = 3'(env.rng.range(1, 4));
      random_shadow();
      foreach (sounding_symbol[s]) begin
        sounding_symbol[s] = env.rng.chance(50) ? env.rng.range(1, SYMBOLS_PER_SLOT - 1) : 0;
        if (sounding_symbol[s] != 0) env.sounding_at(s, sounding_symbol[s]);
      end
      env.new_channel();
      start_traffic();
      // an on-time pulse at every later frame start
      for (int f = 1; f <= slots / 20 + 1; f++)
        env.pulse_gen.schedule(env.model.timing.slot_start(20 * f) - env.settings.pulse_offset - PULSE_TO_FRAME);
      for (int s = 0; s < slots; s++) begin
        int frame_slot = env.slot_in_frame(s);
        if (s > 0) env.wait_for_slot(s - 1);
        // one request at a time: COMMIT.REQUEST is a single bit and a later
        // shadow write would change the pending epoch
        if (s >= 8 && s - 1 >= committed && env.rng.chance(30)) begin
          cm_model_epoch epoch;
          random_shadow();
          env.write_shadow();
          env.request_commit();
          epoch = env.settings_epoch();
          committed = env.model.commit(env.apb.last_access, epoch);
          $display("random: commit D %0d k %0d sweeps %0d beams %0d shift %0d from slot %0d", epoch.cfg.d_delay,
                   epoch.cfg.k_forget, epoch.cfg.sweeps, epoch.cfg.n_beam, epoch.cfg.out_shift, epoch.first_slot);
        end
        data_symbols(s, 0, 1);
        if (sounding_symbol[frame_slot] != 0) begin
          occasion(s, sounding_symbol[frame_slot], 1);
          env.new_channel();
        end
      end
      wait_done(slots + 1);
      begin
        int live = 0;
        foreach (env.sound.sets[i]) live += env.sound.sets[i].injected;
        $display("random: %0d occasions, %0d sets live, %0d deadline alarms, %0d skipped", env.sound.sets.size(), live,
                 env.sound.deadlines, env.sound.skipped);
        env.checks++;
        if (live == 0) env.fail("no set went live");
      end
      env.check_sound_counters();
    endtask

    // -------------------------------------------------------------------------
    // SOAK
    // -------------------------------------------------------------------------
    // Random epochs: D, k, sweeps, beams, subbands, output shift and a symbol
    // table that is mostly idle, with data in symbol 0 and at most one
    // sounding symbol per slot
    function cm_model_epoch soak_epoch();
      env.settings.cfg.d_delay = 3'(env.rng.range(2, 4));
      env.settings.cfg.k_forget = 4'(env.rng.range(0, 3));
      env.settings.cfg.sweeps = 4'(env.rng.range(4, 10));
      env.settings.cfg.n_beam = 5'(env.rng.range(1, n_ant_build / 4));
      env.settings.cfg.n_subband = 3'(env.rng.range(1, 4));
      env.settings.cfg.out_shift = 3'(env.rng.range(3, 7));
      foreach (env.settings.symbol_table[s, y]) env.settings.symbol_table[s][y] = SYM_IDLE;
      for (int s = 0; s < SLOTS_PER_FRAME_MAX; s++) begin
        if (env.rng.chance(90)) env.settings.symbol_table[s][0] = SYM_UL_DATA;
        if (env.rng.chance(5)) env.settings.symbol_table[s][SYMBOLS_PER_SLOT-1] = SYM_UL_DATA;
        if (env.rng.chance(35)) env.settings.symbol_table[s][env.rng.range(1, SYMBOLS_PER_SLOT-2)] = SYM_UL_SOUND;
      end
      return env.settings_epoch();
    endfunction

    // Access phase of a commit in the slot that ends at `boundary`: exactly
    // one cycle before it, on the last cycle still taken, on the first cycle
    // missed, within 1,000 cycles, or anywhere after the shadow writes
    function longint unsigned soak_commit_cycle(longint unsigned boundary);
      int pick = env.rng.below(100);
      longint unsigned earliest = env.sys.cycle + 16;
      if (pick < 25) return boundary - 1;
      if (pick < 35) return boundary - 3;
      if (pick < 45) return boundary - 2;
      if (pick < 70) return boundary - 4 - env.rng.below(997);
      return earliest + env.rng.below(32'(boundary - 1000 - earliest));
    endfunction

    int pulses_missing;
    int pulses_early;
    int pulses_late;

    // A frame pulse of the kind drawn for the frame that starts at `next`,
    // placed from the last slot of the frame before. Early and late pulses
    // block until their frame start, which the model then follows.
    task soak_pulse(int kind, int next, output bit skip_data);
      longint unsigned natural = env.model.timing.slot_start(next);
      int window = env.settings.pulse_window;
      int slot_length = env.model.timing.slot_cycles();
      longint unsigned start;
      skip_data = 1'b0;
      case (kind)
        0: begin
          longint jitter = env.rng.range(-window, window);  // an unsigned sum would zero-extend an int
          env.pulse_gen.schedule(natural + jitter - env.settings.pulse_offset - PULSE_TO_FRAME);
        end
        1: begin
          env.model.events[EVENT_PULSE_MISSING]++;
          pulses_missing++;
          $display("soak: no frame pulse for slot %0d", next);
        end
        2: begin
          start = env.model.timing.slot_start(next - 1) + env.rng.range(20000, slot_length - window - 1000);
          env.pulse_gen.schedule(start - env.settings.pulse_offset - PULSE_TO_FRAME);
          if (env.model.timing.pulse_is_late(start)) env.fail("early pulse set up wrongly");
          env.wait_until(start);
          env.sound.realign(start);
          env.model.timing.align(start, next);
          env.model.realign(start);
          env.model.events[EVENT_PULSE_EARLY]++;
          env.realigned = 1'b1;
          pulses_early++;
          $display("soak: early frame pulse, slot %0d starts in cycle %0d", next, start);
        end
        default: begin
          start = natural + env.rng.range(window + 100, slot_length - 20000);
          env.pulse_gen.schedule(start - env.settings.pulse_offset - PULSE_TO_FRAME);
          if (!env.model.timing.pulse_is_late(start)) env.fail("late pulse set up wrongly");
          env.wait_until(start);
          env.sound.realign(start);
          env.model.timing.align(start, next);
          env.model.realign(start);
          env.model.events[EVENT_PULSE_LATE]++;
          env.realigned = 1'b1;
          skip_data = 1'b1;
          pulses_late++;
          $display("soak: late frame pulse, slot %0d restarts in cycle %0d", next, start);
        end
      endcase
    endtask

    // Thousands of slots on few PRBs. Each slot gets data in symbol 0 and the
    // sounding of its epoch's table, epochs are committed at random cycles,
    // and frames start with on-time, missing, early or late pulses. Around a
    // frame that is not on time, no occasion and no commit is placed, so that
    // no set or request is pending across a realignment. +SLOTS=N sets the
    // length and +SCS15 the spacing.
    task soak();
      int slots = 40;
      int committed = 0;  // slot of the last commit, taken before the next request
      int pulse_kind[int];  // per frame start slot: 0 on time, 1 missing, 2 early, 3 late
      int commits = 0;
      int occasions = 0;
      int mismatches_logged = 0;
      int spf;
      void'($value$plusargs("SLOTS=%d", slots));
      if ($test$plusargs("SCS15")) env.settings.scs30 = 1'b0;
      env.ring_slots = 16'hFFFF;
      env.check_delivery = 1'b1;
      void'(soak_epoch());
      env.settings.cfg.n_subband = 3'd4;
      env.new_channel();
      start_traffic();
      spf = env.model.timing.slots_per_frame();
      fork
        env.watch_reports();
      join_none

      for (int s = 1; s <= slots; s++) begin
        int frame_slot;
        int next_frame;
        bit quiet_commit;
        bit quiet_sound;
        bit skip_data = 1'b0;
        cm_model_epoch epoch;
        env.wait_for_slot(s - 1);
        frame_slot = env.slot_in_frame(s - 1);
        next_frame = s + (spf - 1 - frame_slot);
        // the second frame always starts out of time, so that a short run sees one realignment or alarm
        if (!pulse_kind.exists(next_frame))
          pulse_kind[next_frame] = (pulse_kind.num() == 0 || env.rng.chance(30)) ? env.rng.range(1, 3) : 0;
        quiet_commit = pulse_kind[next_frame] != 0 && next_frame - s < 10;
        quiet_sound  = pulse_kind[next_frame] != 0 && next_frame - s < 6;
        if (pulse_kind.exists(s - 1) && pulse_kind[s-1] != 0) quiet_sound = 1'b1;

        // frame pulse for slot s when it starts a frame
        if (frame_slot == spf - 1) soak_pulse(pulse_kind[next_frame], s, skip_data);

        // one request at a time, placed in slot s - 1
        if (!quiet_commit && s - 1 >= committed && env.rng.chance(25)) begin
          longint unsigned access;
          epoch = soak_epoch();
          env.write_shadow();
          access = soak_commit_cycle(env.model.timing.slot_start(s));
          committed = env.model.commit(access, epoch);
          commits++;
          fork
            begin
              longint unsigned wanted = access;
              logic error;
              env.apb.write_at(wanted, REG_COMMIT, 32'h1, error);
              if (error || env.apb.last_access != wanted)
                env.fail($sformatf("commit access in cycle %0d, wanted %0d", env.apb.last_access, wanted));
              env.cover_commit(env.apb.last_access);
            end
          join_none
          $display("soak: commit D %0d k %0d sweeps %0d beams %0d subbands %0d shift %0d, access %0d, from slot %0d",
                   epoch.cfg.d_delay, epoch.cfg.k_forget, epoch.cfg.sweeps, epoch.cfg.n_beam, epoch.cfg.n_subband,
                   epoch.cfg.out_shift, access, epoch.first_slot);
        end

        // symbols of slot s
        epoch = env.model.epoch_of(s);
        frame_slot = env.slot_in_frame(s);
        if (!skip_data && epoch.symbol_table[frame_slot][0] == SYM_UL_DATA) data_symbols(s, 0, 1);
        else if (!skip_data && env.rng.chance(10)) env.plan_symbol(s, 0);
        if (!quiet_sound) begin
          for (int y = 1; y < SYMBOLS_PER_SLOT - 1; y++) begin
            if (epoch.symbol_table[frame_slot][y] == SYM_UL_SOUND) begin
              occasion(s, y, 1);
              env.new_channel();
              occasions++;
              break;
            end
          end
        end
        // Symbol 13 goes last, because the driver plays each port in planning
        // order and would push an earlier symbol out of its window.
        if (epoch.symbol_table[frame_slot][SYMBOLS_PER_SLOT-1] == SYM_UL_DATA) env.plan_symbol(s, SYMBOLS_PER_SLOT - 1);

        if (env.scoreboard.mismatches != mismatches_logged) begin
          mismatches_logged = env.scoreboard.mismatches;
          $display("soak: %0d beam mismatches by slot %0d", mismatches_logged, s - 1);
        end

        // The reads come after the draws of this slot and are left out when the
        // next slot has already begun, so that the stimulus of a seed does not
        // move. A commit write placed above starts 16 cycles or more from now,
        // after the two reads.
        if (env.sys.cycle + 32 < env.model.timing.slot_start(s)) env.check_alarm_counts($sformatf("slot %0d", s - 1));
      end
      wait_done(slots + 1);
      env.check_alarm_counts("end of run");
      begin
        int live = 0;
        foreach (env.sound.sets[i]) live += env.sound.sets[i].injected;
        $display("soak: %0d slots at %0d kHz, %0d occasions, %0d sets live, %0d commits, %0d deadlines, %0d skipped",
                 slots, env.settings.scs30 ? 30 : 15, occasions, live, commits, env.sound.deadlines, env.sound.skipped);
        $display("soak: pulses missing %0d, early %0d, late %0d", pulses_missing, pulses_early, pulses_late);
        env.checks++;
        if (live == 0) env.fail("no set went live");
      end
      env.check_counters();
      env.checks += env.counters_checked;
    endtask

    // -------------------------------------------------------------------------
    // ANTENNA COUNT CHANGE
    // -------------------------------------------------------------------------
    // A 32-antenna occasion goes live, the block is disabled, ant64 set and
    // enabled again. The first 64-antenna occasion must replace AVG. Slot
    // numbers restart at 0 with the enable, and the covariance store drops a
    // beat of a slot that is not newer than the newest occasion it has seen,
    // so the 64-antenna occasion is placed in slot 3 (+SECOND_SLOT=N moves it).
    task ant_change();
      int second = 3;
      void'($value$plusargs("SECOND_SLOT=%d", second));
      env.settings.ant64 = 1'b0;
      env.settings.cfg.k_forget = 4'd2;
      env.settings.cfg.n_subband = 3'd2;
      env.settings.cfg.d_delay = 3'd2;
      env.ul_driver.n_port_used = 2;
      env.ul_driver.junk_unused_ports = 1'b1;
      env.sounding_at(0, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      wait_done(3);
      expect_live(0, 2);

      change_antennas(1'b1);
      env.settings.symbol_table[0][3] = SYM_UL_DATA;
      env.sounding_at(second, 3);
      env.new_channel();
      start_traffic();
      if (second > 0) env.wait_for_slot(second - 1);
      data_around(second);
      occasion(second, 3, 1);
      data_around(second + 2);
      wait_done(second + 3);
      expect_live(second, second + 2);
      env.check_sound_counters();
    endtask

    // Block disabled, ANT64 changed and the models moved to the new
    // alignment. The caller enables again through start_traffic. A 64-antenna
    // build drives 32 antennas on two ports and junk on the other two.
    task change_antennas(bit ant64);
      longint unsigned disabled;
      close_reports();
      disable_block(disabled);
      set_antennas(ant64);
      realign_models();
    endtask

    // The ring pointers restart with the new static settings, so the reports
    // so far are checked now
    function void close_reports();
      env.check_reports();
      foreach (env.sound.sets[i]) env.sound.sets[i].reported = 1'b1;
      env.axi.headers.delete();
      env.axi.burst_addresses.delete();
      env.axi.address_cycles.delete();
    endfunction

    // Returns the access phase of the CTRL write
    task disable_block(output longint unsigned access);
      env.disable_flush(access);
    endtask

    // The change retires the active weights on the 64-antenna builds, which
    // UL16 does not do because it ignores ANT64
    function void set_antennas(bit ant64);
      env.settings.ant64 = ant64;
      if (n_ant_build == 64) begin
        env.ul_driver.n_port_used = ant64 ? 4 : 2;
        env.ul_driver.junk_unused_ports = !ant64;
        env.model.weights.retire();
      end
      env.sound.antenna_change(env.sys.cycle);
    endfunction

    // Slot numbers restart with the new alignment, and the active banks stay
    // live unless a change of the antenna count has retired them
    function void realign_models();
      for (int s = 0; s < SUBBAND_MAX; s++) begin
        bit live = env.model.weights.live_slot[s].size() > 0;
        env.model.weights.live_slot[s].delete();
        env.model.weights.live_bank[s].delete();
        if (!live) continue;
        env.model.weights.live_slot[s].push_back(-1000000);
        env.model.weights.live_bank[s].push_back(env.model.weights.active[s]);
      end
      env.model.epochs.delete();
      env.model.last_commit_valid = 1'b0;
      env.model.reset();
      env.sound.sequencer_free = 0;
      env.sound.sequencer_free_late = 0;
      env.realigned = 1'b1;
    endfunction

    // Enable again without touching the shadow registers, so the epochs keep
    // what was committed while the block was disabled
    task resume_traffic();
      cm_model_epoch epoch;
      env.enable(1'b1);
      epoch = env.settings_epoch();
      epoch.first_slot = -1000000;
      env.model.add_epoch(epoch);
      env.align_frame(env.sys.cycle + 40);
      env.ul_monitor.enabled = 1'b1;
    endtask

    // -------------------------------------------------------------------------
    // TRACKING
    // -------------------------------------------------------------------------
    // Tracking enabled from bring-up, on the environment's k = 0 and 24 PRBs
    // unless a case sets its own
    function void track_on(int warm_sweeps = WARM_SWEEPS_RESET, int refresh = REFRESH_RESET);
      env.settings.track_shadow = 1'b1;
      env.settings.cfg.track_en = 1'b1;
      env.settings.cfg.warm_sweeps = 2'(warm_sweeps);
      env.settings.cfg.refresh = TRK_REFRESH_W'(refresh);
    endfunction

    // The model's jobs of an occasion, one letter a subband (c cold, w warm,
    // l warm with tracking loss), must be those the test sets up
    function void expect_jobs(int occasion_slot, string kinds);
      cm_sound_set set = set_of(occasion_slot);
      string seen = "";
      env.checks++;
      if (set == null) begin
        env.fail($sformatf("no set of occasion %0d", occasion_slot));
        return;
      end
      foreach (set.jobs[j]) seen = {seen, set.jobs[j].warm ? (set.jobs[j].loss ? "l" : "w") : "c"};
      if (seen != kinds)
        env.fail($sformatf(
                 "occasion %0d: the model runs jobs %s, the tracking rules give %s", occasion_slot, seen, kinds));
      else $display("occasion %0d: jobs %s", occasion_slot, seen);
    endfunction

    // Shadow registers written and committed. A restart request reaches the
    // model as a clear event at the boundary that takes it.
    task commit_track(int want_slot);
      cm_model_epoch epoch;
      int first;
      env.write_shadow();
      env.request_commit();
      epoch = env.settings_epoch();
      first = env.model.commit(env.apb.last_access, epoch);
      if (epoch.cfg.restart) env.sound.restart_at(env.model.timing.slot_start(first));
      env.settings.cfg.restart = 1'b0;
      $display("commit: track_en %0b warm_sweeps %0d refresh %0d restart %0b, access %0d, from slot %0d",
               epoch.cfg.track_en, epoch.cfg.warm_sweeps, epoch.cfg.refresh, epoch.cfg.restart, env.apb.last_access,
               first);
      env.checks++;
      if (first != want_slot)
        env.fail($sformatf("the commit is taken at slot %0d, the test needs slot %0d", first, want_slot));
    endtask

    task expect_shadow2(cm_epoch_cfg_t cfg, string when);
      env.checks++;
      env.expect_read(REG_SHADOW2, cm_tb_env::shadow2_value(cfg), 32'hFFFF_FFFF, $sformatf("SHADOW2 %s", when));
    endtask

    // Cold, then warm twice on the same channel. The warm sets go live at the
    // boundaries the model gives, on its weights.
    task track_warm();
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      for (int s = 0; s <= 4; s += 2) env.sounding_at(s, 3);
      env.new_channel();
      start_traffic();
      for (int s = 0; s <= 4; s += 2) begin
        occasion(s, 3, 1);
        data_around(s + 2);
      end
      wait_done(7);
      for (int s = 0; s <= 4; s += 2) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwww");
      expect_jobs(4, "wwww");
      env.check_sound_counters();
    endtask

    // Refresh period 3 gives cold, warm, warm. The period is then lowered to
    // 1, below the count of 2, so the next job is cold and the later ones
    // alternate.
    task track_refresh();
      track_on(1, 3);
      env.settings.cfg.d_delay   = 3'd2;
      env.settings.cfg.n_subband = 3'd2;
      for (int s = 0; s <= 10; s += 2) env.sounding_at(s, 3);
      env.new_channel();
      start_traffic();
      for (int s = 0; s <= 4; s += 2) begin
        occasion(s, 3, 1);
        data_around(s + 2);
      end
      env.wait_for_slot(5);
      env.settings.cfg.refresh = TRK_REFRESH_W'(1);
      commit_track(6);
      for (int s = 6; s <= 10; s += 2) begin
        occasion(s, 3, 1);
        data_around(s + 2);
      end
      wait_done(13);
      for (int s = 0; s <= 10; s += 2) expect_live(s, s + 2);
      expect_jobs(0, "cc");
      expect_jobs(2, "ww");
      expect_jobs(4, "ww");
      expect_jobs(6, "cc");
      expect_jobs(8, "ww");
      expect_jobs(10, "cc");
      env.check_sound_counters();
    endtask

    // D = 4, so the warm first job of occasion 1 waits for its weight bank
    // until set 0 goes live at slot 4. A restart committed at the boundary
    // into slot 3 lands in that wait. Its write-back must leave V invalid, the
    // later jobs of occasion 1 are cold, and occasion 5 is cold in subband 0
    // only. The hardware clears the restart bit when it takes the commit.
    task track_restart();
      cm_sound_set set;
      track_on();
      env.settings.cfg.d_delay = 3'd4;
      env.sounding_at(0, 3);
      env.sounding_at(1, 3);
      env.sounding_at(5, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      occasion(1, 3, 1);
      data_around(4);
      data_around(5);
      env.wait_until(env.model.timing.slot_start(2) + SOUND_CLOSE_GUARD + 1000);
      env.settings.cfg.restart = 1'b1;
      commit_track(3);
      begin
        cm_epoch_cfg_t written = env.settings.cfg;
        written.restart = 1'b1;
        expect_shadow2(written, "before the commit is taken");
      end
      env.wait_until(env.model.timing.slot_start(3) + 10);
      expect_shadow2(env.settings.cfg, "after the commit is taken");
      occasion(5, 3, 1);
      data_around(9);
      wait_done(10);
      expect_live(0, 4);
      expect_live(1, 5);
      expect_live(5, 9);
      expect_jobs(0, "cccc");
      expect_jobs(1, "wccc");
      expect_jobs(5, "cwww");
      set = set_of(1);
      env.checks++;
      if (set == null || !set.jobs[0].clear_pending)
        env.fail("the restart does not land inside the first job of occasion 1 in the model");
      env.check_sound_counters();
    endtask

    // D = 3. Occasion 0 is cold, and its report port is held from the middle
    // of job 0 to a release after job 1 has decomposed, which gives the cycles
    // from a release to the next averaging start. Occasion 2 is warm and held
    // the same way, released so that the averaging pass of its job 2 starts 6
    // cycles ahead of the boundary into slot 4, where a RESTART commit is
    // taken. Jobs 0 and 1 wrote V back before the restart, so occasion 5 is
    // cold in subbands 0 and 1. Job 2 is cold and its clear-pending bit stays
    // clear, so its write-back sets V valid and occasion 5 is warm in
    // subbands 2 and 3.
    task track_clear_window();
      localparam int RESTART_LEAD = 6;  // averaging start to the boundary
      longint unsigned close_first;
      longint unsigned close_second;
      longint unsigned boundary;
      longint unsigned release_first;
      longint unsigned release_second;
      longint unsigned seen;
      longint unsigned lead;
      int words = (n_ant_build * (n_ant_build + 1) + 31) / 32;
      int first;
      cm_model_epoch epoch;
      cm_sound_set set;
      track_on();
      // a port always ready gives the same cycles after every release
      env.axi.ready_percent = 100;
      env.settings.cfg.d_delay = 3'd3;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      env.sounding_at(5, 3);
      env.new_channel();
      start_traffic();
      close_first = env.model.timing.slot_start(1) + SOUND_CLOSE_GUARD;
      close_second = env.model.timing.slot_start(3) + SOUND_CLOSE_GUARD;
      boundary = env.model.timing.slot_start(4);
      release_first = close_first + 3 * longint'(env.sound.job_cycles(8));
      env.sound.report_closed_until = release_first;
      occasion(0, 3, 1);
      occasion(2, 3, 1);
      data_around(3);
      data_around(5);

      // release to averaging start
      hold_reports(close_first + 1000, release_first);
      wait_avg_start(0, seen);
      lead = seen - release_first;
      $display("clear_window: averaging start of job 2 in cycle %0d, %0d cycles after the release", seen, lead);
      env.checks++;
      if (seen < release_first || lead > 2000) begin
        env.fail($sformatf(
                 "the averaging pass of job 2 starts in cycle %0d, not after the release in %0d", seen, release_first));
        return;
      end

      // restart in the averaging pass of job 2 of occasion 2
      release_second = boundary - RESTART_LEAD - lead;
      env.sound.report_closed_until = release_second;
      env.wait_until(close_second + 1000);
      env.axi.stalled = 1'b1;
      env.settings.cfg.restart = 1'b1;
      env.write_shadow();
      env.request_commit();
      epoch = env.settings_epoch();
      first = env.model.commit(env.apb.last_access, epoch);
      env.settings.cfg.restart = 1'b0;
      env.checks++;
      if (first != 4) env.fail($sformatf("the restart commit is taken at slot %0d, the test needs slot 4", first));
      while (env.sys.cycle + 1 < release_second) @(posedge env.sys.clk);
      env.axi.stalled = 1'b0;
      wait_avg_start(0, seen);
      env.sound.pin_start(2, 2, seen);
      env.sound.restart_at(boundary);
      $display("clear_window: restart at the boundary in cycle %0d, averaging start of job 2 in cycle %0d", boundary,
               seen);
      env.checks++;
      if (seen + 2 >= boundary || seen + words <= boundary + 1)
        env.fail($sformatf(
                 "the restart in cycles [%0d, %0d] misses the averaging pass of job 2 from cycle %0d",
                 boundary - 2,
                 boundary + 1,
                 seen
                 ));

      occasion(5, 3, 1);
      data_around(8);
      landing_of_restart(seen);
      wait_done(9);
      expect_live(0, 3);
      expect_live(2, 5);
      expect_live(5, 8);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwcc");
      expect_jobs(5, "ccww");
      set = set_of(2);
      env.checks++;
      if (set == null || set.jobs.size() != 4 || set.jobs[2].clear_pending || set.jobs[1].clear_pending)
        env.fail("the model sets a clear-pending bit for a restart outside the window of jobs 1 and 2");
      env.check_sound_counters();
    endtask

    // The restart pulse seen through the bench probes must lie after the
    // averaging start and before the averaging done of the same pass
    task landing_of_restart(longint unsigned start);
      longint unsigned done = 0;
      env.wait_until(start + 200);
      foreach (probe_avg_done[i]) if (done == 0 && probe_avg_done[i] > start) done = probe_avg_done[i];
      env.checks++;
      if (probe_restart.size() != 1 || done == 0 || probe_restart[0] <= start || probe_restart[0] >= done)
        env.fail($sformatf(
                 "%0d restart pulses, the first in cycle %0d, around the averaging pass from %0d to %0d",
                 probe_restart.size(),
                 (probe_restart.size() > 0) ? probe_restart[0] : 0,
                 start,
                 done
                 ));
      else
        $display(
            "clear_window: restart pulse in cycle %0d, inside the averaging pass from %0d to its done in %0d",
            probe_restart[0],
            start,
            done
        );
    endtask

    // Report port held from `hold` up to the cycle before `open`
    task hold_reports(longint unsigned hold, longint unsigned open);
      env.wait_until(hold);
      env.axi.stalled = 1'b1;
      while (env.sys.cycle + 1 < open) @(posedge env.sys.clk);
      env.axi.stalled = 1'b0;
    endtask

    // Occasion 0 is cold and sets V valid. The block is disabled and RESTART
    // committed on its own, or with new warm sweeps, refresh, beam count and
    // sounding symbol in one request. The request completes at once, clears RESTART and
    // clears every V valid flag, so after the enable the jobs of occasion 0
    // are cold and those of occasion 2 warm. AVG stays valid across the
    // disable, so only the restart makes the first jobs cold.
    task track_restart_disabled(bit with_settings);
      longint unsigned disabled;
      longint unsigned access;
      int symbol = with_settings ? 5 : 3;
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      wait_done(3);
      expect_live(0, 2);
      expect_jobs(0, "cccc");

      close_reports();
      disable_block(disabled);
      env.settings.cfg.restart = 1'b1;
      if (with_settings) begin
        env.settings.cfg.warm_sweeps = 2'd3;
        env.settings.cfg.refresh = TRK_REFRESH_W'(2);
        env.settings.cfg.n_beam = 5'd3;
        for (int slot = 0; slot <= 2; slot += 2) begin
          env.settings.symbol_table[slot][3] = SYM_UL_DATA;
          env.sounding_at(slot, symbol);
        end
        env.write_shadow();
      end else begin
        env.write_reg(REG_SHADOW2, cm_tb_env::shadow2_value(env.settings.cfg));
      end
      env.request_commit();
      access = env.apb.last_access;
      env.sound.restart_disabled(access);
      env.settings.cfg.restart = 1'b0;
      $display("commit while disabled: access %0d, warm_sweeps %0d refresh %0d beams %0d", access,
               env.settings.cfg.warm_sweeps, env.settings.cfg.refresh, env.settings.cfg.n_beam);
      env.wait_until(access + 3);
      env.checks += 2;
      env.expect_read(REG_COMMIT, 32'h0, 32'h1, "COMMIT.REQUEST after a request while disabled");
      expect_shadow2(env.settings.cfg, "after the commit completed while disabled");
      realign_models();

      resume_traffic();
      occasion(0, symbol, 1);
      data_around(2);
      occasion(2, symbol, 1);
      data_around(4);
      wait_done(5);
      expect_live(0, 2);
      expect_live(2, 4);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwww");
      env.check_sound_counters();
    endtask

    // Cold on one channel, then the channel is replaced at k = 0. The first
    // warm job of every subband loses track, which raises the alarm and its
    // interrupt, and the next jobs are cold, then warm again.
    task track_loss();
      logic [31:0] value;
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      for (int s = 0; s <= 6; s += 2) env.sounding_at(s, 3);
      env.new_channel();
      start_traffic();
      env.write_reg(REG_IRQ_ENABLE, 32'h1 << ALARM_TRACK_LOSS);
      occasion(0, 3, 1);
      data_around(2);
      env.new_channel();
      for (int s = 2; s <= 6; s += 2) begin
        occasion(s, 3, 1);
        data_around(s + 2);
      end
      env.wait_for_slot(3);
      env.checks++;
      if (env.sys.irq !== 1'b0) env.fail("irq is high before any job lost track");
      env.wait_for_slot(4);
      env.checks += 2;
      if (env.sys.irq !== 1'b1) env.fail("irq is low after the jobs of occasion 2 lost track");
      env.read_reg(REG_IRQ_STATUS, value);
      if (value !== (32'h1 << ALARM_TRACK_LOSS)) env.fail($sformatf("IRQ_STATUS reads %h after the loss", value));
      wait_done(9);
      for (int s = 0; s <= 6; s += 2) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      expect_jobs(2, "llll");
      expect_jobs(4, "cccc");
      expect_jobs(6, "wwww");
      env.check_sound_counters();
    endtask

    // Two 64-antenna occasions, cold and warm, then the block is disabled,
    // STATIC0.ANT64 cleared and the block enabled again. At 64 antennas the
    // first job after the change is cold and bit-exact. UL16 ignores ANT64, so
    // its job stays warm. The next job at 32 antennas is warm and keeps track.
    task track_ant_change();
      int second = 4;
      bit wide = (n_ant_build == 64);
      track_on();
      env.settings.cfg.n_subband = 3'd2;
      env.settings.cfg.d_delay   = 3'd2;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      occasion(2, 3, 1);
      data_around(4);
      wait_done(5);
      expect_live(0, 2);
      expect_live(2, 4);
      expect_jobs(0, "cc");
      expect_jobs(2, "ww");

      change_antennas(1'b0);
      env.settings.symbol_table[0][3] = SYM_UL_DATA;
      env.settings.symbol_table[2][3] = SYM_UL_DATA;
      env.sounding_at(second, 3);
      env.sounding_at(second + 2, 3);
      start_traffic();
      env.wait_for_slot(second - 1);
      data_around(second);
      occasion(second, 3, 1);
      data_around(second + 2);
      occasion(second + 2, 3, 1);
      data_around(second + 4);
      wait_done(second + 5);
      expect_live(second, second + 2);
      expect_live(second + 2, second + 4);
      expect_jobs(second, wide ? "cc" : "ww");
      expect_jobs(second + 2, "ww");
      show_capture(second + 2);
      env.check_sound_counters();
    endtask

    // 32 antennas on the 64-antenna build. Occasion 0 has no energy, and the
    // report port stalls from the middle of its first job until after the
    // disable, so its second job waits for the writer. Occasion 1 is then
    // closed and not taken, and occasion 2 still open, when the block is
    // disabled. The flush at the disable cuts the second job and abandons both
    // occasions. The writer has started the burst of the first job's record,
    // so that report alone is written once the port opens. ANT64 is set and
    // the block enabled, and the first 64-antenna occasion is cold. No set has gone live
    // before it, so data is planned only from its go-live slot on, where every
    // beam is built from it.
    task track_ant_pending();
      longint unsigned disabled;
      longint unsigned stall_from;
      cm_sound_set set;
      track_on();
      env.settings.n_prb = PRB_MIN;
      env.settings.ant64 = 1'b0;
      env.settings.cfg.n_subband = 3'd2;
      env.settings.cfg.sweeps = 4'd4;
      env.settings.cfg.d_delay = 3'd4;
      env.ul_driver.n_port_used = 2;
      env.ul_driver.junk_unused_ports = 1'b1;
      for (int slot = 0; slot <= 2; slot++) env.sounding_at(slot, 3);
      env.new_channel();
      start_traffic();
      stall_from = env.model.timing.slot_start(1) + SOUND_CLOSE_GUARD + longint'(env.sound.job_cycles(4)) / 2;
      env.sound.report_closed_until = env.model.timing.symbol_start(2, 5) + 3000;
      fork
        begin
          env.wait_until(stall_from);
          env.axi.stalled = 1'b1;
          env.wait_until(env.sound.report_closed_until - 1);
          env.axi.stalled = 1'b0;
        end
      join_none
      foreach (env.silent[s]) env.silent[s] = 1'b1;
      occasion(0, 3, 1);
      foreach (env.silent[s]) env.silent[s] = 1'b0;
      occasion(1, 3, 1);
      occasion(2, 3, 1);
      env.wait_until(env.model.timing.symbol_start(2, 5));
      disable_block(disabled);
      $display("block disabled in cycle %0d, report port stalled from %0d to %0d", disabled, stall_from,
               env.sound.report_closed_until);
      set = set_of(0);
      env.checks++;
      if (set == null || set.keep != 4'b0011 || !set.abandoned || set.reports() != 1) begin
        env.fail("the model does not abandon occasion 0 without energy, with one report, at the disable");
        return;
      end
      env.wait_until(env.sound.report_closed_until + REPORT_LAG + REPORT_BEATS_LAG + 1000);
      close_reports();
      set_antennas(1'b1);
      realign_models();
      env.checks += 2;
      set = set_of(1);
      if (set == null || !set.abandoned) env.fail("the model still runs the closed occasion 1 after the disable");
      if (set_of(2) != null) env.fail("the model still runs the open occasion 2 after the disable");

      for (int slot = 1; slot <= 2; slot++) env.settings.symbol_table[slot][3] = SYM_UL_DATA;
      env.settings.cfg.d_delay = 3'd2;
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_symbols(2, 0, 2);
      wait_done(3);
      expect_live(0, 2);
      expect_jobs(0, "cc");
      env.check_sound_counters();
    endtask

    // -------------------------------------------------------------------------
    // FLUSH AT A DISABLE
    // -------------------------------------------------------------------------
    // Design review S18. Slot 2 sounds in symbols 3 to 5, and ENABLE is
    // cleared halfway through the first run of symbol 4, when the runs of
    // symbol 3 have opened occasion 2 and that run is in the MAC array. The block is
    // enabled again without a soft reset. The flush abandons both, so no run
    // of the old count drains after the enable, and the occasion of the new
    // slot 1 goes live at slot 3 from its own vectors.
    task flush_cov();
      longint unsigned disabled;
      longint unsigned caught;
      env.settings.cfg.d_delay  = 3'd2;
      env.settings.cfg.k_forget = 4'd1;
      env.sounding_at(0, 3);
      for (int y = 3; y <= 5; y++) env.sounding_at(2, y);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      env.new_channel();
      occasion(2, 3, 3);
      caught = env.model.timing.symbol_start(2, 4) + env.settings.lead +
          2 * SUBCARRIERS_PER_PRB * env.settings.n_prb / int'(env.settings.cfg.n_subband);
      env.wait_until(caught);
      env.checks++;
      if (env.sound.run_vectors.size() == 0 || env.sound.occasions.size() != 1)
        env.fail($sformatf(
                 "the disable catches %0d vectors of a run and %0d open occasions, the test wants both",
                 env.sound.run_vectors.size(),
                 env.sound.occasions.size()
                 ));
      disable_block(disabled);
      env.checks++;
      if (env.sound.occasions.size() != 0) env.fail("the model keeps an occasion open across the disable");
      close_reports();
      realign_models();

      for (int y = 3; y <= 5; y++) env.settings.symbol_table[2][y] = SYM_UL_DATA;
      env.settings.symbol_table[0][3] = SYM_UL_DATA;
      env.sounding_at(1, 3);
      env.new_channel();
      start_traffic();
      occasion(1, 3, 1);
      data_around(3);
      wait_done(4);
      expect_live(0, 2);
      expect_live(1, 3);
      env.check_sound_counters();
    endtask

    // Design review X3. Warm tracking at 64 antennas: occasion 0 is cold and
    // occasion 2 warm. ENABLE is cleared in the decomposition of the second
    // job of occasion 2, then ANT64 is cleared and the block enabled. Only the
    // first job of occasion 2 reports, nothing of it goes live, the beams are
    // zero until the first 32-antenna set goes live, and its jobs are cold.
    task flush_ant_change();
      longint unsigned disabled;
      longint unsigned cut;
      cm_sound_set set;
      cm_sound_job_result job;
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      occasion(2, 3, 1);
      data_around(4);
      env.wait_until(env.model.timing.slot_start(3) + SOUND_CLOSE_GUARD + 32);
      expect_live(0, 2);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwww");
      set = set_of(2);
      if (set == null) return;
      job = set.jobs[1];
      cut = (job.decide_late + job.done_early) / 2;
      $display("flush_ant_change: second job of occasion 2 decides in [%0d, %0d] and is done in [%0d, %0d]",
               job.decide_early, job.decide_late, job.done_early, job.done_late);
      env.wait_until(cut);
      disable_block(disabled);
      env.checks++;
      if (!set.abandoned || set.reports() != 1)
        env.fail($sformatf("the model keeps occasion 2 or gives it %0d reports after the disable", set.reports()));
      env.wait_until(set.done_late + REPORT_LAG + REPORT_BEATS_LAG);
      close_reports();
      set_antennas(1'b0);
      realign_models();

      env.settings.symbol_table[0][3] = SYM_UL_DATA;
      start_traffic();
      env.wait_for_slot(1);
      data_around(2);
      occasion(2, 3, 1);
      data_around(4);
      wait_done(5);
      expect_live(2, 4);
      expect_jobs(2, (n_ant_build == 64) ? "cccc" : "wwww");
      env.check_sound_counters();
    endtask

    // -------------------------------------------------------------------------
    // DISABLE AROUND A SLOT START
    // -------------------------------------------------------------------------
    // The set of occasion 0 goes live at slot 2. CTRL.ENABLE is then cleared
    // with its access phase in each cycle from S - 6 to S + 2 of three kinds
    // of slot start S: the first frame start after an enable, the natural
    // boundary into slot 1, and the frame start of a late pulse 2,000 cycles
    // into slot 0. Each disable is followed by an enable on a new frame. The
    // testbench records every event of the published position that comes
    // without its valid flag, and there must be none.
    task disable_edge();
      string kinds[3] = '{"start", "natural", "late"};
      longint unsigned access;
      env.settings.cfg.d_delay = 3'd2;
      env.settings.pulse_offset = 40;
      env.sounding_at(0, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      wait_done(3);
      expect_live(0, 2);
      env.disable_flush(access);
      wait_flush_end();
      realign_models();
      env.settings.symbol_table[0][3] = SYM_UL_DATA;

      foreach (kinds[k]) for (int offset = -6; offset <= 2; offset++) disable_near(kinds[k], offset);

      // run on the weights that stayed live
      resume_edge();
      data_symbols(0, 0, 2);
      wait_done(1);
      env.wait_until(env.model.timing.symbol_start(1, 5) + 1000);
      expect_position(env.sys.cycle, "POSITION in slot 1 after the last enable");
      check_edge_probes();
      env.check_sound_counters();
    endtask

    // One enable, one slot start and one disable, `offset` cycles from the
    // slot start. The position reads held once the flush is over.
    task disable_near(string kind, int offset);
      longint unsigned boundary;
      longint unsigned access;
      longint unsigned first;
      logic [31:0] late_before;
      logic [31:0] late_after;
      resume_edge();
      first = env.model.timing.frame_start;
      boundary = first;
      if (kind == "natural") begin
        env.plan_data(0, 0);
        boundary = env.model.timing.slot_start(1);
        env.wait_until(boundary - 2000);
        expect_position(env.sys.cycle, "POSITION before the boundary into slot 1");
      end else if (kind == "late") begin
        env.read_reg(REG_ALARM_COUNT + 12'(4 * ALARM_PULSE_LATE), late_before);
        boundary = first + EDGE_LATE_CUT;
        if (!env.model.timing.pulse_is_late(boundary)) env.fail("late pulse case set up wrongly");
        env.pulse_gen.schedule(boundary - env.settings.pulse_offset - PULSE_TO_FRAME);
      end
      env.disable_flush(access, longint'(boundary) + offset);
      wait_flush_end();
      env.expect_read(REG_POSITION, 32'h0, 32'hFFFF_FFFF, $sformatf("POSITION after a disable at %s offset %0d", kind,
                                                                     offset));
      env.expect_read(REG_ABS_SLOT, 32'h0, 32'hFFFF_FFFF, $sformatf("ABS_SLOT after a disable at %s offset %0d", kind,
                                                                     offset));
      env.checks += 2;
      realign_models();

      // The disable holds the published position from access + 3, so a slot
      // start up to access + 2 is published and a later one is not
      if (kind != "start") expect_slot_start(first, 1'b1, kind);
      expect_slot_start(boundary, offset >= -2 && kind != "late", kind);
      if (kind == "late") expect_realign(boundary, offset >= -2);
      expect_valid_fall(access, kind != "start" || offset >= -2, kind);

      // A pulse counts only while the enable holds up to S - 3, and a disable
      // lowers it from the cycle after its access phase
      if (kind == "late") begin
        int want = (offset >= -3) ? 1 : 0;
        int added;
        env.read_reg(REG_ALARM_COUNT + 12'(4 * ALARM_PULSE_LATE), late_after);
        added = int'(late_after[15:0]) - int'(late_before[15:0]);
        env.model.events[EVENT_PULSE_LATE] += want;
        env.checks++;
        if (added != want)
          env.fail($sformatf("a disable at the late frame start offset %0d adds %0d late pulse alarms, expected %0d",
                             offset, added, want));
      end
      $display("disable_edge: %s slot start in cycle %0d, disable access phase in cycle %0d (offset %0d)", kind,
               boundary, access, offset);
    endtask

    // Enable again, first pulse 40 cycles on
    task resume_edge();
      env.write_shadow();
      env.request_commit();
      resume_traffic();
    endtask

    task wait_flush_end();
      logic [31:0] value;
      int guard = 0;
      do env.read_reg(REG_CTRL, value); while (value[CTRL_SOFT_RESET] && guard++ < 200);
      env.checks++;
      if (value[CTRL_SOFT_RESET] || value[CTRL_ENABLE]) env.fail($sformatf("CTRL reads %h after the disable", value));
    endtask

    // POSITION and ABS_SLOT against the model, read well inside a symbol
    task expect_position(longint unsigned cycle, string what);
      int abs_slot;
      int slot;
      int symbol;
      logic [31:0] want;
      env.model.timing.position(cycle, abs_slot, slot, symbol);
      want = {1'b1, 5'h0, 10'(abs_slot / env.model.timing.slots_per_frame()), 4'h0, 4'(symbol), 3'h0, 5'(slot)};
      env.expect_read(REG_POSITION, want, 32'h83FF_0F1F, what);
      env.expect_read(REG_ABS_SLOT, 32'(abs_slot), 32'h0000_FFFF, what);
      env.checks += 2;
    endtask

    function void expect_slot_start(longint unsigned cycle, bit wanted, string kind);
      bit seen = 1'b0;
      foreach (probe_ul_slot_start[i]) if (probe_ul_slot_start[i] == cycle) seen = 1'b1;
      env.checks++;
      if (seen != wanted)
        env.fail($sformatf("%s: UL slot start %s in cycle %0d", kind, wanted ? "missing" : "published", cycle));
    endfunction

    function void expect_realign(longint unsigned cycle, bit wanted);
      bit seen = 1'b0;
      foreach (probe_realign[i]) if (probe_realign[i] == cycle) seen = 1'b1;
      env.checks++;
      if (seen != wanted)
        env.fail($sformatf("realignment pulse at the late frame start in cycle %0d %s", cycle,
                           wanted ? "missing" : "published"));
    endfunction

    // Counters that ran until the disable stop in access + 3 in both
    // directions, and counters never started give no fall
    function void expect_valid_fall(longint unsigned access, bit running, string kind);
      longint unsigned falls[2][$];
      falls[0] = probe_ul_valid_fall.find(c) with (c + 16 >= access && c <= access + 64);
      falls[1] = probe_dl_valid_fall.find(c) with (c + 16 >= access && c <= access + 64);
      for (int d = 0; d < (env.scoreboard.dl_subject ? 2 : 1); d++) begin
        env.checks++;
        if (running ? (falls[d].size() != 1 || falls[d][0] != access + 3) : falls[d].size() != 0)
          env.fail($sformatf("%s: %s valid flag falls %0d times near the disable in cycle %0d, first in %0d", kind,
                             d ? "DL" : "UL", falls[d].size(), access, (falls[d].size() > 0) ? falls[d][0] : 0));
      end
    endfunction

    function void check_edge_probes();
      env.checks++;
      foreach (probe_event_invalid[i])
        if (i < 10) env.fail($sformatf("position event with the valid flag low in cycle %0d", probe_event_invalid[i]));
      $display("disable_edge: %0d UL slot starts and %0d realignments published, %0d events without valid",
               probe_ul_slot_start.size(), probe_realign.size(), probe_event_invalid.size());
    endfunction

    // -------------------------------------------------------------------------
    // SUPERSEDED SETS
    // -------------------------------------------------------------------------
    // Design review X1. Sounding in symbol 1 of every slot at D = 2, on four
    // subbands at 16 antennas and on two at 64, which leaves the same margin of
    // about half a slot. The set of occasion 2 is made late, and data in symbol
    // 13 of every slot shows which set is live. Symbol 0 would close each
    // occasion with the first drain beat of the next slot, before the guard.
    //
    // With the report port stalled from the middle of the first job of
    // occasion 2 to 2,000 cycles into slot 4, set 2 completes in slot 4. The
    // first job of occasion 3 then waits for the bank that set 2 holds, so set
    // 2 is superseded and never goes live, and set 3 and every later set go
    // live on time. A longer stall would hold the accumulation bank of
    // occasion 2 past the first drain beat of occasion 4, which would then be
    // skipped for want of a bank.
    //
    // An early frame pulse 20,000 cycles into slot 3 starts slot 4 while the
    // jobs of occasion 2 run, so set 2 is late as well. The realignment
    // abandons the open occasion 3 (covariance section), and the next
    // occasion closes only after set 2 has gone live at slot 5, so nothing is
    // superseded. The slot that the pulse cuts short carries no data.
    task supersede(bit by_stall);
      localparam int LAST = 6;
      localparam longint unsigned CUT = 20000;
      localparam longint unsigned STALL_END = 2000;
      longint unsigned start;
      int abs_slot;
      cm_sound_set set;
      env.settings.cfg.d_delay   = 3'd2;
      env.settings.cfg.k_forget  = 4'd1;
      env.settings.cfg.n_subband = (n_ant_build == 64) ? 3'd2 : 3'd4;
      for (int slot = 0; slot < SLOTS_PER_FRAME_MAX; slot++) env.sounding_at(slot, 1);
      env.new_channel();
      start_traffic();
      for (int slot = 0; slot <= 3; slot++) begin
        occasion(slot, 1, 1);
        env.new_channel();
        if (slot >= 1 && !(slot == 3 && !by_stall)) data_symbols(slot, 13, 1);
      end

      env.wait_for_slot(3);
      start = env.model.timing.slot_start(3) + CUT;
      if (by_stall) begin
        env.sound.report_closed_until = env.model.timing.slot_start(4) + STALL_END;
        fork
          begin
            env.wait_until(env.model.timing.slot_start(3) + SOUND_CLOSE_GUARD + longint'(env.sound.job_cycles(
                           int'(env.settings.cfg.sweeps))) / 2);
            env.axi.stalled = 1'b1;
            env.wait_until(env.sound.report_closed_until - 1);
            env.axi.stalled = 1'b0;
          end
        join_none
      end else begin
        // the model runs occasion 2 once it knows the new slot boundary
        env.run_hold = start + 2;
        env.pulse_gen.schedule(start - env.settings.pulse_offset - PULSE_TO_FRAME);
        env.wait_until(start);
        abs_slot = env.model.timing.abs_slot_at(start) + 1;
        env.model.timing.align(start, abs_slot);
        env.realigned = 1'b1;
        env.model.events[EVENT_PULSE_EARLY]++;
        for (int i = env.sound.occasions.size() - 1; i >= 0; i--) begin
          if (env.sound.occasions[i].abs_slot < abs_slot - 1) continue;
          env.sound.given_up[env.sound.occasions[i].abs_slot] = 1'b1;
          env.sound.occasions.delete(i);
        end
        env.sound.last_opened = null;
        $display("supersede: early frame pulse starts slot %0d in cycle %0d and abandons the open occasion", abs_slot,
                 start);
      end

      for (int slot = 4; slot <= LAST; slot++) begin
        occasion(slot, 1, 1);
        env.new_channel();
        data_symbols(slot, 13, 1);
      end
      for (int slot = LAST + 1; slot <= LAST + 2; slot++) data_symbols(slot, 13, 1);
      wait_done(LAST + 3);

      set = set_of(2);
      env.checks += 2;
      if (set == null || !set.deadline || set.superseded != by_stall)
        env.fail($sformatf("the model does not make set 2 late%s", by_stall ? " and supersede it" : ""));
      if ((set_of(3) == null) == by_stall) env.fail("the model keeps occasion 3 across the realignment, or loses it");
      for (int slot = 0; slot <= LAST; slot++) begin
        if (slot == 2) begin
          if (!by_stall) expect_live(2, 5);
        end else if (slot != 3 || by_stall) expect_live(slot, slot + 2);
      end
      env.check_superseded(by_stall ? 1 : 0);
      env.check_sound_counters();
    endtask

    // Occasion 2 is warm. A soft reset lands near the end of the write-back of
    // its second job and abandons the occasion with two reports written.
    // Occasion 5 must be cold in subband 1 and warm in the others.
    task track_reset_wback();
      cm_sound_set cut;
      longint unsigned wback_start;
      longint unsigned reset_cycle;
      int guard = 0;
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      // the report of the cut job must be written before the reset
      env.axi.ready_percent = 100;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      env.sounding_at(5, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      occasion(2, 3, 1);
      env.wait_for_slot(3);
      probe_wback_start.delete();
      probe_wback_done.delete();
      while (probe_wback_start.size() < 2 && guard++ < 400000) @(posedge env.sys.clk);
      if (probe_wback_start.size() < 2) begin
        env.fail("occasion 2 gives no second write-back");
        return;
      end
      wback_start = probe_wback_start[1];
      env.soft_reset(wback_start + n_ant_build - 5);
      reset_cycle = env.soft_reset_access + 1;
      $display("soft reset from cycle %0d, write-back of the second job began in %0d", reset_cycle, wback_start);
      env.checks++;
      foreach (probe_wback_done[i])
        if (probe_wback_done[i] > wback_start && probe_wback_done[i] <= reset_cycle)
          env.fail($sformatf("the write-back ended in cycle %0d, before the soft reset", probe_wback_done[i]));
      cut = set_of(2);
      env.checks++;
      if (cut == null || !cut.abandoned || cut.jobs.size() < 2)
        env.fail("the model has no abandoned set of occasion 2");
      else env.sound.writeback_cut(cut, 1, reset_cycle);
      env.axi.ready_percent = 80;

      occasion(5, 3, 1);
      data_around(7);
      wait_done(8);
      expect_live(0, 2);
      expect_live(5, 7);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwww");
      expect_jobs(5, "wcww");
      env.check_sound_counters();
    endtask

    // Hardware reset inside the first warm job of occasion 2. After a new
    // bring-up every V is invalid, so the jobs are cold, then warm.
    task track_reset_hw();
      longint unsigned trigger;
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      env.plan_sound_symbol(2, 3);
      env.wait_for_slot(3);
      wait_avg_start(0, trigger);
      env.checks++;
      if (!env.sound.would_be_warm(0, env.model.epoch_of(2).cfg, trigger))
        env.fail("the first job of occasion 2 would not be warm");
      env.wait_until(trigger + env.sound.avg_cycles() + env.sound.transform_cycles() / 2);
      $display("hardware reset at cycle %0d, averaging pass of subband 0 began in %0d", env.sys.cycle, trigger);
      expect_live(0, 2);
      expect_jobs(0, "cccc");
      env.check_reports();
      foreach (env.sound.sets[i]) env.sound.sets[i].reported = 1'b1;
      env.reset_mid_run();

      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      occasion(2, 3, 1);
      data_around(4);
      wait_done(5);
      expect_live(0, 2);
      expect_live(2, 4);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwww");
      env.check_sound_counters();
    endtask

    // The no_bank case of D = 4 with tracking. Occasion 3 finds no bank while
    // the warm first job of occasion 1 waits for its weight bank. The skip
    // clears no V valid flag, so occasions 1 and 2 stay warm, and occasion 8,
    // the first opened after the skip, is marked and cold.
    task track_no_bank();
      cm_sound_set set;
      track_on();
      env.settings.cfg.d_delay = 3'd4;
      for (int s = 0; s < 4; s++) env.sounding_at(s, 6);
      env.sounding_at(8, 6);
      env.new_channel();
      start_traffic();
      for (int s = 0; s <= 8; s++) begin
        if (s >= 3) data_symbols(s, 0, 1);
        if (s < 4) occasion(s, 6, 1);
      end
      env.wait_for_slot(7);
      occasion(8, 6, 1);
      data_around(12);
      wait_done(13);
      expect_live(0, 4);
      expect_live(1, 5);
      expect_live(2, 6);
      expect_live(8, 12);
      set = set_of(3);
      env.checks++;
      if (set == null || !set.skipped) env.fail("the model does not skip occasion 3 for want of a bank");
      expect_jobs(0, "cccc");
      expect_jobs(1, "wwww");
      expect_jobs(2, "wwww");
      expect_jobs(8, "cccc");
      env.check_sound_counters();
    endtask

    // As above with two subbands, to stay within the CI budget, and sounding
    // in slots 0 to 5. Occasion 4 opens after the skip while the warm jobs of
    // occasions 1 and 2 are still to run, so the mark must stay with occasion
    // 4: occasions 1 and 2 are warm, occasion 4 is cold and sets V valid, and
    // occasion 5 is warm again. The run ends at the start of slot 9, where set
    // 5 goes live, so that slot has no data.
    task track_skip_mark();
      cm_sound_set set;
      track_on();
      env.settings.cfg.d_delay = 3'd4;
      env.settings.cfg.n_subband = 3'd2;
      for (int slot = 0; slot <= 5; slot++) env.sounding_at(slot, 6);
      env.new_channel();
      start_traffic();
      for (int slot = 0; slot <= 8; slot++) begin
        if (slot >= 4 && slot != 7) data_symbols(slot, 0, 1);
        if (slot <= 5) occasion(slot, 6, 1);
      end
      wait_done(9);
      expect_live(0, 4);
      expect_live(1, 5);
      expect_live(2, 6);
      expect_live(4, 8);
      expect_live(5, 9);
      set = set_of(3);
      env.checks++;
      if (set == null || !set.skipped) env.fail("the model does not skip occasion 3 for want of a bank");
      expect_jobs(0, "cc");
      expect_jobs(1, "ww");
      expect_jobs(2, "ww");
      expect_jobs(4, "cc");
      expect_jobs(5, "ww");
      env.check_sound_counters();
    endtask

    // Subband 2 has no energy in the warm occasion 2, which must not lose
    // track. Its stored V, mask and flag stay as occasion 0 left them, so
    // occasion 4 is warm from that V.
    task track_no_energy();
      cm_sound_set set;
      track_on();
      // a silent subband has a zero AVG only with k = 0
      env.settings.cfg.k_forget = 4'd0;
      env.settings.cfg.d_delay = 3'd2;
      for (int s = 0; s <= 4; s += 2) env.sounding_at(s, 5);
      env.new_channel();
      start_traffic();
      occasion(0, 5, 1);
      data_around(2);
      env.silent[2] = 1'b1;
      occasion(2, 5, 1);
      data_around(4);
      env.silent[2] = 1'b0;
      occasion(4, 5, 1);
      data_around(6);
      wait_done(7);
      for (int s = 0; s <= 4; s += 2) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwww");
      expect_jobs(4, "wwww");
      set = set_of(2);
      env.checks++;
      if (set == null || set.keep != 4'b0100) env.fail("the model does not keep subband 2 in occasion 2");
      env.check_sound_counters();
    endtask

    // Two equal eigenvalues: the warm jobs rotate the pair freely, which must
    // not be taken for a loss. The dump compares the projector.
    task track_repeated();
      env.channel = CHANNEL_REPEATED;
      env.settings.cfg.n_beam = 5'd2;
      track_warm();
    endtask

    // Every warm job of the occasion that has energy must have summed a real
    // E_best, so that the test compares more than zeros
    function void show_capture(int occasion_slot);
      cm_sound_set set = set_of(occasion_slot);
      if (set == null) return;
      foreach (set.jobs[j]) begin
        cm_sound_job_result job = set.jobs[j];
        if (!job.warm || job.no_energy) continue;
        $display("occasion %0d subband %0d: E_prev / E_best %.4f over %0d beams, CAPTURE_THR %0d / 256",
                 occasion_slot, job.subband, real'(job.e_prev) / real'(job.e_best), job.capture_count,
                 set.source.cfg.capture_thr);
        env.checks++;
        if (job.e_best <= 0 || job.capture_count == 0)
          env.fail($sformatf("%s sums no captured energy", job.describe()));
      end
    endfunction

    // Occasions every other slot from `first` to `last`, with data around each go-live slot
    task track_occasions(int first, int last);
      for (int s = first; s <= last; s += 2) begin
        occasion(s, 3, 1);
        data_around(s + 2);
      end
    endtask

    // A stationary channel at k = 0 on 24 PRBs. Every AVG is a new sample
    // covariance of 72 vectors a subband, and every user stands far enough
    // over the floor to be resolved, so no warm job may lose track.
    task track_stationary();
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      for (int s = 0; s <= 8; s += 2) env.sounding_at(s, 3);
      env.new_channel();
      start_traffic();
      track_occasions(0, 8);
      wait_done(11);
      for (int s = 0; s <= 8; s += 2) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      for (int s = 2; s <= 8; s += 2) begin
        expect_jobs(s, "wwww");
        show_capture(s);
      end
      env.check_sound_counters();
    endtask

    // The channel is replaced after two occasions, with L = N/4 and the users
    // spread over 27 dB as in the threshold study. At k = 1 the new channel
    // makes up half of the first AVG after it, and that job must lose track.
    // At k = 3 it makes up an eighth and the warm sweep follows the blend, so
    // no job may lose track.
    task track_replacement(int k);
      string lost = (k == 3) ? "wwww" : "llll";
      string after = (k == 3) ? "wwww" : "cccc";
      track_on();
      env.settings.cfg.k_forget = 4'(k);
      env.settings.cfg.n_beam = 5'(n_ant_build / 4);
      env.user_step_db = 27.0 / (env.users - 1);
      env.settings.cfg.d_delay = 3'd2;
      for (int s = 0; s <= 8; s += 2) env.sounding_at(s, 3);
      env.new_channel();
      start_traffic();
      track_occasions(0, 2);
      env.new_channel();
      track_occasions(4, 8);
      wait_done(11);
      for (int s = 0; s <= 8; s += 2) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      expect_jobs(2, "wwww");
      expect_jobs(4, lost);
      expect_jobs(6, after);
      for (int s = 2; s <= 8; s += 2) show_capture(s);
      env.check_sound_counters();
    endtask

    // Design review X4: the beam count changes between jobs. On a stationary
    // channel it goes from 1 to N/4, back to 1 and up again with no loss,
    // because E_best sums as many values as the previous job chose. It then
    // falls to 1 as the channel is replaced, which must still be flagged.
    // Commits are 8 slots apart, and the last occasions fall on the sounding
    // slots of the first frame.
    task track_beams();
      int wide = n_ant_build / 4;
      int slots[6] = '{0, 2, 10, 18, 40, 42};
      int beams[6] = '{1, wide, 1, wide, 1, 1};
      track_on();
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.n_beam = 5'd1;
      foreach (slots[i]) env.sounding_at(env.slot_in_frame(slots[i]), 3);
      env.new_channel();
      start_traffic();
      for (int f = 1; f <= 2; f++)
        env.pulse_gen.schedule(env.model.timing.slot_start(20 * f) - env.settings.pulse_offset - PULSE_TO_FRAME);
      foreach (slots[i]) begin
        if (beams[i] != int'(env.settings.cfg.n_beam)) begin
          env.wait_for_slot(slots[i] - 1);
          env.settings.cfg.n_beam = 5'(beams[i]);
          commit_track(slots[i]);
        end
        if (i == 4) env.new_channel();
        track_occasions(slots[i], slots[i]);
      end
      wait_done(45);
      foreach (slots[i]) expect_live(slots[i], slots[i] + 2);
      expect_jobs(0, "cccc");
      for (int i = 1; i <= 3; i++) expect_jobs(slots[i], "wwww");
      expect_jobs(40, "llll");
      expect_jobs(42, "cccc");
      for (int i = 1; i <= 4; i++) show_capture(slots[i]);
      env.check_sound_counters();
    endtask

    // 32 antennas on the 64-antenna build from bring-up, L = 8: the zero
    // positions never enter the test, so the warm jobs of a stationary
    // channel keep track. The channel is then replaced at k = 0, which the
    // first warm job after it must flag.
    task track_ant32();
      track_on();
      env.settings.ant64 = 1'b0;
      env.ul_driver.n_port_used = 2;
      env.ul_driver.junk_unused_ports = 1'b1;
      env.settings.cfg.n_beam = 5'd8;
      env.settings.cfg.d_delay = 3'd2;
      for (int s = 0; s <= 10; s += 2) env.sounding_at(s, 3);
      env.new_channel();
      start_traffic();
      track_occasions(0, 6);
      env.new_channel();
      track_occasions(8, 10);
      wait_done(13);
      for (int s = 0; s <= 10; s += 2) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      for (int s = 2; s <= 6; s += 2) expect_jobs(s, "wwww");
      expect_jobs(8, "llll");
      expect_jobs(10, "cccc");
      for (int s = 2; s <= 8; s += 2) show_capture(s);
      env.check_sound_counters();
    endtask

    // Tracking off at bring-up. A commit request waits for the boundary into
    // slot 2 when TRACK_EN is written in the cycle before it, so the epoch of
    // slot 2 still has tracking off and occasion 2 is cold. The next commit,
    // at slot 10, turns it on for occasion 10.
    task track_enable_edge();
      longint unsigned boundary;
      logic error;
      track_on();
      env.settings.cfg.track_en = 1'b0;
      env.settings.cfg.d_delay  = 3'd2;
      env.sounding_at(0, 3);
      env.sounding_at(2, 3);
      env.sounding_at(10, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      data_around(2);
      env.wait_for_slot(1);
      commit_track(2);
      boundary = env.model.timing.slot_start(2);
      env.settings.cfg.track_en = 1'b1;
      env.apb.write_at(boundary - 1, REG_SHADOW2, cm_tb_env::shadow2_value(env.settings.cfg), error);
      env.checks++;
      if (error || env.apb.last_access != boundary - 1)
        env.fail($sformatf(
                 "SHADOW2 access in cycle %0d, error %b, wanted cycle %0d", env.apb.last_access, error, boundary - 1));
      expect_shadow2(env.settings.cfg, "after the write before the boundary");
      occasion(2, 3, 1);
      data_around(4);
      env.wait_for_slot(9);
      commit_track(10);
      occasion(10, 3, 1);
      data_around(12);
      wait_done(13);
      expect_live(0, 2);
      expect_live(2, 4);
      expect_live(10, 12);
      expect_jobs(0, "cccc");
      expect_jobs(2, "cccc");
      expect_jobs(10, "wwww");
      env.check_sound_counters();
    endtask

    // Cycles of cold jobs at 8 sweeps, warm jobs at one sweep and, after a
    // commit, at three, from the averaging start to the later of the last
    // weight write and the last V word written (one cycle before the
    // write-back's done pulse)
    task track_cycles();
      track_on(1);
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.sweeps  = 4'd8;
      for (int s = 0; s <= 2; s++) env.sounding_at(s, 3);
      env.new_channel();
      start_traffic();
      occasion(0, 3, 1);
      occasion(1, 3, 1);
      data_around(2);
      env.wait_for_slot(1);
      env.settings.cfg.warm_sweeps = 2'd3;
      commit_track(2);
      occasion(2, 3, 1);
      data_around(3);
      data_around(4);
      wait_done(5);
      for (int s = 0; s <= 2; s++) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      expect_jobs(1, "wwww");
      expect_jobs(2, "wwww");
      check_job_cycles();
      env.check_sound_counters();
    endtask

    function void check_job_cycles();
      cm_sound_job_result jobs[$];
      cm_sound_set owners[$];
      int warm_total[int];  // by sweep count
      int sweep = env.sound.sweep_cycles();
      env.expected_reports(jobs, owners);
      env.checks++;
      if (probe_avg_start.size() != jobs.size()) begin
        env.fail($sformatf("%0d averaging passes seen, the model runs %0d jobs", probe_avg_start.size(), jobs.size()));
        return;
      end
      foreach (jobs[i]) begin
        longint unsigned start = probe_avg_start[i];
        longint unsigned stop = (i + 1 < probe_avg_start.size()) ? probe_avg_start[i+1] : env.sys.cycle;
        longint unsigned weights_end = 0;
        longint unsigned wback_end = 0;
        int weights;
        int total;
        foreach (probe_weight_write[w]) begin
          if (probe_weight_write[w] >= start && probe_weight_write[w] < stop) weights_end = probe_weight_write[w];
        end
        foreach (probe_wback_done[w]) begin
          if (probe_wback_done[w] > start && probe_wback_done[w] <= stop) wback_end = probe_wback_done[w] - 1;
        end
        weights = int'(weights_end - start);
        total   = int'(((wback_end > weights_end) ? wback_end : weights_end) - start);
        if (wback_end != 0)
          $display(
              "cycles: %s: last weight write %0d, last V word %0d", jobs[i].describe(), weights, int'(wback_end - start)
          );
        env.checks++;
        if (weights_end == 0 || wback_end == 0) begin
          env.fail($sformatf("%s: no weight write or no write-back seen", jobs[i].describe()));
          continue;
        end
        if (!jobs[i].warm) begin
          env.checks += 2;
          if (weights != env.sound.job_cycles(jobs[i].sweeps))
            env.fail($sformatf(
                     "%s: last weight write after %0d cycles, the specification gives %0d",
                     jobs[i].describe(),
                     weights,
                     env.sound.job_cycles(
                         jobs[i].sweeps
                     )
                     ));
          if (n_ant_build == 64 && total > 50000)
            env.fail($sformatf("%s: %0d cycles, over the budget of 50,000", jobs[i].describe(), total));
          continue;
        end
        env.checks++;
        if (!warm_total.exists(jobs[i].sweeps)) warm_total[jobs[i].sweeps] = total;
        else if (warm_total[jobs[i].sweeps] != total)
          env.fail($sformatf(
                   "%s: %0d cycles, an earlier warm job of %0d sweeps took %0d",
                   jobs[i].describe(),
                   total,
                   jobs[i].sweeps,
                   warm_total[jobs[i].sweeps]
                   ));
      end
      env.checks += 2;
      if (!warm_total.exists(1) || !warm_total.exists(3)) begin
        env.fail("no warm job of one or of three sweeps was measured");
        return;
      end
      $display("cycles: warm job of one sweep %0d, of three sweeps %0d, one sweep is %0d", warm_total[1],
               warm_total[3], sweep);
      if (n_ant_build == 64 && warm_total[1] > 16000)
        env.fail($sformatf("a warm job of one sweep takes %0d cycles, over the target of 16,000", warm_total[1]));
      if (warm_total[3] - warm_total[1] != 2 * sweep)
        env.fail($sformatf("two more sweeps add %0d cycles, not %0d", warm_total[3] - warm_total[1], 2 * sweep));
    endfunction

    // D = 2 with 10 sweeps and sounding in every slot, refresh period 1, so
    // cold and warm occasions alternate. The deadline table gives D = 2 for
    // the uplink at every sweep count, so no deadline alarm may come.
    task track_deadline();
      track_on(1, 1);
      env.settings.cfg.d_delay = 3'd2;
      env.settings.cfg.sweeps  = 4'd10;
      for (int s = 0; s < 4; s++) env.sounding_at(s, 13);
      env.new_channel();
      start_traffic();
      for (int s = 0; s <= 6; s++) begin
        if (s >= 2) data_symbols(s, 0, 1);
        if (s < 4) occasion(s, 13, 1);
      end
      wait_done(7);
      for (int s = 0; s < 4; s++) expect_live(s, s + 2);
      expect_jobs(0, "cccc");
      expect_jobs(1, "wwww");
      expect_jobs(2, "cccc");
      expect_jobs(3, "wwww");
      env.checks++;
      if (env.sound.deadlines != 0) env.fail($sformatf("the model predicts %0d deadline alarms", env.sound.deadlines));
      env.check_sound_counters();
    endtask

`include "cm_sound_track_random.svh"
  endclass

endpackage
